[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fakeregfile_64x64.v mk_ram_1r1w.v mk_calsched.v mk_calsched_props.sv --top mk_calsched_props
prep -top mk_calsched_props

[files]
../../rtl/mk_defs.vh
../../rtl/mk_cos_table.vh
../../dv/sim_models/fakeregfile_64x64.v
../../rtl/mk_ram_1r1w.v
../../rtl/mk_calsched.v
mk_calsched_props.sv
