===================================
Mindanao-BF Interface Specification
===================================

1. Design
=========

Mindanao-BF is a receive beamformer for 64 ADC channels. For every output
sample it computes the exact delay from each element to the focal point of up
to four parallel beams, selects the sample at that delay, rotates it by the
demodulation phase and the fractional delay, weights it by the apodization and
sums the 64 products per beam. Each beam is low-pass filtered and decimated,
can be compounded over firings, and is written to memory as a whole line with
a 16-byte descriptor. Software programs the block through APB4 and reads lines
from a frame ring in memory.

The block has one clock and one reset. One ADC sample period is the unit of
time. The distance sound travels in one sample period (c/fs) is the unit of
length of the delay arithmetic, and a focal depth of d units corresponds to a
round-trip time of 2d samples.

1.1 Build options
-----------------

Three parameters of ``mbf_top`` leave options out, as listed below. The
default build has all three. The second shipped build has all three set to 0.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Option
   * - ``HAS_COMPOUND``
     - 1
     - Compounding accumulator
   * - ``HAS_TAP``
     - 1
     - Channel-data tap (``out_mode`` = 1)
   * - ``HAS_WAVE_TX``
     - 1
     - Plane-wave and diverging-wave transmit models

A line-table entry that asks for a removed option is dropped with cause CONFIG.

2. Ports
========

All ports are synchronous to ``i_clk``. The table below lists them.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 64 MHz, equal to the ADC sample rate
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_adc_valid``
     - in
     - 1
     - A sample is present on every lane in this cycle
   * - ``i_adc_data``
     - in
     - 64 x 14
     - Lane samples, two's complement, lane l in bits [14l+13:14l]
   * - ``i_adc_overrange``
     - in
     - 64
     - Overrange flag of each lane, with its sample
   * - ``i_tx_trigger``
     - in
     - 1
     - One-cycle pulse at the start of a firing
   * - ``i_tx_desc``
     - in
     - 8
     - Transmit descriptor index of the firing, valid with the trigger
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 
     - APB4 slave: ``i_paddr`` 18 bits, ``i_pwdata`` and ``o_prdata`` 32 bits,
       ``i_pstrb`` 4 bits, ``i_pprot`` 3 bits (ignored)
   * - ``o_aw*``, ``o_w*``, ``i_b*``
     - 
     - 
     - AXI4 write master: ID 4 bits, address 32 bits, data 128 bits, strobe
       16 bits. The read channels are not present.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while any enabled status bit is set

3. Clock and reset
==================

The block has a single clock domain, so a reset of the block is a reset of
the clock domain. The reset is synchronous and active low. ``i_rst_n`` is
sampled by registers at the input of the block, one for every unit and one
for each handshake output listed below, and nothing else takes the port.
Reset therefore acts one edge after the edge that samples the port.

In the table below, edge A is the first rising edge of ``i_clk`` at which
``i_rst_n`` is sampled low, and edge B is the first later edge at which it is
sampled high. A single edge with ``i_rst_n`` sampled low gives a complete
reset (B = A + 1).

=============  ==============================================================
Edges          Block
=============  ==============================================================
A              Normal operation inside the block, with the handshake outputs
               held low. The state it builds is cleared at the next edge.
A + 1 to B     Every register takes its reset value. ADC samples and
               triggers are ignored, and no transfer is accepted.
B + 1 onwards  Normal operation, from the reset values.
=============  ==============================================================

The handshake outputs below are gated by their own copies of the input reset
register while it holds the reset, and from edge A + 1 their units hold them
at their reset values. They are therefore low in every cycle that starts at
one of the edges A to B:

* ``o_pready`` and ``o_pslverr`` are low, so no APB transfer completes, and
  ``o_prdata`` is zero.
* ``o_awvalid``, ``o_wvalid`` and ``o_bready`` are low, so no AXI transfer
  takes place.
* ``o_irq`` is low.

No APB or AXI transfer therefore completes at any of the edges A + 1 to
B + 1. Every other output comes from a register of its unit, holds the value
of normal operation in the cycle that starts at edge A and follows the reset
of its unit from edge A + 1.

An APB access that would have completed at edge A + 1 does not complete. A
register write in it is lost, and a table word that an APB write in flight at
edge A + 1 addresses holds either its old or its new value. The AXI valids fall at edge A without a
handshake, so a burst in flight at edge A is abandoned, and the memory behind
it is left as the slave has written it.

The ports take up traffic again as follows:

* An APB access whose setup phase is in the cycle that starts at edge B (the
  setup phase is sampled at edge B + 1) is served normally, with the access
  timing of section 5.2.1. The master must not present a setup or access
  phase that is sampled at edges A + 1 to B, so an access that did not
  complete before edge A + 1 must be ended by the master's own reset.
* ADC samples and triggers are taken from edge B + 1 on. A valid sample
  taken at edge B + 1 has the index 0.
* ``o_bready`` rises at edge B + 1. A burst can be issued once the block has
  been programmed and enabled.

As AXI4 requires, the slave and interconnect on the AXI port are reset
together with the block. A write response that arrives while no transaction
is outstanding, for example one that a slave left out of the reset still
owed, is accepted and ignored. A response owed across the reset that arrives
after the block has issued new transactions is counted against them, so the
system must not let one arrive that late.

Reset returns every register to the reset value in section 5.3, empties the
firing queue, the line contexts, the output FIFO and the compounding
accumulator, marks bank 0 of every table active, clears the sample counter
and returns descriptor numbering to 0 (section 7.1.2). Table contents (both
banks of the line, geometry, apodization and filter tables) are RAM and flop
arrays that reset does not clear.

4. Operation
============

4.1 Line flow
-------------

A firing is announced by ``i_tx_trigger`` with its transmit descriptor index.
The block timestamps the trigger with the index of the ADC sample presented
in the same cycle (section 4.6 gives the timestamp of a trigger in a cycle
without a sample), checks it against the next entry of the line-table walk,
captures the active bank of every table for the line, and queues it. The
delay engine sets up the next line while the current one runs. The front of
the datapath produces one output sample per cycle unless it waits for data.
Every path after the sample window has a fixed latency, so lines leave the
block in firing order.

4.2 Output sample positions
---------------------------

Output sample k of a line (k = 0 .. length - 1) has its focal point at
P = O + r(k) u for each beam, with O the beam origin, u = (sin theta, cos
theta) its direction and r(k) = (start_sample + k) s in units of c/fs. The
depth step s = depth_step / 2^14 is 1/2 for an ordinary focused line, which
makes the round-trip time advance one sample per output sample. A tilted
plane-wave or diverging-wave line uses s = 1 / (1 + cos(alpha - theta)) of
its fastest beam, so its delay also advances at most one sample per output
sample. The read pointer never advances by more than one sample per output
sample, so with a larger step the delay of a weighted pair runs ahead of its
pointer and the line is dropped with DELAY (section 8). Members of a
compounding group must share one depth step.

4.3 Firing order and descriptors
--------------------------------

Every trigger received while the block is enabled becomes, in arrival order,
a line, a drop token or a BUSY reject (section 6), and appears in exactly one
descriptor unless its BUSY run is full (section 6.5). The descriptors follow
firing order by the rules below.

* A line or token that is not part of a compounding group yields one
  descriptor, for a complete line or for a flagged drop.
* A compounding group yields exactly one descriptor, at the position of the
  line or token that closes it, holding the member count. Its other lines and
  tokens yield none (section 6.6).
* A run of triggers rejected as BUSY yields one BUSY descriptor, holding the
  number of triggers in the run and the timestamp and table index of the
  first. A run counted in the context of a line or token is written right
  after that line's or token's descriptor, and a run inside a compounding
  group after the group's descriptor. A run that the sequencer holds itself
  is written ahead of the next line or token (sections 6.5 and 6.6).

Triggers while the block is disabled are ignored and yield no descriptor.

4.4 Firing interval
-------------------

The front produces at most one output sample per cycle. A line leaves the
firing queue at the earliest in the cycle after the first output sample of
the line ahead of it is taken at the front, and no later than the cycle after
both that sample and the line's own decision (section 6.1). Setup reads take
the line table ahead of the sequencer and the register bus, and the geometry
memory ahead of the register bus, so every setup read is granted in its
request cycle at any trigger rate. The setup of a line that leaves the queue
in cycle a is therefore done in cycle a + 126.

On a beam line a pair is needed when it is weighted, and on a tap line the
needed pairs are beam 0 of the four tap channels. Within a line the front
waits only while a needed pair reads a sample that is not yet in its window.
The table below gives the latest cycle in which each output sample of a line
is taken. In it, t(k) is the cycle in which the newest sample read by a needed
pair of output sample k is presented at the ADC lanes, and the 31 cycles cover
the conditioning unit (4), the rest of the ring word (up to 3) and the load
into the window (24).

