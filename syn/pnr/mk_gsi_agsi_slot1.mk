# =============================================================================
# mk_gsi_agsi_slot1.mk : aGSI unit reduced to one slot for layout
# =============================================================================

export DESIGN_NAME     = mk_gsi_agsi
export DESIGN_NICKNAME = mk_gsi_agsi_slot1

# Unit share
PNR_UNIT               = mk_gsi_stage
PNR_UNIT_CELLS         = 1983885
PNR_COPIES             = 1

include $(dir $(lastword $(MAKEFILE_LIST)))../stage/config.mk

LPF_TAPS := $(call tap_table,LPF_Q,2472)
$(call check_tables,LPF_TAPS)

export VERILOG_TOP_PARAMS = LANE_COUNT 16 LANE_W 4 SLOTS 1 SPACING 7 BACK_BLOCKS 4 HALF 51 \
  TABLE_HALF 51 TAP_W 24 SAMPLE_W 18 FRAC 20 TAPS $(LPF_TAPS)

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = diff_hist_reg[0]
