+incdir+rtl
rtl/mk_ram_1r1w.v
-f dv/sim_models/models.f
rtl/mk_calsched.v
dv/sva/mk_calsched_sva.sv
dv/formal/mk_calsched_sva_extra.sv
dv/unit/mk_calsched/tb_mk_calsched.sv
