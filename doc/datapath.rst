====================================
Mindanao-BF Fixed-Point Datapath
====================================

1. Design
=========

Every unit of the block computes on integers on fixed grids, and its
algorithm is given here bit-exactly, unit by unit in the order of the data
flow: conditioning, ring and window, delay, aperture, rotation, summation,
filter, compounding and output packing. A bit-true model built from these
rules reproduces the block's memory image. The port-level behavior,
registers and table formats are in the interface specification.

The notation below is used throughout.

* rnd(x, n) = floor((x + 2^(n-1)) / 2^n) is round half up by an arithmetic
  shift of n bits.
* floor(x / 2^n) is an arithmetic shift right.
* sat(x, w) clamps x to the range of a w-bit two's complement number.

2. Channel conditioning
=======================

The conditioning unit (``mbf_cond``) takes the 64 ADC lanes, routes them to
the receive channels, masks dead channels and removes the DC offset of every
channel with a first-order high-pass filter. Its output is one
``ring_sample_t`` per channel (15-bit signed value and the overrange flag),
which the delay buffer writes into its rings.

2.1 Pipeline
------------

The unit is a four-stage pipeline. A sample presented with ``i_adc_valid``
in cycle t leaves with ``o_valid`` in cycle t + 4, whatever the pattern of
valid cycles. The stages are listed below.

=====  ==============================================================
Stage  Operation
=====  ==============================================================
1      Input register of the 64 lanes, overrange flags and the index
2      Lane map within the groups of eight lanes: for channel c, every
       group gives its lane ``i_lane_map[c][2:0]``
3      Lane map across the eight groups: channel c takes the lane of
       group ``i_lane_map[c][5:3]``
4      High-pass filter, dead-channel mask, output register
=====  ==============================================================

``o_index`` is the value of ``o_sample_count`` in the cycle the sample was
at the ports. The lane map is a full crossbar, so several channels may take
the same lane. It is split over two stages to keep the wires from every lane
to every channel within one cycle each. A build with fewer channels splits
the lane number in the same way, with the low half of its bits (rounded down)
selecting within a group.

2.2 High-pass filter
--------------------

2.2.1 Number formats
~~~~~~~~~~~~~~~~~~~~

Every channel keeps a running mean M. The formats are given in the table
below.

===========  =======================  ======================================
Quantity     Format                   Meaning
===========  =======================  ======================================
x            14-bit signed integer    lane sample after the lane map
M            30-bit signed, 16        mean m = M / 2^16, reset to 0
             fraction bits
k            4-bit unsigned           ``i_hp_shift``, 0 to 15
y            15-bit signed integer    filter output (``SAMPLE_W``)
===========  =======================  ======================================

2.2.2 Algorithm
~~~~~~~~~~~~~~~

For each valid sample the output is formed from the old mean, then the mean
is updated::

    y  = floor((x * 2^16 - M + 2^15) / 2^16)
    M' = M - floor(M / 2^k) + x * 2^(16 - k)

The output is therefore x - m rounded half up. The update is
m += (x - m) / 2^k with the decay term M / 2^k truncated toward minus
infinity. The input term is exact because k never exceeds the 16 fraction
bits. M changes only on valid samples.

2.2.3 Range
~~~~~~~~~~~

M stays within [-8192 * 2^16, 8191 * 2^16 + 2^15] for any input sequence and
any k, so m is within the input range to half an LSB. y is then within
[-16383, 16383] and always fits ``SAMPLE_W`` without saturation. A constant
input settles to M = x * 2^16 + r with 0 <= r < 2^k, so the output of a
constant input settles to exactly 0. With k = 0 the mean is the previous
sample and y is the first difference of x. The -3 dB corner is close to
fs / (2 pi 2^k) for k of 3 or more (about 40 kHz at k = 8).

2.2.4 Bypass and dead channels
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``i_hp_bypass`` high the output value is x, sign-extended to 15 bits. A
channel with its bit of ``i_dead_channels`` set outputs value 0 and overrange
0. In both cases M keeps running on x, so it needs no restart when the
setting changes. The overrange flag of a live channel is the flag of its lane
and travels with the sample.

3. Channel delay buffer
=======================

The delay buffer (``mbf_dbuf``) writes every conditioned sample into a
2,048-sample ring per channel and keeps, per channel, a window of the samples
that the four beams read at the current output sample. Each ring is one
single-port 512x64 macro holding four 16-bit samples (``ring_sample_t``) per
word. Each beam selects its sample from the window with a 16-to-1
multiplexer. The buffer holds the front (``o_ready`` low) while a needed
sample is not in its window, and reports ring overruns, window errors, ADC
gaps and overrange counts per line.

Sample indices are absolute and modulo 2^32. The sample of pair (c, b) at
the front is s = ``i_line_ts`` + ``i_ptr[c][b]``.

3.1 Ring write
--------------

Samples arrive with consecutive indices ``i_index``. Sample s belongs to
lane s mod 4 of the word at address (s mod 2,048) / 4. Lanes 0 to 2 are held
in an assembly register. The sample of lane 3 completes the word, which waits
in a pending register for the next write slot.

A free-running 2-bit slot counter, 0 in the first cycle after reset, divides
time into slots. Slot 0 writes the pending word to every ring, if there is
one. Slots 1 to 3 are read slots. A word completes at most once every four
cycles, so the pending word is always written before the next one completes.

The ring count W is the index one past the last sample written to the RAM, a
multiple of 4. It is 0 after reset and becomes w + 4 when the word starting at
sample w is written. The ring fill G is the number of samples written since
reset, 0 after reset, rising by 4 with each write and held at 2,048. A reset
therefore empties the ring, even though the RAM keeps its contents. The word
in assembly and the pending word are dropped, but lanes already in the
assembly register stay and are written with the first word after reset.

3.2 Window
----------

3.2.1 Base
~~~~~~~~~~

The window of channel c starts at the base, the smallest pointer of the four
beams of the channel::

    base[c] = min(ptr[c][0], ptr[c][1], ptr[c][2], ptr[c][3])

All four beams count, also beams that the line does not use and pairs
outside the aperture. The delay engine moves every pointer by 0 or 1 per
output sample, so the base also moves by 0 or 1, and it never decreases.

The window holds the base as the previous output sample left it (b0). For the
sample now at the front the step is 1 when every beam's pointer differs from
b0, else 0. The step is applied when the sample is taken (``i_advance``).

3.2.2 Buffer
~~~~~~~~~~~~

Each channel has a 24-entry buffer. Entry i holds sample ``i_line_ts`` + b0 +
i, so entries 0 to 15 form the window and entries 16 to 23 are read ahead.
The buffer is filled in order. Its fill count F is the number of entries,
from entry 0, that hold their sample. Each entry carries a lost flag beside
the sample.

3.2.3 Loading
~~~~~~~~~~~~~

Each channel keeps a load index L, the next sample to read, with L - b0 the
count R of entries loaded or in flight. In a read slot the channel reads the
word that holds sample L when both conditions below hold.

* The word is written: W - floor4(L) > 0, with the difference taken as a
  signed 32-bit value and floor4(L) = L with its two low bits cleared.
* It fits: R + (4 - L mod 4) <= 24.

Lanes L mod 4 to 3 of the word are read and L moves to the next word. The word
is lost when W - floor4(L) > G at the read (G = 2,048 once the ring has
filled), and every sample read from it carries the lost flag. The word lands
in the buffer in the next cycle, behind the samples already there. When the
base passes a sample that was never loaded, which only happens on a channel
that no beam needs, that sample is skipped.

