# =============================================================================
# M02.eqy : accumulator width function, tap sign test
# =============================================================================
# Run by scripts/run_mutants.py in the mutant's copy, where gold/ holds the
# clean file. The taps are signed, so -0 equals 0 and both elaborate alike.

[gold]
read_verilog -I rtl gold/rtl/mk_bweq.v
prep -top mk_bweq
opt_clean -purge

[gate]
read_verilog -I rtl rtl/mk_bweq.v
prep -top mk_bweq
opt_clean -purge

[strategy sat]
use sat
depth 5
