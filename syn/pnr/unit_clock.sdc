# =============================================================================
# unit_clock.sdc : unit port budgets from a register clock pin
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
# the clock pin of the register that the run config names in
# UNIT_CLOCK_REGISTER, in place of the ideal edge. In mk_top the registers on
# the far side of every port hang on the same clock tree as those of the unit
# and are clocked about as late, so a port delay from the ideal edge would
# hide the insertion delay from the setup check of every input path and ask
# for it as hold buffers. Before the clock tree the pin is at the ideal edge.
# The register is given by its netlist name without the cell suffix that
# synthesis appends ($_DFF_P_ and the like).
if { ![info exists ::env(UNIT_CLOCK_REGISTER)] || $::env(UNIT_CLOCK_REGISTER) eq "" } {
  error "unit_clock.sdc: the run config sets no UNIT_CLOCK_REGISTER"
}
set unit_clock_register $::env(UNIT_CLOCK_REGISTER)
set unit_clock_pin [get_pins -quiet "${unit_clock_register}\$_*/CLK"]
if { [llength $unit_clock_pin] != 1 } {
  error "unit_clock.sdc: no single register $unit_clock_register in the netlist"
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
