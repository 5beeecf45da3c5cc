# =============================================================================
# mk_guard_resid.mk : residual test of mk_guard for layout
# =============================================================================

export DESIGN_NAME     = mk_guard_resid
export DESIGN_NICKNAME = mk_guard_resid
SYN_FILE_LIST          = rtl/mk_guard.f

# Unit share
PNR_UNIT               = mk_guard
PNR_UNIT_CELLS         = 63652
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = magnitude_reg[0]
