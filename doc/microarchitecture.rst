=====================================
Mindanao-BF Microarchitecture
=====================================

1. Design
=========

The block is divided into the units below. Each unit is a module with the
``mbf_`` prefix, some with submodules of their own, and ``mbf_top`` connects
them by name. The compounding accumulator is built only with
``HAS_COMPOUND`` and the tap delay only with ``HAS_TAP``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Module
     - Unit
     - Function
   * - ``mbf_reset``
     - Reset registers
     - One registered copy of the reset for every unit, so reset takes
       effect one cycle after the port is sampled low, and one for each
       handshake output of the ports
   * - ``mbf_regs``
     - Registers and tables
     - APB4 slave, control and status, interrupt, both banks of the line,
       geometry, apodization and filter tables, bank tracking. Its parts are
       ``mbf_regs_csr`` (control and status registers, counters, events and
       interrupt) and ``mbf_regs_bank`` (active, pending and in-use banks)
   * - ``mbf_seq``
     - Scan sequencer
     - Trigger intake, line-table walk, configuration checks, firing queue,
       drop tokens, BUSY runs
   * - ``mbf_lctx``
     - Line context store
     - Sixteen line tags with the context, settings and status of every line
       in flight
   * - ``mbf_cond``
     - Channel conditioning
     - Lane map, dead-channel mask, DC high-pass, time base, gap count
   * - ``mbf_dbuf``
     - Channel delay buffer
     - 2,048-sample ring per channel, 16-sample window, four beam read ports,
       tap read, readiness and window, overrun and ADC errors
   * - ``mbf_delay``
     - Focusing delay engine
     - Line setup, aperture check, exact receive tracking, transmit models,
       pointer and fraction of every channel and beam
   * - ``mbf_apod``
     - Aperture and apodization
     - Zone-based dynamic aperture, window weight, dead elements
   * - ``mbf_rot``
     - Phase-rotation weighting
     - NCO per beam, CORDIC rotation of the weighted sample
   * - ``mbf_sum``
     - Beam summation tree
     - 64-to-1 adder trees for I and Q of every beam
   * - ``mbf_bfilt``
     - Beam filter
     - CIC decimator, shared 32-tap FIR, gain versus depth
   * - ``mbf_comp``
     - Compounding accumulator
     - Coherent sum of up to 16 firings per line
   * - ``mbf_tap_delay``
     - Tap delay
     - Gives the tap path the latency of the beam path
   * - ``mbf_dma``
     - Output DMA
     - Output FIFO, AXI4 bursts, frame ring, descriptors, drops

2. Conventions between units
============================

2.1 Front pipeline
------------------

Stage F0 is the output sample k of the running line. The delay engine drives
the pointer and the signed fraction of every channel and beam, the depth
index start_sample + k and the line markers (start, last, token and tag). The
aperture engine drives the weights and the active flags of the same sample,
and the delay buffer says whether every active channel has its sample in its
window. The front advances when all three agree::

   advance = front_valid & dbuf_ready & apod_ready

Every F0 register of the delay, aperture, delay-buffer and rotation units moves
only on ``advance``, so the front stalls as a whole. The readiness of the delay
buffer is registered a cycle ahead (section 4.1), and each unit takes its own
copy of ``advance``, so the enable is a few gates from registers. On ``advance`` the delay
buffer registers the selected samples into stage F1, and the NCO of every beam
registers the frequency and phase of the same sample. The rotation unit loads
its F1 copies of the fraction and weight in every cycle, because ``advance``
arrives late, and uses only the values loaded in the cycle that advanced the
beat. From F1 on, every unit is a valid-qualified pipeline of fixed latency
without back-pressure.

A drop token is one F0 beat with the start, last and token markers set and no
data. The delay buffer and the aperture engine are ready for it at once, and
it passes every later stage with the latency of a sample, so it reaches the
DMA in firing order.

2.2 Line setup
--------------

