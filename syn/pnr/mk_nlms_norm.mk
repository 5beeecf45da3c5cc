# =============================================================================
# mk_nlms_norm.mk : normalization of one mk_nlms slot for layout
# =============================================================================

export DESIGN_NAME     = mk_nlms_norm
export DESIGN_NICKNAME = mk_nlms_norm
SYN_FILE_LIST          = rtl/mk_nlms.f

# Unit share
PNR_UNIT               = mk_nlms
PNR_UNIT_CELLS         = 291874
PNR_COPIES             = 3

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = beta_reg[5][0]
