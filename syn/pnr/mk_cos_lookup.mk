# =============================================================================
# mk_cos_lookup.mk : cosine table of mk_farrow_est for layout
# =============================================================================

export DESIGN_NAME     = mk_cos_lookup
export DESIGN_NICKNAME = mk_cos_lookup
SYN_FILE_LIST          = rtl/mk_farrow_est.f

# Unit share
PNR_UNIT               = mk_farrow_est
PNR_UNIT_CELLS         = 123955
PNR_COPIES             = 1

# Routing-limited floorplan
# The table maps to small gates of four to six pins whose nets span the die,
# and at 40 % utilization the placer packed them to 20 to 26 signal pins per
# square micron, more than M2 can reach. The core is therefore made larger,
# the placer fills it evenly, and every cell keeps a free site on each side
# for its pin access.
export CORE_UTILIZATION                   = 25
export PLACE_DENSITY                      = 0.45
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = cos_value[0]
