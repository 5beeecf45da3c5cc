# =============================================================================
# pnr.mk : layout of every unit with the stock flow
# =============================================================================
# Included by the Makefile, which defines ORFS, BUILD, PYTHON and the
# require_tools and require_files helpers.

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Every run has a config syn/pnr/<run>.mk, which includes syn/config.mk and
# names the unit, its cells and the copies of the module (PNR_UNIT,
# PNR_UNIT_CELLS, PNR_COPIES). A run named after a unit lays out the whole
# unit, and any other run a unit at reduced parameters or a kept sub-module.
# The config also names the SDC, syn/pnr/unit_clock.sdc with the register in
# UNIT_CLOCK_REGISTER or a port budget of the run's own. Runs go one after the
# other to bound the memory.
#
# The module runs inside a whole unit (mk_guard_*, mk_pbank_div) and aGSI at
# three slots stay runnable by name but are not in PNR_RUNS. The first are laid
# out with their unit, and aGSI at three slots needs about 29 GB in detailed
# routing, so one slot (mk_gsi_agsi_slot1) stands for it.
PNR_WHOLE    := mk_ingest mk_axis_out mk_calsched mk_ogcorr mk_regs mk_guard mk_pbank
PNR_EXTRA    := mk_guard_oob mk_guard_resid mk_guard_wdog mk_pbank_div mk_gsi_agsi
PNR_REDUCED  := $(filter-out $(PNR_WHOLE) $(PNR_EXTRA),$(sort $(basename $(notdir $(wildcard syn/pnr/*.mk)))))
PNR_RUNS     ?= $(PNR_WHOLE) $(PNR_REDUCED)
PNR_HOME      = $(BUILD)/pnr
PNR_TABLE     = $(PNR_HOME)/pnr_table.txt
RUN          ?=

pnr_config    = syn/pnr/$(1).mk

# The memory limit is raised above the cosine table, which the flow counts as
# a memory although it maps it to gates, as in make synth-unit. NUM_CORES sets
# the thread count of the flow. Detailed routing takes about 0.3 MB per cell
# whatever the thread count, so runs above 40,000 cells go one at a time.
ORFS_LAYOUT   = $(ORFS) DESIGN_CONFIG=$(abspath $(call pnr_config,$(1))) \
  WORK_HOME=$(abspath $(PNR_HOME)/$(1)) SYNTH_MEMORY_MAX_BITS=40000 \
  $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

.PHONY: pnr pnr-unit pnr-table pnr-budget

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# The flow runs to its final report and GDS, then syn/pnr/corner_slack.tcl
# reads the routed database with the extracted parasitics and reports setup
# and hold at each corner on its own.
pnr-unit:
	@test -n "$(RUN)" || { echo "ERROR: set RUN=<syn/pnr config name>"; exit 1; }
	@$(call require_tools,$(YOSYS) openroad klayout)
	@$(call require_files,$(FLOW_HOME)/Makefile $(call pnr_config,$(RUN)))
	@mkdir -p $(PNR_HOME)/$(RUN)
	$(call ORFS_LAYOUT,$(RUN)) finish > $(PNR_HOME)/$(RUN)/run.log 2>&1 || \
	  { tail -n 20 $(PNR_HOME)/$(RUN)/run.log; \
	    echo "ERROR: layout of $(RUN) failed, see $(PNR_HOME)/$(RUN)/run.log"; exit 1; }
	$(call ORFS_LAYOUT,$(RUN)) run RUN_SCRIPT=$(abspath syn/pnr/corner_slack.tcl) \
	  RUN_LOG_NAME_STEM=7_corner_slack > $(PNR_HOME)/$(RUN)/corner_slack.log 2>&1 || \
	  { tail -n 20 $(PNR_HOME)/$(RUN)/corner_slack.log; exit 1; }
	$(PYTHON) scripts/pnr_table.py --out $(PNR_HOME)/$(RUN)/pnr_row.txt $(RUN)=$(PNR_HOME)/$(RUN)

# The table is also written as $(PNR_HOME)/pnr_table.rst and .md.
pnr-table:
	$(PYTHON) scripts/pnr_table.py --out $(PNR_TABLE) \
	  $(foreach run,$(PNR_RUNS),$(run)=$(PNR_HOME)/$(run))
	@cat $(PNR_TABLE)

pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory pnr-unit RUN=$$run || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-table || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Port budget of a module run
# -----------------------------------------------------------------------------
# syn/pnr/port_budget.tcl times the unit netlist of make synth-unit at every
# port of the module's instances (PNR_INSTANCES of the run config), for setup
# at the slow corner and hold at the fast corner. The run's SDC takes its port
# delays from these reports. BUDGET_NETLIST names another netlist of the unit.
BUDGET_NETLIST  ?=
pnr_setting      = $(shell sed -n 's/^$(2) *= *//p' syn/pnr/$(1).mk 2> /dev/null)
budget_unit      = $(call pnr_setting,$(RUN),PNR_UNIT)
budget_netlist   = $(or $(BUDGET_NETLIST),$(call unit_netlist,$(budget_unit)))

pnr-budget:
	@test -n "$(RUN)" || { echo "ERROR: set RUN=<syn/pnr config name>"; exit 1; }
	@test -n "$(budget_unit)" -a -n "$(call pnr_setting,$(RUN),PNR_INSTANCES)" || \
	  { echo "ERROR: syn/pnr/$(RUN).mk sets no PNR_UNIT or PNR_INSTANCES"; exit 1; }
	@$(call require_tools,$(STA))
	@$(call require_files,$(budget_netlist) $(FLOW_HOME)/Makefile)
	@mkdir -p $(PNR_HOME)/$(RUN)
	@for check in "WC setup" "BC hold"; do \
	  set -- $$check; \
	  libs=$$($(call ORFS_UNIT,$(budget_unit)) print-$$1_LIB_FILES | sed -n "s/^$$1_LIB_FILES: *//p"); \
	  report=$(PNR_HOME)/$(RUN)/port_budget_$$1.txt; \
	  NETLIST=$(budget_netlist) TOP=$(budget_unit) INSTANCES='$(call pnr_setting,$(RUN),PNR_INSTANCES)' \
	    LIB_FILES="$$libs" SDC_FILE=syn/constraint.sdc CORNER=$$1 CHECK=$$2 REPORT=$$report \
	    $(TIME) -o $$report.time $(STA) -no_init -no_splash -exit syn/pnr/port_budget.tcl \
	    > $$report.log 2>&1 || { tail -n 5 $$report.log; echo "ERROR: port budget of $(RUN) failed"; exit 1; }; \
	  sed -n '1,/^Startpoint/p' $$report | sed '$$d'; \
	done
