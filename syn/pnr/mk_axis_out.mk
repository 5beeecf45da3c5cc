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
# The hold repair places about 1,100 buffers on the write path, most of them
# at the macro pins. The core is made larger and the halo wider so that every
# pin edge has room for its buffers.
export CORE_UTILIZATION = 30

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export MACRO_PLACE_HALO = 6 6
