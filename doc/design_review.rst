==========================================
Mindanao-BF Design Review Record
==========================================

1. Scope
========

Two reviews of the architecture plan, made from the requirements and the
plan alone, worked concrete cases through it and kept only the faults that a
failing case could show. Each fault, its severity, the change made and the
test or run that covers it are listed below. Faults that tests, proofs and
mutants of the built block found later are listed in section 4 with their
fixes. Test names are those of
``dv/tests.list``, and proofs are the tasks of ``make formal`` named by
file and task (``seq/order`` is task ``order`` of ``dv/formal/seq/seq.sby``).

2. First review
===============

The first review covered ordinary operation, limits with errors and mode
changes, and the budgets. Its findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1-1
     - A tap line, or a line that bypasses the compounding memory, follows a
       beam line at the shortest firing interval. Its short path lets its beats
       reach the DMA while the beam line's tail is still in the filter, so the
       two lines interleave and both descriptors report complete.
     - Serious
     - Every path from the window to the DMA has one fixed latency, with the
       tap and bypass paths delayed to match. The DMA input asserts that line
       sequence numbers never decrease.
     - ``top_tap_after_beam``, ``top_compound_then_tap`` (beat for
       beat)
   * - R1-2
     - The fraction is applied only as a phase. A 10-bit phase adds 0.0125
       sample at 2.5 MHz and 0.031 sample at 1 MHz to a budget that was
       already spent, so the 1/32-sample target fails.
     - Serious
     - At least 13 bits of full-circle phase, with the product omega f kept
       unrounded before the rotation. The budget is 1/64 + 3/256 + 1/256.
     - ``rot`` unit test (phase error at 1, 2.5 and 15 MHz) and
       ``delay_accuracy`` (pointer and fraction). No single test
       measures both parts together.
   * - R1-3
     - A compounding group of eight firings. The plan promised one descriptor
       per trigger and one line per group, so the model, the RTL and software
       would count descriptors differently.
     - Medium
     - One descriptor per group, at its last member's position in firing
       order, holding the member count.
     - ``comp`` unit test, ``top_compound8``, ``rel_drops_config`` and the
       other ``rel_drops_*`` cases
   * - R1-4
     - One trigger is missed, or the block is reset while the transmitter runs
       on. Every later descriptor check mismatches, the walk advances with the
       error and all later firings are dropped.
     - Serious
     - A trigger that carries entry 0's descriptor restarts the walk at entry
       0 and is accepted. The walk position can be set while the block is
       disabled.
     - ``seq`` unit test, ``top_walk_restart``
   * - R1-5
     - A swap at the next frame while lines are queued. A firing checked
       against bank A at its trigger is set up later from bank B and is built
       with the wrong steering but reported complete.
     - Serious
     - Every table bank is captured when the trigger is accepted and travels
       with the line.
     - ``seq`` unit test, ``top_swap_queued``
   * - R1-6
     - The frame ring wraps. A slot is rewritten while its descriptor still
       shows the old line as complete, and software copies a torn line.
     - Serious
     - An in-progress descriptor with the new sequence number is written and
       acknowledged before the line's first data burst.
     - ``dma`` unit test, ``top_ring4`` (scoreboard torn-slot
       check)
   * - R1-7
     - Four parallel beams half a pitch apart start at 2 mm on a 0.3 mm linear
       probe. An edge element far outside the aperture leaves the 16-sample
       window and every multi-line line is dropped. A steered plane wave in
       the near field drops on a fraction below -1 the same way.
     - Serious
     - Window, delay and overrun errors count only for channel and beam pairs
       with a nonzero weight in the current or the next zone. Other pairs are
       clamped.
     - ``dbuf`` unit test, ``top_near_field``, ``top_window_drop``
   * - R1-8
     - Compounding at R = 1 with front holds. A write-back three cycles after
       the read meets a read in the same single-port bank and a sample is lost
       without a flag.
     - Serious
     - The write-back follows the read by one cycle, so no bank sees two
       accesses in one cycle.
     - ``comp`` unit test at R = 1 with the bank assertion, ``comp/sum``
       (bank reads and sums, bounded at 10 cycles)
   * - R1-9
     - A plane wave at 15 degrees over 8,192 samples arrives faster than one
       output sample per cycle consumes it. The front lags by about 140 cycles
       and back-to-back firings build a backlog until the ring overruns.
     - Serious
     - Superseded by R2-2: a programmable depth step lets a tilted line
       advance one sample per output sample. The firing-interval rule and its
       status bit remain.
     - ``top_latency_plane`` (see R2-2)
   * - R1-10
     - Firings exactly one line length apart with a 16-cycle line switch add
       16 cycles of lag per line and overrun the ring within about 120 lines.
     - Serious
     - A firing interval of at least the line length plus 16 cycles, with a
       status bit for early triggers. The throughput scenario fires at the
       acquisition time of a focused line.
     - ``top_throughput``
   * - R1-11
     - Four beams at R = 1 need 128 bits per cycle against about 90 available
       on AXI, so every such line overflows, and 128 FIR multipliers serve only
       that mode.
     - Serious
     - More than two beams at R = 1 is a configuration error. The FIR has 128
       multipliers shared across beams.
     - ``bfilt`` unit test, ``top_full_rate``
   * - R1-12
     - A convex probe of 60 mm radius at 1,400 m/s with a 45-degree line.
       Micrometre rounding of element positions alone gives 0.032 sample.
     - Serious
     - Element positions in units of 1/64 um, 24-bit signed.
     - ``delay_accuracy``, ``e2e_convex_2m5_c1400_45deg``

