+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_nlms_sum.v
rtl/mk_nlms_rows.v
rtl/mk_nlms_mul.v
rtl/mk_recip.v
rtl/mk_nlms_norm.v
rtl/mk_nlms_loop.v
rtl/mk_nlms_power.v
rtl/mk_nlms.v
