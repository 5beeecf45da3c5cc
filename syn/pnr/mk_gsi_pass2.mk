# =============================================================================
# mk_gsi_pass2.mk : one Pass 2 lane of stage 1 for layout
# =============================================================================

export DESIGN_NAME     = mk_gsi_pass2
export DESIGN_NICKNAME = mk_gsi_pass2

# Unit share
PNR_UNIT               = mk_gsi_stage
PNR_UNIT_CELLS         = 1983885
PNR_COPIES             = 16
PNR_INSTANCES          = g_pass2[0].pass2_i

include $(dir $(lastword $(MAKEFILE_LIST)))../stage/config.mk

TIMING_C1 := $(call tap_table,VDF_T_C1,792)
TIMING_C2 := $(call tap_table,VDF_T_C2,792)
TIMING_C3 := $(call tap_table,VDF_T_C3,792)
BAND_C1   := $(call tap_table,VDF_B_C1,792)
BAND_C2   := $(call tap_table,VDF_B_C2,792)
BAND_C3   := $(call tap_table,VDF_B_C3,792)
$(call check_tables,TIMING_C1 TIMING_C2 TIMING_C3 BAND_C1 BAND_C2 BAND_C3)

export VERILOG_TOP_PARAMS = HALF 16 TABLE_HALF 16 TAP_W 24 SAMPLE_W 18 V_W 20 COEF_FRAC 20 \
  HINV_W 20 HP1_W 20 HP2_W 17 HP3_W 14 HP_FRAC 22 Y_SHIFT 4 \
  TIMING_C1 $(TIMING_C1) TIMING_C2 $(TIMING_C2) TIMING_C3 $(TIMING_C3) \
  BAND_C1 $(BAND_C1) BAND_C2 $(BAND_C2) BAND_C3 $(BAND_C3)

# Port budgets from the logic of mk_gsi_stage at each port
export SDC_FILE        = $(SYN_HOME)/pnr/mk_gsi_pass2.sdc
