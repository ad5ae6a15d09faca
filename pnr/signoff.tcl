# ============================================================================
# signoff.tcl : per-corner slack, routing and DRC of the final layout
# ============================================================================

# Runs after the final report, on the extracted layout. Writes one line per
# figure into 6_signoff.rpt, which the make target reads.

set signoff_path  $::env(REPORTS_DIR)/6_signoff.rpt
set scratch_path  $::env(REPORTS_DIR)/6_signoff_paths.rpt
set drc_path      $::env(REPORTS_DIR)/6_signoff_drc.rpt
set area_path     $::env(REPORTS_DIR)/6_signoff_area.rpt
set sdc_path      $::env(REPORTS_DIR)/6_signoff.sdc
set endpoint_path $::env(REPORTS_DIR)/6_signoff_unconstrained.rpt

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
# Constraints
# ----------------------------------------------------------------------------
foreach clock [all_clocks] {
  puts $signoff "period [get_property $clock name] [format %.3f [get_property $clock period]]"
}

# The constraints are read back as the timer holds them, from its own SDC
# writer, in an interpreter where only port delays and exceptions are
# recorded. A port has a minimum or maximum delay only where one is set on
# both edges against a clock.
write_sdc $sdc_path
set reader [interp create]
$reader eval {
  set delays     [dict create]
  set exceptions 0

  proc unknown {args} {
    return {}
  }

  proc get_ports {args} {
    return [lindex $args end]
  }

  proc get_clocks {args} {
    return [lindex $args end]
  }

  proc record_delay {direction words} {
    global delays
    set sides  {}
    set edges  {}
    set clock  {}
    set values {}
    for {set i 0} {$i < [llength $words]} {incr i} {
      set word [lindex $words $i]
      switch -- $word {
        -min - -max   { lappend sides [string range $word 1 end] }
        -rise - -fall { lappend edges [string range $word 1 end] }
        -clock        { set clock [lindex $words [incr i]] }
        -reference_pin { incr i }
        default {
          if {[string is double -strict $word] || ![string match -* $word]} {
            lappend values $word
          }
        }
      }
    }
    if {$clock eq "" || [llength $values] != 2} {
      return
    }
    if {$sides eq ""} {
      set sides {min max}
    }
    if {$edges eq ""} {
      set edges {rise fall}
    }
    foreach port [lindex $values 1] {
      foreach side $sides {
        foreach edge $edges {
          dict set delays $direction $port "$side $edge" 1
        }
      }
    }
  }

  proc set_input_delay {args} {
    record_delay input $args
  }

  proc set_output_delay {args} {
    record_delay output $args
  }

  foreach command {set_false_path set_multicycle_path set_max_delay set_min_delay
                   set_clock_groups set_disable_timing set_case_analysis} {
    proc $command {args} {
      incr ::exceptions
    }
  }
}

if {[catch {$reader eval [list source $sdc_path]} message]} {
  puts "signoff.tcl: the written constraints could not be read: $message"
} else {
  set delays [$reader eval {set delays}]
  foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    set missing 0
    foreach port $ports {
      set name [get_full_name $port]
      foreach key {{min rise} {min fall} {max rise} {max fall}} {
        if {![dict exists $delays $direction $name $key]} {
          incr missing
          break
        }
      }
    }
    puts $signoff "${direction}s_without_delay $missing"
  }
  puts $signoff "exceptions [$reader eval {set exceptions}]"
}
interp delete $reader

# Clock pins of registers that no clock reaches
set clock_pins   [llength [all_registers -clock_pins]]
set clocked_pins [llength [all_registers -clock [all_clocks] -clock_pins]]
puts $signoff "unclocked_pins [expr {$clock_pins - $clocked_pins}]"

# The timer lists every unconstrained endpoint under one warning and returns
# 1 only when it found none, so an empty report must come with that 1
set clean [check_setup -verbose -unconstrained_endpoints > $endpoint_path]
set warned none
set listed 0
set parsed 1
foreach line [split [read_text $endpoint_path] "\n"] {
  if {[regexp {^Warning: There (?:is|are) ([0-9]+) unconstrained endpoints?\.$} $line -> count]} {
    set warned $count
  } elseif {[regexp {^\s+\S} $line]} {
    incr listed
  } elseif {[string trim $line] ne ""} {
    set parsed 0
  }
}
set endpoints none
if {$parsed && $warned eq "none" && $listed == 0 && $clean == 1} {
  set endpoints 0
} elseif {$parsed && $warned ne "none" && $warned == $listed && $clean == 0} {
  set endpoints $warned
}
puts $signoff "unconstrained_endpoints $endpoints"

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
