# =============================================================================
# mk_bweq_lane.mk : one lane filter of mk_bweq for layout
# =============================================================================

export DESIGN_NAME     = mk_gsi_tap_sum
export DESIGN_NICKNAME = mk_bweq_lane
SYN_FILE_LIST          = rtl/mk_bweq.f

# Unit share
PNR_UNIT               = mk_bweq
PNR_UNIT_CELLS         = 178543
PNR_COPIES             = 16

include $(dir $(lastword $(MAKEFILE_LIST)))../stage/config.mk

# Slot tables of mk_bweq
# The tree leaves out its centre slot, so mk_bweq puts tap d = 8 in the top
# slot, taps 9 to 24 and -8 to 7 on either side of the empty centre, and
# leaves the bottom slot empty. The timing table is the unit impulse at d = 0
# (2^20). BWEQ_E lists tap 24 first.
BAND_TAPS := $(call tap_digits,BWEQ_E,792)
EMPTY_TAP := 000000
BAND_SLOTS := $(if $(BAND_TAPS),840'h$(shell echo $(BAND_TAPS) | \
  awk -v empty=$(EMPTY_TAP) '{ print substr($$0, 97, 6) substr($$0, 1, 96) empty substr($$0, 103, 96) empty }'))
TIMING_SLOTS := $(if $(BAND_TAPS),840'h$(shell awk -v empty=$(EMPTY_TAP) \
  'BEGIN { for (slot = 34; slot >= 0; slot--) printf "%s", (slot == 9) ? "100000" : empty }'))
$(call check_tables,BAND_SLOTS TIMING_SLOTS)

export VERILOG_TOP_PARAMS = HALF 17 TABLE_HALF 17 TAP_W 24 SAMPLE_W 18 OUT_W 16 ROUND_SHIFT 21 \
  TAPS_0 $(TIMING_SLOTS) TAPS_1 $(BAND_SLOTS)

# Port budgets from a register clock pin of the module
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = sum_reg[2]
