# =============================================================================
# module_sta.tcl : slow-corner timing of each kept stage module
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

# -----------------------------------------------------------------------------
# Endpoint groups
# -----------------------------------------------------------------------------
# A register belongs to the kept instance whose name leads its own, and every
# other register to the stage module itself. Output ports form their own
# group, because OpenSTA 3.1.0 stops on a -to list that mixes pins and ports.
proc group_of { name } {
  if { [regexp {^g_pass1\[([0-9]+)\]\.pass1_i/} $name match slot] } {
    return "pass1_$slot"
  }
  if { [regexp {^g_pass2\[[0-9]+\]\.pass2_i/} $name] } {
    return "pass2"
  }
  if { [regexp {^agsi_i/} $name] } {
    return "agsi"
  }
  return "stage"
}

set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend endpoints [group_of [get_full_name $pin]] $pin
}
dict set endpoints outputs [all_outputs]

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
set report [open $::env(REPORT) w]
puts $report [format "%-8s %9s %10s %9s  %s" "group" "endpoints" "slack/ps" "failing" "worst path"]
# Path ends of one search are freed by the next, so each is read out first.
foreach group [lsort [dict keys $endpoints]] {
  set pins [dict get $endpoints $group]
  set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts $report [format "%-8s %9d %10s %9s  %s" $group [llength $pins] "none" "-" "no timed path"]
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set failing [llength [find_timing_paths -path_delay max -to $pins -slack_max 0 \
                          -group_path_count [llength $pins] -endpoint_path_count 1 \
                          -unique_paths_to_endpoint]]
  puts $report [format "%-8s %9d %10.1f %9d  from %s" $group [llength $pins] $slack $failing $start]
  puts $report [format "%41s  to   %s" "" $end]
}
close $report