The delay engine sets up the next line while the current one runs and
broadcasts the setup: the decoded line-table entry with the line's tag and
table banks, then one record per channel with the element from the geometry
table and its position scaled to sample-distance units, then a done pulse.
The aperture engine and the rotation unit keep the broadcast in shadow state
and switch to it on the F0 beat that carries the new line's start marker.

Each unit's share of a line switch (section 4.4 of the interface) is listed
below. The shares overlap, so the switch costs the largest of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Cycles lost at the switch
   * - Delay engine
     - None when the next setup is done before the last sample of the
       previous line leaves the tracker. Otherwise the start beat reaches F0
       at most 6 cycles after ``o_setup_done``.
   * - Delay buffer
     - The start beat is ready at most 8 cycles after the previous line's
       last beat when its samples are already in the ring (section 3.5 of
       the datapath).
   * - Aperture engine
     - Zones 0 and 1 are ready at most 16 cycles after its
       ``i_setup_done`` when that follows the last channel at once, with the
       channels broadcast in channel order (section 5.6 of the datapath).
       The delay engine sends ``o_setup_done`` 20 cycles after the last
       channel, so with the front idle the zones are ready before it.

``mbf_top`` asserts the bound of 16 cycles on every switch.

2.3 Line context store
----------------------

Every line in flight holds one of sixteen tags from trigger acceptance until
the DMA has written its final descriptor, or until the compounding
accumulator has absorbed it as a group member. The store holds the context
fixed at the trigger (sequence number, table index, timestamp, banks, token
cause, BUSY run), the back-end settings written at setup, and the status
collected on the way (first drop cause, flags, overrange count). Units report
a drop or a flag as one event for the line's tag. The first drop cause stands.

The sequencer fixes the group place of every line and token from word 0 of its
entry, counts in the newest line's context the group places that a BUSY run
takes, and hands the run of a line that the accumulator will absorb to the
next line of its group. The accumulator and the sequencer judge "continues
the group" by the same rule, so the run lands on the context that writes the
group's descriptor without any transfer between tags.

2.4 Sequencer decisions
-----------------------

The sequencer decides one trigger per cycle from registered data only. The
register file captures word 0 of both banks after its bank select and write
merge, so the word arrives two cycles after the sequencer's read and the SRAM
macro's late output ends at that register. The sequencer therefore keeps a
stream of two words ahead of its decisions: the words of the walk entry and
of the entry after it, held or in flight, and each decision reads the entry
after those. Every stream word carries its entry index, and a head that is
not the walk entry empties the stream, which then reads again from the walk
position. The read address comes from the walk and fetch registers alone, so
no path runs from the table output back to the table address.

The register file reports every word 0 write with its index one cycle after
it lands. A write that lands in the macro's data cycle of a sequencer read
is merged into the registered word. A later one on a held word empties the
stream. The words of the restart targets next(0) and next(next(0)) are kept
from the last decisions made there until a write to their entry is reported,
so repeated restarts cost no cycle. A restart without them, a WALK_POS write,
a new FRAME_LEN and a write on a held word cost two or three cycles, which
the intake absorbs. The path from the word register through the restart,
mismatch and configuration checks to the walk, queue and context registers
is one cycle long, and it reaches ``ctx_r`` of the line context store and the
swap state of the register file in the same cycle.

The delay engine's setup reads take the line table ahead of the sequencer, so
a setup never waits for a trigger storm. The sequencer's read then comes back
with its grant low and is asked for again. The register file also raises a
pause request once a register access to the line table has waited four
cycles, and the sequencer stops asking until the access is granted. The
20-entry intake covers the 19 cycles that one setup can cost the decisions at
a trigger per cycle. Each intake entry carries a count and the first timestamp
of the triggers that found the intake full behind it. They are added to the
BUSY run in the cycle in which the entry is decided, without a table read,
so the walk does not move for them.

