# =============================================================================
# mk_guard.sdc : port timing of the whole mk_guard
# =============================================================================

# The flow reads the ABC delay target from a "set clk_period" line, so the
# period must keep this name and a literal value.
set clk_period     1875

# Clock and budgets between units
# The flow reads a copy of this file in its results folder, so the shared SDC
# is found from SDC_FILE.
source [file join [file dirname $::env(SDC_FILE)] .. constraint.sdc]

# -----------------------------------------------------------------------------
# Unit clock
# -----------------------------------------------------------------------------
# The port delays keep the budgets of syn/constraint.sdc, but are taken from
# the clock pin of u_oob.data_reg[1][0], the first register of the
# out-of-band input history, in place of the ideal edge. In mk_top the
# registers on the far side of every port hang on the same clock tree as
# those of the unit and are clocked about as late, so a minimum delay from
# the ideal edge would call for hold buffers on every input path. Before the
# clock tree the pin is at the ideal edge.
set unit_clock_pin [get_pins -quiet {u_oob.data_reg[1][0]$_DFF_P_/CLK}]
if { [llength $unit_clock_pin] != 1 } {
  error "mk_guard.sdc: no register pin u_oob.data_reg\[1\]\[0\]\$_DFF_P_/CLK in the netlist"
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A delay set again on a port replaces the one from the ideal edge.
set_input_delay  -max $input_max  -clock clk -reference_pin $unit_clock_pin $data_inputs
set_input_delay  -min $input_min  -clock clk -reference_pin $unit_clock_pin $data_inputs
set_output_delay -max $output_max -clock clk -reference_pin $unit_clock_pin [all_outputs]
set_output_delay -min $output_min -clock clk -reference_pin $unit_clock_pin [all_outputs]
if { [llength $register_inputs] > 0 } {
  set_input_delay -max $register_input_max -clock clk -reference_pin $unit_clock_pin \
    $register_inputs
}
