# =============================================================================
# parameters.tcl : unit parameters kept on the glue instances
# =============================================================================
# Sourced by the flow after the sources are read (SYNTH_CANONICALIZE_TCL).

# The slang front end puts every parameter and localparam of a black-box
# module on its instances, the constants of the included headers as well.
# Only the parameters that the unit declares in its header are kept, so the
# netlist sets what mk_top.v sets (the STAGE of each mk_gsi_stage) and
# nothing that a simulator would refuse as a localparam override.

proc header_parameters { unit } {
  foreach path $::env(VERILOG_FILES) {
    if { [file tail $path] eq "$unit.v" } {
      set channel [open $path r]
      set text [read $channel]
      close $channel
      if { ![regexp -indices "module\\s+$unit\\M" $text found] } {
        error "no module $unit in $path"
      }
      set start [lindex $found 0]
      set header [string range $text $start [string first ";" $text $start]]
      return [regexp -all -inline -- {parameter\s+(?:integer\s+)?(?:\[[^\]]*\]\s*)?([A-Za-z_]\w*)} $header]
    }
  }
  error "no source file $unit.v of the black box $unit"
}

proc cell_parameters { unit } {
  set names [list]
  foreach line [split [tee -q -s result.string dump t:$unit] "\n"] {
    if { [regexp {^\s*parameter\s+\\(\S+)} $line -> name] && [lsearch -exact $names $name] < 0 } {
      lappend names $name
    }
  }
  return $names
}

foreach unit $::env(SYNTH_BLACKBOXES) {
  set declared [list]
  foreach {match name} [header_parameters $unit] {
    lappend declared $name
  }
  foreach name [cell_parameters $unit] {
    if { [lsearch -exact $declared $name] < 0 } {
      setparam -unset $name t:$unit
    }
  }
}
