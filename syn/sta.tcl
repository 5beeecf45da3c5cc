# =============================================================================
# sta.tcl : post-synthesis timing of one corner
# =============================================================================
# Environment: NETLIST, TOP, LIB_FILES, SDC_FILE, REPORT, and optionally
# CHECK (setup, the default, or hold), CORNER (label) and BOUNDARY_NETLIST

source [file join [file dirname [file normalize [info script]]] sta_setup.tcl]

# Unit boundaries of the top-level glue, one flop per port bit
set boundary [expr {[info exists ::env(BOUNDARY_NETLIST)] && $::env(BOUNDARY_NETLIST) ne ""}]
if { $boundary } {
  read_verilog $::env(BOUNDARY_NETLIST)
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)

# A module that no netlist defines is linked as an empty black box, and every
# path through it would go untimed, so the run stops instead.
set unlinked 0
foreach cell [get_cells -hierarchical -filter "is_hierarchical == 0" *] {
  if { [get_property $cell liberty_cell] eq "NULL" } {
    puts "ERROR: [get_full_name $cell] ([get_property $cell ref_name]) has no library cell"
    incr unlinked
  }
}
if { $unlinked > 0 } {
  error "$unlinked instances have no library cell or module"
}

# The reset net has no buffer tree before placement, so only data pins are timed here.
set_false_path -from [get_ports rst_n]

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set group_limit    5
set endpoint_limit 50000

# The boundary flops of the glue are not counted.
if { $boundary } {
  set cells [llength [get_cells -filter "is_hierarchical == 0" *]]
} else {
  set cells [llength [get_cells -hierarchical -filter "is_hierarchical == 0" *]]
}
set period  [get_property [get_clocks clk] period]
set slack   [worst_slack -$delay_type]
set tns     [total_negative_slack -$delay_type]
set failing [sta::endpoint_violation_count $delay_type]

set worst [lindex [find_timing_paths -path_delay $delay_type -group_path_count 1] 0]

set report [open $::env(REPORT) w]
puts $report [format "%-22s %s" "design" $::env(TOP)]
puts $report [format "%-22s %s" "netlist" $::env(NETLIST)]
puts $report [format "%-22s %s" "corner" "$corner, $check, clock period [format %.0f $period] ps"]
puts $report [format "%-22s %d" "cells" $cells]
puts $report [format "%-22s %.1f ps" "worst slack" $slack]
puts $report [format "%-22s %.1f ps" "total negative slack" $tns]
puts $report [format "%-22s %d" "failing endpoints" $failing]
puts $report [format "%-22s %s" "worst path start" [get_full_name [get_property $worst startpoint]]]
puts $report [format "%-22s %s" "worst path end" [get_full_name [get_property $worst endpoint]]]

# -----------------------------------------------------------------------------
# Worst endpoint groups
# -----------------------------------------------------------------------------
# Endpoints are grouped by register or port name with every index replaced by
# [*], so the replicas of one path across lanes, slots and bits form one group.
# Groups are listed by their worst slack whether or not they fail.
proc endpoint_group { pin_name } {
  set name [regsub {/[^/]+$} $pin_name ""]
  set name [regsub {\$_.*$} $name ""]
  return [regsub -all {\[[0-9]+\]} $name {[*]}]
}

set path_ends [find_timing_paths -path_delay $delay_type -group_path_count $endpoint_limit \
                 -endpoint_path_count 1 -unique_paths_to_endpoint]
set groups [dict create]
foreach path_end $path_ends {
  set end_pin    [get_property $path_end endpoint]
  set end_name   [get_full_name $end_pin]
  set start_name [get_full_name [get_property $path_end startpoint]]
  set end_slack  [get_property $path_end slack]
  set key        [endpoint_group $end_name]
  if { ![dict exists $groups $key] } {
    dict set groups $key [list 0 $end_slack $start_name $end_name $end_pin]
  }
  lassign [dict get $groups $key] count group_slack group_start group_end group_pin
  if { $end_slack < 0.0 } {
    incr count
  }
  if { $end_slack < $group_slack } {
    set group_slack $end_slack
    set group_start $start_name
    set group_end   $end_name
    set group_pin   $end_pin
  }
  dict set groups $key [list $count $group_slack $group_start $group_end $group_pin]
}

set rows [list]
dict for {key value} $groups {
  lappend rows [concat [list $key] $value]
}
set rows [lsort -real -index 2 $rows]

puts $report ""
puts $report "worst $group_limit endpoint groups of the worst [llength $path_ends] endpoints"
if { $failing > $endpoint_limit } {
  puts $report "note: $failing endpoints fail, only the worst $endpoint_limit are grouped"
}
puts $report [format "%10s %9s  %s" "slack/ps" "failing" "group, worst start and end"]
foreach row [lrange $rows 0 [expr {$group_limit - 1}]] {
  lassign $row key count group_slack group_start group_end group_pin
  puts $report [format "%10.1f %9d  %s" $group_slack $count $key]
  puts $report [format "%21s  from %s" "" $group_start]
  puts $report [format "%21s  to   %s" "" $group_end]
}
close $report

# -----------------------------------------------------------------------------
# Paths
# -----------------------------------------------------------------------------
report_checks -path_delay $delay_type -digits 1 >> $::env(REPORT)
foreach row [lrange $rows 1 [expr {$group_limit - 1}]] {
  report_checks -path_delay $delay_type -digits 1 -to [lindex $row 5] >> $::env(REPORT)
}
