# =============================================================================
# mk_gsi_pass1.mk : Pass 1 slot 0 of stage 1 for layout
# =============================================================================

export DESIGN_NAME     = mk_gsi_pass1
export DESIGN_NICKNAME = mk_gsi_pass1

# Unit share
PNR_UNIT               = mk_gsi_stage
PNR_UNIT_CELLS         = 1983885
PNR_COPIES             = 3
PNR_INSTANCES          = g_pass1[0].pass1_i

include $(dir $(lastword $(MAKEFILE_LIST)))../stage/config.mk

# Slot 0 has the widest window (2 * 51 + 16 samples).
LPF_TAPS := $(call tap_table,LPF_Q,2472)
$(call check_tables,LPF_TAPS)

export VERILOG_TOP_PARAMS = LANE_COUNT 16 LANE_W 4 LOW_LANE 0 HALF 51 TABLE_HALF 51 \
  TAP_W 24 SAMPLE_W 18 ROUND_SHIFT 20 SPAN 118 TAPS $(LPF_TAPS)

# Port budgets from the logic of mk_gsi_stage at each port
export SDC_FILE        = $(SYN_HOME)/pnr/mk_gsi_pass1.sdc