==========================  ===================================================
Output sample               Taken no later than the later of
==========================  ===================================================
k = 0                       t(0) + 31, and e + 17, where e is the later of the
                            cycle in which the line's setup is done and the
                            cycle in which the last output sample or the token
                            of the line ahead is taken
k > 0                       t(k) + 31, and the cycle after output sample k - 1
==========================  ===================================================

The cycles from e to the first output sample, less one, are lost at the line
switch. A switch therefore loses at most 16 cycles.

The delay buffer registers the next line's pointers before it uses them, so
its window restarts at the earliest two cycles after the setup is done, or in
the cycle in which the last output sample of the line ahead is taken if that
is later. The line's first output sample reaches the front no earlier than
six cycles after the setup is done, and the 17 cycles after e include the
restart and the load of the window.

Consider two lines, the second waiting in the firing queue while the first
runs, with no output sample of either line waiting for data. The second line
leaves the queue one cycle after the first line's first output sample and is
set up 126 cycles later, and the first line's last output sample is taken
L - 1 cycles after its first, L being its length. The two first output
samples are therefore at most max(L + 16, 144) cycles apart, with 144 =
1 + 126 + 17. A trigger must follow the previous accepted trigger by at least
this interval, where L is the length of the previous accepted line. The front
keeps up with lines fired at exactly this interval, because the delay from a
trigger to its line's first output sample then never grows from one line to
the next. This holds when each line's first needed sample (the newest sample
read by a needed pair of its output sample 0) follows its trigger no sooner
than the line ahead's. Otherwise the interval must grow by the difference, or
the line waits for the line ahead. A line that waits is not flagged as early.
Its output is late by the wait, and it can be dropped with OVERRUN when the
wait raises the lag of its samples past the limits of section 4.5. A trigger
that arrives sooner sets the EARLY_TRIGGER status bit and the early flag of
its line. It is still accepted, and the firing queue and the ring absorb the
backlog until the ring overruns (section 4.5).

4.5 Ring overrun
----------------

Every channel keeps its last 2,048 conditioned samples in a ring. The lag of a
sample s is the number of samples presented at the ADC lanes before the cycle
in which the front takes s, less s. The count is the timestamp that a trigger
in that cycle would take. When ``i_adc_valid`` is high in each of the four
cycles before that cycle, the following holds for a sample read by a needed
pair (section 4.4):

* A sample taken with a lag of 2,044 or less is never lost.
* At the first output sample of a line, a sample read with a lag above 2,092
  is lost, and the line is dropped with OVERRUN (section 8).

Each cycle with ``i_adc_valid`` low among those four lowers both figures by
one. The datapath specification (section 3.2.3) gives the same limits, 2,040
and 2,088, counted at the input of the delay buffer. That input follows the
ADC lanes by the four cycles of the conditioning pipeline (microarchitecture
specification, section 3.2), so it has received four samples fewer.

4.6 Triggers in ADC gaps
------------------------

A line is dropped with cause ADC (section 8) when ``i_adc_valid`` is low in
any cycle from the cycle of its trigger up to the cycle before the one in
which its last output sample is taken at the front (section 4.4). One low
cycle in that span is enough, and the number of gaps across the line does
not matter, so a line across exactly 256 gaps, or any other number, is
dropped like a line across one. A low cycle in the cycle in which the last
output sample is taken, or later, does not count for the line.

A trigger can arrive in a cycle with ``i_adc_valid`` low. It is taken and
decided like any other trigger, and its timestamp is the index of the next
sample presented at the ADC lanes, which is the value of SAMPLE_COUNT in
that cycle. Its own cycle lies in the span above, so a line accepted from
such a trigger is always dropped with ADC. This holds for every cycle of a
gap, the first and the last included, for each trigger when several arrive
in one gap, and for a trigger taken before the first valid sample after
reset.

Two triggers in one gap take the same timestamp, so when both are accepted as
lines the second is early (section 6.8). A trigger in a gap that becomes a
drop token or a BUSY reject keeps that outcome, with the timestamp above.

5. Registers and tables
=======================

5.1 Register interface
----------------------

The block is programmed through an APB4 slave with 18-bit byte addresses and
32-bit data, clocked by the block clock. Bits 1:0 of PADDR and PPROT are
ignored. PSTRB is honoured on every write: a byte whose strobe is low keeps its
old value, and for W1C and request registers it has no effect. The address map
is given below.

.. table:: Address map

   ==================  ==================  ========================================
   Byte address        Size                Contents
   ==================  ==================  ========================================
   0x00000             0x1000              Control and status registers
   0x10000 + b*0x8000  0x8000              Line table, bank b
   0x20000 + b*0x1000  0x1000              Geometry table, bank b
   0x22000 + b*0x200   0x200               Apodization window, bank b
   0x24000 + b*0x800   0x800               Filter table, bank b
   ==================  ==================  ========================================

Every address not listed in sections 5.3 and 5.4 is unmapped.

5.2 Transfers
-------------

5.2.1 Wait states
~~~~~~~~~~~~~~~~~

PREADY, PSLVERR and PRDATA are driven from flops, so each response is decided
in the cycle before it appears. The line and geometry tables are memories
shared with the hardware readers of section 5.4.5, which always take precedence
over the register bus, so an access to them waits while its port is busy. A
line-table bank is busy in a cycle in which the sequencer asks to read or the
delay engine reads that bank. The geometry memory is busy in a cycle in which
the delay engine reads it. A line-table write to word 0 of any entry also
waits while the delay engine reads either bank, because it can make the
sequencer read that word again.

The PREADY timing of each transfer is given below, counted in cycles of the
access phase. A wait state is an access cycle with PREADY low.

.. table:: PREADY timing and wait states

   ==================================  ==================================  ============
   Transfer                            PREADY high in                      Wait states,
                                                                           at most
   ==================================  ==================================  ============
   Any transfer that returns PSLVERR   the first access cycle              0
   Write to a register or flop table   the first access cycle              0
   Read of a register or flop table    the second access cycle             1
   Write to the line table             the cycle after the first cycle     20
                                       of the transfer, setup included,
                                       in which the port is free (the
                                       write happens then)
   Write to the geometry table         as for the line table               64
   Read of the line table              the second cycle after the first    22
                                       access cycle in which the port is
                                       free
   Read of the geometry table          as for a line-table read            66
   ==================================  ==================================  ============

The flop tables are the apodization window, the filter table and the
geometry scale. A read of a memory takes at least two wait states.

The bounds follow from the hardware readers. Each line setup reads 16
line-table words in consecutive cycles, ahead of the sequencer, and then 64
geometry records in consecutive cycles, and the reads of the next setup start
only after free cycles of both memories. A line-table access that has waited
four cycles makes the sequencer pause (section 5.4.5). The longest busy run
that a line-table access meets is therefore 20 cycles (4 cycles of sequencer
reads, then the 16 reads of a setup that starts as the sequencer pauses), and
that of the geometry memory is 64 cycles. A read asks for the port from the
first access cycle, a write from the setup cycle.

Neither register access nor the sequencer delays a line setup. The assertions
``a_wait_bound`` of ``mbf_regs`` and ``a_line_precedence``,
``a_geo_precedence`` and ``a_walk_write_held`` of ``mbf_regs_ram`` check
these rules in every simulation.

No transfer is accepted while the block is in reset (section 3). PREADY,
PSLVERR and PRDATA are low in every cycle that starts at the edges A to B, and
an access whose setup phase is sampled at edge B + 1 is served normally. The
table memories take no request from the register bus at the edges A + 1 to
B + 1. A line-table or geometry-table write whose setup phase is sampled at
edge B + 1 therefore asks for the port from its first access cycle, which
can add one wait state to the bounds above. The memories are not reset, so a
table write in flight at edge A + 1 can still reach the memory, as section 3
states for the word it addresses. PRDATA is zero except in the cycle in
which PREADY ends a read without error.

5.2.2 Errors
~~~~~~~~~~~~

A transfer that returns PSLVERR changes nothing and a read that returns PSLVERR
returns zero. The checks are made in the setup cycle against the state that the
first access cycle will see, and a register write takes effect in the cycle in
which PREADY is high. Only bits inside a field take part in a value check
(case E4), so a write with reserved bits set is judged on its fields alone. The
cases are listed below.

