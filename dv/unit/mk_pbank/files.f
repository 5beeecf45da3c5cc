+incdir+rtl
rtl/mk_pbank_div.v
rtl/mk_pbank.v
dv/sva/mk_pbank_sva.sv
dv/formal/mk_pbank_sva_extra.sv
dv/unit/mk_pbank/tb_mk_pbank.sv
