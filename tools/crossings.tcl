# ============================================================================
# crossings.tcl : gatesyn timing of paths between units of a netlist
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
# Names and values: netlist, top, sdc, lef, libs (a list), threads, out (a
# folder) and crossings (a list of name, starts and ends, each a pattern of
# cells of the flat netlist or, where no cell matches, of its ports)
if {[llength $argv] % 2 != 0} {
  error "crossings.tcl takes pairs of name and value, got: $argv"
}
set option [dict create threads 1]
foreach {name value} $argv {
  dict set option $name $value
}
foreach name {netlist top sdc lef libs out crossings} {
  if {![dict exists $option $name]} {
    error "crossings.tcl needs the argument '$name'"
  }
}
set out [dict get $option out]
file mkdir $out
file delete $out/crossings.txt

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
set_thread_count [dict get $option threads]
read_liberty {*}[dict get $option libs]
read_lef [dict get $option lef]
read_verilog -top [dict get $option top] [dict get $option netlist]
link_design -as_written [dict get $option top]
read_sdc [dict get $option sdc]

proc read_lines {path} {
  set channel [open $path r]
  set lines [split [read $channel] "\n"]
  close $channel
  return $lines
}

# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------
# The latest path of each crossing in full, and one line with its start, end,
# the delay of its first cell (clock to output of the launching register,
# with its net), its arrival, required time and slack
proc crossing_objects {pattern} {
  set objects [get_cells -quiet $pattern]
  if {[llength $objects] == 0} {
    set objects [get_ports -quiet $pattern]
  }
  return $objects
}

set summary [open $out/crossings.txt w]
foreach {name from to} [dict get $option crossings] {
  set start_cells [crossing_objects $from]
  set end_cells [crossing_objects $to]
  if {[llength $start_cells] == 0 || [llength $end_cells] == 0} {
    error "crossing $name: no cell or port matches '$from' or '$to'"
  }
  set path_file $out/$name.rpt
  report_checks -from $start_cells -to $end_cells -format full -path_count 5 -digits 3 > $path_file

  set start none
  set end none
  set first none
  set arrival none
  set required none
  set slack none
  foreach line [read_lines $path_file] {
    if {$end eq "none" && [regexp {^Endpoint (\S+), slack} $line -> end]} {
      continue
    }
    if {$start eq "none" && [regexp {^Startpoint (\S+),} $line -> start]} {
      continue
    }
    if {$start ne "none" && $first eq "none" &&
        [regexp {^\s+(-?[0-9.]+)\s+(-?[0-9.]+) [\^v]\s} $line -> first]} {
      continue
    }
    if {$first ne "none" && $arrival eq "none" &&
        [regexp {^\s+(-?[0-9.]+)\s+arrival at} $line -> arrival]} {
      continue
    }
    if {$arrival ne "none" && $required eq "none" &&
        [regexp {^\s+(-?[0-9.]+)\s+required} $line -> required]} {
      continue
    }
    if {$required ne "none" && [regexp {^\s+(-?[0-9.]+)\s+slack} $line -> slack]} {
      break
    }
  }
  if {"none" in [list $start $end $first $arrival $required $slack]} {
    error "crossing $name: $path_file could not be read"
  }
  puts $summary [format "%-10s first %7s  arrival %7s  required %7s  slack %7s  %s -> %s" \
    $name $first $arrival $required $slack $start $end]
}
close $summary
