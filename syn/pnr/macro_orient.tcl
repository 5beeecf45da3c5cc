# =============================================================================
# macro_orient.tcl : macro flips towards the core, pins on tracks
# =============================================================================
# Sourced by the flow after macro placement. The register-file macros have
# every pin on one vertical edge with the clock pins at its top end, and the
# macro placer may flip them so that the clock pins face the die edge, inside
# the halo and far from any site for a clock buffer. Each macro is given the
# flip of its own footprint (R0, MY, MX, R180) that brings its clock pins
# closest to the core centre, so the clock tree reaches them with a short
# wire.
#
# A channel narrower than the macro (two halos between neighbours) takes the
# pins of one macro only, because the pins of two macros facing each other
# across it cannot all be routed out. A macro whose best flip would face a
# channel already taken gets its next best flip.
#
# The macro placer puts the M4 pins on their tracks in y for the orientation
# that it chose, and a flip in y moves them 0.008 um off, because the macro
# height is not a multiple of the track pitch. It leaves the pins off the M5
# tracks in x. Off-track pins leave the detailed router without a path to
# some of them (DRT-0255). Each macro is therefore moved by less than one
# pitch after its flip, so that every signal pin centre lies on a track of
# its own layer and on a track of the routing layer above, which carries the
# via into it.

# pin_side: the vertical edge that holds the clock pins, left or right, with
# their mean distance from a point, or an empty list without clock pins
#   inst          placed macro
#   clock_nets    names of the clock source nets
#   centre_x/y    the point, in database units
proc pin_side { inst clock_nets centre_x centre_y } {
  set total 0.0
  set sum_x 0.0
  set count 0
  foreach iterm [$inst getITerms] {
    set net [$iterm getNet]
    if { $net == "NULL" || [lsearch -exact $clock_nets [$net getName]] < 0 } {
      continue
    }
    set box [$iterm getBBox]
    set pin_x [expr { ([$box xMin] + [$box xMax]) / 2.0 }]
    set pin_y [expr { ([$box yMin] + [$box yMax]) / 2.0 }]
    set total [expr { $total + abs($pin_x - $centre_x) + abs($pin_y - $centre_y) }]
    set sum_x [expr { $sum_x + $pin_x }]
    incr count
  }
  if { $count == 0 } {
    return {}
  }
  set box [$inst getBBox]
  set middle [expr { ([$box xMin] + [$box xMax]) / 2.0 }]
  set side [expr { $sum_x / $count < $middle ? "left" : "right" }]
  return [list $side [expr { $total / $count }]]
}

# channel: the space beside one vertical edge of a macro, up to the nearest
# macro whose rows overlap or to the core edge, as a name and a width
#   inst, side    the macro and its edge
#   macros        every placed macro
#   core          core area box
proc channel { inst side macros core } {
  set box [$inst getBBox]
  set edge [expr { $side == "left" ? [$box xMin] : [$box xMax] }]
  set width [expr { $side == "left" ? $edge - [$core xMin] : [$core xMax] - $edge }]
  set neighbour core
  foreach other $macros {
    if { $other == $inst } {
      continue
    }
    set other_box [$other getBBox]
    if { [$other_box yMax] <= [$box yMin] || [$other_box yMin] >= [$box yMax] } {
      continue
    }
    if { $side == "left" } {
      set gap [expr { $edge - [$other_box xMax] }]
    } else {
      set gap [expr { [$other_box xMin] - $edge }]
    }
    if { $gap >= 0 && $gap < $width } {
      set width $gap
      set neighbour [$other getName]
    }
  }
  set pair [lsort [list [$inst getName] $neighbour]]
  return [list [join $pair "|"] $width]
}

# track_shifts: the moves to the nearest preferred-direction track of a layer
# below and above a coordinate, in database units
#   block, layer  design block and routing layer
#   coordinate    y for a horizontal layer, x for a vertical one
proc track_shifts { block layer coordinate } {
  set grid [$block findTrackGrid $layer]
  if { $grid == "NULL" } {
    return {0}
  }
  if { [$layer getDirection] == "HORIZONTAL" } {
    set lines [lsort -integer [$grid getGridY]]
  } else {
    set lines [lsort -integer [$grid getGridX]]
  }
  set index [lsearch -sorted -integer -bisect $lines $coordinate]
  set below [lindex $lines [expr { max($index, 0) }]]
  set above [lindex $lines [expr { min($index + 1, [llength $lines] - 1) }]]
  if { $below == $coordinate } {
    return {0}
  }
  return [list [expr { $below - $coordinate }] [expr { $above - $coordinate }]]
}

