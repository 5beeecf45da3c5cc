# =============================================================================
# gate.mk : gate-level simulation targets
# =============================================================================
# Included by the Makefile. Both targets read the netlists that make synth
# writes under $(BUILD)/syn and run outside CI.

GATE_BUILD    := $(BUILD)/gate
GATE_SCRIPT   := dv/gate/gate.py
GATE_CELLS    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

# Units taken from netlists. Each word is one Verilator build, and units
# joined by + share it. Groups stay below about 60,000 cells, because a build
# of 142,000 gate cells passed 5.9 GB. The reset check takes every unit
# alone. glue is the netlist of mk_top with every unit in RTL.
GATE_UNITS    ?= mk_ingest+mk_calsched+mk_axis_out mk_ogcorr+mk_regs mk_pbank mk_guard \
                 mk_farrow_est mk_nlms mk_bweq mk_gsi_stage glue
GATE_TESTS    ?= smoke mode_change
# unit=path pairs for netlists other than those of make synth, for example
# the final netlist of a layout
GATE_NETLISTS ?=
# Unit and output port whose reset gate gate-reset-break takes out
GATE_BREAK_UNIT ?= mk_ingest
GATE_BREAK_PORT ?= ovr_sticky[0]

GATE_ARGS = --build $(GATE_BUILD) --syn $(BUILD)/syn --cells $(GATE_CELLS) \
  $(foreach pair,$(GATE_NETLISTS),--netlist $(pair))

.PHONY: gate gate-reset gate-reset-break

# Verilator, each unit netlist in mk_top with the rest in RTL, every beat
# compared with the bit-accurate model
gate: $(VENV_STAMP)
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(GATE_SCRIPT) dv/tb/files.f $(GATE_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v)
	$(TIME) $(VENV_PYTHON) $(GATE_SCRIPT) sim $(GATE_ARGS) --units '$(GATE_UNITS)' \
	  --tests '$(GATE_TESTS)' --python $(VENV_PYTHON) --seed $(SEED)

# Icarus from X, each unit netlist alone, control outputs known after reset
gate-reset:
	@$(call require_tools,iverilog vvp)
	@$(call require_files,$(GATE_SCRIPT) dv/gate/tb_gate_reset.v dv/gate/reset_ports.txt)
	$(TIME) $(PYTHON) $(GATE_SCRIPT) reset $(GATE_ARGS) --units '$(GATE_UNITS)'

# The reset check on a scratch netlist with one reset taken out must fail.
gate-reset-break:
	@$(call require_tools,iverilog vvp)
	$(PYTHON) $(GATE_SCRIPT) break $(GATE_ARGS) --units $(GATE_BREAK_UNIT) --port '$(GATE_BREAK_PORT)'
