# =============================================================================
# mk_ingest.mk : whole mk_ingest for layout
# =============================================================================

export DESIGN_NAME     = mk_ingest
export DESIGN_NICKNAME = mk_ingest
SYN_FILE_LIST          = rtl/mk_ingest.f

# Unit share
PNR_UNIT               = mk_ingest
PNR_UNIT_CELLS         = 4673
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = code_d1_reg[0]
