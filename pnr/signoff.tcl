# ============================================================================
# signoff.tcl : per-corner slack, routing and DRC of the final layout
# ============================================================================

# Runs after the final report, on the extracted layout. Writes one line per
# figure into 6_signoff.rpt, which the make target reads.

set signoff_path  $::env(REPORTS_DIR)/6_signoff.rpt
set scratch_path  $::env(REPORTS_DIR)/6_signoff_paths.rpt
set drc_path      $::env(REPORTS_DIR)/6_signoff_drc.rpt
set area_path     $::env(REPORTS_DIR)/6_signoff_area.rpt

set signoff [open $signoff_path w]

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
# The timer prints the worst path of each path group in turn (clk, clk_unit
# and any asynchronous group), so the slack of a corner is the least over
# every path of its report. Each report is kept for the worst paths.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths_path $::env(REPORTS_DIR)/6_signoff_${check}_${corner}.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -endpoint_path_count 1 -format full -digits 3 > $paths_path
    set slack none
    set groups 0
    foreach line [split [read_text $paths_path] "\n"] {
      if {[regexp {^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $line -> value]} {
        incr groups
        if {$slack eq "none" || $value < $slack} {
          set slack $value
        }
      }
    }
    puts $signoff "slack $corner $check $slack"
    puts $signoff "groups $corner $check $groups"
  }
}

# Worst slack over both corners, against which report.py checks the least of
# the corner figures above
foreach {check flag} {setup -max hold -min} {
  report_worst_slack $flag -digits 3 > $scratch_path
  set worst none
  foreach line [split [read_text $scratch_path] "\n"] {
    if {[regexp {^worst slack (?:max |min )?(-?[0-9.]+)$} $line -> value]} {
      set worst $value
    }
  }
  puts $signoff "worst $check $worst"
}

# ----------------------------------------------------------------------------
# Clock tree insertion delay per corner
# ----------------------------------------------------------------------------
# Earliest and latest arrival of clk at the register clock pins, rising edge
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk -corner $corner -digits 3 > $scratch_path
  set latency none
  set rising 0
  foreach line [split [read_text $scratch_path] "\n"] {
    if {[regexp {^rise -> rise} $line]} {
      set rising 1
    } elseif {$rising && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> early late]} {
      set latency "$early $late"
      break
    }
  }
  puts $signoff "latency $corner $latency"
}
file delete $scratch_path

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $signoff "cells $cells"
puts $signoff "macros $macros"

report_design_area > $area_path
set area_text [read_text $area_path]
if {[regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area_text -> area utilization]} {
  puts $signoff "area $area"
  puts $signoff "utilization $utilization"
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "nets $nets"
puts $signoff "unrouted $unrouted"
puts $signoff "routed [expr {[design_is_routed] ? {yes} : {no}}]"

# ----------------------------------------------------------------------------
# Design rules
# ----------------------------------------------------------------------------
# The router's own report of its last pass is empty when it ends clean.
# The final layout, fill included, is checked again here.
set router_path $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $router_path]} {
  set router_lines 0
  foreach line [split [read_text $router_path] "\n"] {
    if {[string trim $line] ne ""} {
      incr router_lines
    }
  }
  puts $signoff "router_drc_lines $router_lines"
}

drt::check_drc -output_file $drc_path
set category [[ord::get_db_block] findMarkerCategory DRC]
if {$category ne "NULL"} {
  puts $signoff "drc [$category getMarkerCount]"
}

close $signoff
