+incdir+rtl
+incdir+dv/tb
-f rtl/mk_top.f
-f dv/sva/mk_binds.f
dv/tb/tb_pkg.sv
dv/tb/tb_ref_probe.sv
dv/tb/tb_guard_probe.sv
dv/tb/tb_top.sv
