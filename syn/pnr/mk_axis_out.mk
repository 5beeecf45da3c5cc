# =============================================================================
# mk_axis_out.mk : skid FIFO floorplan with wider macro channels
# =============================================================================

export DESIGN_NAME     = mk_axis_out
export DESIGN_NICKNAME = mk_axis_out
SYN_FILE_LIST          = rtl/mk_axis_out.f

# Unit share, cells of make synth-unit on the RAM write register RTL
PNR_UNIT               = mk_axis_out
PNR_UNIT_CELLS         = 5195
PNR_COPIES             = 1

# Macro channels
# The hold repair places 1,100 to 1,300 buffers on the write path, most of
# them at the macro pins. The core is made larger and the halo wider so that
# every pin edge has room for its buffers.
export CORE_UTILIZATION = 30

# Hold margin
# The last hold repair works on the wire estimate of global routing, and the
# extracted wires of detailed routing leave the macro write-data pins a few
# picoseconds worse (worst +1.3 ps before, -1.8 ps after). The repair
# therefore aims 5 ps above zero.
export HOLD_SLACK_MARGIN = 5

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export MACRO_PLACE_HALO = 6 6

# Port budgets from a register clock pin of the unit
export SDC_FILE            = $(SYN_HOME)/pnr/unit_clock.sdc
export UNIT_CLOCK_REGISTER = write_beat_reg[0]
