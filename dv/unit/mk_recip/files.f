+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_nlms_sum.v
rtl/mk_nlms_rows.v
rtl/mk_nlms_mul.v
rtl/mk_recip.v
dv/unit/mk_recip/tb_mk_recip.sv