The decision reads the oldest intake entry and its recorded count from a
head register, not from a multiplexer over the 20 entries. The register is
loaded with the entry behind the head in a decision cycle, or with the new
trigger when that trigger finds the intake empty, so it holds the same
value as the entry a cycle earlier would have given and no decision moves.
The count recorded behind the newest entry never changes the head or the
entry behind it, because the intake then holds all 20 entries. The firing
queue keeps its head for the delay engine in a register in the same way.

A run that finds the firing queue empty is held in the sequencer (count,
first timestamp, index and gap count). It is queued as a token with cause
BUSY as soon as a tag is free, ahead of the next decision. The token's own
descriptor is the BUSY descriptor, and the DMA needs no change for it: its
count reaches the status of the token's tag through the sequencer's line
event, one event for the run so far and one for each later reject.

The sequencer raises ``o_trigger_waiting`` while the intake holds a trigger,
from its count register alone. The register file refuses a write of WALK_POS
or FRAME_LEN when the flag is high in the write's setup cycle (interface
specification, case E3), so the refusal rests on registered state. The
assertion ``a_walk_write_idle`` of ``mbf_regs_csr`` checks that no walk setting
is written after a setup cycle with the flag high.

Assertions at the end of ``mbf_seq_intake`` check the intake. It never holds
more than 20 entries, a decision is made only while a trigger waits, the
read and write pointers agree with the count and never reach the unused
codes of their width, triggers are decided in arrival order, and a trigger
that finds the intake full is counted behind the newest entry.

The sequencer is built from four modules under ``mbf_seq``, which only wires
them together. The table below lists them.

=====================  ======================================================
Module                 Contents
=====================  ======================================================
``mbf_seq_intake``     Intake queue of 20 triggers with the count of
                       undecided triggers behind each entry, and its head
                       register
``mbf_seq_walk``       Walk position, stream of word 0 ahead of the
                       decisions, restart targets and the read port
``mbf_seq_decide``     Entry checks, decision, group places, BUSY runs, the
                       context of a new line or token and the line events
``mbf_seq_queue``      Four-entry firing queue and its head register
=====================  ======================================================

The types that cross between them are declared in ``mbf_seq_pkg``.

2.5 Back-end latency
--------------------

The latencies below are fixed. The tap path is delayed by the sum of the
rotation, summation, beam filter and compounding latencies, so a tap line
cannot overtake the beam line ahead of it. The tap delay is 47 cycles with
compounding and 43 without.

.. list-table::
   :header-rows: 1

   * - Stage
     - Latency, cycles
     - Package constant
   * - Delay buffer, F0 to F1
     - 1
     - None
   * - Rotation, F1 to products
     - 17
     - ``ROT_LATENCY``
   * - Summation
     - 3
     - ``SUM_LATENCY``
   * - Beam filter
     - 23
     - ``BFILT_LATENCY``
   * - Compounding accumulator
     - 4
     - ``COMP_LATENCY``
   * - DMA input to the words leaving the packer
     - 2
     - None

A sample taken at F0 therefore leaves the packer in a word 50 cycles later
with compounding and 46 cycles later without. The rotation latency is the
input register F2, the register of the weighted sample and angle (C1) and the
``CORDIC_LATENCY`` (15) stages of the rotation and rounding (section 6.2 of the
datapath).

3. Channel conditioning
=======================

3.1 Time base
-------------

The conditioning unit owns the sample counter and the gap counter that the
rest of the block uses. Both are reset to 0 and wrap. The outputs are driven
by copies of the two counters that load the same next value, so they equal
the counters in every cycle while each counter's own loop stays short. Their
behavior is given in the table below.

==================  ==========================================================
Output              Behavior
==================  ==========================================================
o_sample_count      Number of cycles with ``i_adc_valid`` high since reset,
                    not counting the current cycle. In a valid cycle it is
                    the index of the sample at the ports.
