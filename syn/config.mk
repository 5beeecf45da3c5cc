# =============================================================================
# config.mk : OpenROAD flow setup for one block on ASAP7
# =============================================================================
# The make command line sets DESIGN_NAME and SYN_FILE_LIST (a .f file of the
# repository), so every block is run from this one config and SDC.

SYN_HOME             := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME            := $(abspath $(SYN_HOME)/..)

export PLATFORM      = asap7
export DESIGN_NAME   ?= mk_gsi_stage
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
SYN_FILE_LIST        ?= rtl/$(DESIGN_NAME).f

# Sources from the file list
SYN_FILE_ENTRIES     := $(shell sed -e 's://.*::' -e '/^[[:space:]]*$$/d' -e '/^[[:space:]]*[+-]/d' \
                          $(REPO_HOME)/$(SYN_FILE_LIST))
export VERILOG_FILES = $(addprefix $(REPO_HOME)/,$(SYN_FILE_ENTRIES))
export VERILOG_INCLUDE_DIRS = $(REPO_HOME)/rtl
export SDC_FILE      = $(SYN_HOME)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS    = -noabc
export ADDER_MAP_FILE :=

# Register-file macros behind mk_ram_1r1w, a black box to synthesis
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Corners, slow for setup and fast for hold
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and layout
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# Macro clock pins
# The macro placer may flip a register file so that its clock pins face the
# die edge inside the halo, where the clock tree reaches them only through a
# long wire and misses hold at the macro write pins. The hook flips each macro
# within its footprint so that its clock pins face the core.
export POST_MACRO_PLACE_TCL = $(SYN_HOME)/pnr/macro_orient.tcl
