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
T            ?=

TOP_LIST     := rtl/mk_top.f
STAGE_LIST   := rtl/mk_gsi_stage.f
WAIVERS      := rtl/lint_waivers.vlt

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

.PHONY: all ci venv lint lint-verilator lint-slang lint-verible lint-style format \
        test coeffs-check study elab synth-stage synth pnr mutants-draw mutants \
        coverage formal clean help

all: ci

ci: lint test elab formal mutants coverage

help:
	@echo "targets: venv lint format test elab coeffs-check study synth-stage synth pnr"
	@echo "         mutants-draw mutants coverage formal clean   (ci = lint test elab formal mutants coverage)"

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

lint-verilator:
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(TOP_LIST) $(STAGE_LIST) $(WAIVERS))
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) -f $(TOP_LIST) --top-module mk_top $(WAIVERS) \
	  2>&1 | tee $(BUILD)/lint/verilator_mk_top.log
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
test: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR))
	$(VENV_PYTHON) scripts/run_tests.py --build $(BUILD)/ci/test --seed $(SEED) \
	  --python $(VENV_PYTHON) $(if $(T),--select '$(T)')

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
  read_slang -f $(TOP_LIST) --top mk_top $(addprefix --blackboxed-module ,$(ELAB_SPLIT)); \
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

# A full stage is mapped module by module with the ABC area script. Flat
# mapping with the speed script did not finish within an hour. Nets between
# modules are left unbuffered, so paths from high-fanout registers read slow.
ORFS_STAGE = $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/syn/stage) DESIGN_NAME=mk_gsi_stage \
  SYN_FILE_LIST=$(STAGE_LIST) SYNTH_HIERARCHICAL=1 ABC_AREA=1
ORFS_TOP   = $(ORFS) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/syn/top) DESIGN_NAME=mk_top \
  SYN_FILE_LIST=$(TOP_LIST)
ORFS_PNR   = $(ORFS) DESIGN_CONFIG=$(abspath syn/stage/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/syn/pnr)

# run_sta: time a synthesized netlist at the slow corner and write a report
#   $(1) flow command, $(2) top module, $(3) report file
define run_sta
netlist=$$($(1) print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: *//p')/1_2_yosys.v; \
libs=$$($(1) print-LIB_FILES | sed -n 's/^LIB_FILES: *//p'); \
test -f $$netlist || { echo "ERROR: $$netlist is missing"; exit 1; }; \
NETLIST=$$netlist TOP=$(2) LIB_FILES="$$libs" SDC_FILE=syn/constraint.sdc \
  REPORT=$(3) $(STA) -no_init -no_splash -exit syn/sta.tcl
endef

synth-stage:
	@$(call require_tools,$(YOSYS) $(STA))
	@$(call require_files,$(STAGE_LIST) $(FLOW_HOME)/Makefile)
	@mkdir -p $(BUILD)/syn
	$(ORFS_STAGE) synth
	@$(call run_sta,$(ORFS_STAGE),mk_gsi_stage,$(BUILD)/syn/stage_report.txt)
	@cat $(BUILD)/syn/stage_report.txt

synth:
	@$(call require_tools,$(YOSYS) $(STA))
	@$(call require_files,$(TOP_LIST) $(FLOW_HOME)/Makefile)
	@mkdir -p $(BUILD)/syn
	$(ORFS_TOP) synth
	@$(call run_sta,$(ORFS_TOP),mk_top,$(BUILD)/syn/top_report.txt)
	@cat $(BUILD)/syn/top_report.txt

# The reduced stage is timed after synthesis, before the layout steps start.
pnr:
	@$(call require_tools,$(YOSYS) $(STA))
	@$(call require_files,$(STAGE_LIST) $(FLOW_HOME)/Makefile)
	@mkdir -p $(BUILD)/syn
	$(ORFS_PNR) synth
	@$(call run_sta,$(ORFS_PNR),mk_gsi_stage,$(BUILD)/syn/pnr_synth_report.txt)
	@sed -n '1,/^Startpoint/p' $(BUILD)/syn/pnr_synth_report.txt | sed '$$d'
	$(ORFS_PNR)

# -----------------------------------------------------------------------------
# Mutation testing
# -----------------------------------------------------------------------------
mutants-draw:
	@$(call require_tools,shuf)
	$(PYTHON) scripts/draw_mutants.py

mutants: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR) eqy $(YOSYS))
	$(VENV_PYTHON) scripts/run_mutants.py --build $(BUILD)/mutants --seed $(SEED) --timeout 1800

# -----------------------------------------------------------------------------
# Formal proofs and coverage
# -----------------------------------------------------------------------------
formal:
	@$(call require_tools,sby $(YOSYS) yices-smt2)
	dv/formal/run_formal.sh $(abspath $(BUILD)/formal)

coverage: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR) verilator_coverage)
	$(VENV_PYTHON) scripts/coverage.py --build $(BUILD)/coverage --seed $(SEED) \
	  --python $(VENV_PYTHON)

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/ci $(BUILD)/syn $(BUILD)/mutants $(BUILD)/formal \
	  $(BUILD)/coverage
