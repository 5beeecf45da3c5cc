+incdir+rtl
rtl/mk_cos_lookup.v
rtl/mk_gsi_csa.v
rtl/mk_guard_resid.v
rtl/mk_guard_wdog.v
rtl/mk_guard_oob.v
rtl/mk_guard.v
rtl/mk_farrow_est.v
rtl/mk_recip.v
rtl/mk_nlms_norm.v
rtl/mk_nlms_loop.v
rtl/mk_nlms_power.v
rtl/mk_nlms.v
dv/sva/mk_guard_sva.sv
dv/sva/mk_farrow_est_sva.sv
dv/sva/mk_nlms_sva.sv
dv/formal/mk_nlms_sva_extra.sv
dv/unit/mk_nlms/tb_mk_nlms.sv
