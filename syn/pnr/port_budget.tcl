# =============================================================================
# port_budget.tcl : port budgets of a kept module from its unit
# =============================================================================
# Environment: NETLIST, TOP (the unit), INSTANCES (pattern of the module's
# instances in TOP), LIB_FILES, SDC_FILE, REPORT, and optionally CHECK (setup,
# the default, or hold) and CORNER (label)

source [file join [file dirname [file normalize [info script]]] ../sta_setup.tcl]
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)
if { [llength [get_ports -quiet rst_n]] > 0 } {
  set_false_path -from [get_ports rst_n]
}

set instances [get_cells $::env(INSTANCES)]
if { [llength $instances] == 0 } {
  error "no instance of $::env(TOP) matches $::env(INSTANCES)"
}
set period [get_property [get_clocks clk] period]

# Pin queries of this OpenSTA crash before the first full timing update.
set unit_slack [worst_slack -$delay_type]

# -----------------------------------------------------------------------------
# Leaf pins on the net of a module pin
# -----------------------------------------------------------------------------
# Returns the leaf pins and unit ports of the net outside the instance, and
# the leaf driver of the net wherever it sits.
proc outside_pins { pin instance_name } {
  set outside [list]
  set driver ""
  set net [get_nets -quiet -of_objects $pin]
  if { $net eq "" || $net eq "NULL" } {
    return [list "" [list]]
  }
  set iterator [$net connected_pin_iterator]
  while { [$iterator has_next] } {
    set connected [$iterator next]
    if { [get_property $connected is_hierarchical] } {
      continue
    }
    set name [get_full_name $connected]
    set inside [string equal -length [expr {[string length $instance_name] + 1}] \
                  $name "$instance_name/"]
    set direction [get_property $connected direction]
    set is_port [expr {[string first / $name] < 0}]
    if { (!$is_port && $direction eq "output") || ($is_port && $direction eq "input") } {
      set driver $connected
    } elseif { !$inside } {
      lappend outside $connected
    }
  }
  $iterator finish
  return [list $driver $outside]
}

# Finite value of a pin property for one edge, or an empty string
proc edge_value { pin property edge } {
  set value [get_property $pin ${property}_$edge]
  if { [string is double -strict $value] && abs($value) < 1e20 } {
    return $value
  }
  return ""
}

# -----------------------------------------------------------------------------
# Equivalent delay of each module pin
# -----------------------------------------------------------------------------
# An output gets the external delay that leaves the unit's required time at
# its pin: the period less the required time of its outside loads for setup,
# and the negated hold required time for hold. An input gets the arrival time
# of its driver. Bits are grouped by port name.
set results [dict create]
foreach instance $instances {
  set instance_name [get_full_name $instance]
  foreach pin [get_pins -of_objects $instance] {
    set direction [get_property $pin direction]
    set port [regsub {\[[0-9]+\]$} [regsub {^.*/} [get_full_name $pin] ""] ""]
    if { $port eq "clk" } {
      continue
    }
    lassign [outside_pins $pin $instance_name] driver outside
    set value ""
    set far ""
    if { $direction eq "output" } {
      foreach load $outside {
        foreach edge {rise fall} {
          set arrival [edge_value $load arrival_$delay_type $edge]
          set slack [edge_value $load slack_$delay_type $edge]
          if { $arrival eq "" || $slack eq "" } {
            continue
          }
          if { $delay_type eq "max" } {
            set delay [expr {$period - ($arrival + $slack)}]
            if { $value eq "" || $delay > $value } {
              set value $delay
              set far [get_full_name $load]
            }
          } else {
            set delay [expr {-($arrival - $slack)}]
            if { $value eq "" || $delay < $value } {
              set value $delay
              set far [get_full_name $load]
            }
          }
        }
      }
    } elseif { $driver ne "" } {
      foreach edge {rise fall} {
        set arrival [edge_value $driver arrival_$delay_type $edge]
        if { $arrival eq "" } {
          continue
        }
        if { $value eq "" || ($delay_type eq "max" && $arrival > $value) ||
             ($delay_type eq "min" && $arrival < $value) } {
          set value $arrival
          set far [get_full_name $driver]
        }
      }
    }
    if { $value eq "" } {
      set value "none"
    }
    set key "$direction $port"
    if { ![dict exists $results $key] } {
      dict set results $key [list $value $pin $far 1]
      continue
    }
    lassign [dict get $results $key] worst worst_pin worst_far bits
    incr bits
    if { $worst eq "none" || ($value ne "none" &&
         (($delay_type eq "max" && $value > $worst) || ($delay_type eq "min" && $value < $worst))) } {
      set worst $value
      set worst_pin $pin
      set worst_far $far
    }
    dict set results $key [list $worst $worst_pin $worst_far $bits]
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# For setup the worst output path of each port is listed in full, so the logic
# between the module and its unit register can be read.
set report [open $::env(REPORT) w]
puts $report [format "%-22s %s" "unit" $::env(TOP)]
puts $report [format "%-22s %s" "netlist" $::env(NETLIST)]
puts $report [format "%-22s %s" "instances" [lsort [lmap instance $instances {get_full_name $instance}]]]
puts $report [format "%-22s %s" "corner" "$corner, $check, clock period [format %.0f $period] ps"]
puts $report [format "%-22s %.1f ps" "unit worst slack" $unit_slack]
puts $report ""
puts $report [format "%-7s %-16s %5s %10s  %s" "dir" "port" "bits" "delay/ps" "worst bit, driver or load"]
set worst_outputs [list]
foreach key [lsort [dict keys $results]] {
  lassign $key direction port
  lassign [dict get $results $key] worst worst_pin worst_far bits
  if { $worst eq "none" } {
    set shown "none"
  } else {
    set shown [format %.1f $worst]
  }
  puts $report [format "%-7s %-16s %5d %10s  %s" $direction $port $bits $shown \
                  [get_full_name $worst_pin]]
  puts $report [format "%-7s %-16s %5s %10s  %s" "" "" "" "" $worst_far]
  if { $direction eq "output" && $worst ne "none" } {
    lappend worst_outputs $worst_pin
  }
}
close $report

if { $delay_type eq "max" } {
  foreach pin $worst_outputs {
    report_checks -path_delay max -through $pin -digits 1 >> $::env(REPORT)
  }
}
