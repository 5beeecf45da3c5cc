+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_nlms_sum.v
rtl/mk_nlms_rows.v
rtl/mk_nlms_mul.v
rtl/mk_recip.v
rtl/mk_nlms_norm.v
dv/unit/mk_nlms_norm/tb_mk_nlms_norm.sv
