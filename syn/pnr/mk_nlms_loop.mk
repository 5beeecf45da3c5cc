# =============================================================================
# mk_nlms_loop.mk : update loop of one mk_nlms slot for layout
# =============================================================================

export DESIGN_NAME     = mk_nlms_loop
export DESIGN_NICKNAME = mk_nlms_loop
SYN_FILE_LIST          = rtl/mk_nlms.f

# Unit share
PNR_UNIT               = mk_nlms
PNR_UNIT_CELLS         = 291874
PNR_COPIES             = 3
PNR_INSTANCES          = g_slot*.u_loop

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from the logic of mk_nlms at each port
export SDC_FILE        = $(SYN_HOME)/pnr/mk_nlms_loop.sdc
