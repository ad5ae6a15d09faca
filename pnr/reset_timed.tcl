# ============================================================================
# reset_timed.tcl : reset timed again after the floorplan
# ============================================================================

# The sources are those of reset_untimed.tcl, from the port budget of the SDC
# on a unit's i_rst_n and from the clock at the registers of u_reset. They
# come from the global that hook set, and without it the step stops, because
# the false path would otherwise stay through sign-off.
if {![info exists ::reset_from]} {
  error "reset_timed.tcl: no reset sources from reset_untimed.tcl"
}
if {[llength $::reset_from] > 0} {
  unset_path_exceptions -from $::reset_from
}
