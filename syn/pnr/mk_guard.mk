# =============================================================================
# mk_guard.mk : whole mk_guard for layout
# =============================================================================

export DESIGN_NAME     = mk_guard
export DESIGN_NICKNAME = mk_guard
SYN_FILE_LIST          = rtl/mk_guard.f

# Unit share
PNR_UNIT               = mk_guard
PNR_UNIT_CELLS         = 73466
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = u_oob.hp_reg[0]
