[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fakeregfile_64x64.v mk_ram_1r1w.v mk_axis_out.v mk_axis_out_props.sv --top mk_axis_out_props
prep -top mk_axis_out_props

[files]
../../rtl/mk_defs.vh
../../dv/sim_models/fakeregfile_64x64.v
../../rtl/mk_ram_1r1w.v
../../rtl/mk_axis_out.v
mk_axis_out_props.sv
