# ============================================================================
# reset_untimed.tcl : reset untimed during floorplan repair
# ============================================================================

# A unit laid out alone takes its reset at the port i_rst_n, and a layout that
# holds the top takes it from the registers of u_reset. Either way the reset
# of a unit is one unbuffered net until placement buffers it, so its paths are
# left out of the floorplan's timing repair. reset_timed.tcl takes the
# exception back before the SDC is written.
proc reset_sources {} {
  set sources {}
  foreach port [get_ports -quiet i_rst_n] {
    lappend sources $port
  }
  foreach cell [all_registers -cells] {
    if {[string match *u_reset* [get_full_name $cell]]} {
      lappend sources $cell
    }
  }
  return $sources
}

# The flow sources each hook inside a procedure, so the sources are kept in
# a global variable, where reset_timed.tcl finds them
set ::reset_from [reset_sources]
if {[llength $::reset_from] > 0} {
  set_false_path -from $::reset_from
}
