# =============================================================================
# mk_guard.mk : whole mk_guard for layout
# =============================================================================

export DESIGN_NAME     = mk_guard
export DESIGN_NICKNAME = mk_guard
SYN_FILE_LIST          = rtl/mk_guard.f

# Unit share
PNR_UNIT               = mk_guard
PNR_UNIT_CELLS         = 63652
PNR_COPIES             = 1

# Mapping target
# The watchdog window end and floor compare start at cfg_wdog_window and
# cfg_wdog_mult and fan out to about 2,400 copy enables. ABC sees no input
# delay, so at the clock period it maps them about 40 gates deep, and they
# miss setup after placement. A shorter target leaves room for the port budget.
export ABC_CLOCK_PERIOD_IN_PS = 1500

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = u_oob.data_reg[1][0]