.. table:: PSLVERR cases

   ======  ==============================================================================
   Case    Condition
   ======  ==============================================================================
   E1      Unmapped address, read or write
   E2      Write to a read-only register (ID, FEATURES, STATUS, IRQ_PENDING, BANKS,
           SAMPLE_COUNT)
   E3      Write while CTRL.ENABLE = 1 to FRAME_LEN, WALK_POS, RING_BASE, SLOT_STRIDE,
           SLOT_COUNT, DESC_BASE, DEAD_LO, DEAD_HI or LANE_MAP, or write to FRAME_LEN
           or WALK_POS while a trigger waits in the intake (section 6.1)
   E4      Write that would leave FRAME_LEN[8:0] outside 1 to 256 or SLOT_COUNT[15:0] at 0
   E5      Write to SWAP requesting a table whose swap is already pending (no request of
           that write takes effect)
   E6      Write to a table bank that is active, in use (section 5.5.3), or the shadow bank
           of a table with a swap pending
   ======  ==============================================================================

5.3 Control and status registers
--------------------------------

The registers are listed below. Reserved bits read as zero and ignore writes.
In a build with fewer than 64 channels (FEATURES[7:0]), the LANE_MAP bytes and
DEAD_LO and DEAD_HI bits of the missing channels are reserved, and every
LANE_MAP word stays mapped.
RW* registers are writable only while CTRL.ENABLE is 0, and FRAME_LEN and
WALK_POS only while no trigger waits in the intake either (case E3).

.. table:: Register map

   ======  ============  ======  ==========  ====================================================
   Offset  Name          Access  Reset       Fields
   ======  ============  ======  ==========  ====================================================
   0x000   ID            RO      0x4D424601  Block identifier
   0x004   FEATURES      RO      0x0704C040  [7:0] channels (64), [15:8] elements (192),
                                             [19:16] beams (4), [24] compounding,
                                             [25] channel-data tap, [26] plane and diverging
                                             transmit; bits 26:24 follow the build options
   0x008   CTRL          RW      0x0         [0] ENABLE
   0x00C   STATUS        RO      0x0         [2:0] lines in the firing queue,
                                             [8:4] line tags in use
   0x010   EVENTS        W1C     0x0         Sticky event bits, section 5.3.2
   0x014   IRQ_ENABLE    RW      0x0         [18:0] interrupt enable per event bit
   0x018   IRQ_PENDING   RO      0x0         EVENTS and IRQ_ENABLE
   0x020   SWAP          W, R    0x0         Write: [3:0] swap table t at the next line,
                                             [7:4] swap table t at the next frame (frame wins
                                             when both are set). Read: [3:0] swap pending,
                                             [7:4] pending swap is at a frame boundary
   0x024   BANKS         RO      0x0         [3:0] active bank of table t, [11:8] bank 0 of
                                             table t in use, [15:12] bank 1 of table t in use
   0x028   FRAME_LEN     RW*     0x1         [8:0] line-table entries per frame, 1 to 256
   0x02C   WALK_POS      RW*     0x0         [7:0] entry that the next trigger is checked
                                             against; reads the current walk position
   0x030   COND          RW      0x100       [3:0] DC high-pass shift, [8] high-pass bypass.
                                             A write applies from the sample presented at
                                             the ADC lanes in the cycle before its PREADY
                                             cycle
   0x040   RING_BASE     RW*     0x0         [31:8] frame-ring base address, [7:0] read 0
   0x044   SLOT_STRIDE   RW*     0x0         [31:8] slot stride in bytes, [7:0] read 0
   0x048   SLOT_COUNT    RW*     0x1         [15:0] slots in the frame ring, at least 1
   0x04C   DESC_BASE     RW*     0x0         [31:4] descriptor-ring base, [3:0] read 0
   0x050   LINE_COUNT    RW      0x0         Descriptors of complete lines, wraps
   0x054   DROP_COUNT    RW      0x0         Descriptors of dropped lines and BUSY runs, wraps
   0x058   SAMPLE_COUNT  RO      0x0         Free-running ADC sample counter
   0x060   DEAD_LO       RW*     0x0         Dead-channel mask, channels 31 to 0
   0x064   DEAD_HI       RW*     0x0         Dead-channel mask, channels 63 to 32
   0x100   LANE_MAP0-15  RW*     identity    Word w, byte j, bits [5:0]: lane that feeds
                                             channel 4w + j; reset value is lane c for
                                             channel c; bytes of channels past the
                                             channel count read 0
   ======  ============  ======  ==========  ====================================================

5.3.1 Counters
~~~~~~~~~~~~~~

LINE_COUNT counts descriptor events with cause NONE and DROP_COUNT those with
any other cause. A final or BUSY descriptor is counted at the edge after the
one that sets its event bits (section 5.3.2). A write loads the counter at
the edge that ends its PREADY cycle, and a descriptor that would be counted
at that edge or at the next one is not counted.

5.3.2 Events and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each event bit is set by hardware and cleared by writing 1. A bit set by
hardware in the cycle in which software clears it stays set. The bits are listed
below.

.. table:: EVENTS bits

   ======  =====================  ================================================
   Bit     Name                   Set by
   ======  =====================  ================================================
   0       LINE_DONE              Descriptor of a complete line written
   1-10    DROP_<cause>           Descriptor with drop cause n (1 SEQUENCE,
                                  2 BUSY, 3 CONFIG, 4 OVERRUN, 5 WINDOW, 6 DELAY,
                                  7 ADC, 8 OVERFLOW, 9 AXI, 10 COMPOUND)
   11      DESC_ERROR             AXI error response on a final or BUSY
                                  descriptor write
   12      EARLY_TRIGGER          Trigger accepted earlier than the firing-interval
                                  rule, or a descriptor carrying that flag
   13      TRIGGER_LOST           Trigger that found its BUSY run full at
                                  65,535 and got no descriptor (section 6.5)
   14      OVERRANGE              Descriptor with the overrange flag
   15      FILTER_SATURATED       Descriptor with the filter saturation flag
   16      COMPOUND_SATURATED     Descriptor with the compounding saturation flag
   17      SWAP_DONE              A table swap took effect
   18      RESTART_SKIPPED        Descriptor numbering did not restart when the
                                  block was enabled, because a descriptor of the
                                  earlier run was still owed (section 7.1.2)
   ======  =====================  ================================================

The event bits of a final or BUSY descriptor are set at the edge after the one
that takes its write response (BVALID and BREADY high).

The interrupt output is high while any bit of IRQ_PENDING is set. It follows
EVENTS and IRQ_ENABLE with one cycle of delay, so it rises at the edge after
the one that sets an enabled event bit, and it follows a write to IRQ_ENABLE
or EVENTS at the edge after the one that ends the write's PREADY cycle. It is
low in reset from edge A on (section 3).

5.4 Tables
----------

Table contents are not reset and must be written before a line uses them. Reads
of every table are allowed in both banks.

5.4.1 Line table
~~~~~~~~~~~~~~~~

An entry is 128 bytes, 16 words of 64 bits. Word w of entry i in bank b is at
0x10000 + b*0x8000 + i*128 + 8w (bits 31:0) and the next address (bits 63:32).
The fields are listed below. Signed fields are two's complement.

.. table:: Line-table entry

   ======  =======  ====================================================================
   Word    Bits     Field
   ======  =======  ====================================================================
   0       0        valid
   0       8:1      tx_desc, the transmit descriptor the entry expects
   0       10:9     tx_model (0 focused, 1 plane wave, 2 diverging wave, 3 reserved)
   0       12:11    beams_minus_one
   0       16:13    decim_minus_one (R - 1)
   0       17       out_mode (0 beams, 1 channel-data tap)
   0       21:18    comp_members_minus_one (0 for an uncompounded line)
   0       25:22    comp_member
   0       33:26    comp_weight
   0       49:34    length, output samples
   0       63:50    depth_step, Q0.14 (0x2000 is one half)
   1       15:0     start_sample
   1       23:16    aperture_start
   1       31:24    f_number
   1       43:32    accept_cos
   2       8t+5:8t  tap channel t, t = 0 to 3
   2       55:32    tx_offset, signed, 1/256 sample
   3       24:0     transmit direction sin, signed Q1.23
   3       56:32    transmit direction cos, signed Q1.23
   4       23:0     transmit source x, signed, 1/64 um
   4       55:32    transmit source z, signed, 1/64 um
   5+2b    23:0     beam b origin x, signed, 1/64 um
   5+2b    25:24    beam b NCO profile
   5+2b    55:32    beam b origin z, signed, 1/64 um
   6+2b    24:0     beam b direction sin, signed Q1.23
   6+2b    56:32    beam b direction cos, signed Q1.23
   ======  =======  ====================================================================

