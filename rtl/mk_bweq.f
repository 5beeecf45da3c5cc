+incdir+rtl
rtl/mk_gsi_csa.v
rtl/mk_gsi_tap_sum.v
rtl/mk_bweq.v
