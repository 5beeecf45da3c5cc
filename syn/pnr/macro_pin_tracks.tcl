# =============================================================================
# macro_pin_tracks.tcl : macro signal pins against the routing tracks
# =============================================================================
# ODB_FILE=<database> openroad -no_splash -exit syn/pnr/macro_pin_tracks.tcl
#
# A signal pin centre must lie on a track of its own layer and on a track of
# the routing layer above, which carries the via into the pin. Any pin off a
# track fails the check.

read_db $::env(ODB_FILE)
set block [ord::get_db_block]
set units [$block getDefUnits]

# track_offset: distance from a coordinate to the nearest preferred-direction
# track of a layer, in database units, or none without tracks
#   layer         routing layer
#   coordinate    y for a horizontal layer, x for a vertical one
proc track_offset { layer coordinate } {
  global block tracks
  set name [$layer getName]
  if { ![info exists tracks($name)] } {
    set grid [$block findTrackGrid $layer]
    if { $grid == "NULL" } {
      set tracks($name) {}
    } elseif { [$layer getDirection] == "HORIZONTAL" } {
      set tracks($name) [lsort -integer [$grid getGridY]]
    } else {
      set tracks($name) [lsort -integer [$grid getGridX]]
    }
  }
  set lines $tracks($name)
  if { $lines == {} } {
    return none
  }
  set index [lsearch -sorted -integer -bisect $lines $coordinate]
  set below [lindex $lines [expr { max($index, 0) }]]
  set above [lindex $lines [expr { min($index + 1, [llength $lines] - 1) }]]
  set offset [expr { $coordinate - $below }]
  if { abs($coordinate - $above) < abs($offset) } {
    set offset [expr { $coordinate - $above }]
  }
  return $offset
}

# Pins of every macro
set failures 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set checked 0
  set off_own 0
  set off_upper 0
  set offsets {}
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if { [$mterm getSigType] in {POWER GROUND} || [llength [$mterm getMPins]] == 0 } {
      continue
    }
    set layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
    set upper [[$layer getTech] findRoutingLayer [expr { [$layer getRoutingLevel] + 1 }]]
    set box [$iterm getBBox]
    set centre_x [expr { ([$box xMin] + [$box xMax]) / 2 }]
    set centre_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
    if { [$layer getDirection] == "HORIZONTAL" } {
      lassign [list $centre_y $centre_x] across along
    } else {
      lassign [list $centre_x $centre_y] across along
    }
    incr checked

    set offset [track_offset $layer $across]
    if { $offset != 0 } {
      incr off_own
      dict set offsets "[$layer getName] $offset" 1
    }
    if { $upper != "NULL" } {
      set offset [track_offset $upper $along]
      if { $offset != 0 } {
        incr off_upper
        dict set offsets "[$upper getName] $offset" 1
      }
    }
  }

  lassign [$inst getLocation] x y
  puts [format "%-30s %-5s at %8.3f %8.3f  pins %3d  off own track %3d  off upper track %3d  %s" \
          [$inst getName] [$inst getOrient] [expr { double($x) / $units }] \
          [expr { double($y) / $units }] $checked $off_own $off_upper \
          [join [lmap key [dict keys $offsets] { format "(%s %+.3f)" [lindex $key 0] \
            [expr { double([lindex $key 1]) / $units }] }] " "]]
  incr failures [expr { $off_own + $off_upper }]
}

puts "pins off track: $failures"
exit [expr { $failures > 0 }]