Words 13 to 15 and unlisted bits are stored and read back but not used. The
line table of each bank is held in one 4,096 x 64 single-port memory (two
2,048 x 64 macros).

5.4.2 Geometry table
~~~~~~~~~~~~~~~~~~~~

The geometry bank holds the scale factor and one 16-byte record per element,
as the following table shows. Writes ignore the bits outside each field, and
reads return x and z sign-extended to 32 bits.

.. table:: Geometry bank layout, offsets from 0x20000 + b*0x1000

   ==================  ======================================================
   Offset              Field
   ==================  ======================================================
   0x000               scale, fs/c, unsigned, 36 fractional bits
   0x010 + 16e + 0x0   element e x, [23:0] signed, 1/64 um
   0x010 + 16e + 0x4   element e z, [23:0] signed, 1/64 um
   0x010 + 16e + 0x8   element e normal, [31:16] cos and [15:0] sin, Q1.14
   0x010 + 16e + 0xC   element e dead, [0]
   ==================  ======================================================

Elements 0 to 191 exist. Offsets 0x004 to 0x00C and from 0xC10 up are
unmapped, so the records of elements 192 to 255 cannot be written, and a line
whose aperture would reach them is dropped (section 6.3). Positions and dead
flags of both banks share one 512 x 64 memory and normals one 1,024 x 32
memory, so a register access to either bank waits while the delay engine
reads geometry.

5.4.3 Apodization window
~~~~~~~~~~~~~~~~~~~~~~~~

Entry i (0 to 127) of bank b is at 0x22000 + b*0x200 + 4i, bits 11:0,
unsigned. The window is held in flops.

5.4.4 Filter table
~~~~~~~~~~~~~~~~~~

The filter bank is held in flops with the layout below. Reads return the FIR
coefficients and NCO slopes sign-extended to 32 bits.

.. table:: Filter bank layout, offsets from 0x24000 + b*0x800

   ===================================  ==================================================
   Offset                               Field
   ===================================  ==================================================
   0x000 + 4k, k = 0 to 31              FIR coefficient k, [17:0] signed
   0x080 + 4i, i = 0 to 63              gain table entry i, [15:0] unsigned
   0x180                                gain_shift, [4:0]
   0x200 + 0x80p + 0x10s + 0x0          NCO profile p segment s start_sample, [15:0]
   0x200 + 0x80p + 0x10s + 0x4          NCO profile p segment s freq, [23:0]
   0x200 + 0x80p + 0x10s + 0x8          NCO profile p segment s slope, [23:0] signed
   ===================================  ==================================================

Offsets 0x184 to 0x1FC, 0x200 + 0x80p + 0x10s + 0xC and 0x400 to 0x7FC are
unmapped.

5.4.5 Hardware read ports
~~~~~~~~~~~~~~~~~~~~~~~~~

The line-table memories serve three readers in fixed priority: the delay
engine, the sequencer (word 0 of one entry, both banks at once), then APB.
The geometry memories serve the delay engine before APB. The delay engine's
requests are always granted in the cycle they are made, and a sequencer read
waits while the delay engine reads either bank. Line-table words reach the
delay engine from a register, two cycles after the grant and marked by rvalid,
and the sequencer's word 0 also arrives from a register two cycles after the
grant, so that the macro's late read data never feeds logic outside the
register file. Geometry data is valid one cycle after the grant.

A table write is never granted in a cycle in which the sequencer asks to read,
whether or not its read is granted. A register access to the line table that
has waited four cycles makes the sequencer stop asking, without a decision,
until the access is granted, so a trigger in every cycle cannot hold the
register bus. A write to word 0 of the entry that the sequencer read in the
cycle before lands after that read, and the registered word carries the
written bytes. The register file reports every write that lands on word 0 of
any entry in either bank one cycle after it lands, with the entry index
(o_seq_lt_written and o_seq_lt_written_index), and no other write.

5.5 Banks
---------

5.5.1 Active and shadow banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every table has two banks. The active bank is the one the sequencer captures
for new lines. All tables start with bank 0 active. Software writes the other
(shadow) bank and requests a swap through SWAP.

5.5.2 Swap timing
~~~~~~~~~~~~~~~~~

While CTRL.ENABLE is 0 a requested swap takes effect at once, and clearing
ENABLE applies every pending swap. While ENABLE is 1 a request stays pending
until the sequencer decides a trigger (accepted line, drop token or BUSY
reject) at a boundary, and the swap applies to that trigger and all later ones:

* A line-boundary swap takes effect at an entry that is uncompounded or the
  first member of its group (comp_members_minus_one = 0 or comp_member = 0),
  judged on word 0 of the walk entry in the line-table bank that is active when
  the trigger is decided. All members of a group therefore use one set of
  banks.
* A frame-boundary swap takes effect at a trigger decided at walk position 0.

SWAP reads back the pending requests. EVENTS.SWAP_DONE is set whenever a swap
takes effect.

5.5.3 Banks in use and write protection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A bank is in use while any line tag whose context captured it is allocated.
Tags are released by the DMA after the final descriptor and by the compounding
accumulator for swallowed members, so a compounding group holds its banks until
its one descriptor is written or the group is abandoned. BANKS shows the banks
in use, two cycles behind the tag state. A write to a table bank is refused
with PSLVERR (case E6) when the bank is active, when it is in use, or when it is
the shadow bank of a table with a swap pending. The last rule keeps the shadow
bank unchanged between the request and the first line that captures it.

5.6 Outcomes of requests that meet
----------------------------------

The outcomes below hold wherever two requests meet on one register or table.

.. table:: Defined outcomes

   ==================================================  =========================================
   Requests                                            Outcome
   ==================================================  =========================================
   Swap request for a table with a swap pending        PSLVERR, no request of that write is taken
   Two writes to one table entry or register           Applied in APB order, the last one wins
   Hardware sets an event bit as software clears it    The bit stays set
   Descriptor count as software writes the counter     The written value is kept
   WALK_POS or FRAME_LEN write while enabled or        PSLVERR, nothing changes
   while a trigger waits in the intake
   Register read of a line-table word that the         The read waits, then returns the stored
   sequencer or delay engine is reading                word
   Table write and a hardware read of the same bank    Cannot happen: the bank is active or in
                                                       use, so the write gets PSLVERR
   ==================================================  =========================================

6. Scan sequencer and line contexts
===================================

6.1 Trigger intake
------------------

A trigger is a one-cycle pulse of i_tx_trigger with the transmit descriptor
index on i_tx_desc. Triggers while CTRL.ENABLE is 0 are ignored and produce no
descriptor. A trigger taken while enabled is stamped with its timestamp
(section 4.1) and the ADC gap count, and placed in a 20-entry intake queue. A
trigger in a cycle with i_adc_valid low takes the gap count of the cycles
before its gap, so that the gap counts against its line (section 4.6). It is
decided even if the block is disabled before its turn. A write to
CTRL.ENABLE applies to triggers from the cycle after its PREADY cycle, so a
trigger in the PREADY cycle of the write is ignored when the write sets
ENABLE and taken when it clears ENABLE.

The sequencer decides the oldest trigger of the intake in every cycle in which
it holds word 0 of the walk entry of both line-table banks. The word arrives
two cycles after its read (section 5.4.5), so the sequencer reads ahead along
the walk. It holds or has in flight the words of the walk entry p and of
next(p), and each decision reads the entry after them, which is where the
walk goes two decisions later unless a decision restarts it (section 6.2).
The sequencer's read is granted in every cycle in which the delay engine does
not read the line table (section 5.4.5). Words of the restart targets next(0)
and next(next(0)) are kept from the last decisions made at those positions
until a write to word 0 of their entry is reported. Triggers are therefore
decided one per cycle, in arrival order, and a trigger that finds the intake
empty is decided in the cycle after it arrives.

The cases in which a trigger waits for the word of its entry are listed
below. A decision in the cycle given as the resume cycle is made only when a
trigger waits then.

.. table:: Decision waits

   ==========================================================  ====================
   Event, in cycle c                                           First decision
   ==========================================================  ====================
   Last cycle of reset                                         c + 3
   WALK_POS write takes effect                                 c + 3
   Write to word 0 of entry p or next(p) reported              c + 2
   (o_seq_lt_written)
   FRAME_LEN changes                                           c + 2
   Restart, word of next(0) not kept                           c + 3
   Restart, word of next(0) kept, of next(next(0)) not kept    c + 1 (at next(0)),
                                                               then c + 3
   Line setup reads the line table in cycles c to c + 15       at most c + 18, none
                                                               from c - 1 in the
                                                               worst case
   Register access granted after a pause                       at most c + 3
   Run item queued by the sequencer (section 6.5)              c + 1
   ==========================================================  ====================

