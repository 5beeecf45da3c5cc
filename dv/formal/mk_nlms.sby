[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
# The update arithmetic is cut: its results become free values, so the
# properties hold for any result the datapath could give.
read_slang -D FORMAL mk_recip.v mk_nlms_norm.v mk_nlms_loop.v mk_nlms_power.v mk_nlms.v mk_nlms_props.sv --top mk_nlms_props --blackboxed-module mk_nlms_norm --blackboxed-module mk_nlms_loop --blackboxed-module mk_nlms_power
cutpoint -blackbox
prep -top mk_nlms_props
# Bit-level state solves far faster than the array model here.
memory_map
opt -fast

[files]
../../rtl/mk_defs.vh
../../rtl/mk_recip.v
../../rtl/mk_nlms_norm.v
../../rtl/mk_nlms_loop.v
../../rtl/mk_nlms_power.v
../../rtl/mk_nlms.v
mk_nlms_props.sv
