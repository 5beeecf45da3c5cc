+incdir+rtl
rtl/mk_recip.v
rtl/mk_nlms_norm.v
rtl/mk_nlms_loop.v
rtl/mk_nlms_power.v
rtl/mk_nlms.v
