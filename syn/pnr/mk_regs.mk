# =============================================================================
# mk_regs.mk : whole mk_regs for layout
# =============================================================================

export DESIGN_NAME     = mk_regs
export DESIGN_NICKNAME = mk_regs
SYN_FILE_LIST          = rtl/mk_regs.f

# Unit share
PNR_UNIT               = mk_regs
PNR_UNIT_CELLS         = 28042
PNR_COPIES             = 1

# Pin-limited floorplan
# The configuration and readback buses make 9,208 ports. At the usual 40 %
# utilization the die edge holds 3,736 pins two tracks apart, so pins go one
# track apart on a die of 20 % utilization, which keeps the read multiplexer
# between s_apb_paddr and s_apb_prdata short.
export CORE_UTILIZATION = 20
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = ctrl_reg[0]
