+incdir+rtl
rtl/mk_recip.v
rtl/mk_nlms_norm.v
dv/unit/mk_nlms_norm/tb_mk_nlms_norm.sv
