# =============================================================================
# mk_gsi_pass2.sdc : port timing of one Pass 2 lane inside the stage
# =============================================================================

# The flow reads the ABC delay target from a "set clk_period" line, so the
# period must keep this name and a literal value.
set clk_period     1875
set bank_input     [expr {0.10 * $clk_period}]
set bank_hold      [expr {0.05 * $clk_period}]

create_clock -name clk -period $clk_period [get_ports clk]

# -----------------------------------------------------------------------------
# Budgets from the stage
# -----------------------------------------------------------------------------
# Every port of a Pass 2 lane other than the bank terms meets a register of
# mk_gsi_stage, so the budgets between units do not apply. The figures are
# the worst delays of the stage logic at each port, from make pnr-budget on
# the stage netlist of make synth-stage, setup at the slow corner and hold at
# the fast corner. The outputs take the worst of all 16 lanes, which lane 0
# alone understates.
#   tag_q          clock-to-Q of the tag history registers (s_model, s_bank)
#   window_logic   xr_hist_reg and the buffered tag valid bits through the
#                  valid gate (s_window)
#   sample_q       clock-to-Q of y_hist_reg (s_y)
#   select_logic   output select into m_x_data and the clip flags into
#                  m_x_tag, with setup (worst of m_x and m_clip)
#   *_hold         the same at the fast corner, shortest path, with the
#                  hold time of the capturing register in place of setup
set tag_q          116.6
set window_logic   386.3
set sample_q       107.6
set select_logic   128.8
set tag_hold       50.5
set window_hold    56.6
set sample_hold    44.2
set select_hold    20.0

# The netlist has no wires, so every maximum gets 50 ps for the wires and
# clock skew of the stage layout. The minimums get no margin.
set wire_margin    50

set tag_max        [expr {$tag_q + $wire_margin}]
set window_max     [expr {$window_logic + $wire_margin}]
set sample_max     [expr {$sample_q + $wire_margin}]
set select_max     [expr {$select_logic + $wire_margin}]

# -----------------------------------------------------------------------------
# Stage clock
# -----------------------------------------------------------------------------
# The port delays from stage registers are taken from the clock pin of
# bank_reg, a register of the module, so that the stage registers at the
# ports are clocked as late as the module's own, as on one tree of the stage.
# Before the clock tree the pin is at the ideal edge.
set stage_clock_pin [get_pins -quiet {bank_reg$_DFF_P_/CLK}]
if { [llength $stage_clock_pin] != 1 } {
  error "mk_gsi_pass2.sdc: no register pin bank_reg\$_DFF_P_/CLK in the netlist"
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set tag_inputs     [get_ports {s_model s_bank}]
set window_inputs  [get_ports {s_window[*]}]
set sample_inputs  [get_ports {s_y[*]}]
set bank_inputs    [get_ports {s_hinv_* s_hp1_* s_hp2_* s_hp3_*}]
set select_outputs [get_ports {m_x[*] m_clip}]

set_input_delay  -max $tag_max      -clock clk -reference_pin $stage_clock_pin $tag_inputs
set_input_delay  -min $tag_hold     -clock clk -reference_pin $stage_clock_pin $tag_inputs
set_input_delay  -max $window_max   -clock clk -reference_pin $stage_clock_pin $window_inputs
set_input_delay  -min $window_hold  -clock clk -reference_pin $stage_clock_pin $window_inputs
set_input_delay  -max $sample_max   -clock clk -reference_pin $stage_clock_pin $sample_inputs
set_input_delay  -min $sample_hold  -clock clk -reference_pin $stage_clock_pin $sample_inputs

set_output_delay -max $select_max   -clock clk -reference_pin $stage_clock_pin $select_outputs
set_output_delay -min $select_hold  -clock clk -reference_pin $stage_clock_pin $select_outputs

# The bank terms are wired straight from the stage ports bank_a_* and
# bank_b_*, so they keep the budgets between units of syn/constraint.sdc (a
# register input of another unit), taken from the same pin because mk_pbank
# hangs on the same tree.
set_input_delay  -max $bank_input   -clock clk -reference_pin $stage_clock_pin $bank_inputs
set_input_delay  -min $bank_hold    -clock clk -reference_pin $stage_clock_pin $bank_inputs
