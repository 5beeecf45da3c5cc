# =============================================================================
# mk_pbank_div.mk : commit divider of mk_pbank for layout
# =============================================================================

export DESIGN_NAME     = mk_pbank_div
export DESIGN_NICKNAME = mk_pbank_div
SYN_FILE_LIST          = rtl/mk_pbank.f

# Unit share
PNR_UNIT               = mk_pbank
PNR_UNIT_CELLS         = 67416
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Widths that mk_pbank gives the divider
export VERILOG_TOP_PARAMS = NUM_W 23 QUO_W 20 SIDE_W 62

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = den_reg[0][0]
