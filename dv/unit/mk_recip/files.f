+incdir+rtl
rtl/mk_recip.v
dv/unit/mk_recip/tb_mk_recip.sv
