# =============================================================================
# config.mk : reduced mk_gsi_stage for the layout flow
# =============================================================================
# One full stage needs more memory to lay out than the machine has, so the
# layout runs the same RTL with fewer lanes and shorter filter windows.

export DESIGN_NAME     = mk_gsi_stage
export DESIGN_NICKNAME = mk_gsi_stage_reduced
SYN_FILE_LIST          = rtl/mk_gsi_stage.f

export VERILOG_TOP_PARAMS = LANE_COUNT 4 LPF_HALF_LENGTH 12 VDF_HALF_LENGTH 4

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
