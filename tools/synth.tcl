# ============================================================================
# synth.tcl : gatesyn synthesis of one module at the slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
# Names and values: top, list, out, sdc, lef, libs (a list) and threads, and
# optionally defines (a list of NAME=VALUE) and stages (a folder for
# equivalence checking), keep (a list of modules that stay apart, with the
# names and ports of the RTL) and boxes (a list of modules read as black
# boxes). Parameters of the top come from the -G lines of the file list.
if {[llength $argv] % 2 != 0} {
  error "synth.tcl takes pairs of name and value, got: $argv"
}
set option [dict create threads 1 defines {} stages {} keep {} boxes {}]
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
close $channel