Each channel registers the written and lost conditions of its load word one
cycle ahead. Every group of eight channels holds its own copy of W and G,
together with the index of the pending word and the write decision of the
current cycle, both registered a cycle early, and forms W and G of the next
cycle from them. Every copy equals W and G in every cycle. The channel
evaluates the next W and G for the word that L holds, the word after it and
the word of a restart, then keeps the one that L moves to. The conditions in a
read slot are therefore exactly those above, the subtraction lies outside the
loop that moves L, and the ring counter's loop and sum stay within each group.

Because a sample is read at most 23 entries ahead of the base, a sample that
the front takes with a lag of at most 2,040 samples (the count of samples
received minus s) is never lost. A lag of more than 2,088 samples at the first
output sample of a line always gives lost samples, because every window is
loaded anew at the line switch. A sample that lies below the first word
written after the last reset is always lost.

3.3 Beam selection
------------------

For pair (c, b) the index into the window is::

    i = ptr[c][b] - base[c]

where base is the base of the current output sample. When i <= 15 the pair
takes entry i. An index above 15 is never reduced modulo 16. It is clamped to
15, and the pair takes the sample at base + 15. When the pair is needed
(section 3.4) this is a window error.

A clamped pair does not hold the front, so it can read entry 15 + step before
that entry is loaded (15 + step >= F), while the entry may still hold a sample
of the previous line. The sample of a clamped pair is therefore undefined. Its
lost and overrange flags are never reported, whether the entry is loaded or
not. A needed clamped pair raises DROP_WINDOW and nothing else (sections 3.6.1
and 3.6.2).

The selected samples of all pairs are registered into ``o_sample`` on
``i_advance`` (F1). For a tap line, ``o_tap_samples[t]`` is the selection of
beam 0 of channel ``i_line_tap_channels[t]``, taken in the same cycle.

3.4 Needed pairs and readiness
------------------------------

A pair is needed when ``i_active[c][b]`` is high. On a tap line the needed
pairs are instead beam 0 of the four tap channels, and ``i_active`` is
ignored.

``o_ready`` is high for a token beat. For any other beat it is high when the
windows belong to the beat's line (section 3.5) and every needed pair has its
sample in the buffer. Exactly, with d = ptr[c][b] - b0, a needed pair holds
the front while d < 17 and d >= F. A needed pair with d of 17 or more is a
window error and does not hold the front, so a window error never stalls the
line. The sample of an inactive pair is not waited for and may be stale.

3.5 Line switch
---------------

The buffer keeps the next line's bases from ``i_next_ptr`` and
``i_next_ts`` while ``i_next_valid`` is high. It restarts every window of the
next line, with R = F = 0, b0 = min over beams of ``i_next_ptr`` and L =
``i_next_ts`` + b0, in the first of the cycles below.

* The last beat of the current line is taken.
* A later cycle, when the current line has already ended.
* The cycle after a start beat that the windows do not belong to is
  presented without a matching preload. The bases then come from the start
  beat's own ``i_ptr`` and ``i_line_ts``.

The windows belong to a line when its ``i_line_ts`` equals the timestamp of
the restart. A preload that begins after ``i_next_valid`` was low is taken
for a new line and restarts the windows even when its timestamp equals that
of the current windows, because two triggers in one ADC gap give two lines
with one timestamp. When the next line's samples are already in the ring, its start
beat is ready at most 8 cycles after the previous line's last beat was taken
(10 cycles without a preload). When the front is idle for 16 cycles or more
after a preload, the start beat is ready at once.

3.6 Line checks
---------------

3.6.1 Causes
~~~~~~~~~~~~

Each beat of a line that is taken may raise one of the causes below. Within a
beat the first row that applies wins.

===============  =============================================================
Cause            Condition on the beat
===============  =============================================================
DROP_OVERRUN     a needed pair with i <= 15 selects a sample with the lost
                 flag
DROP_WINDOW      a needed pair has i > 15
DROP_ADC         the beat is the line's last and ``i_line_gaps`` differs from
                 ``i_gap_count`` in that cycle
===============  =============================================================

A needed pair with i > 15 counts only for DROP_WINDOW. Its selected sample
never raises DROP_OVERRUN, even when that sample has the lost flag. Every
other needed pair of the beat is checked as usual, so DROP_OVERRUN of another
pair still wins over DROP_WINDOW on the same beat.

The cause of the line is the cause of its first beat that raises one. The
datapath continues in every case, with the clamped sample on a window error.

3.6.2 Overrange count
~~~~~~~~~~~~~~~~~~~~~

The overrange count of a line is the number of needed pairs with i <= 15,
summed over the line's beats, whose selected sample has the overrange flag
set. A window-error pair never adds to the count, whether its clamped entry is
loaded or not. The count saturates at 65,535.

3.6.3 Event
~~~~~~~~~~~

Four cycles after the line's last beat is taken, ``o_event`` is valid for one
cycle when the line has a cause or a nonzero overrange count. It carries the
line's tag, its cause (DROP_NONE when it has none), ``flags.overrange`` set
when the count is nonzero, the other flags clear, and the count. A line sends
at most one event. Token beats are never checked.

3.7 Tap delay line
------------------

``mbf_tap_delay`` delays the tap stream {valid, marker, four samples} by
exactly ``LATENCY`` cycles (1 to 256), so that tap lines reach the DMA with
the latency of the beam path. Valid flags run in reset flops. The 71 bits of
marker and samples run in flops when LATENCY x 71 <= 4,096 bits (LATENCY up
to 57), and otherwise through a 256-entry two-port RAM of three 256x32
macros, written only on valid beats.

In ``mbf_top`` the latency is the sum of the rotation, summation, beam filter
and compounding latencies (17 + 3 + 23 + 4), which is 47 cycles with
compounding and 43 without. Both fit in flops.

4. Focusing delay engine
========================

The delay engine gives every channel c and beam b, for every output sample k,
the read pointer and the signed fraction of the delay

   T = t_tx(P) + \|P - E_c\|,   P = O_b + r(k) u_b,   r(k) = (n0 + k) s

where O_b and u_b are the origin and direction of the beam, E_c the element
connected to the channel, n0 the start sample and s = ds / 2^14 the depth step
of the line entry. All lengths are in sample-distance units (c / fs), so T is
in samples after the trigger.

The receive distance is tracked without a square root. For each pair the
engine holds the integer distance D, the residual E = Q - D^2 of the squared
distance Q and the first difference dQ of Q. One output sample adds dQ to E,
moves D by at most one and adds the constant second difference to dQ. The
fraction E / (2D + 1) is formed by a divider outside the loop, and the
transmit time, the distance and the fraction are summed and rounded once to
1/32 sample.

4.1 Notation and grids
----------------------

