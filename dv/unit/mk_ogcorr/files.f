+incdir+rtl
rtl/mk_ogcorr.v
dv/unit/mk_ogcorr/tb_mk_ogcorr.sv