o_gap_count         Number of gaps since reset, ``GAP_COUNT_W`` (21) bits. A
                    gap is a run of one
                    or more cycles with ``i_adc_valid`` low that follows a
                    valid sample. The count rises by one in the cycle after
                    the first low cycle of the run. Low cycles before the
                    first valid sample after reset are no gap.
==================  ==========================================================

3.2 Sample stream
-----------------

``o_valid`` follows ``i_adc_valid`` by exactly four cycles, with
``o_index`` equal to ``o_sample_count`` of the input cycle and
``o_samples[c]`` in channel order. Consecutive output samples therefore carry
consecutive indices. The sequencer stamps a trigger with ``o_sample_count``
of the trigger's own cycle, so the depth of the pipeline never moves a
sample's index against a timestamp and shows only as latency at the ports of
the block. It takes ``o_gap_count`` of the last cycle with ``i_adc_valid``
high up to the trigger's own cycle, so a gap that holds the trigger counts
against its line wherever the trigger falls in it. Before the first valid
sample after reset it takes 2^21 - 1, one below the count that those low
cycles leave, because they are no gap. ``i_lane_map`` and ``i_dead_channels``
are static and may change only while the block is disabled. ``i_hp_bypass``
and ``i_hp_shift`` may change while samples flow (interface specification,
section 5.3). All four are registered in the unit before use, and a change
while samples flow takes effect from stage 2, 3 or 4 of the pipeline on the
sample in flight.

3.3 Range of the gap count
--------------------------

A line carries the gap count of its trigger to the delay buffer, which drops
it with ADC when the count at the line's last beat differs. The count of
gaps that begin between the two is therefore never allowed to reach 2^21,
where it would show the trigger's count again. Every gap begins after a
valid sample, so these gaps number at most the samples presented from the
trigger to the last beat, plus one for a trigger inside a gap. The samples
are bounded by the timing of section 4.4 of the interface specification, as
follows.

* A line reads no sample more than 2^16 + 15 samples after its timestamp,
  because a pointer has 16 bits and the window 16 samples. Every line ahead
  of it in firing order has an earlier or equal timestamp. Once that sample
  has been presented, and 31 cycles later, no output sample of the line or
  of a line ahead waits for data.
* From then on each of these lines ends at most its length plus 144 cycles
  after the line ahead (setup, switch and window load), and at most 16 of
  them hold a tag, the line itself included. A length is below 2^16.
* The trigger is decided within a few cycles of reaching the head of the
  20-entry intake. This and the 31 cycles above are covered by a margin of
  2^12.

The samples from a trigger to its line's last beat are thus at most
``LINE_SPAN_MAX`` = 2^16 + 2^12 + 16 (2^16 + 2^8) = 1,122,304, and
``GAP_COUNT_W`` = ceil(log2(``LINE_SPAN_MAX`` + 2)) = 21. Both are derived
in ``mbf_pkg``. The assertion ``a_line_span`` of ``mbf_dbuf`` checks at every
last beat that the newest sample index at the delay buffer is at most
``LINE_SPAN_MAX`` past the line's timestamp.

4. Channel delay buffer
=======================

4.1 Front handshake
-------------------

``o_ready`` is formed from registers only. It is
always high for a token beat. For a line beat it is low while the windows
load after a line switch and while a needed pair (``i_active`` high, or beam 0
of a tap channel on a tap line) has its sample outside the ring or not yet
loaded. It does not depend on ``i_advance``. Once the word holding the last
needed sample is complete at the input, ``o_ready`` rises within 24 cycles,
except during a line switch, which costs the front at most 10 cycles (section
3.5 of the datapath).

The readiness of each channel, the token marker and the line match are
registered a cycle ahead. In every cycle they are formed twice, once for the
front, windows and weight sets that an advance in this cycle leaves and once
for those that a hold leaves, and ``i_advance`` selects one of the two at the
register. ``o_ready`` is then the token register ORed with the match register
ANDed with the readiness registers of the channels. The delay engine and the
aperture engine supply the terms of the next cycle on the following ports.

