+incdir+rtl
rtl/mk_regs.v
