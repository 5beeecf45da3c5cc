# =============================================================================
# Makefile : build, check and implementation flow
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -eu -o pipefail -c
.DEFAULT_GOAL := ci

# yosys-abc hangs where TMPDIR is long
export TMPDIR := /tmp

# -----------------------------------------------------------------------------
# Locations and tools
# -----------------------------------------------------------------------------
BUILD        := build
PYTHON       ?= python3
VENV         := $(BUILD)/venv
VENV_PYTHON  := $(VENV)/bin/python
VENV_STAMP   := $(VENV)/.installed
PIP_PINS     := numpy==2.4.6 scipy==1.17.1 pytest==9.2.0

VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
STA          ?= sta
VERIBLE_LINT ?= verible-verilog-lint
VERIBLE_FMT  ?= verible-verilog-format
FLOW_HOME    ?= /opt/orfs/flow

# Every run of a testbench uses this seed unless a test line sets its own.
SEED         ?= 1
# Cores for the test runner, coverage and mutants
JOBS         ?= $(shell nproc 2> /dev/null || echo 2)
T            ?=

TOP_LIST     := rtl/mk_top.f
STAGE_LIST   := rtl/mk_gsi_stage.f
WAIVERS      := rtl/lint_waivers.vlt

# Compiler cache of the testbench builds. The mutant copies and the gate
# runs share it, so a build of the same C++ is compiled only once.
CCACHE       ?= $(shell command -v ccache 2> /dev/null)
ifneq ($(CCACHE),)
export OBJCACHE   := $(CCACHE)
export CCACHE_DIR := $(abspath $(BUILD)/ccache)
endif