.. list-table:: Terms of the next cycle
   :header-rows: 1

   * - Port
     - Source
     - Meaning
   * - ``i_ahead_token``, ``i_ahead_ts``, ``i_ahead_tap``,
       ``i_ahead_tap_channels``
     - delay engine
     - Fields of the beat that enters F0 on the next enable
   * - ``i_ptr_ahead``
     - delay engine
     - Pointers of F0 after the next enable (unchanged for an empty beat or a
       token)
   * - ``i_active_ahead[1]``, ``i_active_ahead[0]``
     - aperture engine
     - ``i_active`` of the next cycle if the front advances in this cycle, and
       if it holds

The delay engine also moves its front while F0 is empty, so in that case the
held outcome takes the beat ahead as well. The readiness of a channel is low
in the first cycle after reset, when no window holds a line. The checks
compare every registered term with the term formed from the current front in
the same cycle. The unit testbenches of the delay buffer and the aperture
engine announce every beat a cycle before it can enter F0, as the delay engine
does.

The pointers of all four beams set the window base of a channel, also those
of beams that the line does not use. The delay engine must keep the pointers
of unused beams within 15 samples of the used ones (a copy of beam 0 does),
or the used beams will see window errors.

4.2 F1 output
-------------

Every beat taken at F0 appears at F1 one cycle later, as listed below.

=====================  ====================================================
Beat                   F1 output
=====================  ====================================================
Beam line beat         ``o_valid`` high, ``o_marker``, ``o_sample`` for all
                       256 pairs
Tap line beat          ``o_tap_valid`` high, ``o_tap_marker``,
                       ``o_tap_samples``, with ``o_valid`` low
Token beat             ``o_valid`` high with the token marker, whatever
                       ``i_line_tap`` says, with ``o_sample`` undefined
=====================  ====================================================

``o_valid`` and ``o_tap_valid`` are single-cycle pulses and never high
together. Sample outputs hold between beats.

4.3 Reset
---------

A reset empties the ring and the windows and drops any event in flight. The
first line after reset is served from samples that arrive after reset, and a
line that needs older samples is dropped with DROP_OVERRUN.

4.4 Events
----------

The buffer sends at most one ``line_event_t`` per line, four cycles after
the line's last beat is taken, with cause DROP_OVERRUN, DROP_WINDOW, DROP_ADC
or DROP_NONE and the line's overrange count (section 3.6 of the datapath). A
line without a cause and without overrange samples sends none. The rules
that an overrun, window error or ADC drop follow are listed below.

==============  ==============================================================
Cause           Rule
==============  ==============================================================
DROP_OVERRUN    A needed pair within its window read its sample after the
                ring had moved more than 2,048 samples past its word, or that
                sample lies before the first word written after a reset.
                Never with a lag of 2,040 samples or less at the beat, when
                no reset came in between.
DROP_WINDOW     A needed pair's pointer is more than 15 above the channel's
                window base. The sample is taken at base + 15, never wrapped.
                The pair raises no OVERRUN and adds nothing to the overrange
                count, whether that sample is loaded or not.
DROP_ADC        ``i_gap_count`` at the line's last beat differs from
                ``i_line_gaps``.
==============  ==============================================================

5. Focusing delay engine
========================

The delay engine takes one request from the firing-queue head at a time into
its shadow line. o_req_ready is high only while the shadow line is free. It
is driven by a register, so it is low during reset and rises one cycle after
the release of reset. The shadow line becomes free when the previous shadow
line's start beat is taken at F0 (o_front_valid, o_front_marker.start and
i_advance high), so the setup broadcast of a line never overlaps the switch of
the line before it. A token request needs no setup and produces one F0 beat
with start, last and token set, in request order. It makes no setup
broadcast, no o_cfg write and no o_next_valid.

5.1 Setup broadcast
-------------------

The broadcast of a line happens in the order below.

