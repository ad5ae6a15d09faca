==========================================
Mindanao-BF Design Review Record
==========================================

1. Scope
========

Two reviews of the architecture plan, made from the requirements and the
plan alone, worked concrete cases through it and kept only the faults that a
failing case could show. Each fault, its severity, the change made and the
test or run that covers it are listed below. Test names are those of ``dv/tests.list``.

2. First review
===============

The first review covered ordinary operation, limits with errors and mode
changes, and the budgets.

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
     - ``tb_mbf_rot`` (phase error at 1, 2.5 and 15 MHz) and
       ``delay_accuracy`` (pointer and fraction). No single test
       measures both parts together.
   * - R1-3
     - A compounding group of eight firings. The plan promised one descriptor
       per trigger and one line per group, so the model, the RTL and software
       would count descriptors differently.
     - Medium
     - One descriptor per group, at its last member's position in firing
       order, holding the member count.
     - ``comp`` unit test; ``top_compound8`` fails at short member
       spacing (known issue)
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
     - ``comp`` unit test at R = 1 with the bank assertion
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

The second review read the corrected plan and the requirements. No case was
run before the fixes below were made.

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
     - ``seq`` unit test, ``formal_seq``; ``top_recurring_entry0``
       fails on a filter assertion (known issue)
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