Decisions therefore stop for at most 19 cycles per setup: the 16 setup
reads, the two cycles of a new read, and the cycle of a word 0 write that
lands just before the setup starts. Setups start at least 126 cycles apart,
and the firing queue does not move while a setup reads the table.

A trigger that finds the intake full is not decided. It is counted as BUSY
and recorded behind the newest trigger in the intake, and it is counted into
a BUSY run in the cycle in which that trigger is decided, right after it
(section 6.5). An undecided trigger reads no table entry, so it takes no walk
step, no group place and no swap. The walk therefore falls behind the
transmitter by one entry for each undecided trigger, and section 6.2 brings it
back within one frame of SEQUENCE tokens. A trigger goes undecided only when
20 triggers wait in the intake. A burst of at most 20 triggers that finds the
intake empty is therefore decided in full at any spacing, and so are triggers
at least two cycles apart, provided that WALK_POS and FRAME_LEN change only
while no trigger waits and that ENABLE is set no sooner than the third cycle
after a WALK_POS write. The register rules of case E3 and separate APB
transfers ensure these two conditions. At any spacing down to one trigger per
cycle, every trigger is a line, a drop token or a member of a BUSY run, line
setup keeps its bound of section 4.4, and register access keeps the
wait-state bounds of section 5.2.1.

Line-table writes do not hold up decisions for long. A write to word 0 of an
entry that lands in the cycle after the sequencer's read of that entry is
merged into the word. One that lands later on the walk entry or the entry
after it starts a new read, and one on a restart target drops the kept word.
Writes to any other table word leave the held words alone. Software can
therefore load the shadow bank at the full APB rate during a scan.

A trigger waits in the intake from the cycle after it is taken up to the cycle
in which it is decided, and an undecided trigger up to the cycle in which the
trigger ahead of it is decided. A write to WALK_POS or FRAME_LEN while any
trigger waits gets PSLVERR and changes nothing (case E3). Unlike the other
checks, this one is made on the intake as it is in the setup cycle, so a write
whose setup cycle is the decision cycle of the last waiting trigger is refused
as well. Such a write would drop every word that the sequencer holds, so each
restart after it costs decisions, and triggers taken on both sides of a short
disable could then fill the intake. It would also have triggers taken before
it decided at a walk position meant for later ones. The triggers taken before
the write that clears ENABLE are still decided, and software retries a refused
write. When no register access goes to the line table, the intake is empty no
later than 128 cycles after the PREADY cycle of the write that clears ENABLE.

6.2 Walk and decision
---------------------

The walk position p starts at 0 after reset and can be written through
WALK_POS while the block is disabled and no trigger waits (section 6.1).
FRAME_LEN entries form a frame. For every trigger the sequencer first fixes
the bank set (section 6.7), then reads word 0 of entry p (W) and of entry 0
(Z) from the line-table bank of that set and checks the rules below in
order. The first rule that applies gives the outcome.

.. table:: Decision rules

   ====  =====================================================  ===========  ======  ===========
   Rule  Condition                                              Outcome      Index   Walk after
   ====  =====================================================  ===========  ======  ===========
   1     p != 0, trigger = Z.tx_desc, W.tx_desc != Z.tx_desc    Restart, Z   0       next(0)
                                                                checked as
                                                                in rule 4
   2     trigger != W.tx_desc                                   SEQUENCE     p       next(p)
                                                                token
   3     p != 0 and W.tx_desc = Z.tx_desc                       CONFIG       p       next(p)
                                                                token
   4     W fails a check of table 3                             CONFIG       p       next(p)
                                                                token
   5     otherwise                                              Line         p       next(p)
   ====  =====================================================  ===========  ======  ===========

next(i) is 0 when i + 1 >= FRAME_LEN and i + 1 otherwise, so a walk position
written beyond the frame returns to 0 after one trigger. The descriptor
comparisons use the tx_desc field whether or not the entry is valid. Rule 3
keeps the walk in step when entry 0's descriptor recurs later in the frame,
because otherwise every such trigger would restart the walk. One missed or one
extra trigger costs at most one frame of SEQUENCE tokens before rule 1 brings
the walk back to entry 0.

6.3 Configuration checks
------------------------

An entry that meets any condition below is a CONFIG drop.

.. table:: CONFIG conditions, on word 0 of the entry

   ===========================================================  ===========================
   Condition                                                    Applies to
   ===========================================================  ===========================
   valid = 0                                                    every line
   tx_model = 3                                                 every line
   tx_model != 0 in a build without HAS_WAVE_TX                 every line
   out_mode = tap in a build without HAS_TAP                    every line
   comp_members_minus_one != 0 in a build without HAS_COMPOUND  every line
   length = 0                                                   every line
   beams_minus_one >= 2 and decim_minus_one = 0                 beam lines
   comp_members_minus_one != 0 and length > 4096 R              beam lines
   depth_step < 0x2000                                          beam lines
   ===========================================================  ===========================

R is decim_minus_one + 1. A compounded beam line has ceil(length / R)
decimated samples, so the limit allows exactly 4,096.

Channel c of a line receives element aperture_start + ((c - aperture_start)
mod 64), so the aperture of a line covers 64 elements from aperture_start on,
and aperture_start must not exceed 128 on a probe of 192 elements. An entry
with a larger aperture_start (word 1) is also a CONFIG drop, for every line,
beam or tap. The sequencer reads word 0 only, so it decides the trigger as a
line by section 6.2: the trigger takes a tag, its group place and the check
of section 6.8. The delay engine finds the fault when it reads word 1 at
setup and reports CONFIG for the line before its first beat. The line then
passes the front as a drop token, in one cycle and without waiting for data.
It writes no slot data, and its only descriptor is a final descriptor with
state 3, cause CONFIG and the fields of a drop token (section 7.2.1), which
carries the early flag when its trigger was early. A group place taken by
such a line makes its group a COMPOUND drop (section 6.6).

6.4 Firing queue, tags and tokens
---------------------------------

A line and a drop token each take a line tag and an entry of the four-entry
firing queue, so tokens keep firing order. On acceptance the sequencer
allocates the tag offered by the context store, writes the context and pushes
the request. The context holds seq, index (the entry used, 0 after a restart),
the received tx_desc, the trigger timestamp, the captured banks, the cause
(NONE, SEQUENCE, CONFIG, or BUSY for a run item of section 6.5), the ADC gap
count of the trigger cycle, the group place of the entry used (section 6.6),
and the BUSY run and group skip of section 6.5. The request carries the same
tag, index, banks, timestamp and gap count, and token = 1 when the cause is not
NONE. ctx.seq starts at 0 after reset and counts lines, tokens and run items in
firing order, modulo 2^16. The queue head is held stable while i_req_ready is
low.

6.5 BUSY runs and lost triggers
-------------------------------

A trigger that finds the firing queue full or no free tag is rejected as BUSY.
It takes no tag and writes nothing to the queue, but it is decided against the
walk entry like any other trigger: its index (p, or 0 after a restart), the
walk after it and the swaps it applies follow sections 6.2 and 5.5, and it
takes the group place of its entry (section 6.6). A trigger that is not
decided because it found the intake full (section 6.1) is also a BUSY reject.
It is counted right after the trigger ahead of it in the intake is decided,
and its index is the walk position after that decision.

Every BUSY reject is counted in exactly one run, and every run yields exactly
one BUSY descriptor. A run is held in one of two places:

* In the context of the newest line or token in the firing queue, when that
  is not a run item. rejects
  counts the run, and reject_timestamp and reject_index hold the timestamp
  and table index of the first trigger of the run. The DMA writes the BUSY
  descriptor for the context right after that line's or token's own
  descriptor.
* In the sequencer, as its own run, when the firing queue is empty (all 16
  tags held by lines and tokens past the queue). A reject in that state
  starts the run, and every later reject extends it until the run is queued.
  As soon as a tag is free, the sequencer queues the run as a run item before
  it decides the next trigger. The run item is a token with cause BUSY, the
  timestamp, index and gap count of the run's first trigger, the banks active
  when it is queued and no group place. Rejects that follow while it is the
  newest item in the queue extend its run. Its own descriptor is the run's
  BUSY descriptor, and its context never holds a run of its own.

A run in a context stops growing when a newer line, token or run item is
queued or when the item that holds it leaves the queue. A run in the
sequencer stops growing when it is queued. A run counts up to 65,535 triggers.
The fields of the BUSY descriptor are listed below.

