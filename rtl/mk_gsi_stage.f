+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_gsi_tap_sum.v
rtl/mk_gsi_pass1.v
rtl/mk_gsi_agsi.v
rtl/mk_gsi_pass2.v
rtl/mk_gsi_stage.v
