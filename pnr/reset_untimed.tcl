# ============================================================================
# reset_untimed.tcl : reset untimed during floorplan repair
# ============================================================================

# The reset reaches every register through one unbuffered net until placement
# buffers it, so its paths are left out of the floorplan's timing repair.
# reset_timed.tcl takes the exception back before the SDC is written.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