.. table:: BUSY descriptor

   ===================  ========================================================
   Field                Content
   ===================  ========================================================
   seq                  The next descriptor number in firing order
   timestamp            Timestamp of the first trigger of the run
   overrange_count      Triggers in the run, 1 to 65,535
   index                Index of the first trigger of the run
   state, cause         3, BUSY
   samples, flags,      0
   members_minus_one,
   beams_minus_one,
   out_mode
   ===================  ========================================================

A line or token of a compounding group that does not close it yields no
descriptor, so its run is carried. When the next line or token accepted
continues that group (section 6.6), it starts with the run of the previous one
in its own context: its rejects begin at the carried count and its
reject_timestamp and reject_index are those of the carried run. The rejects
that follow it add to that count. When the next item does not continue the
group, the group is broken off at the previous one, whose descriptor then
carries the run. A run item has no group place, so it never continues a group
and breaks off an open group like any item without a place. All rejected
triggers between the first line or token of a group and the next line or
token after the group therefore give one BUSY descriptor right after the
group's descriptor, with their total count and the timestamp and index of the
first of them, except those counted in a run of the sequencer. These give the
run item's BUSY descriptor, which follows the group's descriptor and the
group's own BUSY descriptor.

The context also counts in group_skip the group places that the run takes
(section 6.6). group_skip starts at 0 when the line or token is queued, and a
rejected trigger counted in its run adds 1 while every earlier trigger of the
run did so and the rejected trigger's entry is the next place of the line's
group. The first rejected trigger that fails this ends the counting for the
run. An undecided trigger has no entry, so it ends the counting. A run of the
sequencer counts no group places.

The one case in which a trigger is lost, with no descriptor, is a reject that
finds its run at 65,535 triggers, or an undecided trigger that finds 65,535
undecided triggers behind the newest intake entry. It sets EVENTS.TRIGGER_LOST
and fails an assertion in simulation. This takes more than 65,535 rejected
triggers in one run, for example a trigger in every cycle for over a
millisecond while one line holds the front or while all tags are held.

6.6 Compounding groups
----------------------

A line-table entry is a group place when the build has HAS_COMPOUND, its
out_mode is 0 and its comp_members_minus_one is G - 1 > 0. Its place is
m = comp_member in a group of G members with the length L and decimation R of
its word 0. Every decided trigger takes the place of the entry it used (entry
0 after a restart), whether it becomes a line, a drop token or a BUSY reject,
and whatever the cause of a token. The context of a line or token holds its
place (ctx.place), and lines and tokens are called items below.

The accumulator takes the items in firing order. An item continues the open
group when its place has the G, L and R of the group and its m is the place
that the group expects. An item with a place that does not continue the open
group opens a new group. Let s be the group_skip of an item at place m
(section 6.5), the number of places after m that BUSY rejects took. The group
then expects place m + s + 1, and the item closes the group when m + s = G - 1.
An item without a place, or with a place that does not continue the open
group, breaks the open group off before the item.

A group yields exactly one descriptor. It is written at the position of the
item that closes the group, or, for a group broken off, right before the
descriptor of the item that broke it off. An open group stays open until the
next item arrives. The group is complete only when all of the following hold,
and otherwise it is a COMPOUND drop:

* It was opened at place 0 and every place 0 to G - 1 was taken by a line, in
  order.
* No place was taken by a token or a BUSY reject.
* No line of the group was dropped for any cause (ADC, OVERRUN, WINDOW, DELAY,
  OVERFLOW or AXI), the closing line included.

The fields of the group's descriptor depend on how the group ended, as the
following table shows. The other fields follow section 7 for the item that the
table names. When an item closes the group, the early flag, the overrange
count and flag and the filter saturation flag are those of that item alone,
and the compounding saturation flag is that of the whole group. The flags of
the other members are not carried.

.. table:: Descriptor of a compounding group

   ===========================  ==================  =================  ============  ==================================
   End of the group             index, timestamp    members_minus_one  state, cause  Other fields
   ===========================  ==================  =================  ============  ==================================
   A line closes it, complete   the closing line's  G - 1              2, 0          the closing line's
   A line closes it, dropped    the closing line's  G - 1              3, COMPOUND   the closing line's
   A token closes it            the token's         G - 1              3, COMPOUND   the token's
   Broken off by the next item  the group's last    m + s of that      3, COMPOUND   those of a drop token (samples,
                                item's              item                             beams_minus_one and out_mode 0),
                                                                                     with the overrange count and flags
                                                                                     of the group's last item
   ===========================  ==================  =================  ============  ==================================

A complete group's data is the weighted sum of its lines (datapath section 9).
The BUSY descriptor of the group, when any trigger between the group's first
item and the next item after the group was rejected, follows the group's
descriptor (section 6.5).

Some cases, for a group of G = 4 with places 0 to 3, are listed below. L0 is
the line at place 0, T1 a token at place 1, B a BUSY reject and X an item
without a place. A bar marks the point at which the item before it has left
the firing queue while all 16 tags are held, so the following rejects form a
run of the sequencer.

