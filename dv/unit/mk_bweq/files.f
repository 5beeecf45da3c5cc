+incdir+rtl
rtl/mk_bweq.v
dv/unit/mk_bweq/tb_mk_bweq.sv
