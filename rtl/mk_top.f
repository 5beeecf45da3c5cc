+incdir+rtl
rtl/mk_ram_1r1w.v
-f dv/sim_models/models.f
rtl/mk_cos_lookup.v
rtl/mk_calsched.v
rtl/mk_ingest.v
rtl/mk_ogcorr.v
rtl/mk_gsi_csa.v
rtl/mk_gsi_tap_sum.v
rtl/mk_gsi_pass1.v
rtl/mk_gsi_agsi.v
rtl/mk_gsi_pass2.v
rtl/mk_gsi_stage.v
rtl/mk_bweq.v
rtl/mk_axis_out.v
rtl/mk_farrow_est.v
rtl/mk_recip.v
rtl/mk_nlms_norm.v
rtl/mk_nlms_loop.v
rtl/mk_nlms_power.v
rtl/mk_nlms.v
rtl/mk_guard_resid.v
rtl/mk_guard_wdog.v
rtl/mk_guard_oob.v
rtl/mk_guard.v
rtl/mk_pbank_div.v
rtl/mk_pbank.v
rtl/mk_regs.v
rtl/mk_top.v
