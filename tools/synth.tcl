# ============================================================================
# synth.tcl : gatesyn synthesis of one module at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
# Names and values: top, list, out, sdc, lef, libs (a list) and threads, and
# optionally defines (a list of NAME=VALUE) and stages (a folder for
# equivalence checking), keep (a list of modules that stay apart, with the
# names and ports of the RTL), boxes (a list of modules read as black boxes),
# floorplan (a DEF of the top) with layout_lefs (the cell and macro LEFs that
# it needs), and log (the file that receives this run's messages, for the
# latest paths). Parameters of the top come from the -G lines of the file
# list.
if {[llength $argv] % 2 != 0} {
  error "synth.tcl takes pairs of name and value, got: $argv"
}
set option [dict create threads 1 defines {} stages {} keep {} boxes {} floorplan {} layout_lefs {} log {}]
foreach {name value} $argv {
  dict set option $name $value
}
foreach name {top list out sdc lef libs} {
  if {![dict exists $option $name]} {
    error "synth.tcl needs the argument '$name'"
  }
}
set top [dict get $option top]
set out [dict get $option out]
file mkdir $out
file delete $out/summary.txt

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Paths count from the current folder, as for the simulator and lint
proc read_file_list {path} {
  set sources {}
  set includes {}
  set parameters {}
  set channel [open $path r]
  set words {}
  while {[gets $channel line] >= 0} {
    regsub {(//|#).*$} $line {} line
    lappend words {*}[string trim $line]
  }
  close $channel

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word in {-f -F}} {
      incr index
      set nested [lindex $words $index]
      if {$word eq "-F"} {
        set nested [file join [file dirname $path] $nested]
      }
      lassign [read_file_list $nested] more_sources more_includes more_parameters
      lappend sources {*}$more_sources
      lappend includes {*}$more_includes
      lappend parameters {*}$more_parameters
    } elseif {[regexp {^-G(\w+=\S+)$} $word -> parameter]} {
      lappend parameters $parameter
    } elseif {[string match +incdir+* $word]} {
      foreach folder [split [string range $word 8 end] +] {
        if {$folder ne ""} {
          lappend includes $folder
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "file list $path: option $word is not handled"
    } else {
      lappend sources $word
    }
  }
  return [list $sources $includes $parameters]
}

lassign [read_file_list [dict get $option list]] sources includes parameters

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count [dict get $option threads]

# The standard cells come first, because the first Liberty file sets the units
read_liberty {*}[dict get $option libs]
read_lef [dict get $option lef]

# The rough placement of the estimate starts from the floorplan
set floorplan [dict get $option floorplan]
if {$floorplan ne ""} {
  if {[dict get $option layout_lefs] eq ""} {
    error "synth.tcl: a floorplan needs the argument 'layout_lefs'"
  }
  read_lef {*}[dict get $option layout_lefs]
  read_def $floorplan
}

set read_options [list -top $top]
foreach folder $includes {
  lappend read_options -include $folder
}
foreach define [dict get $option defines] {
  lappend read_options -define $define
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
foreach module [dict get $option boxes] {
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources
if {[dict get $option keep] ne ""} {
  set_keep_hierarchy -ports {*}[dict get $option keep]
}

# Registers keep the polarity of the source, so equivalence can pair them
set_design_rules -same_polarity
set_reset_inputs i_rst_n

read_sdc [dict get $option sdc]

# ----------------------------------------------------------------------------
# Synthesis and results
# ----------------------------------------------------------------------------
set synth_options {}
if {[dict get $option stages] ne ""} {
  lappend synth_options -stages [dict get $option stages]
}
synthesize {*}$synth_options

write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage -flat > $out/area.rpt
report_design_area >> $out/area.rpt
report_checks -path_count 20 > $out/timing.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# ----------------------------------------------------------------------------
# Latest paths
# ----------------------------------------------------------------------------
# The timing of the whole block behind FLOW-040 names one path only (FLOW-046).
# report_checks times the same whole netlist with longer wires and no repair
# buffers, so it lists the other whole-block paths with a lower slack than
# FLOW-040 gives. report_estimate adds the module-local paths of the estimate.
# Each row is the worst path of its family (indexes taken out of both ends),
# and the paths of the estimate and of report_checks are ranked apart.
set latest_count 20
set whole_count  20000

proc register_of {pin} {
  regsub {\$_[A-Za-z0-9_]+_/[A-Z]+$} $pin {} pin
  regsub {/(CLK|Q|D)$} $pin {} pin
  return $pin
}

proc family_of {pin} {
  regsub -all {\[[0-9]+\]} [register_of $pin] {} name
  return $name
}

proc log_note {lines code} {
  set text ""
  foreach line $lines {
    if {[string match "Note: \\\[$code\\\] *" $line]} {
      set text [string range $line [string length "Note: \[$code\] "] end]
    }
  }
  if {$text eq ""} {
    error "synth.tcl: no note $code in the log"
  }
  return $text
}

proc write_latest {top out log count whole_count} {
  set lines [read_lines $log]

  # Verdict and path of the estimate
  set verdict [log_note $lines FLOW-040]
  if {[regexp {is met with (\S+) ns to spare} $verdict -> value]} {
    set estimate_slack $value
  } elseif {[regexp {is missed by (\S+) ns} $verdict -> value]} {
    set estimate_slack [expr {-$value}]
  } else {
    error "synth.tcl: no slack in FLOW-040: $verdict"
  }
  set note [log_note $lines FLOW-046]
  if {![regexp {runs from (\S+) to ([^\s,;]+)} $note -> estimate_start estimate_end]} {
    error "synth.tcl: no path in FLOW-046: $note"
  }
  set estimate_kind [expr {[string match "*timing of the whole*" $note] ? "whole" : "module"}]

  # A macro's output pin is no start for report_checks, so only the end is named
  report_checks -to $estimate_end -format end > $out/latest_estimate.rpt
  set repeat_slack none
  foreach line [read_lines $out/latest_estimate.rpt] {
    regexp {^Endpoint \S+, slack (\S+),} $line -> repeat_slack
  }
  if {$repeat_slack eq "none"} {
    error "synth.tcl: report_checks did not time the end of FLOW-046"
  }

  # Whole block
  set rows [list [list $estimate_slack "$estimate_kind, estimate" $top $estimate_start $estimate_end]]
  report_checks -path_count $whole_count -format end > $out/latest_whole.rpt
  set whole_rows 0
  foreach line [read_lines $out/latest_whole.rpt] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end slack start]} {
      lappend rows [list $slack "whole, report" $top $start $end]
      incr whole_rows
    } elseif {[string trim $line] ne ""} {
      error "synth.tcl: unparsed line of report_checks: $line"
    }
  }
  if {$whole_rows == 0} {
    error "synth.tcl: report_checks gave no whole-block path"
  }

  # Module-local paths of the estimate
  set module none
  set module_rows 0
  foreach line [read_lines $out/estimate.rpt] {
    if {[regexp {^Module (\S+): period} $line -> module]} {
      continue
    }
    if {[regexp {^Path from (\S+) to (\S+): .*, slack (\S+)$} $line -> start end slack]} {
      if {$module eq "none"} {
        error "synth.tcl: estimate.rpt has a path before its first module"
      }
      lappend rows [list $slack module $module $start $end]
      incr module_rows
    }
  }
  if {$module_rows == 0} {
    error "synth.tcl: estimate.rpt holds no path"
  }

  # Worst path of each family, in two lists because the two timings differ
  set estimate_rows {}
  set report_rows {}
  foreach row $rows {
    if {[lindex $row 1] eq "whole, report"} {
      lappend report_rows $row
    } else {
      lappend estimate_rows $row
    }
  }
  set estimate_latest [latest_families $estimate_rows $count]
  set report_latest [latest_families $report_rows $count]

  set channel [open $out/latest.rpt w]
  puts $channel [format "%-24s %s" "estimate slack" $estimate_slack]
  puts $channel [format "%-24s %s" "estimate path kind" $estimate_kind]
  puts $channel [format "%-24s %s" "estimate path start" $estimate_start]
  puts $channel [format "%-24s %s" "estimate path end" $estimate_end]
  puts $channel [format "%-24s %s" "same end, report" $repeat_slack]
  puts $channel [format "%-24s %s" "whole-block paths" $whole_rows]
  puts $channel [format "%-24s %s" "module-local paths" $module_rows]
  puts $channel ""
  puts $channel "Latest paths of the estimate"
  set kinds [write_families $channel $estimate_latest]
  puts $channel ""
  puts $channel "Latest paths of the timing report"
  write_families $channel $report_latest
  close $channel
  return [format "%d of the estimate (%d whole-block, %d module-local, least slack %.4f), %d of the report (least slack %.4f)" \
            [llength $estimate_latest] [dict get $kinds whole] [dict get $kinds module] [lindex $estimate_latest 0 0] \
            [llength $report_latest] [lindex $report_latest 0 0]]
}

proc latest_families {rows count} {
  set seen [dict create]
  set latest {}
  foreach row [lsort -real -index 0 $rows] {
    lassign $row slack kind module start end
    set family [list $kind $module [family_of $start] [family_of $end]]
    if {[dict exists $seen $family]} {
      continue
    }
    dict set seen $family 1
    lappend latest $row
    if {[llength $latest] == $count} {
      break
    }
  }
  if {[llength $latest] == 0} {
    error "synth.tcl: no latest path"
  }
  return $latest
}

proc write_families {channel rows} {
  puts $channel [format "%4s  %9s  %-16s  %-28s  %s" rank slack kind module "start / end"]
  set rank 0
  set kinds [dict create whole 0 module 0]
  foreach row $rows {
    lassign $row slack kind module start end
    incr rank
    dict incr kinds [lindex [split $kind ,] 0]
    puts $channel [format "%4d  %9.4f  %-16s  %-28s  %s" $rank $slack $kind $module [register_of $start]]
    puts $channel [format "%4s  %9s  %-16s  %-28s  %s" "" "" "" "" [register_of $end]]
  }
  return $kinds
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
# Figures of the timing report, which takes an ideal clock and wires by the
# area of the whole design, so it overstates wires in a large unit. The make
# include adds the verdict of the layout estimate from the log.
proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

set figures [dict create]
foreach line [read_lines $out/results.rpt] {
  if {[regexp {^(cells|registers|area|worst slack) (\S+)$} $line -> name value]} {
    dict set figures $name $value
  }
}

set start none
set end none
foreach line [read_lines $out/timing.rpt] {
  if {$end eq "none" && [regexp {^Endpoint (\S+), slack} $line -> end]} {
    continue
  }
  if {$start eq "none" && [regexp {^Startpoint (\S+),} $line -> start]} {
    break
  }
}

# A floorplan that places less than the whole design fails the run
set placed ""
set latest ""
if {[dict get $option log] ne ""} {
  set log_lines [read_lines [dict get $option log]]
  if {$floorplan ne ""} {
    foreach line $log_lines {
      if {[string match {Warning: \[FLOW-069\] *} $line]} {
        error "synth.tcl: the floorplan does not fit the design: $line"
      }
    }
    set note [log_note $log_lines FLOW-068]
    if {![regexp {places (\d+) of (\d+) port bits, (\d+) of (\d+) macros .*; (\d+) others are drawn to regions} \
            $note -> pins all_pins macros all_macros drawn]} {
      error "synth.tcl: unparsed FLOW-068: $note"
    }
    if {$pins != $all_pins || $macros != $all_macros || $all_macros == 0 || $drawn == 0} {
      error "synth.tcl: the floorplan places too little: $note"
    }
    set placed "$pins of $all_pins port bits, $macros of $all_macros macros, $drawn cells drawn to regions"
  }
  set latest [write_latest $top $out [dict get $option log] $latest_count $whole_count]
} elseif {$floorplan ne ""} {
  error "synth.tcl: a floorplan needs the argument 'log' for its check"
}

set channel [open $out/summary.txt w]
puts $channel [format "%-16s %s" top $top]
foreach parameter $parameters {
  puts $channel [format "%-16s %s" parameter $parameter]
}
foreach name {cells registers area} {
  puts $channel [format "%-16s %s" $name [dict get $figures $name]]
}
puts $channel [format "%-16s %s" slack [dict get $figures {worst slack}]]
puts $channel [format "%-16s %s" startpoint $start]
puts $channel [format "%-16s %s" endpoint $end]
if {$placed ne ""} {
  puts $channel [format "%-16s %s" floorplan $placed]
}
if {$latest ne ""} {
  puts $channel [format "%-16s %s" latest $latest]
}
close $channel