# -----------------------------------------------------------------------------
# Source sets, found at run time
# -----------------------------------------------------------------------------
RTL_FILES     = $(sort $(wildcard rtl/*.v))
SV_FILES      = $(sort $(shell find dv -name '*.sv' 2>/dev/null))

# Testbench files that verible-verilog-format cannot parse, one line each with
# its reason, are listed here and left out of the style check.
FORMAT_EXCLUDE :=

STYLE_FILES   = $(RTL_FILES) $(filter-out $(FORMAT_EXCLUDE),$(SV_FILES))
FORMAT_FLAGS  :=

# Verible rules that do not fit Verilog-2005 sources or the house style
#   always-comb                         always_comb is SystemVerilog
#   explicit-function-lifetime          Verilog-2005 has no static keyword
#   explicit-task-lifetime              Verilog-2005 has no static keyword
#   explicit-parameter-storage-type     a ranged Verilog-2005 localparam has no type keyword
#   unpacked-dimensions-range-ordering  the [N] array size form is SystemVerilog
#   parameter-name-style                localparams are upper case by house rule
VERIBLE_RULES := -always-comb,-explicit-function-lifetime,-explicit-task-lifetime,$\
-explicit-parameter-storage-type,-unpacked-dimensions-range-ordering,$\
parameter-name-style=localparam_style:ALL_CAPS;parameter_style:ALL_CAPS

# Verilator lint treats every .v file as Verilog-2005
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall +1364-2005ext+v

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# require_tools: fail with a clear message when a tool is not on PATH
define require_tools
for tool in $(1); do \
  command -v $$tool > /dev/null || { echo "ERROR: $$tool not found on PATH"; exit 1; }; \
done
endef

# require_files: fail when a file list or source is missing
define require_files
for file in $(1); do \
  test -f $$file || { echo "ERROR: $$file is missing"; exit 1; }; \
done
endef

.PHONY: all ci venv lint lint-verilator lint-verilator-top lint-verilator-stage lint-slang lint-verible lint-style format \
        test coeffs-check study elab synth-stage synth synth-unit synth-unit-sta synth-stage-hold synth-glue \
        synth-glue-netlist synth-glue-sta \
        synth-table pnr mutants-draw mutants \
        coverage formal clean help

all: ci

# The checks of ci run side by side, half as many as there are cores but at
# least two, and coverage runs last because it takes the runs of test. On two
# cores test runs beside lint, elab and formal, which use one thread, and then
# beside mutants.
CI_PARALLEL ?= $(shell n=$$(nproc 2> /dev/null || echo 2); echo $$(( n > 9 ? 5 : n > 3 ? (n + 1) / 2 : 2 )))

ci:
	@status=0; \
	$(MAKE) --no-print-directory -k -O -j $(CI_PARALLEL) test lint elab formal mutants || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	exit $$status

help:
	@echo "targets: venv lint format test elab coeffs-check study synth-stage synth pnr"
	@echo "         synth-unit synth-unit-sta synth-stage-sta synth-stage-hold synth-glue synth-table"
	@echo "         synth-glue-netlist synth-glue-sta"
	@echo "         pnr-unit pnr-table pnr-budget"
	@echo "         mutants-draw mutants coverage formal clean   (ci = lint test elab formal mutants coverage)"
	@echo "         gate gate-reset gate-reset-break   (outside ci)"

# -----------------------------------------------------------------------------
# Python environment
# -----------------------------------------------------------------------------
export PIP_CACHE_DIR := $(abspath $(VENV)/pip-cache)
export PIP_DISABLE_PIP_VERSION_CHECK := 1
export PIP_NO_INPUT := 1

venv: $(VENV_STAMP)

# The pin list is rewritten only when it changes, so the stamp stays valid.
$(VENV)/requirements.txt: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(PIP_PINS) > $@.new
	@if cmp -s $@.new $@; then rm -f $@.new; else mv $@.new $@; fi

$(VENV_STAMP): $(VENV)/requirements.txt
	$(PYTHON) -m venv $(VENV)
	$(VENV_PYTHON) -m pip install --quiet -r $(VENV)/requirements.txt
	touch $@

FORCE:

# -----------------------------------------------------------------------------
# Lint and style
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang lint-verible lint-style

# Six full stages take most of the Verilator time on mk_top, so mk_top is
# linted with a copy of mk_gsi_stage that keeps only its header and port
# declarations, and one full stage is linted on its own. Slang still reads the
# whole design.
LINT_STUB := $(BUILD)/lint/stub/mk_gsi_stage.v

# stage_stub: header, includes and port declarations of the stage, outputs tied
define stage_stub
awk 'header { print; if ($$0 ~ /^\);/) header = 0; next } \
  done { next } \
  /^[ \t]*`include/ || /^[ \t]*\/\/ verilator lint_(off|on)/ { print; next } \
  /^[ \t]*(input|output)[ \t]/ { seen = 1; line = $$0; sub(/output reg/, "output wire", line); \
    print line; if ($$1 == "output") { name = $$NF; sub(/;$$/, "", name); outputs[++count] = name }; \
    next } \
  /^[ \t]*(\/\/.*)?$$/ { next } \
  seen { done = 1 } \
  END { for (i = 1; i <= count; i++) printf "  assign %s = 0;\n", outputs[i]; print "endmodule" }' \
  header=1 rtl/mk_gsi_stage.v > $(LINT_STUB)
endef

lint-verilator: lint-verilator-top lint-verilator-stage

lint-verilator-top:
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(TOP_LIST) $(WAIVERS) rtl/mk_gsi_stage.v)
	@mkdir -p $(dir $(LINT_STUB))
	@$(stage_stub)
	@grep -q '^  output wire' $(LINT_STUB) || { echo "ERROR: no ports in $(LINT_STUB)"; exit 1; }
	@{ grep -v '^rtl/mk_gsi_' $(TOP_LIST); echo $(abspath $(LINT_STUB)); } > $(BUILD)/lint/mk_top_stub.f
	@printf '`verilator_config\nlint_off -file "%s"\n' $(abspath $(LINT_STUB)) > $(BUILD)/lint/stub.vlt
	$(VERILATOR_LINT) -f $(BUILD)/lint/mk_top_stub.f --top-module mk_top $(WAIVERS) \
	  $(BUILD)/lint/stub.vlt 2>&1 | tee $(BUILD)/lint/verilator_mk_top.log

lint-verilator-stage:
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(STAGE_LIST) $(WAIVERS))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $(STAGE_LIST) --top-module mk_gsi_stage $(WAIVERS) \
	  2>&1 | tee $(BUILD)/lint/verilator_mk_gsi_stage.log

lint-slang:
	@$(call require_tools,$(SLANG))
	@$(call require_files,$(TOP_LIST) $(STAGE_LIST))
	@mkdir -p $(BUILD)/lint
	$(SLANG) --std 1364-2005 -Wextra -Werror -f $(TOP_LIST) --top mk_top \
	  2>&1 | tee $(BUILD)/lint/slang_mk_top.log
	$(SLANG) --std 1364-2005 -Wextra -Werror -f $(STAGE_LIST) --top mk_gsi_stage \
	  2>&1 | tee $(BUILD)/lint/slang_mk_gsi_stage.log

lint-verible:
	@$(call require_tools,$(VERIBLE_LINT))
	@test -n "$(RTL_FILES)" || { echo "ERROR: no rtl/*.v files"; exit 1; }
	@mkdir -p $(BUILD)/lint
	$(VERIBLE_LINT) --rules='$(VERIBLE_RULES)' $(RTL_FILES) \
	  2>&1 | tee $(BUILD)/lint/verible_lint.log

# --verify takes one file at a time
lint-style:
	@$(call require_tools,$(VERIBLE_FMT))
	@test -n "$(RTL_FILES)" || { echo "ERROR: no rtl/*.v files"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@status=0; \
	for file in $(STYLE_FILES); do \
	  code=0; \
	  $(VERIBLE_FMT) $(FORMAT_FLAGS) --verify $$file > /dev/null 2> $(BUILD)/lint/format.err || code=$$?; \
	  if [ $$code -ne 0 ]; then \
	    echo "$$file: exit $$code, $$(grep -v '^ *@' $(BUILD)/lint/format.err | head -n 1)"; \
	    status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "ERROR: style check failed (make format rewrites the files)"; fi; \
	exit $$status

format:
	@$(call require_tools,$(VERIBLE_FMT))
	$(VERIBLE_FMT) $(FORMAT_FLAGS) --inplace $(STYLE_FILES)

# -----------------------------------------------------------------------------
# Simulation and model tests
# -----------------------------------------------------------------------------
# The testbenches are built with coverage points, so make coverage can take
# these runs instead of building and running everything again.
test: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR) verilator_coverage)
	$(VENV_PYTHON) scripts/run_tests.py --build $(BUILD)/ci/test --seed $(SEED) \
	  --python $(VENV_PYTHON) --coverage --jobs $(JOBS) --timeout 900 --build-timeout 3600 \
	  $(if $(T),--select '$(T)')

coeffs-check: $(VENV_STAMP)
	$(VENV_PYTHON) scripts/design_coeffs.py --check

study: $(VENV_STAMP)
	$(VENV_PYTHON) -m dv.model.study

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
# Latches, undriven and multiply driven nets are checked per module, then the
# design is flattened so that loops through the hierarchy are found as well.
# The six stages of the whole design need about 15 GB after proc, so mk_top is
# read with mk_gsi_stage as a black box and one full-size stage is checked on
# its own. The stage run also proves that no input reaches an output without a
# register, so no loop can pass through the black box. ELAB_SPLIT= reads the
# whole design at once on a machine with the memory for it.
LATCH_CELLS := t:$$dlatch t:$$adlatch t:$$sr t:$$dlatchsr t:$$_DLATCH* t:$$_SR*
STATE_CELLS := t:$$*dff* t:$$ff t:$$_*DFF* t:$$_FF_ t:$$mem*
ELAB_SPLIT  ?= mk_gsi_stage
# RAM macros are black boxes, as synthesis sees them
ELAB_MACROS := fakeregfile_64x64

# elab_checks: the checks on a design that proc has run on
#   $(1) log name
define elab_checks
  tee -q -o $(BUILD)/elab/$(1)_stat.txt stat; \
  tee -q -o $(BUILD)/elab/$(1)_latches.txt select -list $(LATCH_CELLS) %x:+[Q] $(LATCH_CELLS) %d; \
  select -assert-none $(LATCH_CELLS); \
  check -assert; \
  flatten; \
  check -assert
endef

ELAB_TOP_SCRIPT = \
  read_slang -f $(TOP_LIST) --top mk_top $(addprefix --blackboxed-module ,$(ELAB_SPLIT) $(ELAB_MACROS)); \
  hierarchy -check -top mk_top; \
  proc; \
  $(call elab_checks,mk_top)

ELAB_STAGE_SCRIPT = \
  read_slang -f $(STAGE_LIST) --top mk_gsi_stage; \
  hierarchy -check -top mk_gsi_stage; \
  proc; \
  $(call elab_checks,mk_gsi_stage); \
  delete $(STATE_CELLS); \
  select -assert-none i:* %co* o:* %i

# run_elab: run one elaboration script and report its time
#   $(1) name, $(2) script
define run_elab
start=$$(date +%s); \
$(YOSYS) -q -l $(BUILD)/elab/$(1).log -p '$(2)' > /dev/null 2>&1 || \
  { grep -E '^ERROR' $(BUILD)/elab/$(1).log | head -n 5; \
    if [ -s $(BUILD)/elab/$(1)_latches.txt ]; then \
      echo "latch outputs:"; head -n 20 $(BUILD)/elab/$(1)_latches.txt; fi; \
    echo "ERROR: elab of $(1) failed, see $(BUILD)/elab/$(1).log"; exit 1; }; \
echo "elab of $(1) passed in $$(( $$(date +%s) - start )) s"
endef

elab:
	@$(call require_tools,$(YOSYS))
	@$(call require_files,$(TOP_LIST) $(if $(ELAB_SPLIT),$(STAGE_LIST)))
	@rm -rf $(BUILD)/elab && mkdir -p $(BUILD)/elab
	@status=0; \
	( $(call run_elab,mk_top,$(ELAB_TOP_SCRIPT)) ) || status=1; \
	$(if $(ELAB_SPLIT),( $(call run_elab,mk_gsi_stage,$(ELAB_STAGE_SCRIPT)) ) || status=1;) \
	exit $$status

# -----------------------------------------------------------------------------
# Synthesis, timing and layout (stock OpenROAD flow, ASAP7)
# -----------------------------------------------------------------------------
ORFS = env -u MAKEFLAGS $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile

# A full stage keeps every Pass 1 slot, every Pass 2 lane and the aGSI unit as
# modules, flattens everything inside them and maps each distinct module once
# with the ABC area script (syn/stage/hierarchy.tcl). Flat mapping with the
# speed script did not finish within an hour.
ORFS_STAGE = $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/syn/stage) DESIGN_NAME=mk_gsi_stage \
  SYN_FILE_LIST=$(STAGE_LIST) ABC_AREA=1 \
  SYNTH_CANONICALIZE_TCL=$(abspath syn/stage/hierarchy.tcl)

# run_sta: time a synthesized netlist at one corner and write a report
#   $(1) flow command, $(2) top module, $(3) report file,
#   $(4) corner and check (WC setup when empty, or BC hold), $(5) boundary netlist,
#   $(6) netlist in place of the flow's own
define run_sta
netlist=$(or $(6),$$($(1) print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')/1_2_yosys.v); \
corner=$(or $(word 1,$(4)),WC); \
libs=$$($(1) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: *//p"); \
test -f $$netlist || { echo "ERROR: $$netlist is missing"; exit 1; }; \
if [ -z "$$(find $$netlist syn/constraint.sdc syn/sta.tcl syn/sta_setup.tcl syn/config.mk $(5) -newer $(3) 2> /dev/null)" ] && \
   [ -f $(3) ]; then echo "$(3) is newer than its inputs"; else \
NETLIST=$$netlist TOP=$(2) LIB_FILES="$$libs" SDC_FILE=syn/constraint.sdc \
  CORNER=$$corner CHECK=$(or $(word 2,$(4)),setup) BOUNDARY_NETLIST=$(5) \
  REPORT=$(3).new $(TIME) -o $(3).time $(STA) -no_init -no_splash -exit syn/sta.tcl && \
  mv $(3).new $(3); fi
endef

# rtl_state: commit, local changes and digest of a file list with its flow
# inputs, rewritten only when the digest changes
#   $(1) file list, $(2) output file, $(3) further input files, $(4) flow variables
define rtl_state
files=$$(sed -n 's:^\(rtl/[^ ]*\.v\)$$:\1:p' $(1)); \
digest=$$({ cat $$files rtl/*.vh $(3); sed -n '/^set clk_period/p' syn/constraint.sdc; \
  echo '$(4)'; } | sha1sum | cut -c1-10); \
grep -qs "^digest   $$digest" $(2) || \
{ echo "commit   $$(git rev-parse --short HEAD 2> /dev/null || echo none)"; \
  echo "changed  $$(git status --porcelain -- $$files rtl/*.vh 2> /dev/null | wc -l) files"; \
  echo "digest   $$digest"; \
  echo "taken    $$(date -u '+%Y-%m-%d %H:%M UTC')"; } > $(2)
endef

# synth_netlist: map a file list unless the netlist of the same digest exists.
# The digest decides, not file times, because the flow maps again after any
# touch of a source or the SDC. When $(6) is set, a netlist that has no digest
# stamp (a run of an older flow) is taken as found, and its state says so.
#   $(1) flow command, $(2) file list, $(3) work folder, $(4) further input
#   files, $(5) flow variables, $(6) take a netlist without stamp as found
define synth_netlist
mkdir -p $(3); \
state=$(3)/rtl_state.txt; stamp=$(3)/netlist_digest.txt; \
netlist=$$($(1) print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')/1_2_yosys.v; \
rm -f $$state.new; $(call rtl_state,$(2),$$state.new,$(4),$(5)); \
digest=$$(sed -n 's/^digest *//p' $$state.new); \
if [ -f $$netlist ] && [ "$$(cat $$stamp 2> /dev/null)" = "$$digest" ]; then \
  rm $$state.new; echo "$$netlist reused, digest $$digest"; \
elif [ -n "$(6)" ] && [ -f $$netlist ] && [ ! -f $$stamp ]; then \
  rm $$state.new; \
  grep -qs '^taken' $$state || \
    { echo "digest   unknown"; echo "taken    $$(date -u -r $$netlist '+%Y-%m-%d %H:%M UTC')"; } > $$state; \
  grep -qs '^reused' $$state || echo "reused   netlist taken as found, sources not checked" >> $$state; \
  echo "$$netlist taken as found, sources not checked"; \
else \
  mv $$state.new $$state; rm -f $$stamp; \
  $(1) clean_synth > /dev/null && $(1) $$netlist && echo $$digest > $$stamp; \
fi
endef

# Flow settings of the runs, part of their digest
UNIT_FLOW_VARS  := SYNTH_MEMORY_MAX_BITS=40000
STAGE_FLOW_VARS := ABC_AREA=1
STAGE_HOME       = $(BUILD)/syn/stage

# stage_module_sta: slow-corner timing of each kept module of the stage,
# unless the report is newer than its inputs
define stage_module_sta
netlist=$$($(ORFS_STAGE) print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')/1_2_yosys.v; \
libs=$$($(ORFS_STAGE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: *//p'); \
report=$(BUILD)/syn/stage_modules.txt; \
test -f $$netlist || { echo "ERROR: $$netlist is missing"; exit 1; }; \
if [ -f $$report ] && [ -z "$$(find $$netlist syn/constraint.sdc syn/stage/module_sta.tcl syn/config.mk \
     -newer $$report 2> /dev/null)" ]; then echo "$$report is newer than its inputs"; else \
NETLIST=$$netlist TOP=mk_gsi_stage LIB_FILES="$$libs" SDC_FILE=syn/constraint.sdc REPORT=$$report.new \
  $(TIME) -o $(STAGE_HOME)/modules_WC.txt.time \
  $(STA) -no_init -no_splash -exit syn/stage/module_sta.tcl && mv $$report.new $$report; fi
endef

# -----------------------------------------------------------------------------
# Stage and units
# -----------------------------------------------------------------------------
synth-stage:
	@$(MAKE) --no-print-directory synth-stage-netlist
	@$(MAKE) --no-print-directory synth-stage-sta

# Stage netlist alone
synth-stage-netlist:
	@$(call require_tools,$(YOSYS))
	@$(call require_files,$(STAGE_LIST) $(FLOW_HOME)/Makefile)
	@$(call synth_netlist,$(ORFS_STAGE),$(STAGE_LIST),$(STAGE_HOME),syn/config.mk syn/stage/hierarchy.tcl,$(STAGE_FLOW_VARS),$(SYNTH_STAGE_REUSE))

# Setup and kept modules of the stage netlist, without synthesis
synth-stage-sta:
	@$(call require_tools,$(STA))
	@$(call run_sta,$(ORFS_STAGE),mk_gsi_stage,$(STAGE_HOME)/setup_WC.txt)
	@$(call stage_module_sta)
	@sed -n '1,/^$$/p' $(STAGE_HOME)/setup_WC.txt
	@cat $(BUILD)/syn/stage_modules.txt

# Hold of the stage netlist
synth-stage-hold:
	@$(call require_tools,$(STA))
	@$(call run_sta,$(ORFS_STAGE),mk_gsi_stage,$(STAGE_HOME)/hold_BC.txt,BC hold)
	@sed -n '1,/^$$/p' $(STAGE_HOME)/hold_BC.txt

# Units of mk_top, the longest runs first so that they start first
TOP_UNITS   := mk_nlms mk_farrow_est mk_guard mk_regs mk_bweq mk_pbank mk_ogcorr \
               mk_calsched mk_ingest mk_axis_out
SYNTH_BOXES := $(TOP_UNITS) mk_gsi_stage
UNIT        ?=
TIME        := /usr/bin/time -f '%e s %M KB'

# The flow counts the quarter-wave cosine table (2048 x 17 bits) as a memory,
# although it is mapped to gates, so the memory limit of the units is raised
# above its size.
ORFS_UNIT  = $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/syn/unit/$(1)) DESIGN_NAME=$(1) \
  SYN_FILE_LIST=rtl/$(1).f $(UNIT_FLOW_VARS)
ORFS_GLUE  = $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(GLUE_HOME)) DESIGN_NAME=mk_top \
  SYN_FILE_LIST=$(TOP_LIST) SYNTH_BLACKBOXES='$(SYNTH_BOXES)' \
  SYNTH_CANONICALIZE_TCL=$(abspath syn/glue/parameters.tcl)
GLUE_HOME  = $(BUILD)/syn/glue
GLUE_INPUTS := syn/config.mk syn/glue/parameters.tcl

# Netlists whose ports the glue takes
unit_netlist  = $(BUILD)/syn/unit/$(1)/results/asap7/$(1)/base/1_2_yosys.v
STAGE_NETLIST ?= $(STAGE_HOME)/results/asap7/mk_gsi_stage/base/1_2_yosys.v

# One unit: rtl/$(UNIT).f to a netlist, then both corners
synth-unit:
	@test -n "$(UNIT)" || { echo "ERROR: set UNIT=<module>"; exit 1; }
	@$(call require_tools,$(YOSYS) $(STA))
	@$(call require_files,rtl/$(UNIT).f $(FLOW_HOME)/Makefile)
	@$(call synth_netlist,$(call ORFS_UNIT,$(UNIT)),rtl/$(UNIT).f,$(BUILD)/syn/unit/$(UNIT),syn/config.mk,$(UNIT_FLOW_VARS))
	@$(MAKE) --no-print-directory synth-unit-sta

# Both corners of a unit netlist that synth-unit wrote, without synthesis.
# The flow takes only the clock period from the SDC, so a change of the port
# budgets needs no new netlist.
synth-unit-sta:
	@test -n "$(UNIT)" || { echo "ERROR: set UNIT=<module>"; exit 1; }
	@$(call require_tools,$(STA))
	@$(call run_sta,$(call ORFS_UNIT,$(UNIT)),$(UNIT),$(BUILD)/syn/unit/$(UNIT)/setup_WC.txt)
	@$(call run_sta,$(call ORFS_UNIT,$(UNIT)),$(UNIT),$(BUILD)/syn/unit/$(UNIT)/hold_BC.txt,BC hold)
	@for report in setup_WC hold_BC; do sed -n '1,/^$$/p' $(BUILD)/syn/unit/$(UNIT)/$$report.txt; done

# Glue of mk_top, then its timing against the unit boundaries
synth-glue:
	@$(MAKE) --no-print-directory synth-glue-netlist
	@$(MAKE) --no-print-directory synth-glue-sta

# mk_top with every unit a black box. Slang reads the unit sources for their
# ports and parameters only, so every instance keeps the parameters that its
# unit declares (the STAGE of each mk_gsi_stage), and the glue needs no unit
# netlist.
synth-glue-netlist:
	@$(call require_tools,$(YOSYS))
	@$(call require_files,$(TOP_LIST) $(GLUE_INPUTS) $(FLOW_HOME)/Makefile)
	@$(call synth_netlist,$(ORFS_GLUE),$(TOP_LIST),$(GLUE_HOME),$(GLUE_INPUTS))

# OpenSTA does not read parameter values on instances, so the glue is timed on
# a copy without them. The boundary flops take the ports of every unit from
# its netlist, so this step runs after the units and the stage.
synth-glue-sta:
	@$(call require_tools,$(STA))
	$(PYTHON) syn/boundary.py $(GLUE_HOME)/boundary.v \
	  --glue $$($(ORFS_GLUE) print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')/1_2_yosys.v \
	  $(GLUE_HOME)/mk_top_sta.v \
	  $(foreach unit,$(TOP_UNITS),$(unit)=$(call unit_netlist,$(unit))) \
	  mk_gsi_stage=$(STAGE_NETLIST)
	@$(call run_sta,$(ORFS_GLUE),mk_top,$(GLUE_HOME)/setup_WC.txt,,$(GLUE_HOME)/boundary.v,$(GLUE_HOME)/mk_top_sta.v)
	@$(call run_sta,$(ORFS_GLUE),mk_top,$(GLUE_HOME)/hold_BC.txt,BC hold,$(GLUE_HOME)/boundary.v,$(GLUE_HOME)/mk_top_sta.v)
	@for report in setup_WC hold_BC; do sed -n '1,/^$$/p' $(GLUE_HOME)/$$report.txt; done

# -----------------------------------------------------------------------------
# make synth
# -----------------------------------------------------------------------------
# The whole design does not fit the machine flat, so make synth maps every
# distinct unit of mk_top on its own and the stage through synth-stage, each
# timed for setup at the slow corner and for hold at the fast corner. The glue
# of mk_top is then mapped with every unit as a black box and timed against
# one flop per unit port bit, and the table comes last.
#
# Steps run side by side, SYNTH_JOBS at a time. The stage chain takes one job
# (mapping at about 2.4 GB, then its timing runs one after the other at about
# 6.2 GB each), and the units share the others. With four jobs the peaks add
# up to about 8 GB, the stage and the three largest units. Every step writes
# its output to $(BUILD)/syn/log/<step>.log.
#
# SYNTH_STAGE_REUSE=1 takes a stage netlist of an older flow, which has no
# digest stamp, as found instead of mapping it again, and the table marks it.
#
# For a test of the flow on small units only, SYNTH_UNITS can list a few
# units, and SYNTH_STAGE= and SYNTH_GLUE= leave out the stage and the glue.
# Such a run gives no figure of the design.
SYNTH_UNITS := $(TOP_UNITS)
SYNTH_STAGE := mk_gsi_stage
SYNTH_GLUE  := glue
SYNTH_JOBS  := 4
SYNTH_STEP_LIMIT := 4h
SYNTH_STAGE_REUSE ?=
SYNTH_STEP_TIMES ?=
SYNTH_LOG    = $(BUILD)/syn/log
SYNTH_TABLE  = $(BUILD)/syn/synth_table

SYNTH_UNIT_STEPS  := $(addprefix synth-step-,$(SYNTH_UNITS))
SYNTH_STAGE_STEPS := $(if $(SYNTH_STAGE),synth-step-stage synth-step-stage-sta synth-step-stage-hold)

.PHONY: synth-stage-netlist synth-stage-sta synth-steps synth-step-glue $(SYNTH_UNIT_STEPS) \
        $(SYNTH_STAGE_STEPS)

# run_step: one step of make synth, with its output in a log, its time and
# peak memory from /usr/bin/time, and the tail of the log on failure. A step
# that runs past SYNTH_STEP_LIMIT is stopped with everything it started, so
# that a hung mapping fails the run instead of holding it.
#   $(1) step name, $(2) command
define run_step
mkdir -p $(SYNTH_LOG); \
echo "synth: $(1) started at $$(date -u '+%H:%M:%S')"; \
if $(TIME) -o $(SYNTH_LOG)/$(1).time timeout -k 60 $(SYNTH_STEP_LIMIT) $(2) \
     > $(SYNTH_LOG)/$(1).log 2>&1; then \
  echo "synth: $(1) passed, $$(cat $(SYNTH_LOG)/$(1).time)"; \
else \
  tail -n 20 $(SYNTH_LOG)/$(1).log; \
  echo "ERROR: synth step $(1) failed, see $(SYNTH_LOG)/$(1).log"; exit 1; \
fi
endef

synth-steps: $(SYNTH_STAGE_STEPS) $(SYNTH_UNIT_STEPS) $(if $(SYNTH_GLUE),synth-step-glue)

synth-step-stage:
	@$(call run_step,stage,$(MAKE) --no-print-directory synth-stage-netlist)

synth-step-stage-sta: synth-step-stage
	@$(call run_step,stage-sta,$(MAKE) --no-print-directory synth-stage-sta)

synth-step-stage-hold: synth-step-stage-sta
	@$(call run_step,stage-hold,$(MAKE) --no-print-directory synth-stage-hold)

$(SYNTH_UNIT_STEPS): synth-step-%:
	@$(call run_step,$*,$(MAKE) --no-print-directory synth-unit UNIT=$*)

synth-step-glue: $(SYNTH_UNIT_STEPS) $(if $(SYNTH_STAGE),synth-step-stage)
	@$(call run_step,glue,$(MAKE) --no-print-directory synth-glue)

synth-table:
	@status=0; \
	$(PYTHON) syn/synth_table.py --out $(SYNTH_TABLE) $(if $(SYNTH_STEP_TIMES),--steps $(SYNTH_STEP_TIMES)) \
	  $(foreach unit,$(SYNTH_UNITS),$(unit)=$(BUILD)/syn/unit/$(unit)) \
	  $(if $(SYNTH_STAGE),mk_gsi_stage=$(STAGE_HOME)) $(if $(SYNTH_GLUE),glue=$(BUILD)/syn/glue) || status=1; \
	cat $(SYNTH_TABLE).txt; \
	exit $$status

# A failed step leaves the others running, and the table is written in any
# case, so that it shows every missing figure.
synth:
	@$(call require_tools,$(YOSYS) $(STA))
	@rm -rf $(SYNTH_LOG)
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) synth-steps || status=1; \
	$(MAKE) --no-print-directory synth-table SYNTH_STEP_TIMES=$(SYNTH_LOG) || status=1; \
	exit $$status


include syn/pnr.mk

# -----------------------------------------------------------------------------
# Mutation testing
# -----------------------------------------------------------------------------
mutants-draw:
	@$(call require_tools,shuf)
	$(PYTHON) scripts/draw_mutants.py

mutants: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR) eqy $(YOSYS))
	$(VENV_PYTHON) scripts/run_mutants.py --build $(BUILD)/mutants --seed $(SEED) --timeout 1800 \
	  --jobs $(JOBS)

# -----------------------------------------------------------------------------
# Formal proofs and coverage
# -----------------------------------------------------------------------------
formal:
	@$(call require_tools,sby $(YOSYS) yices-smt2)
	dv/formal/run_formal.sh $(abspath $(BUILD)/formal)

# The runs of make test are taken when they cover every unit and top-level
# test and no source is newer, otherwise the suite runs here.
coverage: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR) verilator_coverage)
	$(VENV_PYTHON) scripts/coverage.py --build $(BUILD)/coverage --seed $(SEED) \
	  --python $(VENV_PYTHON) --jobs $(JOBS) --from $(BUILD)/ci/test

clean:
	rm -rf $(BUILD)/pnr $(BUILD)/lint $(BUILD)/elab $(BUILD)/ci $(BUILD)/syn $(BUILD)/mutants $(BUILD)/formal \
	  $(BUILD)/coverage

# -----------------------------------------------------------------------------
# Gate-level simulation, outside ci
# -----------------------------------------------------------------------------
include dv/gate/gate.mk
