+incdir+rtl
rtl/mk_ram_1r1w.v
-f dv/sim_models/models.f
rtl/mk_axis_out.v
