# =============================================================================
# sta_setup.tcl : check, corner and libraries of one timing run
# =============================================================================

set check  [expr {[info exists ::env(CHECK)] ? $::env(CHECK) : "setup"}]
set corner [expr {[info exists ::env(CORNER)] ? $::env(CORNER) : "WC"}]
if { $check eq "setup" } {
  set delay_type max
} elseif { $check eq "hold" } {
  set delay_type min
} else {
  error "CHECK must be setup or hold, not $check"
}

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
