# =============================================================================
# gate.mk : gate-level simulation targets
# =============================================================================
# Included by the Makefile. Both targets read the netlists that make synth
# writes under $(BUILD)/syn and run outside CI.

GATE_BUILD    := $(BUILD)/gate
GATE_SCRIPT   := dv/gate/gate.py
GATE_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# Units taken from netlists by make gate. Each word is one Verilator build,
# and units joined by + share it, with the rest of the design in RTL. A build
# needs about 2.3 GB plus 20 KB per gate cell. glue is the netlist of mk_top,
# stage.top the own module of the stage netlist in stage 1 with its kept
# modules in RTL, and every other stage.<part> one kept module in stage 1.
GATE_UNITS    ?= glue+mk_ingest+mk_calsched+mk_axis_out mk_ogcorr+mk_regs mk_pbank mk_guard \
                 mk_farrow_est mk_nlms mk_bweq stage.top stage.agsi stage.pass1_0 \
                 stage.pass1_1 stage.pass1_2 stage.pass2
# Netlists of make gate-reset, each alone. The stage runs as its own module
# with the kept modules as X sources, and the glue as a check of its wiring.
GATE_RESET_UNITS ?= mk_ingest mk_calsched mk_axis_out mk_ogcorr mk_regs mk_pbank mk_guard \
                    mk_farrow_est mk_nlms mk_bweq mk_gsi_stage glue
# Top-level tests of make gate. bandwidth runs the bandwidth model in auto
# mode, and apb_read_timing raises irq and clears it through IRQ_STATUS.
GATE_TESTS    ?= smoke mode_change bandwidth apb_read_timing
# unit=path pairs for netlists other than those of make synth, for example
# the final netlist of a layout
GATE_NETLISTS ?=
# Reset lengths of make gate-reset, one run of each netlist for each
GATE_RESET_CYCLES ?= 1 4
# Port roles of gate-reset and gate-reset-break
GATE_RESET_PORTS ?= dv/gate/reset_ports.txt
# Rows of dv/gate/reset_breaks.txt that gate-reset-break runs, or all
GATE_BREAKS   ?= all

GATE_ARGS = --build $(GATE_BUILD) --syn $(BUILD)/syn --state $(GATE_BUILD)/state \
  --cells $(GATE_CELLS) $(foreach pair,$(GATE_NETLISTS),--netlist $(pair))

# Digests of the current sources by the recipe of make synth. A netlist is
# taken only when the rtl_state.txt beside it holds the same digest.
define gate_state
mkdir -p $(GATE_BUILD)/state; \
$(foreach unit,$(TOP_UNITS),$(call rtl_state,rtl/$(unit).f,$(GATE_BUILD)/state/$(unit).txt,syn/config.mk,$(UNIT_FLOW_VARS));) \
$(call rtl_state,$(STAGE_LIST),$(GATE_BUILD)/state/mk_gsi_stage.txt,syn/config.mk syn/stage/hierarchy.tcl,$(STAGE_FLOW_VARS)); \
$(call rtl_state,$(TOP_LIST),$(GATE_BUILD)/state/mk_top.txt,$(GLUE_INPUTS))
endef

.PHONY: gate gate-reset gate-reset-break

# Verilator, each unit netlist in mk_top with the rest in RTL, every beat
# compared with the bit-accurate model
gate: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(GATE_SCRIPT) dv/tb/files.f $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v)
	@$(call gate_state)
	$(TIME) $(VENV_PYTHON) $(GATE_SCRIPT) sim $(GATE_ARGS) --units '$(GATE_UNITS)' \
	  --tests '$(GATE_TESTS)' --python $(VENV_PYTHON) --seed $(SEED)

# Icarus from X, each unit netlist alone, valid inputs rising over unknown
# data after reset, control outputs known in every cycle
gate-reset:
	@$(call require_tools,iverilog vvp)
	@$(call require_files,$(GATE_SCRIPT) dv/gate/tb_gate_reset.v $(GATE_RESET_PORTS))
	@$(call gate_state)
	$(TIME) $(PYTHON) $(GATE_SCRIPT) reset $(GATE_ARGS) --units '$(GATE_RESET_UNITS)' \
	  --ports $(GATE_RESET_PORTS) \
	  --reset-cycles '$(GATE_RESET_CYCLES)' --seed $(SEED)

# The reset check on scratch netlists, each with one reset taken out, must fail.
gate-reset-break:
	@$(call require_tools,iverilog vvp)
	@$(call require_files,$(GATE_SCRIPT) dv/gate/tb_gate_reset.v $(GATE_RESET_PORTS) \
	  dv/gate/reset_breaks.txt)
	@$(call gate_state)
	$(TIME) $(PYTHON) $(GATE_SCRIPT) break $(GATE_ARGS) --breaks '$(GATE_BREAKS)' \
	  --ports $(GATE_RESET_PORTS) \
	  --reset-cycles '$(GATE_RESET_CYCLES)' --seed $(SEED)
