+incdir+rtl
+incdir+dv/tb
-f rtl/mk_top.f
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
