# =============================================================================
# constraint.sdc : clock and port timing at 533.33 MHz
# =============================================================================

set clock_period   1875
set input_max      [expr {0.30 * $clock_period}]
set input_min      [expr {0.05 * $clock_period}]
set output_max     [expr {0.30 * $clock_period}]
set output_min     [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
