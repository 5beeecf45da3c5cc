# =============================================================================
# sta.tcl : post-synthesis timing at the slow corner
# =============================================================================
# Environment: NETLIST, TOP, LIB_FILES, SDC_FILE, REPORT

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)

# The reset net has no buffer tree before placement, so only data pins are timed here.
set_false_path -from [get_ports rst_n]

set cells [llength [get_cells -hierarchical *]]
set slack [worst_slack -max]
set tns   [total_negative_slack -max]

set report [open $::env(REPORT) w]
puts $report "design      $::env(TOP)"
puts $report "netlist     $::env(NETLIST)"
puts $report "corner      slow (WC), clock period 1875 ps"
puts $report "cells       $cells"
puts $report [format "worst slack %.1f ps" $slack]
puts $report [format "total negative slack %.1f ps" $tns]
close $report

report_checks -path_delay max -digits 1 >> $::env(REPORT)
