# =============================================================================
# mk_gsi_pass1.sdc : port timing of Pass 1 slot 0 inside the stage
# =============================================================================

# The flow reads the ABC delay target from a "set clk_period" line, so the
# period must keep this name and a literal value.
set clk_period     1875

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Budgets from the stage
# -----------------------------------------------------------------------------
# Every port of g_pass1[0].pass1_i meets a register of mk_gsi_stage or, for
# the newest window samples, a stage input, so the budgets between units do
# not apply. The figures are the worst delays of the stage logic at each port,
# input delays of syn/constraint.sdc included, from make pnr-budget on the
# stage netlist of make synth-stage, setup at the slow corner and hold at the
# fast corner.
#   lane_q         clock-to-Q of slot_hist_reg (s_lane)
#   window_logic   the valid bit of s_x_tag, buffered, through the valid gate
#                  of x_hist_reg or s_x_data (s_window)
#   agsi_logic     aGSI logic from m_rg and m_centre into its registers,
#                  with setup (worst of both)
#   clip_setup     setup of rg_clip_a_reg in the aGSI unit (m_rg_clip)
#   *_hold         the same at the fast corner, shortest path, with the
#                  hold time of the capturing register in place of setup
set lane_q         107.8
set window_logic   419.9
set agsi_logic     1032.5
set clip_setup     19.3
set lane_hold      44.0
set window_hold    53.7
set agsi_hold      -7.0
set clip_hold      -7.1

# The netlist has no wires, so every maximum gets 50 ps for the wires and
# clock skew of the stage layout. The minimums get no margin.
set wire_margin    50

set lane_max       [expr {$lane_q + $wire_margin}]
set window_max     [expr {$window_logic + $wire_margin}]
set agsi_max       [expr {$agsi_logic + $wire_margin}]
set clip_max       [expr {$clip_setup + $wire_margin}]

# -----------------------------------------------------------------------------
# Stage clock
# -----------------------------------------------------------------------------
# Every port delay is taken from the clock pin of m_centre[0], a register of
# the module, so that the stage registers at the ports are clocked as late as
# the module's own, as on one tree of the stage. Before the clock tree the
# pin is at the ideal edge.
set stage_clock_pin [get_pins -quiet {m_centre[0]$_DFF_P_/CLK}]
if { [llength $stage_clock_pin] != 1 } {
  error "mk_gsi_pass1.sdc: no register pin m_centre\[0\]\$_DFF_P_/CLK in the netlist"
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set lane_inputs    [get_ports {s_lane[*]}]
set window_inputs  [get_ports {s_window[*]}]
set agsi_outputs   [get_ports {m_rg[*] m_centre[*]}]
set clip_outputs   [get_ports m_rg_clip]

set_input_delay  -max $lane_max    -clock clk -reference_pin $stage_clock_pin $lane_inputs
set_input_delay  -min $lane_hold   -clock clk -reference_pin $stage_clock_pin $lane_inputs
set_input_delay  -max $window_max  -clock clk -reference_pin $stage_clock_pin $window_inputs
set_input_delay  -min $window_hold -clock clk -reference_pin $stage_clock_pin $window_inputs

set_output_delay -max $agsi_max    -clock clk -reference_pin $stage_clock_pin $agsi_outputs
set_output_delay -min $agsi_hold   -clock clk -reference_pin $stage_clock_pin $agsi_outputs
set_output_delay -max $clip_max    -clock clk -reference_pin $stage_clock_pin $clip_outputs
set_output_delay -min $clip_hold   -clock clk -reference_pin $stage_clock_pin $clip_outputs
