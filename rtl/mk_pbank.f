+incdir+rtl
rtl/mk_pbank_div.v
rtl/mk_pbank.v
