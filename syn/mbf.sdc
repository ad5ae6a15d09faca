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

# Moves the maximum delays of ports from clk to clk_unit. The minimum delays
# of inputs and outputs stay on the ideal edge of clk. clk_unit carries the
# slow corner's tree, and at the fast corner the same tree is less than half
# as long, so a minimum delay on clk_unit would give hold credit that no
# launch in the block gives. Hold across the ports between units is therefore
# timed from the ideal edge here and left to the assembled block.
set unit_budget_count 0

proc set_unit_budget {direction max_delay ports} {
  global unit_budget_count
  incr unit_budget_count
  if {$direction eq "input"} {
    unset_input_delay -clock clk -max $ports
    set_input_delay -clock clk_unit -max $max_delay -add_delay $ports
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

# Trigger waiting, from the intake count register of mbf_seq through a compare
# into the write check of mbf_regs. Both stage times were read from the units
# synthesized alone (make synth-crossings on each unit netlist), 1.169 and
# 1.465 ns, and the cycle is shared in proportion to them.
set trigger_in    6.80
set trigger_out   [expr {$unit_cycle - $trigger_in}]

if {[llength [get_ports -quiet o_trigger_waiting]] > 0} {
  # write check and transfer registers of mbf_regs
  set_unit_budget output $trigger_out [get_ports o_trigger_waiting]
}
if {[llength [get_ports -quiet i_trigger_waiting]] > 0} {
  # compare on the intake count register of mbf_seq
  set_unit_budget input $trigger_in [get_ports i_trigger_waiting]
}

# ADC valid, from the block's input port through the top's buffer tree into
# the sequencer. The port keeps 5.0 ns at the top. In the whole-block netlist
# the latest path reaches u_seq.head_r with 8.167 ns in all (setup included),
# of which the sequencer alone needs 2.169 ns, so the 5.998 ns before its
# port and its own stage share the cycle in proportion. mbf_cond, the other
# load of the port, keeps the top-level budget.
set adc_valid_in  11.25

if {[llength [get_ports -quiet i_adc_valid]] > 0 && [llength [get_ports -quiet o_trigger_waiting]] > 0} {
  # top-level input delay and the block's buffer tree
  set_unit_budget input $adc_valid_in [get_ports i_adc_valid]
}

# Setup event, from a register of mbf_delay into the event merge of mbf_lctx.
# mbf_lctx keeps the top-level budget of 5.0 ns on its event inputs, which it
# shares with three other units, so the delay engine's register has those
# 5.0 ns and mbf_lctx the rest of the cycle.
set setup_event_out [expr {$unit_cycle - $input_max}]

if {[llength [get_ports -quiet o_setup_event*]] > 0} {
  # event merge of mbf_lctx, which assumes 5.0 ns at its input
  set_unit_budget output $setup_event_out [get_ports o_setup_event*]
}

# Front activity, through three units: F0 from a register of mbf_delay, which
# arrives at mbf_apod at its top-level budget of 5.0 ns, the gate of
# mbf_apod to o_active, and the pairs in need of mbf_dbuf into its check
# registers. The two unit stages alone are 2.889 ns (i_front_valid to
# o_active) and 3.239 ns (i_active to check_cause_r, setup included), and the
# 4.197 ns left after the 5.0 ns would be shared in proportion. The layout
# estimate of mbf_apod alone needs 5.108 ns for its stage, so its share is
# raised to that with 0.1 ns of room and mbf_dbuf keeps 5.117 ns. The
# registers of mbf_apod reach o_active within 2.224 ns, well inside its share.
set active_apod   5.208
set active_in     [expr {$input_max + $active_apod}]
set active_out    [expr {$unit_cycle - $active_in}]
set apod_front    [expr {[llength [get_ports -quiet o_active_ahead*]] > 0}]
set dbuf_front    [expr {[llength [get_ports -quiet i_active_ahead*]] > 0}]

if {$apod_front} {
  # pairs in need and the check registers of mbf_dbuf
  set_unit_budget output $active_out [get_ports {o_active[*]}]
}
if {$dbuf_front} {
  # F0 at 5.0 ns and the gate of mbf_apod
  set_unit_budget input $active_in [get_ports {i_active[*]}]
}

# Front readiness, from registers of mbf_apod and mbf_dbuf through the AND of
# mbf_top into i_advance of the four front units. The receiving units keep
# the top-level budget of 5.0 ns on i_advance, so both readiness outputs and
# the AND must fit in those 5.0 ns. In the whole-block netlist the AND and the
# inverters that drive the kept enable copies take 0.622 ns after the OR of
# mbf_dbuf (0.552 ns after ready_r of mbf_apod), which gets 0.1 ns of room.
# mbf_dbuf alone needs 1.630 ns from its channel readiness to o_ready.
set ready_and     0.72
set ready_out     [expr {$unit_cycle - $input_max + $ready_and}]

if {$apod_front || $dbuf_front} {
  # AND of mbf_top, then the i_advance budget of the front units
  set_unit_budget output $ready_out [get_ports o_ready]
}

# ----------------------------------------------------------------------------
# Clock tree of a unit laid out alone
# ----------------------------------------------------------------------------
# Insertion delay of the unit's own clock tree, the latest arrival of clk at
# a register at the slow corner, in ns, at the channel count of
# pnr/units.mk. Each was measured by make pnr UNIT=<unit> with no latency
# for the unit, because the clock tree step builds toward a later latency
# than its own: mbf_regs on commit 3f7c967, before clk_unit, mbf_delay and
# mbf_apod on commit 5f644a3, and the others on commit 0bff332, each with its
# figure set to 0.
set unit_tree_latency {
  mbf_regs   2.040
  mbf_seq    0.628
  mbf_lctx   0.792
  mbf_dbuf   1.468
  mbf_rot    1.105
  mbf_delay  1.293
  mbf_apod   1.630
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
  } elseif {$unit_budget_count > 0} {
    error "mbf.sdc: no clock tree latency for $unit_design, which has budgets on clk_unit"
  }
}