# smallest_shift: the smallest of the moves that keeps a span inside the
# core, or the smallest move if none does
#   shifts        candidate moves
#   low, high     span of the macro on one axis
#   core_low/high span of the core on that axis
proc smallest_shift { shifts low high core_low core_high } {
  set ordered [lsort -command { apply {{a b} { expr { abs($a) - abs($b) }}} } $shifts]
  foreach shift $ordered {
    if { $low + $shift >= $core_low && $high + $shift <= $core_high } {
      return $shift
    }
  }
  return [lindex $ordered 0]
}

# snap_to_tracks: move a placed macro onto the tracks of its signal pins and
# return the move in x and y, in database units
#   block, inst   design block and macro
#   core          core area box
proc snap_to_tracks { block inst core } {
  set pin {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if { [$mterm getSigType] ni {POWER GROUND} && [llength [$mterm getMPins]] > 0 } {
      set pin $iterm
      break
    }
  }
  if { $pin == {} } {
    return {0 0}
  }

  # Pin layer and the routing layer above it
  set layer [[lindex [[lindex [[$pin getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]
  set upper [[$layer getTech] findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
  set box [$pin getBBox]
  set pin_x [expr { ([$box xMin] + [$box xMax]) / 2 }]
  set pin_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
  set shifts_x {0}
  set shifts_y {0}
  if { [$layer getDirection] == "HORIZONTAL" } {
    set shifts_y [track_shifts $block $layer $pin_y]
    if { $upper != "NULL" } {
      set shifts_x [track_shifts $block $upper $pin_x]
    }
  } else {
    set shifts_x [track_shifts $block $layer $pin_x]
    if { $upper != "NULL" } {
      set shifts_y [track_shifts $block $upper $pin_y]
    }
  }

  # Smallest move inside the core
  set box [$inst getBBox]
  set shift_x [smallest_shift $shifts_x [$box xMin] [$box xMax] [$core xMin] [$core xMax]]
  set shift_y [smallest_shift $shifts_y [$box yMin] [$box yMax] [$core yMin] [$core yMax]]
  $inst setLocation [expr { [$box xMin] + $shift_x }] [expr { [$box yMin] + $shift_y }]
  return [list $shift_x $shift_y]
}

proc orient_macro_clock_pins { } {
  set block [ord::get_db_block]

  # Clock source nets
  set clock_nets {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      set bterm [$block findBTerm [get_full_name $source]]
      if { $bterm != "NULL" && [$bterm getNet] != "NULL" } {
        lappend clock_nets [[$bterm getNet] getName]
      }
    }
  }

  set core [$block getCoreArea]
  set centre_x [expr { ([$core xMin] + [$core xMax]) / 2.0 }]
  set centre_y [expr { ([$core yMin] + [$core yMax]) / 2.0 }]

  # Macros from left to right
  set macros {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] && [$inst isPlaced] } {
      lappend macros [list $inst [[$inst getBBox] xMin]]
    }
  }
  set macros [lmap entry [lsort -integer -index 1 $macros] { lindex $entry 0 }]

  # Best free flip per macro
  set taken {}
  foreach inst $macros {
    set status [$inst getPlacementStatus]
    set start [$inst getOrient]
    set box [$inst getBBox]
    set x [$box xMin]
    set y [$box yMin]
    set macro_width [expr { [$box xMax] - [$box xMin] }]

    $inst setPlacementStatus PLACED
    set candidates {}
    foreach orient {R0 MY MX R180} {
      $inst setOrient $orient
      $inst setLocation $x $y
      set placement [pin_side $inst $clock_nets $centre_x $centre_y]
      if { $placement == {} } {
        break
      }
      lassign $placement side distance
      lassign [channel $inst $side $macros $core] name width
      set narrow [expr { $width < $macro_width }]
      lappend candidates [list $orient $distance $name $narrow]
    }

    set best $start
    set best_channel {}
    foreach candidate [lsort -real -index 1 $candidates] {
      lassign $candidate orient distance name narrow
      if { $narrow && [lsearch -exact $taken $name] >= 0 } {
        continue
      }
      set best $orient
      set best_channel [expr { $narrow ? $name : "" }]
      break
    }
    if { $best_channel != "" } {
      lappend taken $best_channel
    }

    $inst setOrient $best
    $inst setLocation $x $y
    lassign [snap_to_tracks $block $inst $core] shift_x shift_y
    $inst setPlacementStatus $status
    puts [format "Macro %s: %s to %s, moved by %d %d onto the pin tracks" \
            [$inst getName] $start $best $shift_x $shift_y]
  }
}

orient_macro_clock_pins
