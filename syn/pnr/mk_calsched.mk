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

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = msigma_reg[0]