========================  =============================================================
Signal                    Behavior
========================  =============================================================
o_setup_entry_valid       Two cycles after the last line-table word arrives, behind
                          the decode register, with o_setup_tag, o_setup_banks and
                          o_setup_entry. o_cfg_we pulses in the same cycle with
                          o_cfg_tag and o_cfg.
o_setup_origin            Valid from 13 cycles after o_setup_entry_valid, ahead of the
                          first channel, and held until the next o_setup_entry_valid.
o_setup_elem_valid        64 pulses, one per channel, in channel order 0 to 63, with
                          o_setup_channel, o_setup_elem and o_setup_pos.
o_setup_done              One pulse, 20 cycles after the last channel. o_next_valid
                          rises in the same cycle.
========================  =============================================================

o_setup_entry, o_setup_tag and o_setup_banks hold from o_setup_entry_valid
until the next request is taken.

5.2 Next line
-------------

o_next_valid is high from the end of a setup until the start beat of that
line is taken at F0. While it is high, o_next_ts is the line's trigger
timestamp and o_next_ptr[c][b] equals the o_ptr[c][b] of its first output
sample, exactly.

5.3 Delay error
---------------

A pair whose unclamped fraction lies outside the applied range, below -1
sample (f < -32) or above 63/32 sample (f > 63), is a delay error when
i_active[c][b] is high in the cycle the sample is taken at F0 (o_front_valid
and i_advance). The first such sample of a line sends one
o_event with cause DROP_DELAY, the line's tag, no flags and a zero overrange
count, one cycle after that sample. No further event is sent for the line.
The datapath continues with o_frac clamped to -32 or 63 on the pair. Tap
lines and token beats raise no delay error.

5.4 Saturation
--------------

o_frac is held at 63 when the pointer lags the delay by two samples or more,
which a depth step that follows the fastest beam of the line never causes,
and at -32 when the delay falls more than one sample below the pointer. The
pointer is held at 0 for a negative delay and at 65535 above the pointer
range, and the fraction then leaves its range. Each of these is a delay error
on an active pair (section 5.3) and is clamped silently only on a pair that
is not active.

5.5 Setup time
--------------

With every read granted in its request cycle, which the register file does
for the delay engine's reads, o_setup_done pulses 126 cycles after the request
is taken (section 4.7 of the datapath). Each cycle in which o_lt_req or
o_geo_req waits for its grant adds one cycle. An assertion checks on every
setup that o_setup_done comes within 128 cycles, counting every cycle.

5.6 Geometry scale
------------------

i_geo_scale is taken through a register, so a scale must be stable from one
cycle before the constants of a line are computed until o_setup_done.

5.7 Aperture check
------------------

The aperture start of word 1 is compared with 128 in the decode cycle of a
setup, on the registered line-table words. A line with a larger start ends
its setup there. It makes no setup broadcast, no o_cfg write and no geometry
read, and o_setup_done does not pulse. In the next cycle o_setup_event
carries DROP_CONFIG with the line's tag, and the shadow line becomes a token,
so the line leaves as one token beat, as a token request does. The sequencer
has decided it as a line, so it holds a tag, a group place and its early
flag. The setup-time assertion of section 5.5 counts such a setup up to the
drop.

6. Compounding accumulator
==========================

6.1 Groups
----------

The accumulator follows the group rules of the interface specification
(section 6.6) on the context of each line or token, not on its settings, so
tokens are placed like lines. ``ctx.place`` gives the place ``m`` in a group of
``G`` with its length and decimation, and ``ctx.group_skip`` the places ``s``
that BUSY rejects took after it. At the first beat of a line or token the
accumulator decides its role once. A group is open from the item that opens
it until an item closes it (``m + s = G - 1``) or it is broken off. Lines
other than the closing one produce no beats, and tokens other than the
closing one are absorbed. Each absorbed item's tag is held until the next item
has been accumulated, or released when a token is absorbed in its place, so
an open group always holds one tag.

