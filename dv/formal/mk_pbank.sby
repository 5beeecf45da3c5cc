[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 66

[engines]
smtbmc yices

[script]
read_slang -D FORMAL mk_pbank_div.v mk_pbank.v mk_pbank_props.sv --top mk_pbank_props
prep -top mk_pbank_props
memory_map
opt -fast

[files]
../../rtl/mk_defs.vh
../../rtl/mk_coeffs.vh
../../rtl/mk_pbank_div.v
../../rtl/mk_pbank.v
mk_pbank_props.sv
