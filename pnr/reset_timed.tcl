# ============================================================================
# reset_timed.tcl : reset timed again after the floorplan
# ============================================================================

# The sources are those of reset_untimed.tcl, from the port budget of the SDC
# on a unit's i_rst_n and from the clock at the registers of u_reset
if {[info exists reset_from] && [llength $reset_from] > 0} {
  unset_path_exceptions -from $reset_from
}
