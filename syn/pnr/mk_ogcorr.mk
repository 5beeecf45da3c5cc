# =============================================================================
# mk_ogcorr.mk : whole mk_ogcorr for layout
# =============================================================================

export DESIGN_NAME     = mk_ogcorr
export DESIGN_NICKNAME = mk_ogcorr
SYN_FILE_LIST          = rtl/mk_ogcorr.f

# Unit share
PNR_UNIT               = mk_ogcorr
PNR_UNIT_CELLS         = 29157
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = tag1_reg[0]
