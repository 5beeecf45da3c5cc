# =============================================================================
# corner_slack.tcl : routed state and slack of each corner
# =============================================================================
# Run by the flow's run target after finish, so the flow environment is set.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set endpoint_limit 100000

# failing_endpoints: endpoints with negative slack at one corner
#   corner, min or max
proc failing_endpoints { corner delay_type } {
  set path_ends [find_timing_paths -corner $corner -path_delay $delay_type -slack_max 0 \
                   -group_path_count $::endpoint_limit -endpoint_path_count 1 \
                   -unique_paths_to_endpoint]
  set count 0
  foreach path_end $path_ends {
    if { [get_property $path_end slack] < 0 } {
      incr count
    }
  }
  return $count
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
set report [open $::env(REPORTS_DIR)/7_corner_slack.rpt w]
puts $report [format "%-26s %s" "design" $::env(DESIGN_NAME)]
puts $report [format "%-26s %.0f ps" "clock period" [get_property [get_clocks clk] period]]
puts $report [format "%-26s %s" "routed" [expr {[design_is_routed -verbose] ? "yes" : "no"}]]
foreach {check corner delay_type} {setup WC max hold BC min setup BC max hold WC min} {
  puts $report [format "%-26s %.1f ps" "$check $corner worst slack" \
                  [worst_slack -corner $corner -$delay_type]]
  puts $report [format "%-26s %d" "$check $corner failing" [failing_endpoints $corner $delay_type]]
}
close $report
