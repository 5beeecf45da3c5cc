# =============================================================================
# M05.eqy : saturation value of the instant distance
# =============================================================================
# Run by scripts/run_mutants.py in the mutant's copy, where gold/ holds the
# clean file. since_reg, its sums and late are left unmatched, so they sit
# inside the partitions of move0 to move3 and the induction carries them.
# Msigma is at most 63, so 126 and 127 both keep late clear.

[gold]
read_verilog -I rtl gold/rtl/mk_calsched.v rtl/mk_ram_1r1w.v
prep -top mk_calsched
flatten
memory_map
opt_clean -purge

[gate]
read_verilog -I rtl rtl/mk_calsched.v rtl/mk_ram_1r1w.v
prep -top mk_calsched
flatten
memory_map
opt_clean -purge

[match mk_calsched]
gold-nomatch since*
gate-nomatch since*
gold-nomatch late
gate-nomatch late

[strategy sat]
use sat
depth 8