.. table:: Examples of groups

   ========================  ===========================================================
   Firing order              Descriptors
   ========================  ===========================================================
   L0 L1 L2 L3               L3 complete
   T0 L1 L2 L3               L3 COMPOUND
   L0 L1 L2 T3               T3 COMPOUND
   L0 B B L3                 L3 COMPOUND, then BUSY of 2 (s = 2 at L0)
   L0 L1 B B X               L1 COMPOUND, BUSY of 2, then X (L1 closes, s = 2)
   L0 B L2 L3 B X            L3 COMPOUND, BUSY of 2 (first B's timestamp), then X
   L0 L1 X                   L1 COMPOUND (broken off, token descriptor), then X
   L0 L1 | B B L3            L1 COMPOUND (broken off), BUSY run item of 2, then
                             L3 COMPOUND (opened at place 3)
   ========================  ===========================================================

6.7 Banks of a line
-------------------

The bank set is fixed when the trigger is decided. Each table uses its active
bank, or the other bank when a pending swap of that table applies to this
trigger (section 5.5.2). The captured set goes into the context and the
request, and the line uses it from then on. Its tag keeps those banks in use
until it is released.

6.8 Early triggers
------------------

Let T be the timestamp and L the length of the last trigger accepted as a
line. A trigger that is accepted as a line with timestamp t is early when
(t - T) mod 2^32 < max(L + 16, 144), the interval of section 4.4. It is still
accepted. The sequencer sets EVENTS.EARLY_TRIGGER and sends one line event
with flags.early_trigger for the new tag in the cycle after the allocation.
Tokens and BUSY rejects are not checked and do not move T. After reset no
line has been accepted, so the first line is never early, and T and L are
kept while the block is disabled.

6.9 Line context store
----------------------

The store has 16 tags. The offered free tag is the lowest-numbered free one. A
tag is allocated on i_alloc, which writes the whole context and sets the
status to cause = ctx.cause, flags = 0 and overrange count = 0. While i_alloc
is low the reject fields and the group skip of i_alloc_ctx (rejects,
reject_timestamp, reject_index, group_skip) are copied every cycle into the
context of the most recently allocated tag as long as that tag is allocated.
This is how a BUSY run reaches the context. Once that tag is freed, nothing is
copied until the next allocation, which writes the whole context of the new
line.

Settings from the delay engine (i_cfg_we) are written to the tag given. Line
events update the status of their tag in the cycle after they arrive. The first
cause other than NONE wins (among events of one cycle, the lowest source
index), the flags are ORed, and the overrange counts of all events are added to
the stored count, saturating at 65,535. Releases free their tags in the cycle
after they arrive. The outputs o_line_ctx, o_line_cfg and o_line_status are
registers indexed by tag, and their contents are defined only while the tag is
allocated.

Assertions check that no event, settings write or release targets a free tag,
that one tag is not released twice in a cycle and that no allocation is made
without a free tag.

7. Output DMA
=============

The output DMA writes every line that leaves the beamformer into one slot of a
frame ring in memory, and writes one 16-byte descriptor per slot into a
descriptor ring. It is an AXI4 write master with a 128-bit data bus. Every line
and every drop token gets a descriptor in firing order, and a line is marked
complete only when all of its data has been acknowledged by the memory.

7.1 Frame ring and descriptor ring
----------------------------------

7.1.1 Ring settings
~~~~~~~~~~~~~~~~~~~

The rings are set by four registers, listed below. They must be written only
while the block is disabled.

==================  ============================================================
Setting             Use
==================  ============================================================
``ring_base``       Byte address of slot 0. Bits 7:0 are ignored (256-byte
                    alignment).
``slot_stride``     Bytes from one slot to the next. Bits 7:0 are ignored.
``slot_count``      Number of slots, and of descriptor entries. 0 acts as 1.
``desc_base``       Byte address of descriptor entry 0. Bits 3:0 are ignored.
==================  ============================================================

The DMA writes with its own copy of the four settings. The copy follows the
registers after reset and while a restart of the numbering is pending with no
descriptor owed (section 7.1.2), and is held from the moment the first item of
a run reaches the DMA. A restart therefore takes the settings that the
registers hold when the first item of the new run arrives, which cannot change
while the block is enabled. Every write of an item (in-progress descriptor,
data bursts, final descriptor and BUSY descriptor) uses the copy that was
taken at the last restart before the item arrived, so no write lands outside
the slots and entries of the settings under which its sequence number was
counted. Register values written while the block is disabled take effect only
at the next restart that happens.

7.1.2 Descriptor numbers and slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DMA numbers its descriptors 0, 1, 2 and so on in the order in which it
writes them. Descriptor n carries the sequence number n (32 bits, wrapping) and
uses slot s = n mod ``slot_count``. Its descriptor entry is at
``desc_base + 16 s`` and its line data starts at ``ring_base + s *
slot_stride``. Every line, every drop token and every BUSY descriptor takes a
number and a slot, so software sees consecutive sequence numbers.

The items below are the units in which work reaches the DMA:

* a line, at its first output sample,
* a drop token, including a BUSY run item (a token with cause BUSY),

each as one beat of the DMA input, in firing order. An item reaches the DMA
before any write of it is issued. A line with a BUSY run brings two
descriptors, its own and the BUSY descriptor that follows it.

A descriptor is owed from the edge at which its item reaches the DMA until
the edge at which the write response to its final descriptor is received.
For a line followed by a BUSY descriptor, both are owed until the response to
the BUSY descriptor. A descriptor whose response is received at the same edge
at which an item reaches the DMA is still owed at that edge. An error
response ends the debt like any other response.

After reset, numbering starts at 0 (slot 0). Later, each rise of
CTRL.ENABLE makes a restart pending. The DMA sees the rise one cycle after
the register changes, so an item that reaches the DMA at the next edge still
belongs to the run in progress. The restart is decided at the edge at which
the first item after the rise reaches the DMA, and only there:

=====================================  =======================================
Descriptors owed at that edge          Outcome
=====================================  =======================================
None                                   Numbering restarts. The item takes
                                       sequence number 0 and slot 0, with the
                                       ring settings that the registers hold
                                       then (section 7.1.1).
One or more                            No restart. The item takes the number
                                       after the last one given, with the
                                       ring settings of the run it continues,
                                       and EVENTS.RESTART_SKIPPED is set.
=====================================  =======================================

A restart that was pending is cleared by that first item whatever the
outcome, so a run whose restart was skipped continues the numbering of the
earlier run to its end. Further rises of CTRL.ENABLE before the first item
arrives leave one restart pending. Items that reach the DMA while no restart
is pending, such as lines fired before the block was disabled that arrive
before it is enabled again, take the next numbers of the run in progress.
RESTART_SKIPPED is set before the first write of the item that found
descriptors owed is issued on AW, and it raises ``o_irq`` when
IRQ_ENABLE[18] is set (section 5.3.2).

It follows that a descriptor of an earlier run is never written after the
numbering of a new run has started, and that no entry or slot of a new run
receives a write of an earlier run. To be sure of a restart, software enables
the block again only after every descriptor of the earlier run has been
acknowledged, which it sees when LINE_COUNT and DROP_COUNT together have
counted every descriptor of that run (section 5.3.1).

The ring is overwritten in order, so entry s holds the newest descriptor of the
slot and its sequence number tells software which line is current.

7.2 Descriptor
--------------

7.2.1 Format
~~~~~~~~~~~~

A descriptor is one 128-bit AXI beat, written with all byte strobes, so it
changes in memory as a whole. Bit 0 is bit 0 of the byte at the lowest
address. The fields are listed below.

==========  =====================  =============================================
Bits        Field                  Content
==========  =====================  =============================================
31:0        ``seq``                Descriptor sequence number (section 7.1.2)
63:32       ``timestamp``          Trigger timestamp of the line. BUSY: the
                                   timestamp of the first rejected trigger
79:64       ``samples``            Output samples the DMA received for the line,
                                   those discarded after a drop included (0 in
                                   an in-progress descriptor, a token and a
                                   BUSY descriptor)
95:80       ``overrange_count``    Overrange count of the line. BUSY: the number
                                   of rejected triggers in the run (1 to 65,535)
103:96      ``index``              Line-table index. BUSY: index of the entry
                                   the first rejected trigger would have used
105:104     ``state``              0 never written, 1 in progress, 2 complete,
                                   3 dropped
109:106     ``cause``              Drop cause (``drop_cause_e``), 0 unless
                                   dropped
113:110     ``flags``              ``line_flags_t``: 110 early trigger, 111
                                   overrange, 112 compounding saturated, 113
                                   filter saturated
117:114     ``members_minus_one``  Member firings of a compounding group minus
                                   one, and the last place reached for a group
                                   broken off (section 6.6). 0 for a token
                                   outside a group and a BUSY descriptor. A
                                   tap line carries its entry's field
119:118     ``beams_minus_one``    Beams in the slot minus one (0 for a token
                                   and a BUSY descriptor). A tap line carries
                                   its entry's field
120         ``out_mode``           0 beam line, 1 tap line, 0 for a token and a
                                   BUSY descriptor
127:121     reserved               0
==========  =====================  =============================================

7.2.2 Descriptor states and write order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every line that reaches the DMA as a line, also one dropped before its first
word, produces two writes to its descriptor entry. The in-progress descriptor (state 1, new sequence number,
timestamp, index and the line's beam count, mode and member count, zero counts
and flags) is written first, and no data burst of the line is issued before
its write response has been received. The final descriptor (state 2 or 3, with
the sample count, overrange count, flags and cause) is issued only after every
data burst of the line has received its write response. It is issued as soon
as that holds and does not hold back the next line, whose in-progress
descriptor and data may go out while the previous line waits for responses.

An in-progress descriptor is not issued before the final descriptor that last
used the same entry (descriptor n - ``slot_count``) has been issued, so with a
short ring the next line waits for the previous occupant of its slot. Both use
one AXI ID, so they reach memory in that order.

A drop token produces only its final descriptor (state 3) and no slot data.
This includes a line dropped at setup, which reaches the DMA as a drop token
(section 6.3). After the final descriptor of a line whose context shows a run
of triggers rejected as BUSY (``rejects`` not 0), the DMA writes one BUSY
descriptor (state 3, cause BUSY) with the next sequence number. Final
descriptors, tokens and BUSY descriptors are written in descriptor order.

Together these rules mean that a slot is written only while its entry shows an
in-progress descriptor of the line that owns the slot, and that a descriptor
in state 2 always describes a whole line.

7.3 Slot data
-------------

A line's data is a stream of 32-bit lanes packed into 128-bit words, lane 0 in
bits 31:0. The last word of a line is padded with zero lanes, so a line of N
samples with L lanes per sample fills ceil(N L / 4) words (16 N L bytes
rounded up to a multiple of 16) from the start of its slot. The lanes per
sample are listed below.

======  =====  ==============================================================
Line    L      Lanes of sample k, in order
======  =====  ==============================================================
Beam    B      One lane per beam 0 to B-1 (B = 1 to 4): I in bits 15:0, Q in
               bits 31:16, both signed 16-bit
Tap     2      Channels 0 and 1, then 2 and 3, each 16 bits with the lower
               channel in bits 15:0
======  =====  ==============================================================

Lanes follow each other across word boundaries, so with three beams a sample
can straddle two words. A tap sample is the delay-buffer sample of the channel:
bits 14:0 hold the conditioned sample in two's complement and bit 15 its
overrange flag. The channel order is that of the line's ``tap_channels``.

A slot must be at least as large as the longest line written to it. A line
whose data would pass the end of its slot is dropped with cause OVERFLOW before
the first word that does not fit.

7.4 AXI write transactions
--------------------------

The DMA issues two kinds of write transactions, listed below. Both use AWID 0,
AWSIZE 4 (16 bytes), AWBURST INCR, AWLOCK 0, AWCACHE 0b0010 (non-bufferable,
so a response means the data has reached its destination), AWPROT 0 and
AWQOS 0, with every WSTRB bit set.

================  ==========  ==================================================
Transaction       AWLEN       Address
================  ==========  ==================================================
Descriptor        0           ``desc_base + 16 s``
Data burst        0 to 15     ``slot start + 256 j`` for the j-th burst of the
                              line
================  ==========  ==================================================

Data bursts carry 16 words except the last burst of a line, which carries the
remaining 1 to 16 words. A burst is aligned to 256 bytes and never crosses a
4 KB boundary. A burst is issued once 16 words of the line are buffered, or at
the line's end, so data of a long line flows while the line is still arriving.
At most eight transactions are outstanding (address issued, response not yet
received). Write data follows the order of the addresses and may be presented
before its address. BREADY is high from edge B + 1 of section 3 on. Write
responses are expected in issue order, since all transactions use one ID, and
a response with no transaction outstanding is ignored (section 3). An
OKAY or EXOKAY response is a success, SLVERR or DECERR an error.

The output FIFO holds 256 words. Four beams at decimation 2, two beams at
decimation 1 and a tap line each need one word every two cycles.

7.5 Drops and errors
--------------------

Every drop and error that the DMA handles has the outcome listed below. When a
line is dropped, its data bursts already issued complete, the rest of its
buffered words and its remaining samples are discarded, and its final
descriptor is written in state 3 with the cause. Slot data already written
stays in memory under that descriptor.

======================  ========================================================
Condition               Outcome
======================  ========================================================
Upstream drop           The line status shows a cause at some sample. That
                        sample and the rest are discarded, and the final
                        descriptor carries that cause. The DMA sends no event.
Drop token              Final descriptor only, with the cause from the line
                        context. It takes a descriptor number and a slot and
                        writes no data.
FIFO full               A word of the line finds the 256-word FIFO full. The
                        line is dropped with cause OVERFLOW and one OVERFLOW
                        event.
Slot end                A word of the line would pass the end of its slot.
                        Same outcome as a full FIFO.
Data error              Error response on a data burst. The line is dropped
                        with cause AXI and one AXI event. No address of a
                        burst of the line appears on AW later than the
                        cycle after the response handshake.
In-progress error       Error response on the in-progress descriptor. No data
                        is written for the line, its samples are discarded and
                        its final descriptor carries cause AXI, with one AXI
                        event.
Descriptor error        Error response on a final or BUSY descriptor. The
                        descriptor event has ``desc_error`` set and nothing
                        else changes.
BUSY run                The line context shows ``rejects`` not 0. One extra
                        BUSY descriptor follows the line's own descriptor.
                        A run item (token with cause BUSY) has only its own
                        descriptor, which is the BUSY descriptor.
======================  ========================================================

The cause written in a final descriptor is the cause in the line status at the
time the descriptor is built if there is one, and otherwise the DMA's own
OVERFLOW or AXI cause. A token shows the cause in its context, or the cause in
its status when the context has none. A line or token whose context holds a
compounding group place (ctx.place.valid) is the descriptor of its group
(section 6.6), so any of these causes is written as COMPOUND for it.

7.6 Status outputs
------------------

The DMA reports to the context store and the status registers on the outputs
listed below.

=======================  ===============================================================
Output                   Meaning
=======================  ===============================================================
``o_event``              One ``line_event_t`` per line dropped by the DMA (cause
                         OVERFLOW or AXI, flags and count 0), sent before the line's
                         final descriptor is issued
``o_desc_event``         One pulse per final or BUSY descriptor whose write response
                         has been received: the cause written (BUSY for a BUSY
                         descriptor, 0 for a complete line), ``desc_error`` for an
                         error response, and the line flags
``o_release_valid/tag``  Releases the line's tag with the last descriptor of the tag
                         (the BUSY descriptor when there is one)
=======================  ===============================================================

8. Errors and drops
===================

Every error has one defined outcome. A dropped line still yields its
descriptor in firing order, with the drop flag and the cause code of the
table below. When a line meets more than one cause, its descriptor carries
the one that section 8.1 gives.

.. list-table::
   :header-rows: 1
   :widths: 45 12 43

   * - Condition
     - Cause code
     - Outcome
   * - Transmit descriptor index differs from the walk's entry
     - 1 SEQUENCE
     - Drop token, the walk advances (section 6.2)
   * - Trigger while the firing queue is full or no tag is free
     - 2 BUSY
     - Counted into the run's BUSY descriptor (section 6.5)
   * - Entry invalid, asks for a removed option, more than two beams at
       R = 1, a compounded line longer than 4,096 decimated samples, a depth
       step below 1/2, or an entry other than 0 that expects entry 0's
       descriptor
     - 3 CONFIG
     - Drop token
   * - aperture_start above 128, so the aperture passes element 191
     - 3 CONFIG
     - Line dropped at setup, descriptor of a drop token (section 6.3)
   * - Sample of a weighted pair within its window overwritten in the ring
       (section 4.5)
     - 4 OVERRUN
     - Line dropped
   * - Weighted pair's pointer more than 15 samples above its window base
     - 5 WINDOW
     - Line dropped, the index is clamped and never wraps
   * - Weighted pair's delay fraction outside the applied range of -1 to
       63/32 sample, so its delay is below its pointer by more than one
       sample or above it by two samples or more
     - 6 DELAY
     - Line dropped, the fraction is clamped
   * - ``i_adc_valid`` low in the cycle of the line's trigger or in any
       later cycle before the one in which its last output sample is taken
       at the front (section 4.6)
     - 7 ADC
     - Line dropped
   * - Output FIFO full
     - 8 OVERFLOW
     - Line dropped
   * - AXI error response on the line's data or on its in-progress
       descriptor
     - 9 AXI
     - Line dropped, no further data of the line is sent
   * - Place of a compounding group taken by a token or a BUSY reject, or
       missing, or a line of the group dropped for any cause
     - 10 COMPOUND
     - Group dropped, one descriptor (section 6.6)
   * - AXI error response on a final or BUSY descriptor
     - none
     - Status bit and interrupt only
   * - Trigger earlier than the firing-interval rule
     - none
     - Status bit and line flag, firing accepted
   * - Overrange sample on a weighted pair within its window
     - none
     - Flag and count in the descriptor, line kept
   * - Saturation in the filter or the accumulator
     - none
     - Flag in the descriptor, line kept

Section 5.6 gives the outcome wherever two register or table requests meet,
and section 6.5 the outcome of triggers that meet a full firing queue.

A pair with zero weight in both the current and the next aperture zone never
raises OVERRUN, WINDOW or DELAY. Its index is clamped.

A weighted pair whose pointer lies more than 15 samples above its window base
raises WINDOW and nothing else. Its clamped sample is undefined, and the lost
and overrange flags of that sample are never reported, whether or not it has
reached the window. The pair therefore never raises OVERRUN and never adds to
the overrange count. The other weighted pairs of the same output sample are
checked as usual.

8.1 Order of drop causes
------------------------

A line keeps the first cause that reaches its status in the line context
store (section 6.9), and its descriptor carries that cause. Each unit reports
a cause at a fixed point of the line, as the following table shows.

.. table:: Points at which a cause is reported

   ======================  =================  ==============================================
   Cause                   Reported by        Reported
   ======================  =================  ==============================================
   CONFIG (aperture)       Delay engine       At the line's setup, before its first beat
   DELAY                   Delay engine       One cycle after the first sample with a delay
                                              error is taken at the front
   OVERRUN, WINDOW, ADC    Delay buffer       Four cycles after the line's last beat is
                                              taken at the front
   OVERFLOW, AXI           DMA                When the DMA drops the line (section 7.5)
   ======================  =================  ==============================================

The order that follows from these points is listed below.

#. CONFIG found at setup (section 6.3) wins over every other cause, because
   the line takes no sample and no other unit reports a cause for it.
#. DELAY wins over OVERRUN, WINDOW and ADC in the same line, whatever the
   order in time of the samples or the ADC gap that raise them, because the
   delay buffer reports only after the line's last beat.
#. Among the delay buffer's causes, the cause of the first beat that raises
   one wins. On one beat OVERRUN of a pair within its window wins over
   WINDOW. ADC is raised at the last beat only, so it stands only when no
   beat raised OVERRUN or WINDOW.
#. A cause reported upstream wins over the DMA's OVERFLOW or AXI unless the
   DMA drops the line first. A word leaves the DMA's packer exactly 50 cycles
   after the front takes the last sample it depends on (46 in a build without
   HAS_COMPOUND), because every path after the sample window has a fixed
   latency (section 4.1). The DMA drops a line for a word that has left the
   packer, when the word finds the FIFO full or passes the slot end or when
   its burst receives an error response, so it can drop the line first only
   for a word whose last sample the front took at least that latency before
   the upstream report. An error response on the in-progress descriptor is
   tied to no word, and against an upstream cause the order is free: the
   cause that reaches the line status first is written.
#. The descriptor of a line or token that holds a compounding group place
   carries COMPOUND for any cause, the slot end included (sections 6.6 and
   7.5).