3. Second review
================

The second review read the corrected plan and the requirements. Its
findings are listed below. No case was run before the fixes were made.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A line compounds three firings and software requests a filter-table
       swap at the next line after the first member. The later members use
       the new NCO profile, the accumulator adds IQ of unrelated phase and the
       line is reported complete. The old bank's last user is a member that
       writes no descriptor, so the bank is never released.
     - Serious
     - A line-boundary swap takes effect only at an uncompounded line or the
       first member of a group. A group's banks are held until its single
       descriptor is written or the group is abandoned.
     - ``seq`` unit test, ``top_swap_in_group``
   * - R2-2
     - A 20,000-sample line with a plane wave at 15 degrees advances 0.983
       sample of delay per output sample. The front lags 341 cycles at the
       line's end, so the last beat is about 400 cycles after its last sample.
       At 40 degrees the lag passes the 2,048-sample ring and every line
       overruns.
     - Serious
     - The depth step is programmable per line (Q0.14, 1/2 to just below 1).
       A tilted line uses 1/(1 + cos(alpha - theta)) of its fastest beam, so
       its delay advances one sample per output sample. Compounding groups
       share the step of their least tilted firing.
     - ``delay`` unit test (plane and diverging lines),
       ``top_latency_plane`` at 0, 10 and 15 degrees
   * - R2-3
     - A frame expects transmit descriptors 0, 1, 0, 2 and one trigger is
       missed. The restart rule accepts every 0, the walk never lines up with
       1 or 2 again and half of all lines are lost for good.
     - Serious
     - A firing checked against an entry other than entry 0 that expects
       entry 0's descriptor is dropped as a configuration error, so such a
       table fails at once and visibly. Repeated transmit settings use a
       second descriptor index.
     - ``seq`` unit test, ``formal_seq``, ``top_recurring_entry0``
   * - R2-4
     - A faulty transmit sequencer triggers every 1,000 cycles while the
       firing queue is full. Every rejected trigger needs an ordered drop
       descriptor, and no finite queue can hold them.
     - Serious
     - The sequencer keeps a saturating count of each run of rejected
       triggers, with the first one's timestamp and table index, in the
       newest queued line's context. The DMA writes one BUSY descriptor for
       the run right after that line's descriptor.
     - ``seq`` and ``dma`` unit tests, ``top_busy_storm``
   * - R2-5
     - Slot 5 holds a complete line and is reused. The in-progress
       descriptor write gets an error response, so memory keeps the old
       complete descriptor while new data overwrites the slot.
     - Serious
     - An error response on the in-progress descriptor stops the line. No
       data is sent, its beats are discarded and its final descriptor is
       written as an AXI drop.
     - ``dma`` unit test, ``top_inprogress_error``

