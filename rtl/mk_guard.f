+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_guard_resid.v
rtl/mk_guard_wdog.v
rtl/mk_guard_oob.v
rtl/mk_guard.v
