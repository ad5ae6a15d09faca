# ============================================================================
# mbf.sdc : timing constraints of mbf_top and its units
# ============================================================================

set clock_period   15.625
set clock_margin    0.3
set input_max       5.0
set input_min       0.5
set output_max      5.0
set output_min      0.5

create_clock -name clk -period $clock_period [get_ports i_clk]

# Budgets between two units count from the clock at the registers, which the
# units share in the block, so they go on a virtual clock of the same period
create_clock -name clk_unit -period $clock_period
set_clock_uncertainty $clock_margin [get_clocks {clk clk_unit}]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every input but the clock is data, the reset included, so the same file
# constrains the top and each unit synthesized alone
set_input_delay  -clock clk -max $input_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $input_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# ----------------------------------------------------------------------------
# Internal ports
# ----------------------------------------------------------------------------
# A unit synthesized or laid out alone keeps the budget of the top-level ports
# on every port but those below, which face another unit in mbf_top. The two
# budgets of one boundary add up to at most the period less the clock margin,
# and the margin covers the skew between the clock trees of the two units.
# Each block below says how its split was chosen. Each budget applies only
# where the ports of its unit exist.
set unit_cycle [expr {$clock_period - $clock_margin}]

# Moves the maximum delays of ports from clk to clk_unit. An input also takes
# its minimum delay from clk_unit. The minimum delay of an output stays on the
# ideal edge of clk, because clk_unit carries the slow corner's tree, and at
# the fast corner it would ask for hold buffers that the output's setup budget
# cannot pay for.
proc set_unit_budget {direction max_delay ports} {
  global input_min
  if {$direction eq "input"} {
    unset_input_delay -clock clk $ports
    set_input_delay -clock clk_unit -max $max_delay $ports
    set_input_delay -clock clk_unit -min $input_min $ports
  } else {
    unset_output_delay -clock clk -max $ports
    set_output_delay -clock clk_unit -max $max_delay -add_delay $ports
  }
}

# Line-table word 0, registered in mbf_regs, through the sequencer's decision
# to the line context store and back to the register file's bank state. Each
# unit gets its stage time of that path in the whole-block netlist of make
# synth, and the spare of the path is shared in proportion to those times
# (syn/README.rst section 3.3). A share below the port path that the unit's
# layout alone measured is raised to it with 0.1 ns of room, and the
# sequencer gives up the difference.
set lt_word_in    0.45
set lt_word_out   [expr {$unit_cycle - $lt_word_in}]
set alloc_out     2.95
set alloc_in      [expr {$unit_cycle - $alloc_out}]
set swap_out      4.18
set swap_in       [expr {$unit_cycle - $swap_out}]

if {[llength [get_ports -quiet o_seq_lt_rdata*]] > 0} {
  # register of mbf_regs, the rest is the sequencer's decision
  set_unit_budget output $lt_word_out [get_ports o_seq_lt_rdata*]
}
if {[llength [get_ports -quiet i_seq_lt_rdata*]] > 0} {
  # arrives from a register of mbf_regs
  set_unit_budget input $lt_word_in [get_ports i_seq_lt_rdata*]
}
if {[llength [get_ports -quiet o_alloc_ctx*]] > 0} {
  # decided from the line-table word, then written into the line context
  set_unit_budget output $alloc_out [get_ports {o_alloc o_alloc_ctx*}]
}
if {[llength [get_ports -quiet i_alloc_ctx*]] > 0} {
  # arrives after the sequencer's decision on the registered word
  set_unit_budget input $alloc_in [get_ports {i_alloc i_alloc_ctx*}]
}
if {[llength [get_ports -quiet o_swap_apply*]] > 0} {
  # decided from the line-table word, then taken into the bank state
  set_unit_budget output $swap_out [get_ports o_swap_apply*]
}
if {[llength [get_ports -quiet i_swap_apply*]] > 0} {
  # arrives after the sequencer's decision on the registered word
  set_unit_budget input $swap_in [get_ports i_swap_apply*]
}

# Delayed sample, from a register of mbf_dbuf straight into a register at the
# input of mbf_rot. The cycle is shared in proportion to the two stage times,
# the launching register with its net and the setup of the capturing one.
set sample_in     8.58
set sample_out    [expr {$unit_cycle - $sample_in}]
set dbuf_sample   [expr {[llength [get_ports -quiet o_sample*]] > 0 && [llength [get_ports -quiet i_next_ptr*]] > 0}]
set rot_sample    [expr {[llength [get_ports -quiet i_sample*]] > 0 && [llength [get_ports -quiet i_front_depth*]] > 0}]

if {$dbuf_sample} {
  # input register of a rotation lane
  set_unit_budget output $sample_out [get_ports o_sample*]
}
if {$rot_sample} {
  # output register of the delay buffer and the wire across
  set_unit_budget input $sample_in [get_ports i_sample*]
}

# ----------------------------------------------------------------------------
# Clock tree of a unit laid out alone
# ----------------------------------------------------------------------------
# Insertion delay of the unit's own clock tree, the latest arrival of clk at
# a register at the slow corner, in ns, at the channel count of
# pnr/units.mk. Each was measured by make pnr UNIT=<unit> with no latency
# for the unit, because the clock tree step builds toward a later latency
# than its own: mbf_regs on commit 3f7c967, before clk_unit, and the others
# on commit 0bff332 with their figures set to 0.
set unit_tree_latency {
  mbf_regs   2.040
  mbf_seq    0.628
  mbf_lctx   0.792
  mbf_dbuf   1.468
  mbf_rot    1.105
}

# Layout only. Synthesis counts clk_unit from the edge at the registers as it
# is, and a latency would replace its estimate of the clock tree. The source
# latency of clk_unit outlasts the clock tree, where the real clock becomes
# propagated, and the same figure stands in for the real clock's tree until
# then. A unit with a budget on clk_unit but no figure stops the layout.
if {[llength [info commands ord::get_db_block]] > 0} {
  set unit_design [[ord::get_db_block] getName]
  if {[dict exists $unit_tree_latency $unit_design]} {
    set unit_latency [dict get $unit_tree_latency $unit_design]
    set_clock_latency $unit_latency [get_clocks clk]
    set_clock_latency -source $unit_latency [get_clocks clk_unit]
  } elseif {$dbuf_sample || $rot_sample || [llength [get_ports -quiet {o_seq_lt_rdata* i_seq_lt_rdata* o_alloc i_alloc o_swap_apply* i_swap_apply*}]] > 0} {
    error "mbf.sdc: no clock tree latency for $unit_design, which has budgets on clk_unit"
  }
}