6.2 Outcomes
------------

A group ends in exactly one of the ways below. The drop is one
``line_event_t`` with ``cause = DROP_COMPOUND``.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A line closes an intact group
     - The line carries the sums, with a ``compound_saturated`` event on its
       tag if any clamp occurred.
   * - A line closes a group that is broken (opened at ``m > 0``, a token or a
       BUSY reject in a place, a member dropped upstream, or the closing line
       itself dropped when its first beat enters)
     - The line carries zero data and a COMPOUND drop on its tag, sent when
       its first beat enters.
   * - A token closes the group
     - The token passes, with a COMPOUND drop on its tag.
   * - An item arrives that does not continue the open group (no place, a
       tap line, a different ``G``, length or decimation, or not the expected
       place)
     - A drop token (start, last and token set) on the held tag is inserted one
       cycle ahead of that item, with a COMPOUND drop on the held tag. The item
       is then handled as if no group were open.

A drop of the closing line that reaches its line status only after its first
beat, and a drop by the DMA itself, are turned into COMPOUND by the DMA, which
writes COMPOUND for any dropped line or token whose context holds a place.

6.3 Event and release timing
----------------------------

A COMPOUND event leaves on ``o_event`` in the cycle after the decision. With
no other event queued, it leads the inserted token on ``o_valid`` by two
cycles and the last beat of a dropped last member by at least three cycles.
The inserted token has a line context whose cause is ``DROP_NONE``, so its
descriptor must take the cause from the line status. Events that meet in one
cycle are queued (up to four) and leave one per cycle. At most one tag is
released per cycle.

7. Output DMA
=============

7.1 Line records
----------------

Every item that reaches the DMA (a line's first beat, or a token) opens a
record at ``head_r``. The record is freed, and ``tail_r`` advances, when the
response to its last descriptor is received: the final descriptor, or the
BUSY descriptor where the line brings one. A descriptor is therefore owed
exactly while ``head_r`` differs from ``tail_r``, and no AXI transaction is
outstanding when they are equal, because every data burst of a line is
answered before its final descriptor is issued.

7.2 Numbering restart
---------------------

A rise of ``enable`` (``i_cfg.enable`` against its copy ``enable_r``) sets
``restart_pending_r``, which reset also sets. The next record to open clears
it and takes ``rec_restart_r`` only if no record was held in that cycle. The
issue unit returns its address and final cursors to position 0 when it
reaches a record with ``rec_restart_r`` set, and both cursors are idle then.
If a record was held, the record opens with the next number and
``o_restart_skipped`` pulses for one cycle, which sets EVENTS bit 18 in
``mbf_regs``.

The ring settings (``ring_base``, ``slot_stride``, ``desc_base`` and
``slot_count``) are registered in the DMA and load from the registers only
at an edge after which a restart is pending and no record is held. The load
enable is formed from the next values of the pending flag and the two record
pointers, so the copy is already current in the cycle in which the first
item opens its record and the packer reads the stride for its slot check.
The copy is then held until the next restart.

The assertions ``a_restart_nothing_owed``, ``a_no_old_desc_after_restart``
and ``a_settings_held`` of ``mbf_dma`` check in every simulation that a
restart finds no record held, no write outstanding and both cursors caught
up, that no in-progress or final descriptor of an earlier run is granted
after a restart, and that the copy changes only while nothing is owed.

8. Handshake outputs in reset
=============================

``mbf_top`` gates ``o_pready``, ``o_pslverr``, ``o_prdata``, ``o_awvalid``,
``o_wvalid``, ``o_bready`` and ``o_irq`` with one reset copy each from
``mbf_reset``. The copies take the port at the same edge as the unit copies,
so they hold the outputs low in the cycle in which the units still show
normal values and reset only at the next edge. In every other cycle the
gates pass the unit outputs unchanged. The assertion
``a_ports_quiet_in_reset`` checks the outputs against the register unit's
own reset copy.
