+incdir+rtl
rtl/mk_cos_lookup.v
rtl/mk_farrow_est.v
