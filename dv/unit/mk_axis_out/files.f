+incdir+rtl
rtl/mk_ram_1r1w.v
-f dv/sim_models/models.f
rtl/mk_axis_out.v
dv/sva/mk_axis_out_sva.sv
dv/formal/mk_axis_out_sva_extra.sv
dv/unit/mk_axis_out/tb_mk_axis_out.sv
