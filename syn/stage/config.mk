# =============================================================================
# config.mk : kept sub-modules of mk_gsi_stage for layout
# =============================================================================
# A stage of fewer than 16 lanes does not fit its 16-clock latency at the full
# filter lengths and stops at elaboration, so the layout takes the modules that
# make synth-stage keeps, one per run, with the parameters of stage 1. A run
# config in syn/pnr/ sets DESIGN_NAME and VERILOG_TOP_PARAMS and includes this
# file. A config of another unit that uses the stage filter sets its own file
# list first.

STAGE_HOME    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_FILE_LIST ?= rtl/mk_gsi_stage.f

# tap_table: one table of rtl/mk_coeffs.vh as a single hex literal
#   $(1) table name, $(2) width in bits
# The flow passes top parameters to slang as -G NAME=VALUE pairs split at
# spaces, so a table is given as one literal without spaces. The flow expands
# every variable once without arguments, so the helpers give nothing then, and
# each run config checks its tables with check_tables.
tap_digits   = $(if $(1),$(shell sed -n '/^localparam \[[0-9]*\*COEF_W-1:0\] $(1) = {/,/};/p' \
  $(STAGE_HOME)/../../rtl/mk_coeffs.vh | sed -e '1d' -e 's/};//' | tr -d ' \n\t,' | \
  sed "s/24'h//g" | awk -v digits=$$(( $(2) / 4 )) 'length($$0) == digits'))
tap_table    = $(if $(1),$(2)'h$(call tap_digits,$(1),$(2)))

# check_tables: stop when a table came out empty
#   $(1) names of the variables that hold the tables
check_tables = $(foreach table,$(1),$(if $(filter %'h,$($(table))),$(error $(table) not found in mk_coeffs.vh)))

include $(STAGE_HOME)/../config.mk
