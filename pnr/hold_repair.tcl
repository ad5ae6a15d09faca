# ============================================================================
# hold_repair.tcl : further hold repair passes after the clock tree
# ============================================================================

# One pass of hold repair adds at most a fifth of the cells as buffers. A
# shift register needs a hold cell behind nearly every register, so the
# passes are repeated until one adds no cell or PNR_HOLD_PASSES have run,
# and the new cells are legalized before the step writes its database. A miss
# that remains is left to the sign-off figures.
proc instance_count {} {
  return [llength [[ord::get_db_block] getInsts]]
}

set hold_args [list -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose]
if {[info exists ::env(MATCH_CELL_FOOTPRINT)] && $::env(MATCH_CELL_FOOTPRINT)} {
  lappend hold_args -match_cell_footprint
}

for {set pass 1} {$pass <= $::env(PNR_HOLD_PASSES)} {incr pass} {
  set before [instance_count]
  repair_timing {*}$hold_args
  set added [expr {[instance_count] - $before}]
  puts "hold_repair: pass $pass added $added cells"
  if {$added == 0} {
    break
  }
}

detailed_placement
check_placement -verbose
