# =============================================================================
# hierarchy.tcl : kept boundaries of the full mk_gsi_stage
# =============================================================================
# Sourced by the flow after the sources are read (SYNTH_CANONICALIZE_TCL).

# -----------------------------------------------------------------------------
# Kept modules
# -----------------------------------------------------------------------------
# One Pass 1 slot, one Pass 2 lane and the aGSI unit carry no constants at
# their ports. Everything below them is flattened into them, so constant rows
# fold into the carry-save trees.
set kept_bases {mk_gsi_pass1 mk_gsi_pass2 mk_gsi_agsi}

proc all_module_names { } {
  set names [list]
  foreach line [split [tee -q -s result.string ls] "\n"] {
    set name [string trim $line]
    if { $name ne "" && ![string match "*modules:" $name] } {
      lappend names $name
    }
  }
  return $names
}

foreach name [all_module_names] {
  set base [lindex [split $name "\$"] 0]
  if { [lsearch -exact $kept_bases $base] >= 0 } {
    select -module $name
    setattr -mod -set keep_hierarchy 1
    select -clear
  }
}
flatten
hierarchy -top $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Shared bodies
# -----------------------------------------------------------------------------
# The front end gives every instance its own module. Kept modules that are
# equal up to the names of internal objects are merged into one, so each
# distinct body is mapped once.
proc module_text { name } {
  set file [file join $::env(OBJECTS_DIR) kept_module.il]
  select -module $name
  write_rtlil -selected $file
  select -clear
  set channel [open $file r]
  set text [read $channel]
  close $channel
  file delete $file

  # Drop the module line, then number internal names by first use.
  set text [regsub {module [^\n]*\n} $text ""]
  set numbers [dict create]
  set result ""
  set last 0
  foreach range [regexp -all -indices -inline {\$[^\s]+} $text] {
    lassign $range first end
    set token [string range $text $first $end]
    if { ![dict exists $numbers $token] } {
      dict set numbers $token [dict size $numbers]
    }
    append result [string range $text $last [expr { $first - 1 }]] "\$" [dict get $numbers $token]
    set last [expr { $end + 1 }]
  }
  append result [string range $text $last end]
  return $result
}

set bodies [dict create]
foreach name [all_module_names] {
  set base [lindex [split $name "\$"] 0]
  if { [lsearch -exact $kept_bases $base] < 0 } {
    continue
  }
  set text [module_text $name]
  set shared ""
  if { [dict exists $bodies $base] } {
    foreach {first first_text} [dict get $bodies $base] {
      if { $first_text eq $text } {
        set shared $first
        break
      }
    }
  }
  if { $shared eq "" } {
    dict lappend bodies $base $name $text
    puts "kept module $name"
  } else {
    chtype -map $name $shared
    puts "module $name shares the body of $shared"
  }
}
hierarchy -top $::env(DESIGN_NAME)