Every value is an integer on a fixed grid, with rnd and floor as defined in
section 1. Products are exact. A result narrower than its expression keeps its
low bits (two's complement wrap), and inside the valid ranges of section 4.8
no value wraps.

The grids of the engine are listed below.

=====================  ========  =========  =====================================
Quantity               Bits      Grid       Meaning
=====================  ========  =========  =====================================
ex, ez, ox, oz, vx ..  s24       1/64 um    Geometry and line-table codes
sigma                  u32       2^-36      Sample-distance units per 1/64 um
ux, uz, ax, az         s25       2^-23      Beam and transmit direction
ds                     u14       2^-14      Depth step s
off                    s24       2^-8       Transmit offset, samples
r0                     u30       2^-14      n0 ds
su_x, su_z             s32       2^-30      Step vector s u
v_x, v_z               s34       2^-16      Focus at sample 0, O + r0 u
p_x, p_z               s34       2^-16      Scaled element position
cq                     u25       2^-24      \|s u\|^2
Q0                     u56       2^-24      Squared distance at sample 0
E                      u41       2^-24      Residual Q - D^2, 17 integer bits
dQ                     s42       2^-24      First difference of Q
ddQ                    u26       2^-24      Second difference, 2 cq
D                      u16       1          Integer distance
q                      u10       2^-10      Fraction of the distance
t                      s50       2^-32      Linear transmit time
T12                    s32       2^-12      Delay sum with the rounding half
T32                    s25       2^-5       Rounded delay
=====================  ========  =========  =====================================

4.2 Line constants
------------------

The constants below are computed once per line for each beam b, from the
decoded line entry and the scale sigma of the line's geometry bank. A beam
above beams_minus_one takes the origin, direction and NCO profile of beam 0,
so its pointers follow beam 0 and never move a channel's window base. Its
weights are zero.

=================  ==========================================================
Constant           Definition
=================  ==========================================================
r0                 n0 ds
su_x               rnd(ds ux, 7), likewise su_z with uz
v_x                rnd(2 ox sigma + r0 ux, 21), likewise v_z with oz, uz
O_x (broadcast)    rnd(2 ox sigma, 25) on the Q16.12 grid of spos_t
cq                 rnd(su_x^2 + su_z^2, 36)
ddQ                2 cq
=================  ==========================================================

The linear transmit time t of each beam starts at t0 and advances by tstep per
output sample. Its constants depend on the transmit model as follows.

==============  ==========================================  =================================
Model           t0                                          tstep
==============  ==========================================  =================================
Focused         r0 2^18 + off 2^24                          ds 2^18
Plane wave      rnd(v_x ax + v_z az, 7) + off 2^24          rnd(su_x ax + su_z az, 21)
Diverging       off 2^24                                    0
==============  ==========================================  =================================

With HAS_WAVE_TX = 0 every line is computed as focused. The diverging model
adds the tracked distance to the transmit source (section 4) to t.

4.3 Channel setup
-----------------

Setup sweeps one slot per cycle through a pipeline, with the four beams in
parallel. The first slot is the transmit source V (tx_source codes), the next
64 are the channels in the order of the geometry reads. Channel c reads
element e = s_ap + ((c - s_ap) mod 64) for aperture start s_ap. The geometry
word is registered at the delay engine's port before it enters the sweep. For
the codes (x, z) of the slot and each beam:

1. p_x = rnd(x sigma, 20), p_z likewise (the broadcast o_setup_pos is
   rnd(x sigma, 24) on the Q16.12 grid).
2. d_x = v_x - p_x and d_z = v_z - p_z, 34 bits.
3. Q0 = min(rnd(d_x^2 + d_z^2, 8), 2^56 - 1).
4. dQ0 = 2 rnd(d_x su_x + d_z su_z, 22) + cq.
5. D0 = floor(sqrt(floor(Q0 / 2^24))), by a restoring integer square root of
   two result bits per stage.
6. E0 = Q0 - D0^2 2^24. Its integer part is the remainder of the square root
   and its 24 fractional bits are those of Q0.

The slot pipeline has the stages below. Every wide sum is split into two
carry chains of about half its width, because synthesis maps a sum as one
carry chain.

.. list-table:: Setup pipeline
   :header-rows: 1

   * - Stage
     - Operation
   * - S1 to S2
     - p_x and p_z, split multipliers (step 1)
   * - S3
     - d_x and d_z (step 2)
   * - S4 to S6
     - d_x^2, d_z^2, d_x su_x and d_z su_z, split multipliers with their
       carry-save sum registered ahead of the final carry chain
   * - S7
     - Lower and upper halves of the two sums of steps 3 and 4. The upper
       half is formed for both carries of the lower one, and the saturation
       test of Q0 is made on both forms. The dot product sum takes cq above
       its rounding bit in one carry-save level.
   * - S8
     - The carry of each lower half selects its upper half, giving Q0 and dQ0
   * - S9 to S16
     - Square root, two result bits per stage (steps 5 and 6)
   * - S17
     - D0 and E0 registered ahead of the divider
   * - S18 to S20
     - Fraction of the distance (section 4.5)
   * - S21
     - Delay sum and pointer of the first output sample, result registers

The state (E0, dQ0, D0) of every channel and of the source is written to the
shadow state of the next line. The pointer of the first output sample is
formed from it by sections 4.5 and 4.6 (with no previous pointer) and
presented on o_next_ptr. For a tap line o_next_ptr is n0 for every pair.

Every line goes through the same setup, whatever its beam count and output
mode, and all four beams are computed. The trackers of a tap line do not
step. A line whose aperture start exceeds 128 ends its setup at the decode
of its words, before the first slot, and is dropped with CONFIG
(microarchitecture specification, section 5.7).

4.4 Tracking recurrence
-----------------------

On each output sample the state of every pair (and of the four transmit
source trackers) moves from sample k to k + 1 as follows, with
S = E + dQ on 44 signed bits:

=============================================  ============================  ========
Condition                                      E'                            D'
=============================================  ============================  ========
S - (2D + 1) 2^24 >= 0                         S - (2D + 1) 2^24             D + 1
S < 0 (and the first condition false)          S + (2D - 1) 2^24             D - 1
otherwise                                      S                             D
=============================================  ============================  ========

Then dQ' = dQ + ddQ and t' = t + tstep. The state of sample 0 is
(E0, dQ0, D0, t0). E stays in [0, (2D + 1) 2^24) on every sample.

The corrections are whole multiples of 2^24, so the 24 fractional bits of E
and dQ only pass a carry into the whole parts. Each tracker registers the
carry of the fractional sum of E + dQ one sample ahead, and keeps the carry of
the fractional sum of dQ + ddQ pending until the next whole sum takes it in.
The recurrence that must close in one cycle is then the sum of the whole
parts and its two compares.

4.5 Fraction and delay sum
--------------------------

The fraction uses the residual truncated to 6 fractional bits:

   N = floor(E / 2^18),   M = (2D + 1) 2^6,   q = floor(2^10 N / M)

q is formed by ten restoring division steps (three per pipeline stage, the
last from the registered remainder). A stage takes its three steps at once by
comparing 8r with every multiple d to 7d side by side, which gives the same
quotient bits and remainder with one carry chain per stage. With root(D, q) = D 2^12 + q 2^2 on the
2^-12 grid, the delay of the pair is

   T12 = root(D, q) + root(D_tx, q_tx) + floor(t / 2^20) + 64

   T32 = floor(T12 / 2^7)

where root(D_tx, q_tx) is the source tracker of the beam for a diverging line
and 0 otherwise. The constant 64 makes the shift a round half up to 1/32
sample. The pointer candidate is cand = floor(T32 / 32), held to [0, 65535].

4.6 Pointer and fraction
------------------------

The pointer of the first output sample of a line is cand. On every later
sample the pointer rises by one if cand is above the previous pointer (and the
previous pointer is below 65535) and holds otherwise, so it never moves back
and never steps by more than one. The applied fraction is

   f = T32 - 32 ptr

and o_frac is f held to [-32, 63]. A pair with f < -32 or f > 63 is marked
outside, which the DELAY check of the interface uses. On a tap line every
pair takes ptr = n0 + k (modulo 2^16) and frac = 0. A token beat leaves
pointers and fractions unchanged.

4.7 Latency
-----------

The tracker state is five enabled cycles ahead of F0: three divider stages,
the delay sum register and the F0 register. The whole pipeline moves on
i_advance, and also while F0 is empty, so it fills without a hold. The next
line is loaded from the shadow state in the cycle its predecessor's last
sample leaves the tracker, so a line switch adds no cycle when the next setup
is done.

The cycles of a setup are listed below, counted from the cycle in which the
request is taken, with every read granted in its request cycle. Every cycle
that a read waits for its grant adds one cycle.

.. list-table:: Setup timing
   :header-rows: 1

   * - Cycle
     - Step
   * - 1 to 16
     - Line-table reads, each word returned two cycles after its grant
   * - 19
     - Decode of the last word, which arrived in cycle 18
   * - 20
     - ``o_setup_entry_valid`` and the start of the beam constants
   * - 37
     - Transmit source enters the setup pipeline
   * - 38 to 101
     - Geometry reads, each word returned one cycle after its grant
   * - 103
     - Last channel enters the setup pipeline from the port register
   * - 124
     - Last channel leaves the 21 stages of section 4.3
   * - 126
     - ``o_setup_done``, within the budget of 128 cycles

The beam constants take one operation per cycle on two multipliers, twelve
for the focus and curvature terms and eight more for the plane-wave terms,
which run during the sweep. The last of the twelve is issued in cycle 32 and
passes the two multiplier stages, the sum register, the rounding register and
the output copy, so the transmit source enters in cycle 37. The sum of the two
products is registered before it is rounded. The rounded constants stay next
to the multipliers, where the plane-wave terms read v_x and v_z back, and the
channel setup, the transmit time and the trackers take copies registered one
cycle later. The two registers keep the multiplier paths short in the
whole-block layout.

4.8 Accuracy and valid ranges
-----------------------------

The error of an applied delay against the exact delay of the quantized table
values is the sum of the terms below.

==========================================  ===================================
Source                                      Bound, samples
==========================================  ===================================
Final rounding                              1/64
Root approximation E / (2D + 1)             f (1 - f) / (2D + 1) <= 1/(8D + 4)
Quotient truncation                         2^-10
Residual truncation to 2^-6                 2^-6 / (2D + 1)
Position grids (2^-16) and step vector      below 2^-14
Grid of ddQ over 2^16 samples               below 2^-10
Linear transmit time to 2^-12               2^-12
==========================================  ===================================

Near the face of a phased probe (D of about 55 samples at 2 mm and
1,650 m/s) the terms other than the final rounding stay below 1/256. The
diverging model adds the root and quotient terms once more for the source
distance, which is far larger.

The results hold for the ranges below, which every valid line meets.

* Scaled positions, focus points and element distances below 2^15 samples
  (about 680 mm at 1,400 m/s), so D < 2^16 and Q0 < 2^32.
* Depth step 0x2000 to 0x3FFF and \|u\| close to 1, so the focus moves less
  than one sample per step and D changes by at most one.
* A line length of 0 is taken as one sample.

5. Aperture and apodization engine
==================================

The aperture engine (``mbf_apod``) gives every channel-beam pair a 12-bit
window weight that is constant over a zone of 16 output samples, following the
zone-based update of "Efficient digital beamforming for medical ultrasound
imaging", section 4.4. A pair is inside the aperture when its element is alive,
its lateral distance from the beam line is less than r / (2F) and the focus
lies inside the element's acceptance cone. Its weight is the window-table entry
at the normalized lateral position. The lateral distance of each pair is
constant over a line and is computed once at setup, and so is the range of
zones in which the focus is inside the cone. Per zone, only the reciprocal of
the depth changes, and it is common to all beams of a line, so one tracker
serves them.

The engine evaluates 32 pairs per cycle (eight channels, four beams), so one
zone takes 8 cycles. The other half of its capacity evaluates zones 0 and 1
of the next line in the background, which keeps a line switch free of cost
when the next setup has finished in time (section 5.6).

5.1 Lateral gate
----------------

For each setup element (channel c, position E from ``i_setup_pos``) and each
beam b (origin O from ``i_setup_origin[b]`` as present with the element, and
direction u from the line entry), the steps below are exact integer
operations in the order given. ``>>>`` is an arithmetic shift (floor).

.. list-table:: Gate computation
   :header-rows: 1

   * - Step
     - Operation
     - Format
   * - 1
     - dx = (E.x - O.x) >>> 6, dz = (E.z - O.z) >>> 6
     - 23 bits signed, Q17.6
   * - 2
     - ux = sin_v >>> 5, uz = cos_v >>> 5
     - 20 bits signed, Q1.18
   * - 3
     - cp = dx * uz - dz * ux
     - 44 bits signed, exact
   * - 4
     - L = min(abs(cp) >> 18, 2^22 - 1)
     - 22 bits, Q16.6 sample units
   * - 5
     - g = L * f_number
     - 30 bits
   * - 6
     - G = 2^26 - 1 if g >= 2^26, the element is dead, b >
       ``beams_minus_one`` or the line is a tap line, and G = g otherwise
     - 26 bits

With F = f_number / 16, G / 4 equals 128 * 2F * L, so 128 x = G / (4 r) for
the normalized lateral position x = 2F L / r. G = 2^26 - 1 is never inside.

5.2 Acceptance cutoff
---------------------

The focus F of beam b is accepted by the element at E with normal n when the
cosine of the angle between n and F - E is at least c = ``accept_cos`` / 4096.
Since c is never negative, the cone is bounded by two rays, n turned by
+acos(c) and by -acos(c), and F is inside exactly when F - E lies on the inner
side of both.
Along the beam line each side test is linear in the zone index z, so the
accepted zones of a pair form one interval [Z_first, Z_last], which setup
finds with one division per ray. Each zone then costs two compares.

The line constants below are computed from the held ``i_setup_entry`` and are
ready 9 cycles after ``i_setup_entry_valid``. The first ``i_setup_elem_valid``
must therefore come at least 8 cycles after ``i_setup_entry_valid`` (an
assertion checks it). The delay engine sends its first channel 23 cycles
after ``o_setup_entry_valid``.

.. list-table:: Line constants of the cutoff
   :header-rows: 1

   * - Name
     - Operation
     - Format
   * - s
     - floor(sqrt(2^24 - a^2)), with a = ``accept_cos`` as an integer
     - 13 bits unsigned, Q0.12
   * - R0
     - ``start_sample`` * ``depth_step``
     - 30 bits unsigned, Q16.14
   * - H_b
     - (R0 * u) >>> 31 for u = ``sin_v`` and ``cos_v`` of beam b
     - 23 bits signed, Q.6
   * - W_b
     - (``depth_step`` * u) >>> 17 for both components
     - 22 bits signed, Q.16

H_b is the zone-0 focus relative to the beam origin and W_b the focus advance
per zone (16 s u). For every element and beam the steps below follow, with
nx = ``normal_sin`` and nz = ``normal_cos`` (Q1.14) and d = (dx, dz) from
step 1 of section 5.1.

.. list-table:: Accepted zones of a pair
   :header-rows: 1

   * - Step
     - Operation
     - Format
   * - 1
     - g0 = ((nx a + nz s) >>> 14, (nz a - nx s) >>> 14),
       g1 = ((nz s - nx a) >>> 14, (-(nz a + nx s)) >>> 14),
       each sum formed exactly before the shift
     - 17 bits signed, Q.12
   * - 2
     - V = H_b - d, per component
     - 24 bits signed, Q.6
   * - 3
     - A_i = (g_i.x W.z - g_i.z W.x) >>> 12,
       C_i = (g_i.x V.z - g_i.z V.x) >>> 12
     - A 28 bits, Q.16, C 30 bits, Q.6, signed
   * - 4
     - ray i accepts zone z when z A_i + 2^10 C_i >= 0
     - exact
   * - 5
     - q_i = floor(2^10 abs(C_i) / abs(A_i)), and saturation when
       abs(C_i) >= 8 abs(A_i)
     - 13 bits
   * - 6
     - bounds of ray i from the table below
     - 13 bits each
   * - 7
     - Z_first = max of the two first zones, Z_last = min of the two last zones
     - 13 bits each

The bounds of one ray follow from the signs of A_i and C_i as listed below.
N stands for 8191 and a ray that accepts no zone has the bounds (N, 0).

.. list-table:: Bounds of one ray
   :header-rows: 1

   * - Case
     - First zone
     - Last zone
   * - A > 0, C >= 0
     - 0
     - N
   * - A > 0, C < 0
     - ceil(2^10 abs(C) / A), or N if saturated or above N
     - N
   * - A < 0, C >= 0
     - 0
     - q, or N if saturated
   * - A < 0, C < 0
     - N
     - 0
   * - A = 0
     - 0 if C >= 0, otherwise N
     - N if C >= 0, otherwise 0

The steps run in a pipeline of ten stages (A1 to A10), six of which form the
quotients at two bits per stage, so the bounds of an element follow 10 cycles
after its stage A0 register.

Zone z of the line is accepted when Z_first <= z <= Z_last. Zone indices run
up to 4098 (section 5.6), so N never admits a zone. Dead elements, unused beams
and tap lines have no weight whatever their bounds. The cutoff is exact for the
integers above. Against the cosine computed in real arithmetic from the
quantized positions, directions and normals, the decision may differ only
where the angle between n and F - E is within 2^-10 + (1/16 + z / 2^14) /
abs(F - E) rad of acos(c), with abs(F - E) in sample units. The first term
covers g and s, the second the truncation of H, d, W, A and C.

5.3 Depth reciprocal
--------------------

The depth of zone z is taken at its first sample k = 16 z:

    R_z = (start_sample + 16 z) * depth_step   (30 bits, Q16.14)

and is clamped to R'_z = max(R_z, 2^18), that is r >= 16 sample units. The
reciprocal y_z (28 bits, y = 2^31 / r) is obtained as follows.

.. list-table:: Reciprocal per zone
   :header-rows: 1

   * - Zone
     - Rule
   * - 0, 1, 2
     - y_z = floor(2^45 / R'_z), restoring division at setup
   * - 3 and later
     - one Newton step from y_(z-1) toward R'_z, below

The Newton step is

    t = R'_z * y_(z-1)                              (58 bits)
    e = ((2^46 - t) mod 2^61) >> 15, lowest 32 bits
    y_z = ((y_(z-1) * e) >> 30), lowest 28 bits

The step always underestimates 1/r. Its relative error is at most
(16 s / r_(z-1))^2 with s = depth_step / 2^14, which is 1% at r = 80 (2 mm at
s = 1/2), 0.16% at 5 mm and below 0.01% past 20 mm.

5.4 Weight per zone
-------------------

For zone z with reciprocal y, let n be the number of leading zeros of y in 28
bits and m = bits 27 to 12 of (y << n) (16 bits). For each pair:

    V = ({G, 3'b000}) >> n                           (29 bits)
    accepted = (Z_first <= z) and (z <= Z_last)
    inside = accepted and (V < 2^16) and (P < 2^31), with P = V[15:0] * m (32 bits)
    index = P[30:24]
    weight = inside ? table[banks[TABLE_APOD]][index] : 0

P / 2^24 approximates 128 x, so index = floor(128 x) for x < 1 and the pair is
inside exactly when 128 x < 128, to within the quantization below. This is the
equivalent of floor(127 x) with the edge at x = 1 that the table of 128
entries allows without a multiply. A rectangular window is a table of 4095 in
every entry.

The table below lists the quantization that a model must allow, relative to
x computed in real arithmetic from the quantized positions and directions.

.. list-table:: Aperture quantization
   :header-rows: 1

   * - Source
     - Bound
   * - Lateral distance L
     - 0.05 + (abs(E.x - O.x) + abs(E.z - O.z)) / 2^18 sample units
   * - Reciprocal, zones 0 to 2
     - 2^-13 relative
   * - Reciprocal, zone z >= 3
     - 2^-13 + (16 s / r_(z-1))^2 relative, toward smaller x
   * - Scaling of G and m
     - 1/128 in 128 x

5.5 Outputs
-----------

The table below gives the outputs for the F0 sample presented with depth
index start_sample + k in zone z = floor(k / 16).

.. list-table:: Aperture outputs
   :header-rows: 1

   * - Condition
     - ``o_weight[c][b]``
     - ``o_active[c][b]``
   * - Line sample (including its start beat)
     - W_z
     - W_z != 0 or W_(z+1) != 0
   * - Token beat, tap line or ``i_front_valid`` low
     - 0
     - 0

W_(z+1) is evaluated for every zone of a line, also past its last sample, so
the last zone's flag includes the next depth zone. The outputs change only
with ``i_advance``, except while ``o_ready`` is low.

5.6 Zone schedule and line switch
---------------------------------

On the advance of a line's start beat the engine takes zones 0 and 1 from its
shadow sets and starts zone 2. On the advance of the last sample of every zone
it moves zone z+1 to current, z+2 to next, and starts zone z+3. A zone job
issues eight slots of 32 pairs and lands 4 cycles after its last slot, within
12 cycles of the zone start, so a zone never waits at one output sample per
cycle.

The Newton step of zone z+3 starts with the job of zone z+2. It takes 13
cycles, four for the digits of each product and one each for the start, the
last sum of each product, the error term and the result. The next job can
start 15 cycles after it at the earliest, on the first zone of a line.

The setup broadcast fills the shadow gate store 4 cycles after each element
and the shadow bound store 11 cycles after it, and computes the three seed
reciprocals, which are ready 45 cycles after ``i_setup_entry_valid``. A slot
is a group of eight channels that share an address (channels 8j to 8j + 7).
Once the seeds are ready, zone 0 and then zone 1 of every slot whose eight
bounds are stored is evaluated in a cycle left free by the running line, the
lowest such slot and zone 0 first. ``i_setup_done`` itself is not used. The
table below gives the resulting timing.

.. list-table:: Line switch timing
   :header-rows: 1

   * - Item
     - Value
   * - ``o_ready`` high after the cycle of ``i_setup_done``, front idle,
       channels broadcast in channel order
     - 16 cycles at most
   * - The same, channels broadcast in any order
     - 23 cycles at most
   * - Zones 0 and 1 ready after ``i_setup_done``, line running at full rate,
       channel order
     - 23 cycles at most
   * - ``o_ready`` low
     - only on a non-token start beat whose zones 0 and 1 are not ready
   * - Tap line or token
     - ready at once, all weights zero

A zone boundary would also hold the front if the next zone's weights were
late, which the schedule above rules out (an assertion checks it). A line
switch costs the front nothing from this unit when its setup finished that
long before the previous line's last sample. When the front waits for the
setup itself, the switch adds at most 16 cycles after ``i_setup_done`` with
the channels in channel order, as the delay engine sends them (measured by the
``apod`` unit test). The last element reaches the bound store 11 cycles after
its broadcast and its slot lands 5 cycles later. With the channels in another
order, the slots complete together at the end and the 16 slot evaluations
follow one per cycle. A new ``i_setup_entry_valid`` may arrive only after the
previous setup's line has started.

6. Phase-rotation weighting
===========================

The rotation unit (``mbf_rot``) forms, for every channel n and beam b, the
complex product of the selected sample x, the aperture weight a and the unit
phasor of phi = omega_b f_nb - theta_b. A per-beam NCO provides the
demodulation frequency omega_b and phase theta_b. Each of the 256 pairs uses
two real multiplies (a x and omega f) and a 14-step CORDIC rotation whose gain
is carried into the output scale, following the CORDIC phase rotator of
"Efficient digital beamforming for medical ultrasound imaging", section 3.1.2.

6.1 NCO profiles
----------------

6.1.1 Segment format
~~~~~~~~~~~~~~~~~~~~

Each beam follows profile ``beam[b].nco_profile`` of the filter-table bank
``banks[TABLE_FILT]`` of its line. A profile has eight segments
(``nco_segment_t``) with the fields below.

.. list-table:: NCO segment fields
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``start_sample``
     - 16, unsigned
     - first depth index d of the segment
   * - ``freq``
     - 24, unsigned
     - frequency at ``start_sample``, cycles per output sample times 2^24
   * - ``slope``
     - 24, signed
     - frequency change per output sample, in units of 2^-16 of a ``freq`` LSB

Segment 0 is always in use. Segment j (j >= 1) is in use while every segment
from 1 to j has a ``start_sample`` strictly greater than its predecessor's.
The first segment that breaks the rise ends the profile, and it and all later
segments are ignored. A profile with one segment therefore needs only
``seg[1].start_sample <= seg[0].start_sample``.

6.1.2 Frequency
~~~~~~~~~~~~~~~

The frequency is held in a 40-bit accumulator F with 16 fraction bits. For
depth index d (``o_front_depth`` of the delay engine, d = start_sample + k),
let j(d) be the highest segment in use with ``seg[j].start_sample <= d``, or 0
if there is none. Then

    F(d) = (seg[j].freq * 2^16 + seg[j].slope * (d - seg[j].start_sample)) mod 2^40

with d - start_sample taken as a signed 17-bit value, so segment 0 also
extends linearly below its start. The frequency word used for sample d is
omega(d) = F(d) >> 16 (24 bits, truncated).

The hardware obtains F at the line's first sample by a 17-cycle serial
multiply during setup, then adds the sign-extended slope once per output
sample, and reloads ``seg[j+1].freq * 2^16`` on the sample whose depth equals
``seg[j+1].start_sample``. This gives exactly the closed form above.

6.1.3 Phase
~~~~~~~~~~~

theta (24 bits, 2^-24 of a turn) is 0 at the first sample (k = 0) of every
line and advances after each sample by that sample's frequency word:

    theta(k+1) = (theta(k) + omega(start_sample + k)) mod 2^24

Frequencies are given per output sample, which equals one ADC sample for a
focused line with ``depth_step = 0x2000`` and for a plane-wave line whose
step is set so that its echo time advances one sample per output sample. The
same word is taken as cycles per ADC sample for the fractional delay in
section 6.2, so the profile of a line with any other step must be programmed
in those units. Tokens advance neither F nor theta.

6.2 Products
------------

6.2.1 Operands
~~~~~~~~~~~~~~

The unit registers the F0 fraction f (``frac_t``, signed 7 bits, 1/32
sample) and the weight a (12 bits unsigned) in every cycle, and, per beam,
omega and theta of the presented sample on ``i_advance`` (stage F1). A token
beat registers a = 0. The delay buffer presents the sample x
(``ring_sample_t.value``, 15 bits signed) at F1. The overrange bit is not
used here.

At F2 the sample is registered where it enters the unit, and the fraction and
weight are registered again to stay with it. Each group of eight channels
takes its own registered copy of omega and theta of every beam, so an NCO
output drives only the copies and not 64 lanes. Stage C1 follows F2.

6.2.2 Arithmetic
~~~~~~~~~~~~~~~~

The steps below are exact integer operations in the order given.

.. list-table:: Product datapath
   :header-rows: 1

   * - Stage
     - Operation
     - Result
   * - C1
     - s = a * x
     - 27 bits signed, exact
   * - C1
     - phi = (omega * f - theta * 2^5) mod 2^29
     - 29 bits, 2^-29 of a turn, never rounded
   * - C2
     - w = s >>> 3 (arithmetic shift, floor)
     - 24 bits signed
   * - C2
     - quadrant q = (phi[28:27] + phi[26]) mod 4, residual z0 = phi[26:0] as signed
     - z0 within +/- 1/8 turn
   * - C2
     - (x0, y0) = (w, 0), (0, w), (-w, 0) or (0, -w) for q = 0, 1, 2, 3
     - 25 bits signed
   * - C2
     - CORDIC step 0 (section 6.2.3)
     - x1, y1, 25 bits signed
   * - C3 to C15
     - CORDIC steps 1 to 13, one per stage
     - x14, y14, 25 bits signed
   * - C16
     - I = (x14 + 16) >>> 5, Q = (y14 + 16) >>> 5
     - 20 bits signed (``product_t``), round half up

Every lane forms phi in its own C1 register, so the NCO phase, which is
shared by the 64 lanes of a beam, does not lead into the CORDIC. A register
follows every ``CORDIC_STAGE_STEPS`` (1) micro-rotation and the rounding.

6.2.3 CORDIC step
~~~~~~~~~~~~~~~~~

Step i (i = 0 to 13) uses d = +1 when z_i >= 0 and d = -1 otherwise:

    x_(i+1) = x_i - d (y_i >>> i)
    y_(i+1) = y_i + d (x_i >>> i)
    z_(i+1) = z_i - d A_i

where ``>>>`` is an arithmetic shift (floor) of the 25-bit value and
A_i = round(atan(2^-i) / (2 pi) * 2^29) is taken from the table below. z0 is
28 bits signed. After step i the residual is within atan(2^-i), so the
hardware keeps z in min(28, 29 - i) bits before step i. No value exceeds
those widths, so a model may hold z at any larger width. Step 0 costs no
adder because one of x0 and y0 is zero, so it only sets the sign of w in the
other component. It shares stage C2 with the quadrant.

.. list-table:: CORDIC angles A_i (2^-29 of a turn)
   :header-rows: 1

   * - i
     - A_i
     - i
     - A_i
   * - 0
     - 67108864
     - 7
     - 667531
   * - 1
     - 39616676
     - 8
     - 333770
   * - 2
     - 20932363
     - 9
     - 166886
   * - 3
     - 10625595
     - 10
     - 83443
   * - 4
     - 5333416
     - 11
     - 41722
   * - 5
     - 2669308
     - 12
     - 20861
   * - 6
     - 1334980
     - 13
     - 10430

The result therefore approximates

    I + jQ = K * a * x * exp(j phi) / 256,   K = 1.6467602581

with phi in radians equal to 2 pi (omega f / 32 - theta) / 2^24. The CORDIC
gain K is a constant of the unit and is left in the beam gain, where the
programmable gain of the beam filter can remove it. No saturation is needed:
abs(I) and abs(Q) stay at or below K * 4095 * 16384 / 256 < 2^19.

6.3 Accuracy
------------

The rotation angle error is at most atan(2^-13) = 1.22e-4 rad from the last
CORDIC step plus 14 roundings of the angle table (below 1e-7 rad). The phase
enters the rotation with 29 bits of the turn, so it adds no quantization of
its own. At 1 MHz one sample of delay is 2 pi / 64 rad of carrier phase, so
the phase error is at most 0.00125 sample, within the 1/256 sample (0.0039)
that the delay budget allots to the rotation. At 2.5 and 15 MHz the same angle
error is a smaller fraction of a sample.

The table below gives the error of each component against
K a x exp(j phi) / 256 in real arithmetic.

.. list-table:: Product error bound
   :header-rows: 1

   * - Source
     - Bound (output LSB)
   * - Rounding of s to w
     - 0.05
   * - Shift truncation in 14 steps
     - 1.05
   * - Output rounding
     - 0.5
   * - Angle error
     - 1.25e-4 * K * abs(a x) / 256

The ``rot`` unit test holds every I and Q to 1.6 LSB plus the angle term, and
measured a worst phase error of 1.27e-4 rad (0.0013 sample at 1 MHz) on
products above 2^17, with a mean error below 0.03 LSB.

6.4 Timing and line changes
---------------------------

The table below gives the timing.

.. list-table:: Rotation timing
   :header-rows: 1

   * - Item
     - Value
   * - Latency from F1 (``i_valid``) to ``o_valid``
     - 17 cycles, fixed (``ROT_LATENCY``)
   * - Marker
     - ``i_marker`` delayed by 17 cycles with ``i_valid``
   * - Throughput
     - one beat per cycle, no back-pressure
   * - NCO setup
     - 23 cycles after ``i_setup_entry_valid``

The setup broadcast loads the shadow profile (bank, profile per beam and
start sample). The NCO switches to it on the F0 beat with ``marker.start`` of
that line (token beats excluded). A tap line may start before its NCO setup
has finished, because its weights are zero.

7. Beam summation tree
======================

7.1 Function
------------

The summation tree adds the 64 products of every beam, separately for I and
Q, in eight identical binary trees (``mbf_sum_tree``). Each tree has six
adder levels. Level l adds pairs of level l-1 nodes with one bit of growth,
so a level-l node is ``PRODUCT_W + l`` bits wide and the root is
``SUM_W = PRODUCT_W + 6 = 26`` bits (``beam_sum_t``). Operands are sign
extended by one bit before each addition. The sum is exact: no rounding,
truncation or saturation takes place, because 64 products of at most
2^19 in magnitude cannot exceed 2^25.

7.2 Pairing and pipeline
------------------------

Node n of level l adds nodes 2n and 2n+1 of level l-1, and level 0 node c is
the product of channel c. Levels 2, 4 and 6 are registered. The table below
gives the timing.

.. list-table:: Summation timing
   :header-rows: 1

   * - Item
     - Value
   * - Latency from ``i_valid`` to ``o_valid``
     - 3 cycles
   * - Throughput
     - one beat per cycle, no back-pressure
   * - Marker
     - ``i_marker`` delayed by 3 cycles with ``i_valid``
   * - Reset
     - clears the valid and marker pipeline only

The data registers run every cycle. Output data is meaningful only with
``o_valid``. A token beat passes with its marker and whatever products
arrive with it (zero from the rotation unit).

8. Beam filter
==============

Each beam has a fourth-order CIC decimator, a normalizing shift, a 32-tap FIR
at the decimated rate and a gain that follows depth. I and Q of every beam are
filtered alike and rounded to the 16-bit ``iq_pair_t`` at the end. All
arithmetic is exact two's complement integer arithmetic except where a
rounding step is named below. Every rounding step is round half up, that is
``floor((v + 2^(k-1)) / 2^k)`` for a shift by ``k``.

8.1 Line framing
----------------

A line arrives as ``N`` input samples ``x[0]`` to ``x[N-1]``, the first with
the start marker and the last with the last marker. ``N`` is
``line_cfg.length`` and the decimation is ``R = decim_minus_one + 1``. The line
produces ``M = ceil(N / R)`` output samples ``j = 0 .. M-1``.

The output grid is aligned to the end of the line. Output ``j`` is completed by
input sample ``n_j = k0 + j R`` with ``k0 = (N - 1) mod R``, so the last output
is completed by the last input sample and the first output covers a partial
group of ``k0 + 1`` samples. Inputs before the line start count as zero, which
is exactly the CIC and FIR state restart at every start marker. A line whose
last sample does not fall on ``n_{M-1}`` (length in the context different from
the samples that arrive) still ends with an output on its last sample, and a
simulation assertion flags it.

A drop token (start, last and token set) passes as one beat with zero data and
does not touch the filter state. The filter never reads the line settings of a
token's tag, which are left unwritten for a line rejected before setup.

8.2 CIC decimator
-----------------

The input ``x`` is ``beam_sum_t`` (26-bit signed). The CIC output for output
``j`` is

``y_j = sum_{k=0}^{4R-4} h_R[k] x[n_j - k]``, with ``x[n] = 0`` for ``n < 0``,

where ``h_R`` is the convolution of four boxcars of ``R`` ones. ``|y_j| < 2^41``,
so ``y_j`` is exact in 42 bits. The hardware forms it with four integrators
(43 bits, wrapping) at the input rate and four combs with a differential delay
of one at the decimated rate, which gives the same value. The first two combs
are formed as one second-order stage ``x - 2 x' + x''``. The extra bit keeps
the rounding offset of the next step, which is added in the comb, from
wrapping. With ``R = 1`` the
output equals the input.

Every sum of the CIC is split into a low half of 22 bits and a high half of
21 bits. The low half registers its carry (a signed carry of -2 to 1 in the
combs), and the high half adds it a cycle later. Because the sums wrap modulo
``2^43``, the split sums equal the full ones. The low half of the result is
held for a cycle to meet its high half, so the CIC output has the timing of a
full-width sum.

8.3 Normalization
-----------------

The CIC gain ``R^4`` is split into a shift and a residual. With
``S = floor(log2(R^4))``, the normalized sample is

``v_j = floor((y_j + 2^(S+1)) / 2^(S+2))``  (25-bit signed, never saturates).

The residual ``2^S / R^4`` is applied in the gain stage as ``rho(R)``. The
table below gives both per decimation.

====  ====  =========  ====  ====  =========
R     S     rho(R)     R     S     rho(R)
====  ====  =========  ====  ====  =========
1     0     32768      9     12    20457
2     4     32768      10    13    26844
3     6     25891      11    13    18335
4     8     32768      12    14    25891
5     9     26844      13    14    18797
6     10    25891      14    15    27950
7     11    27950      15    15    21210
8     12    32768      16    16    32768
====  ====  =========  ====  ====  =========

``rho(R) = round(2^15 * 2^S / R^4)``, ties up.

8.4 FIR
-------

The coefficients ``c[0]`` to ``c[31]`` are ``fir_coef_t`` (18-bit signed,
Q2.16, so 65536 is a gain of one) from filter bank
``line_ctx.banks[TABLE_FILT]``. ``c[0]`` weights the newest sample.

``a_j = sum_{t=0}^{31} c[t] v_{j-t}``, with ``v_{j-t} = 0`` for ``j - t < 0``
(48 bits exact)

``f_j = floor((a_j + 2^15) / 2^16)``  (32-bit signed, never saturates).

8.5 Depth gain
--------------

The gain table ``G[0..63]`` holds unsigned 16-bit entries in Q4.12 (4096 is a
gain of one), ``gain_shift = s`` (0 to 31) sets the entry spacing to ``2^s``
output samples. For output ``j``:

* ``p = j / 2^s``, ``e = floor(p)``, ``phi = floor((p - e) 2^16)`` (16 bits).
* If ``e >= 63``: ``g = G[63]``.
* Otherwise ``g = G[e] + floor(((G[e+1] - G[e]) phi + 2^15) / 2^16)``.
* ``g_eff = floor((g rho(R) + 2^14) / 2^15)`` (16-bit unsigned).

``g`` always lies between ``G[e]`` and ``G[e+1]``.

8.6 Output rounding and saturation
----------------------------------

``z_j = floor((f_j g_eff + 2^19) / 2^20)``, then ``z_j`` is clamped to
``[-32768, 32767]``. With a unity FIR and ``G = 4096`` a constant input ``x``
gives ``z = x / 1024`` rounded. Beams that the line does not use
(``b > beams_minus_one``, and beams 2 and 3 at ``R = 1``) output zero and never
saturate.

8.7 Multiplier sharing
----------------------

The FIR has 128 multipliers (25 x 18 bits): 32 taps for I and Q of two beams
per cycle. Beams 0 and 1 are selected onto them in the cycle after their
sample is formed, and multiplied from registers in the next.
Lines with three or four beams at ``R >= 2`` use a second cycle for beams 2 and
3. The first output of a line has only tap 0, so its beams 0 and 1 are formed
in the second cycle on the tap-31 multipliers, which carry no history there.
This lets any line start in the cycle after the previous line's last output
without changing the latency. At ``R = 1`` only beams 0 and 1 are filtered,
because the sequencer drops lines with more than two beams at ``R = 1``.

8.8 Latency, markers and event
------------------------------

The timing at the ports is listed below.

==============================  ==========================================
Item                            Value
==============================  ==========================================
Latency                         23 cycles from the input beat that
                                completes an output to ``o_valid``
Token                           23 cycles, zero data
Output beats per line           ``ceil(N / R)``
``o_marker.start``              on output ``j = 0``
``o_marker.last``               on output ``j = M - 1``
Saturation event                one ``line_event_t`` per line in which a
                                used beam saturated: tag, ``cause =
                                DROP_NONE``, ``flags.filter_saturated = 1``,
                                in the cycle of the line's last output beat
==============================  ==========================================

9. Compounding accumulator
==========================

The accumulator sums the decimated IQ lines of the members of a compounding
group, each weighted, and sends one normalized line at the position of the
last member. It holds 4,096 samples of four beams, I and Q, at 24 bits per
component. Lines that are not compounded pass through unchanged with the same
latency. The group rules are those of the interface specification, section
6.6.

9.1 Arithmetic
--------------

For sample ``k`` of a member line with input ``x`` (16-bit signed I or Q) and
weight ``w = comp_weight`` (unsigned Q1.7, 128 is a weight of one), the weighted
input is ``p = x w``, exact in 24 bits. With ``A_k`` the stored accumulator and
``sat24`` a clamp to ``[-2^23, 2^23 - 1]``, the steps are listed below.

==============  ==================================================
Member          Operation
==============  ==================================================
First           ``A_k = p``
Middle          ``A_k = sat24(A_k + p)``
Last            ``T_k = sat24(A_k + p)``, output
                ``clamp(floor((T_k + 64) / 128), -32768, 32767)``
Not compounded  output ``x`` unchanged
==============  ==================================================

Software normalizes the group with the weights (for example ``w = 128 / M``
for an average of ``M`` firings). A clamp in any member's accumulation or in the
output sets ``flags.compound_saturated`` for the group. All four beams are
accumulated whatever the line's beam count.

9.2 Memory
----------

The accumulator is built from six 2048x64 single-port macros in two banks. Bank
``k mod 2`` holds sample ``k`` at address ``floor(k / 2)``. A bank word of 192
bits holds lane ``2b + c`` (beam ``b``, ``c = 0`` for I and 1 for Q) at bits
``24(2b + c)`` and up, spread over three macros of 64 bits.

A member's sample is read in the cycle after it enters and written back in the
cycle after the read, so within a line the two banks alternate and a bank sees
at most one access per cycle at one sample per cycle. Where a member follows the
previous member at once and the previous member's last sample has the parity
of sample 0, the write-back meets the next read in one bank. That write is then
held in a one-entry pending register, written on the next free cycle of its
bank, or forwarded when the next member reads its sample (a read of the sample
written in the same cycle is forwarded too). The pending write of a group that
ends without reading it is discarded.

9.3 Latency
-----------

Every output beat leaves 4 cycles after its input beat, for bypassed lines,
tokens and the last member alike. An injected drop token (microarchitecture,
section 6.2) leaves 4 cycles after the beat slot it takes, one cycle ahead of
the first beat of the line that interrupted the group.

10. Output DMA packing
======================

The DMA does no arithmetic on samples. It packs each output sample into 32-bit
lanes and the lanes into 128-bit words, in the slot layout of the interface
specification (output DMA, slot data). This section gives the order of
operations and the latencies that a bit-true model needs.

10.1 Lanes
----------

Every input beat of a line gives L lanes, listed below. Bits of an unused
beam (beam index B or above) are ignored.

============  ===  ===============================================================
Beat          L    Lane j
============  ===  ===============================================================
Beam line     B    ``{iq[j].q, iq[j].i}`` for j = 0 to B-1, B = ``beams_minus_one
                   + 1`` from the line settings of the beat's tag
Tap line      2    ``{tap[2j+1], tap[2j]}``, each ``ring_sample_t`` as its 16 bits
                   (overrange flag in bit 15)
Token         0    None
============  ===  ===============================================================

10.2 Words
----------

The packer keeps up to three lanes of the running line. A beat appends its L
lanes after them. Whenever four lanes are held they leave as one word, lane 0
in bits 31:0. At the last beat of the line, any lanes left over leave as a
final word with zero lanes above them. A beat therefore produces zero, one or
(with three beams at the end of a line) two words, and a line of N samples
produces exactly ceil(N L / 4) words. The packer starts empty at every line
start marker, so no lane of one line ever shares a word with another line.

10.3 Latency
------------

The latencies below hold for a slave that accepts every beat at once. They are
given in cycles of ``i_clk``.

==========================================================  ========
Step                                                        Cycles
==========================================================  ========
Beat at the input to its words leaving the packer           2
Word accepted to its write into the FIFO macro              1 to 3
Line end to the address of its last burst                   4
Address of a burst to its first data beat offered           2
Last sample of a line to its last data beat accepted        20 at most
==========================================================  ========

The last figure was measured by the ``dma`` unit test with one to four beams,
301 samples, an idle unit and write responses two cycles after the last beat.
The last burst of a line holds the words that were buffered but not yet sent
when the line ended, up to 16, and they leave one per cycle after the line's
end. Before a line's first data burst, the in-progress descriptor costs one
write-response round trip, during which the line's words wait in the FIFO.

11. Delay accuracy budget
=========================

Every applied delay must be within 1/32 sample of the exact delay in double
precision, including the phase that realizes the fraction. The budget below
splits that figure, and the widths of the sections above meet each part.

.. list-table:: Delay budget
   :header-rows: 1

   * - Term
     - Budget, samples
     - Met by
   * - Final rounding to 1/32
     - 1/64
     - One rounding of the full-precision sum (section 4)
   * - Geometry and coordinate quantization over 300 mm
     - 1/256
     - Positions in 1/64 um (1/1,400 sample at 1,400 m/s), fs/c with at least
       25 significant bits (sigma of 2^-36 sample per 1/64 um), direction
       cosines with 23 fractional bits, scaled positions on a 2^-16 grid
   * - Root approximation
     - 1/256
     - E / (2D + 1) within 1/(8D + 4), below 1/256 from D = 32 on, plus a
       quotient truncation of 2^-10
   * - Phase quantization of the rotation at 1 MHz
     - 1/256
     - CORDIC angle error of 1.22e-4 rad, 0.0013 sample at 1 MHz (section 6)
   * - Total
     - 7/256
     - Below 1/32 = 8/256

The delay-engine unit test measures the worst error of pointer and fraction
against the exact expression for linear, convex and phased geometries and
prints it per geometry. The front test measures the applied delay whole, from
the sample that the delay buffer took and the phase of the rotation's
products at 1, 2.5 and 15 MHz, for every channel and beam. ``make accuracy``
collects these figures.