4. Faults found in the built block
==================================

The faults below were found by tests, proofs and mutants of the built block
after both reviews. Each row gives the case that failed, the change and the
tests that now cover it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 9 28 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-1
     - A drop token takes the place of the first member of a compounding
       group. It gets its own descriptor and the rest of the group a
       COMPOUND drop, so the group yields two descriptors.
     - Serious
     - Every line and token carries its group place in its context. The
       accumulator groups items by place, and the group's one descriptor is
       a COMPOUND drop whenever any place was taken by a token or a dropped
       line, whatever the cause and the place.
     - ``comp`` unit test (places), ``rel_drops_config``,
       ``rel_drops_sequence``, ``rel_drops_adc``, ``rel_drops_overrun``,
       ``rel_drops_window``, ``rel_drops_delay``
   * - B-2
     - A BUSY run is counted in the context of a group member that the
       accumulator absorbs. The tag is released without a descriptor, so
       the run's BUSY descriptor is never written.
     - Serious
     - A line that continues the group takes the run over. The runs of a
       group are written as one BUSY descriptor right after the group's
       descriptor, and a BUSY reject that takes a place drops the group.
     - ``seq`` and ``comp`` unit tests, ``rel_busy_group``,
       ``rel_drops_busy``
   * - B-3
     - Triggers closer than three cycles apart fill the intake and are lost
       without a descriptor.
     - Serious
     - The sequencer decides one trigger per cycle from a prefetched entry.
       The case of all 16 tags held by lines past the firing queue is
       row B-11.
     - ``seq`` unit test, ``formal_seq``, the bounded check ``seq/burst``
       (8 cycles), the proof ``seq/drained`` (walk settings changed only
       with the intake drained), ``rel_bursts_mid_1``, ``rel_bursts_full_1``
   * - B-4
     - A line whose delay runs two or more samples ahead of its pointer,
       because its depth step is too large, has its fraction clamped and is
       reported complete with delays off by whole samples.
     - Serious
     - A fraction above the applied range on a weighted pair raises DELAY
       and drops the line, as one below it does.
     - ``delay`` unit test, ``rel_delay_steps``, ``rel_drops_delay``
   * - B-5
     - A token in the last member place of a group. The bit-true model
       writes COMPOUND, the design the token's own cause.
     - Medium
     - The group rule of B-1 covers the last place too, in the
       specification, the model and the design.
     - ``rel_last_token``
   * - B-6
     - A line switch costs up to 23 cycles when setup sends its channels out
       of order while the front is idle.
     - Medium
     - Setup sends channels in order, which an assertion checks, and an
       assertion at the top level bounds the cycles lost at every switch to
       16 in every test.
     - Every top-level test (``a_line_switch``), ``top_short_lines``
   * - B-7
     - Software traffic to the tables lengthens line setup past its budget
       of 128 cycles.
     - Medium
     - Hardware reads already took the table ports first. A write to word 0
       of the walk entry now waits while setup reads the line table, and
       the APB wait states are bounded as the interface specification
       states.
     - ``regs`` unit test, ``rel_interval_scan``
   * - B-8
     - Lines shorter than about 125 samples leave the front idle, because
       the next setup starts only after the current line's first sample.
     - Medium
     - The firing-interval rule is max(L + 16, 144) cycles, and the early
       flag follows it.
     - ``top_short_lines``, ``rel_short_lines``
   * - B-9
     - After an error response on a line's data, the DMA could issue one
       more burst of that line in the next cycle.
     - Serious
     - The burst request is gated by the line's error bit.
     - Proof ``dma/data``, ``formal_dma``, ``dma`` unit test
   * - B-10
     - The distance tracker's assertions fired at the first clock edge from
       a random start state, before reset had cleared the control inputs.
     - Low
     - The tracker and the pair take the block reset for their assertions.
     - ``delay`` unit test from random start state
   * - B-11
     - A trigger rejected as BUSY while all 16 tags are held by lines past
       the firing queue finds no queued context to count it and is lost
       without a descriptor.
     - Serious
     - The sequencer keeps a BUSY run of its own and queues it as a run
       item with cause BUSY as soon as a tag is free, ahead of the next
       decision, so every trigger of an enabled block is in exactly one
       descriptor.
     - ``seq`` unit test, the proof ``seq/order``, the bounded check
       ``seq/burst``, ``top_storm_tags``, ``top_storm_tags_drain``,
       ``rel_storm_tags``, ``rel_storm_tags_token``
   * - B-12
     - A trigger in every cycle keeps the sequencer's walk reads ahead of
       line setup on the line-table port, so setup runs past its budget
       of 128 cycles while the budget assertion counts only granted
       cycles.
     - Serious
     - Setup reads take the line table ahead of the sequencer. The intake
       holds 20 triggers, and a trigger that finds it full extends a BUSY
       run without a walk step. The setup assertion counts every cycle.
     - ``seq`` and ``delay`` unit tests, ``top_storm_sustained``
   * - B-13
     - During a storm the sequencer asks for the line table in every
       cycle, so a register write to the table waits for the whole storm
       against the bound of the interface specification.
     - Medium
     - The sequencer pauses for a register access that has waited four
       cycles. Line-table waits are at most 20 for a write and 22 for a
       read.
     - ``regs`` unit test, ``top_storm_walk_write``
   * - B-14
     - A BUSY reject decided in the cycle before an allocation never
       reaches the context of the line that carries its run, so one
       trigger is missing from the descriptors at every line taken during
       a storm.
     - Serious
     - The run offered to the context store includes the reject of the
       same cycle.
     - ``top_storm_sustained``, ``top_storm_tags_drain``
   * - B-15
     - In a build with fewer than 64 channels, lane-map words past the
       channel count read as unknown.
     - Low
     - Bytes of channels past the count read as zero and ignore writes,
       and so do their dead-mask bits.
     - ``regs_ch8`` unit test
   * - B-16
     - The reset port reaches logic in combinational terms, so the worst
       paths of the block start at the port and cross the delay engine,
       the register file and the sequencer in one cycle.
     - Medium
     - The reset enters through a register per unit, and no logic uses it
       in a combinational term. The reset port is timed like any other
       input.
     - ``top_reg_reset``, ``top_apb_after_reset``, ``top_reset_mid``,
       ``top_reset_axi_burst``, ``top_random_1`` to ``top_random_4``
   * - B-17
     - The line-table word leaves its SRAM macro late in the cycle and
       passes the register file's bank select, the sequencer's decision
       and the write of the line context in the same cycle, which misses
       64 MHz in whole-block synthesis and in the layout of the register
       file.
     - Serious
     - Word 0 of both banks is registered after the bank select and the
       write merge, and the sequencer reads two walk entries ahead, so
       decisions still follow one per cycle. Every word 0 write is
       reported with its index, and the decision waits after a restart, a
       walk-position write and a line setup are specified.
     - ``seq`` and ``regs`` unit tests, ``formal_seq``, ``top_trig_*``,
       ``top_storm_*``, ``rel_storm_tags``
   * - B-18
     - A reset of the block alone while write responses are owed: the
       DMA takes the owed responses as responses to nothing, its
       response count underflows, a free tag is released and no later
       line gets a descriptor.
     - Serious
     - The AXI slave is reset with the block, as AXI4 requires. A
       response that arrives with no transaction outstanding is accepted
       and dropped.
     - ``dma`` unit test, ``top_reset_stale_response``,
       ``min_reset_stale_response``
   * - B-19
     - A line that meets DELAY and a delay-buffer cause, or a compounding
       group that passes its slot end, was given different causes by the
       two runners of the bit-true model, and the specification gave no
       order.
     - Medium
     - The interface specification gives the order of drop causes, and
       both runners take it from one function.
     - ``rel_cause_order``, ``rel_slot_end``
   * - B-20
     - A reset of the block with every table kept. The reset clears the
       geometry scale word of both banks, although the interface
       specification leaves table contents unreset, so the lines fired
       after it are complete but focused wrongly.
     - Serious
     - The scale words are table data and, like the flop tables, have no
       reset.
     - ``regs`` unit test (scale read back and exported after a reset),
       ``top_reset_tables_kept``, ``min_reset_tables_kept``,
       ``top_rules_reset_kept``, ``min_rules_reset_kept``
   * - B-21
     - A reset of the block with every table kept. The walk decides on a
       copy of word 0 of entry 0 that the reset cleared, so the restart rule
       never fires and every trigger becomes a SEQUENCE token until that
       word is written again.
     - Serious
     - The copy of word 0 of entry 0 in the register file has no reset, so
       it holds what the line-table memory holds.
     - ``regs`` unit test (copy compared with the table in every cycle after
       a reset), ``top_reset_walk_kept``, ``min_reset_walk_kept``,
       ``top_rules_reset_kept``, ``min_rules_reset_kept``
   * - B-22
     - A trigger taken while ``i_adc_valid`` is low, after the first cycle
       of a gap, is stamped with the first sample after the gap, and its
       line is complete instead of an ADC drop. A second trigger in the same
       gap takes the same timestamp and ends as a WINDOW drop.
     - Serious
     - The interface specification counts the trigger's own cycle as part
       of the gap and stamps the trigger with the index of the next sample
       (section 4.6). The sequencer gives a trigger in a gap the gap count of
       the last valid cycle, or one below the reset count before the first
       valid sample, so its line is an ADC drop. The delay buffer restarts
       its windows for every new preload, also one with the timestamp of the
       line ahead.
     - ``top_adc_gap_trigger``, ``top_adc_gap``, ``min_adc_gap``, ``seq``
       and ``seq_min`` unit tests (gap positions),
       ``top_rules_gap_triggers``, ``min_rules_gap_triggers``
   * - B-23
     - A line whose weighted pair is more than 15 samples above its window
       base from its first beat on, fired right after a line that lost
       samples to an overrun, reads the clamped window entry 15 with the
       previous line's lost flag and is dropped as OVERRUN instead of
       WINDOW. The overrange count of such a line takes the previous line's
       overrange flags in the same way.
     - Medium
     - Window entries 15 and 16 of each channel carry neither flag until the
       line has loaded them. The gate is formed from the registered fill
       ahead of the beam multiplexer, so the selection path is unchanged.
       The channel asserts that a clamped read with a flag reads a loaded
       entry. Row B-32 replaces this fix.
     - ``dbuf`` unit test (scenario ``clamp``, a clamped pair read right
       after an overrun line and after a line of overrange samples),
       ``top_random_43``, ``min_random_86``
   * - B-24
     - A line whose ``aperture_start`` exceeds 128, so that its aperture
       reaches elements 192 to 255, is set up from geometry words that
       cannot be written and is written complete.
     - Serious
     - The interface specification drops such a line with CONFIG at its
       setup (sections 6.3 and 8). The delay engine checks the start on the
       registered word 1 in its decode cycle, reports CONFIG on an event port
       of its own and runs the line as a token without geometry reads.
     - ``top_aperture_edge``, ``min_aperture_edge``, ``top_rules_aperture``,
       ``min_rules_aperture``
   * - B-25
     - A write of ``WALK_POS`` or ``FRAME_LEN`` after a disable, while
       triggers still wait in the intake, is taken, so a waiting trigger is
       decided at the written position and the words held ahead are lost.
     - Medium
     - The interface specification refuses such a write with PSLVERR while
       any trigger waits (case E3, section 6.1). The sequencer flags a
       non-empty intake from its count register, and the register file
       refuses the write when the flag is set in its setup cycle.
     - ``regs`` unit test (refused, then taken once the flag falls),
       the assertion ``a_walk_write_idle``, ``top_trig_walk_drain``,
       ``top_rules_walk_pos_waiting``, ``min_rules_walk_pos_waiting``,
       ``top_rules_frame_len_waiting``, ``min_rules_frame_len_waiting``
   * - B-26
     - A group item of three samples broken off one cycle after its last
       beat. Its held write-back to a parity bank is written three cycles
       later, after the group ended, where the datapath specification
       (section 9.2) discards it. Only the closing line of another group
       can break a group off with a read in that cycle, and such a line is
       a COMPOUND drop whose sums are never output. The late write lands
       before the next group's first member writes that sample, so no data
       was corrupted in any case run.
     - Serious
     - The item that breaks the group off marks the beat that moves to the
       write-back stage with the drop token as ended. A write-back of an
       ended beat that meets a read in its bank is not held and is lost to
       the read. The mark is carried in a pipeline register, so no path is
       longer.
     - ``comp`` unit test (late_writeback, and a check that no held
       write-back drains after its group ended), ``formal_comp_owned``,
       the bounded check ``comp/owned`` (10 cycles)
   * - B-27
     - The build without options misses 64 MHz by the layout estimate of
       synthesis (-1.69 ns). The delay engine forms the scaled beam
       directions from the line entry at its far end in one cycle, and
       once that path is registered the aperture reciprocal's digit
       accumulation and the beam constants' dot-product sum are the
       latest.
     - Medium
     - The step and directions are copied at the start of the beam
       constants and multiplied as registered piece products. The
       reciprocal's Newton products are formed from registered piece
       products over three stages, and the dot product is summed in three
       fields of short terms. No cycle at any port changed. The clock is
       still missed after these two attempts (README, section 6).
     - ``delay``, ``delay_accuracy``, ``delay_accuracy_applied``,
       ``apod``, the assertions ``a_scaled_before_use``,
       ``a_product_ready`` and ``a_dot_product``, ``make synth-min`` and
       ``make synth``
   * - B-28
     - A line across which exactly 256 ADC gaps begin (or any multiple of
       256) is written complete on a time base that lacks those gaps,
       because the gap count that the line carries is 8 bits wide.
     - Serious
     - The count is 21 bits wide, set from the longest span between a
       trigger and the last sample its line can take (1,122,304 samples),
       so it cannot wrap within a line. An assertion checks that span at
       every last beat. A line is dropped with ADC when the ADC valid is
       low in any cycle from its trigger to the cycle before its last
       output sample.
     - ``rel_gap_count_256``, ``rel_gap_count_257``,
       ``min_rel_gap_count_256``, ``min_rel_gap_count_257``, the ``seq``
       and ``cond`` unit tests (256 and 257 gaps), ``a_line_span``
   * - B-29
     - The block is enabled again while the DMA still owes descriptors of
       the earlier run. Numbering returns to 0 and a final descriptor of
       the earlier run lands on the in-progress descriptor of slot 0 of
       the new run. Ring settings rewritten while disabled also move the
       earlier run's late writes into the new ring.
     - Serious
     - Numbering returns to 0 only when nothing is owed at the first item
       of the new run. Otherwise the run continues the numbering and sets
       the event RESTART_SKIPPED (EVENTS bit 18). The DMA keeps its own
       copy of the ring settings and takes the registers only at a
       restart.
     - ``top_enable_owed_1`` to ``_3``, ``min_enable_owed_1`` and
       ``_2``, ``dma`` unit test, ``a_restart_nothing_owed``,
       ``a_no_old_desc_after_restart``, ``a_settings_held``
   * - B-30
     - An APB write, or an AXI write response, that completes at the edge
       after the one at which the reset port is first sampled low is lost,
       because the handshake outputs still hold their values of normal
       operation in that cycle.
     - Serious
     - ``o_pready``, ``o_pslverr``, ``o_prdata``, ``o_awvalid``,
       ``o_wvalid``, ``o_bready`` and ``o_irq`` are gated in the cycle that
       starts at that edge, each by its own copy of the reset register.
     - ``top_reset_edge_apb``, ``top_reset_edge_axi``,
       ``min_reset_edge_apb``, ``min_reset_edge_axi``,
       ``a_ports_quiet_in_reset`` and the testbench's ``a_quiet_in_reset``
   * - B-31
     - The unit testbenches of the delay buffer and the aperture engine
       build a readiness formed in the cycle of use, which no shipped build
       has, so the registered readiness that both builds use has no unit
       test.
     - Medium
     - The parameter is removed. Both unit testbenches model a front that
       announces each beat a cycle ahead and drive the shipped form. The
       readiness of the current cycle stays only as the reference of the
       assertions.
     - ``dbuf``, ``apod``, ``a_ready_ahead``
   * - B-32
     - A clamped window read (a weighted pair more than 15 samples above
       its base) reports the flags of the sample at base + 15 once the
       line has loaded that entry and none before, so the cause (WINDOW or
       OVERRUN) and the overrange count depend on load timing that the
       bit-true model cannot see. The overrange count of such a line was
       44 to 51 too high in the unit test.
     - Medium
     - A clamped pair raises WINDOW and nothing else. It never reports the
       lost or overrange flag of its sample, loaded or not. This replaces
       the fix of row B-23.
     - ``rel_window_clamp``, ``min_rel_window_clamp``, ``dbuf`` unit test
       (scenario ``clamp_flags``), ``a_clamp_no_flags``
   * - B-33
     - The proofs of the line context store run with six event sources
       while ``mbf_top`` gives it seven, whose overrange sum is one bit
       wider. The unbounded proof of spaced triggers took up to 462 s,
       past the 5 minutes set for a job. Seven ports between units have no
       budgets of their own, so a unit laid out alone times them with the
       top-level 5.0 ns.
     - Low
     - The context store is proved at seven sources. The spaced-trigger
       task is proved by k-induction at depth 6 with three lemmas and
       every property of the harness. The seven ports have budgets in
       ``syn/mbf.sdc`` by the rule of the other pairs.
     - ``lctx/own``, ``lctx/status``, ``lctx/ctx``, ``lctx/cfg``,
       ``seq/spaced``, ``formal_lctx``, ``formal_seq``, ``make
       synth-unit``
   * - B-34
     - The sequencer, the aperture engine and the register file hold more
       than 600 lines of logic each, RTL files differ from the formatter's
       output, and the RAM wrappers carry no assertions.
     - Low
     - The three units are split along their own sub-functions with no
       cycle changed at their ports. Every RTL file is kept as the
       formatter writes it with committed options, and ``make lint``
       checks it. The RAM wrappers assert the address range, known
       controls and their port rules.
     - ``seq``, ``apod``, ``regs``, ``ram`` and the top-level tests,
       mutants M03, M12, M23, M27 and M39, ``make lint``
   * - B-35
     - A reset one edge long in mid-traffic makes assertions of the register
       file, the DMA, the delay engine's setup and the delay buffer fire,
       while every check at the ports passes. They were disabled only while
       the reset register is low, so they judged the cycle that starts at
       the first reset edge, in which the port gates hold the handshake
       outputs low, and the delay buffer's step check compared with a copy
       of the base from before the reset.
     - Low
     - The checks also leave out the cycle after a sampled reset, and the
       step check skips the edge that follows a reset edge. No logic
       changed, and the checks are unchanged in normal operation.
     - ``top_reset_edge_apb_1``, ``top_reset_edge_axi_1``,
       ``min_reset_edge_apb_1``, ``min_reset_edge_axi_1``
   * - B-36
     - A reset sampled low at one edge after power-up from random state, then
       300 idle cycles. The CIC's range check fires at the second edge after
       the reset edge in some start states, because its ``$past`` strobe
       comes from the cycle before reset acted and the compared registers,
       which reset does not clear, loaded on that strobe. The same kind of
       attempt at the first edge after a one-edge reset makes the tap delay's
       valid check, the delay engine's F0 hold check, the sequencer queue's
       request check and the reciprocal's run check fire in mid-traffic.
     - Low
     - The CIC's range check requires the unit's reset to be high in the
       cycle of its ``$past`` strobe. The other four checks require it to be
       high in the cycle that starts their attempt. No logic changed, and the
       checks are unchanged in normal operation.
     - ``top_reset_one_edge_idle_1`` to ``_8`` and
       ``min_reset_one_edge_idle_1`` to ``_8`` (the CIC check),
       ``top_reset_edge_apb_1``, ``top_reset_edge_axi_1``,
       ``min_reset_edge_apb_1`` and ``min_reset_edge_axi_1`` (one-edge
       resets in mid-traffic)
   * - B-37
     - A plane-wave line whose two beams point up and down from the array,
       so that every pair of one beam lies 32,768 or more samples above the
       window base. The delay buffer's base check read the 16-bit distance
       from the base as signed and fired in every channel, although the
       window compare of the logic is unsigned and drops the line with
       WINDOW as specified.
     - Low
     - The check compares the base with each pointer as unsigned values. No
       other check or logic reads a pointer difference as signed where the
       full range is legal.
     - ``top_window_far_pair_32k``, ``top_window_far_pair_16k``, ``dbuf``
       (scenario ``high_pair``)
   * - B-38
     - A unit whose output on ``clk_unit`` misses its budget while every path
       on ``clk`` meets the clock. The layout sign-off read only the first
       path group of the timer's report, so the ports between units were
       never judged, and the unit passed.
     - Serious
     - The sign-off takes the least slack over the worst path of every path
       group at each corner, and ``pnr/report.py`` fails a unit whose least
       corner figure is not the timer's worst slack over the design.
     - ``make pnr`` (``pnr/README.rst`` section 6)
   * - B-39
     - Hold of ``i_sample`` of ``mbf_rot`` at the fast corner. The input's
       minimum delay was on ``clk_unit``, whose latency is the slow corner's
       tree (1.105 ns), while the unit's tree at the fast corner reaches its
       registers at about 0.5 ns, so the path got about 0.6 ns of hold
       credit that no launch in the block gives. The inputs between units
       of ``mbf_dbuf``, ``mbf_seq`` and ``mbf_lctx`` had the same credit.
     - Serious
     - Input minimum delays stay on the ideal edge of ``clk``, as output
       minimum delays do. Hold between units in the assembled block is not
       checked, because the block is not laid out whole (``README.rst``
       section 6).
     - ``make pnr`` (``pnr/README.rst`` section 6)
   * - B-40
     - The reset paths of a unit laid out alone. The flow sources its hooks
       inside a procedure, so the reset sources that the floorplan's first
       hook kept were gone when the second hook was to take the false path
       back. The false path from ``i_rst_n`` stayed through sign-off in
       every layout, and in the layout of ``mbf_bfilt`` the reset paths
       missed hold by 0.519 ns at the slow corner.
     - Serious
     - The sources are kept in a global variable, and the second hook stops
       the step without them. The sign-off counts every timing exception,
       port without a minimum or maximum delay, unclocked register and
       unconstrained endpoint, and fails the unit on any.
     - ``make pnr`` (``pnr/README.rst`` section 6)
   * - B-41
     - ``make pnr`` over every unit, where the make of one unit stops before
       it can note its miss, and a path whose slack the timer prints as
       -0.000 ns. The first passed because the errors of the inner make are
       ignored so that every unit runs, and the second because the summary
       compared the printed figure with 0.
     - Medium
     - Every unit needs a summary of the run that reads pass, and a path
       that the timer marks as violated fails the unit.
     - ``make pnr`` (``pnr/README.rst`` section 6)
   * - B-42
     - ``make pnr`` on an idle host of 8 cores. The flat check of the routed
       ``mbf_bfilt`` (459,521 cells) ended without an answer at its budget
       of 3,600 s, with 7 compare points of the FIR's first adder stage
       undecided, so the unit and the target failed.
     - Serious
     - ``mbf_bfilt`` keeps ``mbf_fir`` as a module through layout, and the
       routed netlist is proved in parts with the cores of the layout.
     - ``make pnr`` (``pnr/README.rst`` section 6)
