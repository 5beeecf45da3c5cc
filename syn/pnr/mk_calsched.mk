# =============================================================================
# mk_calsched.mk : whole mk_calsched for layout
# =============================================================================

export DESIGN_NAME     = mk_calsched
export DESIGN_NICKNAME = mk_calsched
SYN_FILE_LIST          = rtl/mk_calsched.f

# Unit share
PNR_UNIT               = mk_calsched
PNR_UNIT_CELLS         = 9809
PNR_COPIES             = 1

# Hold margin
# The last hold repair works on the wire estimate of global routing, and the
# extracted wires leave the write-address pins of the delay line macros a few
# picoseconds worse (-5.8 ps with no margin). The repair therefore aims 15 ps
# above zero, as for mk_axis_out.
export HOLD_SLACK_MARGIN = 15

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = msigma_reg[0]
