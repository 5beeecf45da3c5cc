# =============================================================================
# mk_guard_wdog.mk : divergence watchdog of mk_guard for layout
# =============================================================================

export DESIGN_NAME     = mk_guard_wdog
export DESIGN_NICKNAME = mk_guard_wdog
SYN_FILE_LIST          = rtl/mk_guard.f

# Unit share
PNR_UNIT               = mk_guard
PNR_UNIT_CELLS         = 63652
PNR_COPIES             = 1

# Pins one track apart
# The bank inputs and rollback outputs make 3,552 ports, more than the 3,028
# pins that the die edge holds two tracks apart at the usual utilization.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = count_reg[0]
