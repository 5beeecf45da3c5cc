# =============================================================================
# mk_pbank.mk : whole mk_pbank for layout
# =============================================================================

export DESIGN_NAME     = mk_pbank
export DESIGN_NICKNAME = mk_pbank
SYN_FILE_LIST          = rtl/mk_pbank.f

# Unit share
PNR_UNIT               = mk_pbank
PNR_UNIT_CELLS         = 67416
PNR_COPIES             = 1

# Pin-limited floorplan
# The bank and readback buses make 10,817 ports. At the usual 40 %
# utilization the die edge holds about 6,400 pins two tracks apart and 12,900
# one track apart, which would fill 84 % of the edge beside dense logic. Pins
# go one track apart on a die of 30 % utilization, about 14,800 slots.
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = bank_a_g[0]
