+incdir+rtl
rtl/mk_bweq.v
