+incdir+rtl
rtl/mk_ogcorr.v
