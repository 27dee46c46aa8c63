==========================================================
Sliders-LRP Waveform and Ranging Processor: Interface
==========================================================

1 Description
=============

Sliders-LRP turns the deframed sample bus of a green and near-infrared (NIR)
lidar receiver into one 256-bit surface-and-bottom record per laser shot. It
detects the outgoing pulse (T0) of each shot, places a range gate behind it,
removes each channel's baseline, optionally accumulates up to 64 shots,
combines the channels into a green lane and an NIR lane, applies a
range-dependent gain, matched-filters both lanes, finds the surface and the
bottom, and computes the refraction-corrected depth. Every record is written
into the output queue exactly 128 cycles after the bus cycle that carried the
last sample of its gate, whatever the waveform holds.

Two builds are made from the one top level ``slr_top``. A build is selected
by the build package in its file list, which fixes the figures below. A third,
reduced build exists only for formal proofs.

The build figures are given in the following table.

=========================== ============== ============== ==============
Figure                      Large          Small          Reduced
=========================== ============== ============== ==============
Channels (``CHANNELS``)     8              2              2
Green channels              0 to 6         0              0
NIR channel                 7              1              1
Gate length (samples, S)    2,048          1,024          64
Shots per histogram (N)     1 to 64        1 to 16        1 to 4
Shot queue (Q)              8              4              2
File list                   slr_large.f    slr_small.f    slr_reduced.f
=========================== ============== ============== ==============

Channels 0 to 5 of the large build are the segmented green detectors and
channel 6 is the deep-water green channel. Every channel other than the NIR
channel is a green channel.

1.1 Conventions
---------------

The block has one clock, ``clk``. Cycle *n* is the clock period that ends
with rising edge *n*. An input driven in cycle *n* is sampled at edge *n*. A
registered output that changes at edge *n* is seen in cycle *n* + 1. The
"bus cycle" of a sample is the cycle in which it is on ``adc_data``.

Samples are numbered by a continuous index. Sample *i* (0 to 3) of the beat
in bus cycle *c* has index 4\ *c* + *i*, so lower indices are earlier in
time. The index origin is arbitrary and never visible at the ports.

Fixed-point values are written Q\ *m*.\ *n* (*m* integer bits, *n*
fraction bits). ``floor`` rounds toward minus infinity. ``rshr(v, s)`` is
``floor((v + 2^(s-1)) / 2^s)`` for *s* > 0 and ``v`` for *s* = 0.
``sat_w(v)`` clamps *v* to the signed *w*-bit range and ``clamp(v, lo, hi)``
gives ``lo`` when *v* < ``lo``, else ``hi`` when *v* > ``hi``, else *v*.

2 Ports
=======

All ports are synchronous to ``clk`` except ``rst_n``. The ports are listed in
the following table.

====================== ====== ============================== ==========================================
Port                   Dir    Width                          Description
====================== ====== ============================== ==========================================
``clk``                in     1                              Clock, 384 MHz
``rst_n``              in     1                              Reset, active low, asynchronous assertion
``adc_data``           in     CHANNELS x 4 x 12              Four unsigned samples per channel per cycle
``adc_valid``          in     CHANNELS                       Samples of the channel are valid this cycle
``adc_trigger``        in     CHANNELS                       Shot trigger level per channel
``t0_data``            in     4 x 12                         T0 pickoff samples, unsigned
``t0_valid``           in     1                              T0 samples are valid this cycle
``tod_time``           in     64                             Time of day, sampled at each trigger
``shot_seq_valid``     out    1                              A trigger was counted (one-cycle pulse)
``shot_seq_number``    out    32                             Sequence number of that trigger
``s_nav_tvalid``       in     1                              Nav stream, AXI4-Stream slave
``s_nav_tready``       out    1
``s_nav_tdata``        in     64                             Nav beat (section 7)
``m_rec_tvalid``       out    1                              Record stream, AXI4-Stream master
``m_rec_tready``       in     1
``m_rec_tdata``        out    256                            Record (section 6)
``m_rec_tlast``        out    1                              Always high: a record is one beat
``s_axil_aw*``         in/out addr 13                        AXI4-Lite write address (awaddr, awvalid, awready)
``s_axil_w*``          in/out data 32, strobe 4              AXI4-Lite write data (wdata, wstrb, wvalid, wready)
``s_axil_b*``          in/out resp 2                         AXI4-Lite write response (bresp, bvalid, bready)
``s_axil_ar*``         in/out addr 13                        AXI4-Lite read address (araddr, arvalid, arready)
``s_axil_r*``          in/out data 32, resp 2                AXI4-Lite read data (rdata, rresp, rvalid, rready)
====================== ====== ============================== ==========================================

``adc_data[c][i]`` is sample *i* of channel *c*. ``t0_data[i]`` is sample *i*
of the T0 stream. The AXI4-Lite port has no ``awprot`` or ``arprot``.

2.1 Sample bus
--------------

The sample bus carries a beat every cycle. A channel whose ``adc_valid`` bit
is low in a cycle has all four of its samples replaced by 0 in that cycle. A
sample at 4,095 (full scale) with its valid bit high is marked clipped. The
T0 stream has no clip marks, and a cycle with ``t0_valid`` low is taken as
four samples of 0.

``adc_trigger`` is a level. A rising edge on channel 0 (1 in cycle *c*, 0 in
cycle *c* − 1) is one trigger in bus cycle *c*. The other channels are only
checked for skew (section 4.1). In the first cycle after reset the previous
level is taken as 0.

2.2 Shot sequence output
------------------------

Each trigger that is counted (section 4.1) gives a one-cycle pulse on
``shot_seq_valid`` in cycle *c* + 1, with the trigger's 32-bit sequence
number on ``shot_seq_number``. The navigation computer must take the tags of
its nav beats from this output, because triggers that arrive while the block
is disabled, or during a reset, are not counted.

3 Clock and Reset
=================

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer. The internal reset is asserted as soon as ``rst_n`` falls and
is released at the second rising edge of ``clk`` at which ``rst_n`` is high.
Every port works from the cycle after that edge.

While the internal reset is asserted no port takes a transfer:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid``, ``s_nav_tready``, ``m_rec_tvalid`` and ``shot_seq_valid``
are low, and triggers, samples and nav beats are ignored.

A reset clears all control state: the shot queue, every shot in flight, the
output queue (records not yet transferred are lost without being counted),
the counters, the sequence number and accumulation index, every setting (to
the defaults of section 8.2), the generation number, the commit state and the
table bank selects (bank 0 active, no swap pending). Table contents are not
reset, so software loads both tables before the first enable. A shot whose
gate was open at the reset gives no record. There is one clock domain, so a
reset of one part of the block alone does not exist.

4 Shot Life Cycle
=================

A shot is the sequence trigger, T0, gate and record. Several shots can be in
flight at once (pulses in air), up to the depth Q of the shot queue. Gates do
not overlap, and the processing after the gate has a fixed latency, so each
unit after the capture unit holds at most one shot.

4.1 Trigger
-----------

A trigger in bus cycle *c* is counted when ``CTRL.ENABLE`` is 1 in cycle *c*
(section 8.1 says when a write takes effect). Triggers while disabled are
ignored. A counted trigger takes the next 32-bit sequence number, which is 0
for the first trigger after reset and wraps at 2^32.

A counted trigger is accepted when fewer than Q shots are in the queue in
cycle *c*. A shot is in the queue from the cycle after its trigger to the
bus cycle that carries the last sample of its gate, inclusive. A counted
trigger that finds the queue full is a trigger overrun. It is counted in the
OVERRUNS counter, gives no record, and is reported in the lost count of a
later record (section 6.3).

An accepted trigger takes, in the same cycle:

* the sequence number and ``tod_time`` of cycle *c*;
* its accumulation index *k*: 0 for the first accepted trigger after reset or
  after ``CTRL.ENABLE`` was 0, otherwise the previous shot's *k* + 1, or 0 when
  the previous shot's *k* was *N* − 1;
* a copy of the placement settings (section 8.3) from the staged copy, or
  from the software copy when it performs commit step 1 (section 8.4);
* a trigger skew check: when any channel enabled in that copy has no rising
  edge of ``adc_trigger`` in cycle *c*, the shot is flagged TRIG_SKEW and
  counted in SKEW.

*N* is the SHOTS setting of the shot's copy, with 0 taken as 1 and values
above the build's maximum taken as the maximum. *N* only changes at a commit,
and a commit only takes effect at *k* = 0, so *N* is constant within a
sequence.

4.2 T0 search
-------------

Each accepted shot searches the T0 stream in the window of bus cycles
*c* + W\ :sub:`start` to *c* + W\ :sub:`start` + W\ :sub:`len` − 1, with
W\ :sub:`start` and W\ :sub:`len` from ``T0_WINDOW`` (a length of 0 acts as 1).
Only one search is open at a time. A search is open from its trigger until
it is decided, and the next accepted trigger decides an open search first, as
missing. Samples in the cycle of that trigger are still examined by the
earlier search, and also by the new search when its window starts in that
cycle.

T0 is the first sample *s* in the window whose value *v*\ :sub:`s` is at or
above the threshold *h* (``T0_THRESHOLD``) while the sample before it,
*v*\ :sub:`s−1`, is below *h*. The sample before may lie in the cycle before
the window. The search is decided in the bus cycle of sample *s*, and the
shot's T0 sample is *s* with the fraction

    t0_frac = floor(256 (v\ :sub:`s` − h) / (v\ :sub:`s` − v\ :sub:`s−1`))

which lies in 0 to 255. The time of the outgoing pulse is taken as
*s* − t0_frac / 256.

When no sample qualifies the T0 is missing. The search is then decided in
the last bus cycle of the window, or in the cycle of the trigger that ended
it. The T0 sample is 4\ *c* + ``T0_NOMINAL``, the fraction is 0, the shot is
flagged T0_MISSING and counted in T0_MISSING.

4.3 Gate placement
------------------

Shots are placed in trigger order. The gate delay *D* of a shot with *k* = 0
is bound as

    D = clamp(source, DELAY_MIN, DELAY_MAX)

from the shot's own copy, where the source is the gate tracker's latest value
when tracking is enabled in the copy and the tracker holds a value, and
``GATE_DELAY`` otherwise. A shot with *k* > 0 reuses the delay bound for its
sequence, so every shot of a sequence has the same *D*.

The binding cycle *B* of shot *j* is the latest of its T0 decision cycle and
the binding cycle of shot *j* − 1. With tracking enabled and *k* = 0 it is
also at least the last bus cycle of the previous accepted shot's gate plus
100 (the tracker's latency), so that the tracker result of that shot is used.

The nominal first gate sample is *G* = T0 sample + *D*. The gate is placed at
*G* + 4\ *d*, with *d* the smallest non-negative integer for which both hold:

1. the first bus cycle of the baseline window, floor((*G* + 4\ *d* − 64) / 4),
   is at least *B* + 8;
2. the gate's first bus cycle, floor((*G* + 4\ *d*) / 4), is at least the
   previous gate's last bus cycle plus 128.

A shot with *d* > 0 is deferred: it is flagged DEFERRED and counted in
DEFERRED, and its placed delay is *D* + 4\ *d* (held at 65,535 if larger). A
deferred shot keeps its whole-sample alignment to T0 and its index *k*.

The gate holds S samples from the placed first sample. Its last bus cycle
*E* is floor((first sample + S − 1) / 4).

4.4 Baseline and gate samples
-----------------------------

For each channel the 64 samples before the gate's first sample form the
baseline window. With *x*\ :sub:`0` to *x*\ :sub:`63` the window samples in
time order (0 where invalid), the baseline and the noise estimate are

    baseline = floor((x\ :sub:`0` + ... + x\ :sub:`63` + 32) / 64)

    noise = floor((\|x\ :sub:`1` − x\ :sub:`0`\| + ... + \|x\ :sub:`63` − x\ :sub:`62`\|) / 4)

The noise is Q12.4 (the mean absolute difference of adjacent samples, taken
over 64). Each gate sample becomes *x* − baseline (13-bit signed), or 0 where
invalid. A shot is flagged SAMPLE_INVALID and counted in INVALID when a
channel enabled in its own copy (section 4.1) has an invalid sample in its
baseline window or gate.

4.5 Record slot
---------------

The record of a shot whose gate's last bus cycle is *E* is due in cycle
*T* = *E* + 128. Let *H* be the number of records held in the output queue
in cycle *T* − 1. When *H* < 16 the record enters the queue and is held from
cycle *T* on, so with an empty queue ``m_rec_tvalid`` is first high in cycle
*T*. When *H* = 16 the record is dropped and counted in DROPPED, even when a
record is transferred in cycle *T* − 1. Records leave in the order of their
slots.

A record leaves on the first cycle with ``m_rec_tvalid`` and
``m_rec_tready`` both high. ``m_rec_tvalid`` stays high and ``m_rec_tdata``
stays stable until then.

5 Processing
============

Every value below is computed bit-exactly as written. Processing settings
come from the active copy, which changes only at commit step 2 (section 8.4),
before the samples of the marked shot's gate are processed. Each shot is
therefore processed with one set, and the marked shot with the new one.

5.1 Accumulation
----------------

The sum of a shot sequence is formed in the accumulator memory, one
20-bit signed sum per channel and bin. Shot *k* = 0 writes its samples, shots
0 < *k* < *N* − 1 add theirs, and the last shot (*k* = *N* − 1) adds its
samples and streams the sum on without writing it back. A deferred shot adds
zero. With 12-bit samples and at most 64 shots a sum cannot leave the 20-bit
range, so saturation never occurs in practice. A sum is nevertheless held at
the 20-bit limits and the record flagged SATURATED if it ever would.

Every shot with *k* < *N* − 1 streams its own samples, so it gets a
single-shot record. The last shot streams the sum and gets the *N*-shot
record, flagged FINAL. With *N* = 1 every record is FINAL and holds one shot,
deferred or not. Alongside the sums the accumulator keeps, for the shots
that contributed (not deferred):

* the clip marks, ORed per channel and bin;
* the per-channel noise estimates, summed (22 bits);
* the number of contributing shots, *n*;
* the sum of their T0 fractions.

A single-shot record has *n* = 1 and uses its own noise and fraction. When
``CTRL.ENABLE`` is cleared in mid-sequence, the sequence ends without an
*N*-shot record, and the next sequence starts again at *k* = 0.

5.2 Channel combination and gain
--------------------------------

Let *x*\ :sub:`c` be the sample of channel *c* in bin *b* (the
single-shot sample or the sum), *W*\ :sub:`c` the channel weight (``WEIGHT``,
8-bit unsigned) and *s*\ :sub:`c` the ``COMBINE_SHIFT``. Only channels
enabled in ``CH_ENABLE`` take part.

    green_c = sat18(rshr(Σ\ :sub:`c green, enabled` W\ :sub:`c` x\ :sub:`c`, s\ :sub:`c`))

    nir_c   = sat18(rshr(W\ :sub:`nir` x\ :sub:`nir`, s\ :sub:`c`)) (0 when the NIR channel is disabled)

    green(b) = sat18(rshr(green_c × G(b), 12))

    nir(b)   = sat18(rshr(nir_c × NIR_GAIN, 12))

The range gain *G*\ (*b*) is read from the gain table of 1,024 unsigned Q4.12
entries *T*. With the step 2^\ *p* bins per entry (``GAIN_STEP`` = *p*),
*i* = floor(*b* / 2^\ *p*) and *r* = *b* − *i* 2^\ *p*,

    G(b) = e\ :sub:`0` + floor((e\ :sub:`1` − e\ :sub:`0`) r / 2^p)

with *e*\ :sub:`0` = *T*\ [min(*i*, 1023)] and *e*\ :sub:`1` =
*T*\ [min(*i* + 1, 1023)]. The NIR lane has the scalar gain ``NIR_GAIN``
(Q4.12) instead of the table.

A lane's clip mark in bin *b* is the OR of the clip marks of its enabled
channels in that bin.

The lane noise (Q16.4) is formed once per shot from the channel noise sums
*M*\ :sub:`c` and the shot count *n*:

    A\ :sub:`green` = Σ\ :sub:`c green, enabled` W\ :sub:`c` M\ :sub:`c`,   A\ :sub:`nir` = W\ :sub:`nir` M\ :sub:`nir` (0 when disabled)

    noise = min(2^20 − 1, floor(A × R(n) / 2^(15 + s\ :sub:`c`)))

where *R*\ (*n*) = round(32,768 / sqrt(*n*)) for *n* = 1 to 64 and
*R*\ (0) = 0 (round half up).

5.3 Matched filter
------------------

Each lane is filtered with its own 24 signed 12-bit coefficients
*h*\ [0] to *h*\ [23] (``COEF_GREEN``, ``COEF_NIR``):

    y(b) = sat24(rshr(Σ\ :sub:`t=0..23` h[t] x(b − 11 + t), FILT_SHIFT))

where *x* is the lane sample and *x*\ (*j*) = 0 outside 0 ≤ *j* < S. Output
bin *b* is centred between input bins *b* and *b* + 1 for a symmetric
template, which the lane offset of section 5.4 corrects. Clip marks and
*G*\ (*b*) are carried to the output bin of the same index.

5.4 Surface
-----------

Each lane has its own threshold in every bin, from its lane noise *L*, its
gain and its factor *F* (``SURF_FACTOR``, Q8.8):

    thr\ :sub:`green`\ (b) = floor(floor(L\ :sub:`green` × G(b) / 4096) × F\ :sub:`green` / 4096)

    thr\ :sub:`nir` = floor(floor(L\ :sub:`nir` × NIR_GAIN / 4096) × F\ :sub:`nir` / 4096)

In each lane the first bin *b*\ :sub:`0` with *y*\ (*b*\ :sub:`0`) >
thr(*b*\ :sub:`0`) starts the surface return. The surface bin *m* is the
first bin holding the largest *y* in *b*\ :sub:`0` to min(*b*\ :sub:`0` + *w*
− 1, S − 1), where *w* is ``SURF_WINDOW`` (0 taken as 1, above 32 taken as
32). A lane with no such bin has no surface.

The window must reach from *b*\ :sub:`0` to the peak of the strongest return
that the lane will carry, single-shot or summed. For a filtered pulse of
σ\ :sub:`f` bins and a peak *R* times the threshold this takes *w* − 1 ≥
σ\ :sub:`f` sqrt(2 ln *R*), plus, for a return clipped at *O* times full
scale, the half-width of its clipped plateau, σ sqrt(2 ln *O*) for a pulse of
σ samples. A window that ends short of the peak places the surface on its
rising edge.
For pulses of 2 samples sigma with a matched template (σ\ :sub:`f` about 2.8
bins) the reset value of 8 serves peaks up to about 20 times the threshold,
and 32 serves every peak that the sums can hold. The window should be no
longer than that, because a stronger return inside it, such as a bright
bottom in very shallow water, is taken as the surface.

The fraction comes from a parabola through *a* = *y*\ (*m* − 1), *p* =
*y*\ (*m*) and *q* = *y*\ (*m* + 1). With num = *q* − *a* − *c* and den =
2(2\ *p* − *a* − *q*), the fraction is 0 when *m* = 0, *m* = S − 1 or den ≤ 0,
and otherwise sign(num) × min(*k*, floor(256 \|num\| / den)). The NIR lane
has *c* = 0 and *k* = 128, as has every other use of this fraction in this
specification. The green lane has *k* = 255 and the tail correction

    c = floor(u t / 256)

where *u* is the tail weight and *d* the tail distance of ``GREEN_TAIL``
(section 8.2), and *t* = *y*\ (*m* + *d*) when *m* + *d* ≤ S − 1, and *t* =
0 otherwise. The volume backscatter under a green surface return adds a step
that rises with the surface and pulls the maximum late. The level *t*, *d*
bins after the maximum, measures that step, and *c* removes its slope from
*q* − *a*. Both depend on the pulse. The reset values (*u* = 80, that is
5/16, and *d* = 8) suit a pulse of about 2 samples sigma with a template
matched to it. For another pulse they are found, with the green offset, by
passing noise-free returns of that pulse, clipped and unclipped, with and
without backscatter, through this arithmetic and taking the pair with the
smallest position error. A pulse of 3 samples sigma gives *u* = 44 and *d* =
14. The corrected position (Q12.8, unsigned) is

    pos = clamp(256 m + frac + LANE_OFFSET, 0, 2^20 − 1)

with ``LANE_OFFSET`` the lane's signed Q8.8 offset. A symmetric template of
24 taps needs an offset of +128 (half a bin) in the NIR lane, and a lane's
own delay is corrected the same way. The green lane's offset also absorbs
the correction that the tail of a lone pulse gives at *m* + *d*. Both are found
by passing a noise-free pulse through this arithmetic.

The width is the number of consecutive bins from *b*\ :sub:`0` with *y* >
thr, capped at 63. The surface is clipped when a clip mark lies in
*b*\ :sub:`0` to min(*b*\ :sub:`0` + *w* − 1, S − 1). Its amplitude is
*y*\ (*m*).

The surface is at the edge when *b*\ :sub:`0` = 0, or when its position
reads a bin *b* whose filter input (*b* − 11 to *b* + 12, section 5.3) reaches
outside the gate, that is a bin below 11 or above S − 13. The NIR lane's
position reads bins *m* − 1 to *m* + 1 and the green lane's reads bins
*m* − 1 to *m* + 1 and *m* + *d*. A surface is therefore at the edge when
*b*\ :sub:`0` = 0 or *m* < 12, and also when *m* > S − 14, or in the green
lane *m* + *d* > S − 13 (*m* > S − 21 at the reset distance of 8).

The reported surface is the NIR lane's when it has one, otherwise the green
lane's. The surface range of the record, in samples from the outgoing pulse
(Q16.8), is

    surf_range = clamp(256 D\ :sub:`rec` + pos + frac\ :sub:`rec`, 0, 2^24 − 1)

A single-shot record uses the shot's placed delay and its own T0 fraction.
An *N*-shot record uses the delay bound for the sequence and
floor(sum of fractions / *n*), 0 when *n* = 0, because its histogram is
aligned to the bound delay and the fractions of its shots differ.

5.5 Bottom
----------

The bottom search runs on the green lane's filtered samples *y*. It starts
from the reported surface, so that a weak green surface return still gives a
depth when the NIR lane sees the surface.

Each lane with a surface has a decision bin *d* = min(*b*\ :sub:`0` + *w* −
1, S − 1), the last bin of its window (section 5.4). The start bin *s* is
chosen as follows, with *k* = ``DECAY_MODE.LEAD`` (0 to 3 bins):

1. When the NIR lane has a surface and either the green lane has none or
   *d*\ :sub:`nir` ≤ *d*\ :sub:`green` + 16, the start comes from the NIR
   surface bin *m*\ :sub:`nir`, moved into the green lane by the lane offsets
   and *k* bins ahead of the surface,
   *s* = clamp(*m*\ :sub:`nir` + *o* − *k*, max(0, *m*\ :sub:`nir` − 16),
   min(S − 1, *m*\ :sub:`nir` + 16)) with *o* =
   floor((LANE_OFFSET\ :sub:`nir` − LANE_OFFSET\ :sub:`green` + 128) / 256).
   The start lane is the NIR lane.
2. Otherwise, when the green lane has a surface, the start lane is the
   green lane and *s* = max(0, *m*\ :sub:`green` − *k*), or the bin given by
   the green surface's rising edge (below).
3. Otherwise there is no bottom.

The start's phase is the distance in 1/256 bin from bin *s* + *k* to the
start's reference, the start lane's surface in the green lane,

    p = clamp(pos\ :sub:`start` − 256 (s + k) − LANE_OFFSET\ :sub:`green`, −255, 255)

where pos\ :sub:`start` is the corrected surface position of the start lane
(section 5.4).

A green start with *k* above 0 and ``DECAY_MODE.PHASE`` 1 takes its
reference from the green surface's rising edge instead, when one is found.
With *m* = *m*\ :sub:`green` and the quarter level *y*\ :sub:`q` =
floor(*y*\ (*m*) / 4), the edge bin *b*\ :sub:`e` is one bin after the
highest of bins *m* − 1, *m* − 2, ..., max(0, *m* − 6) whose *y* is at or
below *y*\ :sub:`q`, so that *y*\ (*b*\ :sub:`e`) > *y*\ :sub:`q` ≥
*y*\ (*b*\ :sub:`e` − 1). The edge crosses the quarter level φ / 256 bin
before *b*\ :sub:`e`, with

    φ = min(255, floor(256 (y(b_e) − y_q) / (y(b_e) − y(b_e − 1))))

and the reference lies 1209/256 bin (4.72 bins) after the crossing, where a
lone pulse of 2 samples σ through a matched template has its fitted
maximum:

    pos_edge = 256 b_e − φ + 1209,    s = min(floor(pos_edge / 256) − k, S − 1),    p = clamp(pos_edge − 256 (s + k), −255, 255)

so *p* lies from 0 to 255, and is 255 when *s* is held at S − 1. When
none of those bins is at or below *y*\ :sub:`q`, rule 2 and the phase above
apply. That happens for a surface within about 5 bins of the gate's first
bin (flagged SURF_EDGE, section 5.4), and for an edge longer than 6 bins, as
that of a clipped or wider pulse or of a weak surface lifted by noise.
pos\ :sub:`start` stays the green surface's position in either case, so the
water path is measured from it.

The start amplitude is *A* = max(0, *y*\ (*s*)) when *k* is
0 or ``DECAY_MODE.PHASE`` is 0. When *k* is above 0 and ``PHASE`` is 1, *A*
is *y* read *k* bins before the start's reference, between bin *s* and bin
*s* + sgn *p*:

    A = max(0, y(s) + floor(\|p\| × (y(s + sgn p) − y(s)) / 256))

with *y*\ (*s* + sgn *p*) taken as *y*\ (*s*) when that bin lies outside
the gate or *p* = 0. The reference amplitude
*A*\ :sub:`r` is *A* when ``DECAY_MODE.REF`` is 0. When it is 1,
*A*\ :sub:`r` = max(0, *y*\ (*s* + ``BOT_BLANK``)), the level of the last
blanked bin, or 0 when that bin lies beyond S − 1. For every bin *b* = *s* +
*j* (*j* ≥ 0) the residual is

    r(b) = y(b) − floor(A × E(j) / 32768)          for j ≤ BOT_BLANK

    r(b) = y(b) − floor(A\ :sub:`r` × D(j) / 32768)     for j > BOT_BLANK

where *D* is read from the decay table (1,024 unsigned Q1.15 entries, ratios
from 0 to 2 − 2\ :sup:`−15`) with
2^\ ``DECAY_STEP`` bins per entry and interpolated as *G* in section 5.2.
*E* = *D* when ``DECAY_MODE.PHASE`` is 0. When it is 1, *E* is *D* moved by
the start's phase *p*,

    E(j) = D(j) + floor(\|p\| × (D(j − sgn p) − D(j)) / 256)   for 1 ≤ j ≤ BOT_BLANK

with *E*\ (0) = *D*\ (0), and *D*\ (*j* + 1) taken as *D*\ (*j*) at *j* =
``BOT_BLANK``. The bottom threshold is thr\ :sub:`b`\ (*b*) =
floor(floor(*L*\ :sub:`green` × *G*\ (*b*) / 4096) × BOT_FACTOR / 4096), and
a bin is above when *r*\ (*b*) > thr\ :sub:`b`\ (*b*).

The merged width is the number of above bins from *s* + 1 to *s* +
``BOT_BLANK`` that lie in the gate, inside the blanking interval. The record
is flagged SHALLOW when it exceeds ``SHALLOW_LIMIT``, because a bottom that
close to the surface merges with the surface return and cannot be a
candidate.

``SHALLOW_LIMIT`` 0 sets SHALLOW as soon as one blanked bin is above. It
serves where the table is made by the procedure below from the survey's own
returns and thr\ :sub:`b` is 6σ or more, σ being the standard deviation of
*y* in a gate without returns. A return without a bottom then leaves above
bins only where the shot noise of its surface and backscatter exceeds the
table's 5% margin. The reset value of 3 tolerates up to three such bins, or
the leftovers of a lower threshold, and needs a brighter bottom than limit 0
at the same distance. A merged bottom leaves above bins when its own return
outweighs the rise of *A* that it causes and the backscatter that the table
subtracts but that ends at the bottom.

A bottom close behind the surface adds to *y* at the surface bin, so with
*k* = 0 the scaled table subtracts much of the bottom with the surface. On
the surface's rising edge its share is far smaller, and ``LEAD`` takes *A*
there, read at a fixed distance from the surface so that, with ``PHASE`` 1,
it does not depend on the surface's sub-bin position. ``LEAD`` is used with
``PHASE`` 1 and ``DECAY_STEP`` 0, because without them the table must cover
the change of *A* with the phase on the steep edge, and the peak falls
between entries. An NIR start gives the surface's position, which the bottom
does not move. The green maximum and its fit are pulled late by a bottom
close behind the surface, and a start from them would move *A* and *E* up
the edge with it, so that the scaled table subtracts the bottom with the
surface. A green start therefore takes its reference from the rising edge,
where the bottom's share is smaller. For a lone pulse the reference falls
where the green fit does, so a table made from NIR and green starts aligns
both. A bottom of a third of the surface 1.5 to 4.5 samples behind it still
moves the edge's crossing late by 0.17 to 0.29 bin, because it raises
*y*\ (*m*) and with it the quarter level, against 0.35 to 0.58 bin for the
fitted maximum. Its share of *A* also makes the table over-subtract the
backscatter behind the surface. A green start therefore flags merged water
less closely than an NIR start. The distances of 1209/256 and 6 bins suit
pulses of about 2 samples σ with a matched template. A wider or clipped
pulse falls back to rule 2 or places its reference off its fitted maximum,
and its table must be made from its own returns. The blanking starts *k* bins earlier and ``BOT_BLANK`` counts from there, so a
blanking that must end at a given distance past the surface is raised by
*k*. For merged water with pulses of 2 samples σ, an NIR start, ``LEAD`` 1
with ``PHASE`` 1, ``SHALLOW_LIMIT`` 0 and thr\ :sub:`b` at 6σ flag nearly
every bottom of a third of the green surface from 2 samples of water path
at 20 dB (the bottom's peak over the noise σ of one channel), and from 1.5
samples at 30 dB, and leave returns without a bottom under backscatter clean.
The records left unflagged are mostly those whose NIR position lies late,
toward the bottom, because *A* and *E* then move with it. A larger lead
takes *A* further from the bottom but lower on the edge, where its noise and
that of the position, scaled by the larger ratios of the table, reach the
threshold in returns without a bottom, and where strong backscatter raises
ratios past the entry limit. A start held at bin 0 reads *A* and *p* away
from the surface, and with ``LEAD`` 3 *A* is filtered partly from outside
the gate for a surface bin up to 15. At limit 0 a resolved bottom whose
rising edge still lies in the blanking also sets
SHALLOW, up to about σ\ :sub:`f` sqrt(2 ln *R*) bins past it for a bottom
*R* times thr\ :sub:`b`, and the record then carries the bottom as well.

The decay table describes a return without a bottom. Offsets 0 to
``BOT_BLANK`` hold the surface return with its backscatter relative to *A*,
and later offsets hold the backscatter relative to *A*\ :sub:`r` (relative to
*A* when ``REF`` is 0). ``REF`` is used with ``DECAY_STEP`` 0, because with a
larger step the interpolation between the entries about offset
``BOT_BLANK`` mixes the two parts.

A table is made by passing noise-free returns of the survey's pulses,
surface levels, clipping and backscatter, with no bottom, at eight or more
sub-bin phases and with the start lanes that the survey will use, through
sections 5.2 to 5.5. Returns whose *A* (or *A*\ :sub:`r` past the blanking) is
0 are left out. Each entry is first the largest ratio that any of them gives
at its offset, *y*\ (*s* + *j*) / *A* inside the blanking (read at offset
*j* − *p* / 256 when ``PHASE`` is 1, interpolated linearly between the
return's own offsets, with *s*, *A* and *p* as above for the table's
``LEAD``) and *y*\ (*s* + *j*) / *A*\ :sub:`r`
past it, raised by 5% and rounded up. Entries are then raised until 32768
*y*\ (*s* + *j*) ≤ *A* *E*\ (*j*) inside the blanking and 32768 *y*\ (*s* +
*j*) ≤ *A*\ :sub:`r` *D*\ (*j*) past it hold for every return and every
integer *j*, each shortfall raising every entry that *E*\ (*j*) or *D*\ (*j*)
reads by the shortfall. An entry is held at 65535, where the raising stops. Returns
whose largest ratio raised by 5% exceeds 65535 / 32768 are left out, because
no entry holds them and they would raise the whole table over every other
return. Such ratios come from an NIR start over a weak or absent green
surface under backscatter, and from ``LEAD`` 2 or 3 under strong
backscatter, and those records keep the excess as residual, which can set
SHALLOW. A table holds for the ``LEAD``, ``PHASE``, ``REF``, ``DECAY_STEP``,
``BOT_BLANK`` and lane offsets it was made with, so a commit that changes
one of them must also swap in a table made for the new values (section
8.5). The 5% margin holds at each entry's own offset, and
between entries, where ``DECAY_STEP`` or ``PHASE`` interpolates, the raising
alone keeps the residual of the table's returns at or below 0. The
subtraction then leaves no positive residual from the return's shape, and
thr\ :sub:`b` covers the baseline noise. What remains is
the shot noise of a strong surface return and its backscatter (and, with
``REF``, the noise of the reference bin), which thr\ :sub:`b` does not
include, and ratios of returns that the table was not made from or that it
leaves out. Ratios above 1 occur next to the start bin, where the green
return peaks after bin *s*, and in strong backscatter. The residual ranges
over 26-bit signed values. A table made from clipped and unclipped returns
together covers the larger, clipped tail, so it subtracts
more than an unclipped return leaves and the merged width sees less.

``REF`` lets the subtraction follow backscatter whose level does not follow
*y*\ (*s*), as under a clipped surface, whose filtered plateau is nearly the
same at any overdrive. ``BOT_BLANK`` must then reach past the surface
return's filtered tail, and a bottom within about 2σ\ :sub:`f` bins after the
blanking adds to *A*\ :sub:`r` and is partly subtracted from itself.
``PHASE`` takes out most of the change of *y*\ (*s* + *j*) / *A* with the
surface's sub-bin position, which a table made without it must cover, so
that the merged width sees bottoms closer to the surface. The rest, up to
1.6% of *A* for a green start and 6.5% for an NIR start at \|*p*\| near 256
with a pulse of 2 samples sigma and ``LEAD`` 0, comes from *A* itself, which
is then taken at bin *s* and not at the peak. With ``LEAD`` above 0 the
interpolated *A* leaves only the curvature of the edge between two bins.
The clamp of *p* changes *p* only when the start is held, that is when
*o* − *k* lies outside −16 to 16 or *s* is held within the gate, and by
1/256 bin when *p* would be −256.

Bins *s* to *s* + ``BOT_BLANK`` are blanked. From bin *s* + ``BOT_BLANK`` + 1
on, a candidate opens at an above bin and closes at the fourth consecutive
bin that is not above, or at the gate's last bin. Shorter gaps stay inside
the candidate, so runs closer than 4 bins merge and at most one candidate
closes per beat, besides the one that the gate's end may close. A candidate's width is the number of its above bins (capped
at 63), its bin *m* is the first of its above bins holding the largest
residual, and its amplitude is *r*\ (*m*). Its confidence is

    conf = min(31, floor(4 × r(m) / thr\ :sub:`b`\ (m)))

or 31 when thr\ :sub:`b`\ (*m*) is 0. The eight candidates with the largest
amplitudes are kept, and of two equal amplitudes the earlier ranks higher.

After the gate, the bottom is the kept candidate with the largest *m* whose
width lies from ``BOT_WIDTH`` minimum to maximum and whose confidence is at
least ``BOT_CONF_MIN``. Without one the record is flagged NO_BOTTOM. The
bottom's fraction follows section 5.4 with *a* = *r*\ (*m* − 1), *p* =
*r*\ (*m*) and *q* = *r*\ (*m* + 1), and is 0 when *m* = 0, *m* = S − 1 or
den ≤ 0. Its position is pos\ :sub:`bot` = clamp(256 *m* + frac
+ LANE_OFFSET\ :sub:`green`, 0, 2^20 − 1), and the water path (Q10.8) is

    water_path = clamp(pos\ :sub:`bot` − pos\ :sub:`start`, 0, 2^18 − 1)

where pos\ :sub:`start` is the corrected surface position of the start lane.

A start lane other than the reported lane has no SURF_EDGE of its own. When
the start lane is the green lane, its surface is at the edge (section 5.4)
and the NIR surface is reported, the record is flagged START_EDGE, because
the start position and so the water path carry the error of a fit that
reads outside the gate. Like SHALLOW, the flag describes the start and is
set with or without a bottom.

The fit reads the residual in bins *m* − 1 to *m* + 1, and *y*\ (*b*) is
filtered from input bins *b* − 11 to *b* + 12 (section 5.3). Near the gate's
ends part of that support is the zero outside the gate, so a return
straddling the edge is filtered against zeros and its fitted position is
pulled inward. The bottom is therefore flagged BOT_EDGE when *m* ≤ 11 or
*m* ≥ S − 13. It is still reported, with the position fitted as above.

5.6 Range and depth
-------------------

The depth and the horizontal offset follow from the water path *W*, the beam
sine σ of the shot's nav beat (signed Q1.15, section 7) and ``GROUP_INDEX``
*n* (Q2.22). The in-water sine and cosine (Q1.18) are

    sin\ :sub:`w` = min(262143, floor((2^26 \|σ\| + n) / (2n)))

    cos\ :sub:`w` = floor((isqrt(2^38 − 4 sin\ :sub:`w`\ ^2) + 1) / 2)

both rounded to nearest. ``isqrt`` is the integer square root (floor). The
path length in millimetres (Q.8) is *P* = floor(*W* × 409,316,608 / *n*),
where 409,316,608 is 2^8 × round(2^14 × *c* / (2 × 1.536 GHz)) with *c* in
millimetres per second. Then

    depth_mm = min(65535, floor((P × cos\ :sub:`w` + 2^25) / 2^26))

    horiz_mm = sign(σ) × min(32767, floor((P × sin\ :sub:`w` + 2^25) / 2^26))

A record without a bottom has both fields 0. The slant range to the surface
is carried in samples (SURF_RANGE, section 5.4), because the record has no
room for a second copy in millimetres. One sample of two-way range in air is
*c* / (2 × 1.536 GHz) = 97.589 mm.

The depth and offset must lie within 2 mm of float64 computed from *W*, the
exact incidence angle and the exact group index, over 0 to 30 degrees,
*n* = 1.33 to 1.36 and depths to 60 m. The longest path of that range is
64.7 m (60 m at 30 degrees, *n* = 1.33), where the terms of the error
budget reach the bounds given in the following table.

=============================================== =========== ===========
Term                                            Depth (mm)  Offset (mm)
=============================================== =========== ===========
Rounding of the result to whole millimetres     0.50        0.50
Beam sine rounded to Q1.15 (nav beat)           0.30        0.74
Group index rounded to Q2.22                    0.01        0.01
sin\ :sub:`w` rounded to Q1.18                  0.05        0.12
cos\ :sub:`w` rounded to Q1.18                  0.12        −
Path constant and *P* (Q.8)                     0.03        0.03
Sum of the bounds                               1.01        1.40
=============================================== =========== ===========

The bounds do not meet at one point, so the worst errors measured by ``make
range-accuracy`` lie below the sums. The beam sine keeps its 16 bits in the
nav beat, because its share stays within the budget.

5.7 Gate tracker
----------------

The tracker updates after every FINAL record. For a record with a surface,
with the record's delay *D*\ :sub:`rec` (section 5.4) and surface position
*p* (Q12.8),

    e = clamp(floor((p − TRACK_TARGET) / 256), −TRACK_STEP, TRACK_STEP)

and the tracker's value becomes clamp(*D*\ :sub:`rec` + *e*, 0, 65535). The
value is computed from the measured record's own delay, so a correction is
never applied twice. A FINAL record without a surface counts a miss, and
after ``TRACK_HOLD`` misses in a row (at once when it is 0) the tracker drops
its value, so placement returns to ``GATE_DELAY``. A surface clears the miss
count. The value reaches the capture unit at most 100 cycles after the last
bus cycle of the record's gate, and capture clamps it to the limits of the
shot that binds it (section 4.3). A reset drops the value.

6 Record
========

6.1 Layout
----------

A record is 256 bits. Fields are unsigned unless marked signed. The layout is
given in the following table.

========= ============== ====== ===================================================
Bits      Field          Width  Content
========= ============== ====== ===================================================
31:0      SEQ            32     Sequence number of the shot
95:32     TOD            64     ``tod_time`` in the trigger cycle
111:96    FLAGS          16     Flags (section 6.2)
115:112   GEN            4      Generation of the settings that made the record
119:116   LOST           4      Records lost since the previous record, held at 15
125:120   K              6      Accumulation index *k*
132:126   COUNT          7      Shots in the record (*n*)
156:133   SURF_RANGE     24     Surface range from the outgoing pulse, Q16.8 samples
172:157   SURF_AMP       16     Surface amplitude *y*\ (*m*), held at 65,535
178:173   SURF_WIDTH     6      Surface return width in bins
196:179   WATER_PATH     18     Water path, Q10.8 samples
212:197   BOT_AMP        16     Bottom amplitude, held at 65,535
218:213   BOT_WIDTH      6      Bottom width in bins
223:219   CONF           5      Bottom confidence
239:224   DEPTH_MM       16     Depth, mm
255:240   HORIZ_MM       16     Horizontal offset, mm, signed
========= ============== ====== ===================================================

Without a surface the surface fields are 0. Without a bottom the bottom,
water path, depth and offset fields are 0.

6.2 Flags
---------

The flag bits of the FLAGS field are listed in the following table.

==== ================= =========================================================
Bit  Name              Set when
==== ================= =========================================================
0    NO_SURFACE        Neither lane has a surface
1    SURF_NIR          The reported surface is the NIR lane's
2    SURF_CLIPPED      The reported surface is clipped
3    SURF_EDGE         The reported surface is at the gate's edge (section 5.4)
4    NO_BOTTOM         No bottom was selected
5    BOT_EDGE          The filter support of the bottom's fit leaves the gate
6    SHALLOW           The bottom is merged into the surface return
7    T0_MISSING        The shot's T0 is missing
8    DEFERRED          The shot's gate was deferred
9    TRIG_SKEW         An enabled channel missed the trigger edge
10   SAMPLE_INVALID    An enabled channel had an invalid sample in baseline or gate
11   NAV_STALE         No nav beat carried the shot's tag
12   SATURATED         An accumulator sum reached its limit
13   LOST              LOST is not 0
14   FINAL             *k* = *N* − 1: the record holds the sequence's sum
15   START_EDGE        The bottom search starts from the green surface, which is at the
                       gate's edge, while the NIR surface is reported (section 5.5)
==== ================= =========================================================

Flags 7 to 10 describe the shot of the record, that is the last shot for an
*N*-shot record.

6.3 Lost records
----------------

A record is lost when it is dropped at a full queue or when a trigger
overruns the shot queue. A dropped record counts toward the next record that
enters the queue. An overrun trigger in bus cycle *c* counts toward the
first record that enters the queue with its slot *T* ≥ *c* + 8. That record
carries the LOST flag and the number of losses, held at 15. The counters
DROPPED and OVERRUNS hold the exact numbers.

7 Nav Stream
============

Each nav beat carries the beam geometry of one shot. Its fields are given in
the following table.

====== ========== ========================================================
Bits   Field      Content
====== ========== ========================================================
15:0   TAG        Low 16 bits of the shot's sequence number
31:16  BEAM_SINE  Sine of the beam's incidence angle, signed Q1.15
63:32  (reserved) Ignored
====== ========== ========================================================

Beats are taken into a tag FIFO of 16 beats, with ``s_nav_tready`` high
while it has room. A shot is matched when its gate ends (in cycle *E* + 2). Beats
at the head of the FIFO whose tag is earlier than the shot's (the 16-bit
difference of the shot's tag and the beat's tag lies in 1 to 32,767) belong
to shots that have ended and are dropped. When the head's tag then equals
the shot's tag, that beat is taken and its sine used. Otherwise the shot is
flagged NAV_STALE and uses the latest sine taken (0 after reset), and its
record is counted in CNT_NAV_STALE if it enters the output queue. A beat must
be taken by cycle *E* + 1 to count for its shot.

The FIFO is emptied in every cycle in which ``CTRL.ENABLE`` is 0 and
``STATUS.IDLE`` is 1, so tags that ran ahead while triggers were not counted
are never matched. A beat taken in such a cycle, the first and the last
included, is dropped. A beat taken in the cycle after the last is kept.

8 Registers
===========

8.1 Access
----------

The register port is an AXI4-Lite slave with 32-bit data and a 13-bit byte
address. Address bits 1:0 are ignored. AW and W may arrive in either order
or together, and a write is in the cycle of its later handshake. The slave
takes one write and one read at a time: ``s_axil_awready`` and
``s_axil_wready`` are high while no write is in progress and the other half
of the write has not yet been taken, and ``s_axil_arready`` is high while no
read is in progress. For a register, ``s_axil_bvalid`` rises in the cycle
after the write, and the new value is in use from that cycle on.
``s_axil_rvalid`` rises in the cycle after the AR handshake. A table-window
access takes a few cycles more, and its response follows its completion.
The readies are high in the first cycle after reset. ``WSTRB`` is honoured per
byte for registers. A read of an unmapped address returns 0 with SLVERR. A
write to an unmapped or read-only address, a refused write (section 8.4) and
a table-window write with ``WSTRB`` other than 1111 are ignored and answered
with SLVERR.

8.2 Map
-------

The register map is given in the following table. Setting registers return
the software copy.

=============== =================== ====== ===================================================
Offset          Name                Access Fields (default)
=============== =================== ====== ===================================================
0x000           ID                  RO     0x534C5250
0x004           BUILD               RO     [7:0] channels, [15:8] log2 S, [23:16] max N, [31:24] Q
0x008           CTRL                RW     [0] ENABLE (0), [1] COMMIT (W1, reads 0), [2] CLEAR_COUNTERS (W1, reads 0)
0x00C           STATUS              RO/W1C [0] COMMIT_BUSY, [1] COMMIT_ERR (W1C), [2] IDLE, [4] GAIN_BANK,
                                           [5] GAIN_PENDING, [6] DECAY_BANK, [7] DECAY_PENDING,
                                           [11:8] active generation, [15:12] staged generation
0x010           SEQ_NEXT            RO     Sequence number of the next counted trigger
0x100           CH_ENABLE           RW     [CHANNELS−1:0] channel enables (all 1)
0x104           SHOTS               RW     [6:0] N (1)
0x108           T0_WINDOW           RW     [9:0] start in cycles (0), [25:16] length in cycles (64)
0x10C           T0_THRESHOLD        RW     [11:0] (2048)
0x110           T0_NOMINAL          RW     [15:0] samples from the trigger's first sample (0)
0x114           GATE_DELAY          RW     [15:0] fixed delay in samples (256)
0x118           DELAY_MIN           RW     [15:0] (0)
0x11C           DELAY_MAX           RW     [15:0] (65535)
0x120           TRACK_CTRL          RW     [0] tracking enable (0), [15:8] TRACK_HOLD (8)
0x124           TRACK_TARGET        RW     [19:0] target surface position, Q12.8 (0)
0x128           TRACK_STEP          RW     [15:0] largest step in samples (64)
0x140 + 4c      WEIGHT[c]           RW     [7:0] channel weight (1), c < CHANNELS
0x160           COMBINE_SHIFT       RW     [4:0] (0)
0x164           NIR_GAIN            RW     [15:0] Q4.12 (4096)
0x168           GAIN_STEP           RW     [1:0] log2 bins per gain-table entry (0)
0x16C           FILT_SHIFT          RW     [4:0] green, [12:8] NIR (0, 0)
0x170           SURF_FACTOR         RW     [15:0] green, [31:16] NIR, Q8.8 (1024, 1024)
0x174           SURF_WINDOW         RW     [5:0] bins (8)
0x178           LANE_OFFSET         RW     [15:0] green, [31:16] NIR, signed Q8.8 (0, 0)
0x180           BOT_BLANK           RW     [9:0] bins (24)
0x184           BOT_FACTOR          RW     [15:0] Q8.8 (1024)
0x188           BOT_WIDTH           RW     [5:0] minimum (1), [13:8] maximum (63)
0x18C           BOT_CONF_MIN        RW     [4:0] (0)
0x190           SHALLOW_LIMIT       RW     [7:0] bins (3)
0x194           DECAY_STEP          RW     [1:0] log2 bins per decay-table entry (0)
0x198           GROUP_INDEX         RW     [23:0] Q2.22 (5,620,367, that is 1.34)
0x19C           GREEN_TAIL          RW     [7:0] tail weight *u*, unsigned Q0.8 (80, that is 5/16),
                                           [20:16] tail distance *d* in bins (8)
0x1A0           DECAY_MODE          RW     [0] REF, reference amplitude past the blanking (0),
                                           [1] PHASE, phase-moved table in the blanking (0),
                                           [9:8] LEAD, start bins ahead of the surface (0)
0x200 + 4t      COEF_GREEN[t]       RW     [11:0] signed, t = 0 to 23 (0)
0x280 + 4t      COEF_NIR[t]         RW     [11:0] signed, t = 0 to 23 (0)
0x300           CNT_TRIGGERS        RO     Accepted triggers
0x304           CNT_RECORDS         RO     Records entered into the output queue
0x308           CNT_DROPPED         RO     Records dropped at the output queue
0x30C           CNT_OVERRUNS        RO     Trigger overruns
0x310           CNT_T0_MISSING      RO     Shots with a missing T0
0x314           CNT_DEFERRED        RO     Deferred gates
0x318           CNT_INVALID         RO     Shots with invalid samples
0x31C           CNT_SKEW            RO     Shots with trigger skew
0x320           CNT_NAV_STALE       RO     Records flagged NAV_STALE that enter the output queue
0x324           CNT_SATURATED       RO     Records flagged SATURATED that enter the output queue
0x1000-0x17FC   GAIN_TABLE          RW     Gain table window, word a holds entries 2a [15:0] and 2a+1 [31:16]
0x1800-0x1FFC   DECAY_TABLE         RW     Decay table window, same arrangement
=============== =================== ====== ===================================================

Registers 0x100 to 0x2DC are the settings. The counters are 32 bits and stop
at 2^32 − 1. ``CTRL.CLEAR_COUNTERS`` sets all of them to 0, and an event in
the cycle of the clearing write is counted after it. Unused bits read as 0
and ignore writes.

8.3 Settings
------------

Each setting has a software copy, written through the register port, a
staged copy and an active copy. The placement settings are CH_ENABLE, SHOTS,
T0_WINDOW, T0_THRESHOLD, T0_NOMINAL, GATE_DELAY, DELAY_MIN, DELAY_MAX and the
tracking enable. Every shot-queue entry copies them at its trigger, so a
shot's placement never depends on when it happens. All other settings, and
CH_ENABLE again, are processing settings, read from the active copy.
``CTRL.ENABLE`` is not shadowed and takes effect when written.

8.4 Commit
----------

Software writes settings and then writes 1 to ``CTRL.COMMIT``. A commit takes
effect at the start of the next accumulation sequence, so no sequence and no
record mixes two generations. It has two steps:

1. At the first accepted trigger with *k* = 0, in or after the cycle in which
   the COMMIT write takes effect, the staged copy takes the whole software
   copy and the generation number advances by one (modulo 16). That trigger
   already takes the new placement settings, and its shot is marked.
2. In the cycle after the first bus cycle of the marked shot's gate, the
   active copy takes the staged copy whole, and each table with its
   swap-pending bit set changes banks and clears the bit.

``STATUS.COMMIT_BUSY`` is 1 from the cycle after the COMMIT write to the
cycle of step 2, both included. From the COMMIT write until step 1, writes to
the settings are refused with SLVERR, so the staged copy is always a set that
software committed. A further COMMIT while busy is ignored and sets the
sticky ``STATUS.COMMIT_ERR``. Its write is still answered OKAY, and its
ENABLE and CLEAR_COUNTERS bits take effect. A table write while busy is
refused with SLVERR.

Clearing ``CTRL.ENABLE`` stops the counting of triggers, lets the shots in
flight finish with their records, and ends the current sequence. While the
block is disabled and no shot is in flight, a pending commit
performs both steps at once. This is checked every cycle, so a commit written
while disabled completes within a few cycles.

``STATUS.IDLE`` is 1 while no shot is in flight, whether the block is
enabled or not. A shot is in flight from its accepted trigger until its
record slot has passed. Every record carries the generation of its shot in
GEN.

8.5 Tables
----------

The gain and decay tables each have two banks of 1,024 entries of 16 bits.
The datapath reads the active bank, and software reads and writes only the
inactive bank through the table window. A write sets the table's
swap-pending bit, and a commit swaps only tables with the bit set, so a
commit of settings alone keeps both tables and a gain-table update keeps the
decay table. Because the inactive bank holds the generation before last, a
table update must rewrite the whole table. STATUS shows each table's active
bank.

8.6 Requests that meet
----------------------

The outcome wherever two requests meet on one register or resource is given
in the following table.

=========================================================== =====================================================
Requests                                                    Outcome
=========================================================== =====================================================
A read and a write of one register in the same cycle        The read returns the value before the write
A setting write and commit step 1 in the same cycle         Cannot occur: the write is refused until step 1
A setting write and commit step 2 in the same cycle         Step 2 copies the staged copy, the write goes to the
                                                            software copy, and the two never mix
A table write and commit step 2                             Cannot occur: table writes are refused while busy
A table-window read and commit step 2 in cycle *X*          A read with its AR handshake in cycle *X* − 3 or
                                                            later is ordered after the swap and reads the new
                                                            inactive bank. An earlier read reads the old one
A table-window read and write of one word                   A read taken in or before the cycle of the write is
                                                            served first and returns the word before the write
COMMIT while a commit is busy                               Ignored, STATUS.COMMIT_ERR set
COMMIT and commit step 2 in the same cycle                  Ignored, STATUS.COMMIT_ERR set
COMMIT and a trigger with *k* = 0 in the same cycle         The trigger takes the staged copy from before the
                                                            write, and step 1 waits for the next accepted
                                                            trigger with *k* = 0
A trigger, gate opening or T0 decision at a commit step     Ordered after the commit step, except the trigger
                                                            that performs step 1
A record due while the queue is full and draining           Dropped when 16 records are held in cycle *T* − 1
A trigger while an earlier T0 search is open                The earlier search is decided first, as missing
A counter event and CLEAR_COUNTERS in the same cycle        The event is counted after the clear
A write of CTRL.ENABLE in the cycle of a trigger            The trigger sees the value before the write
=========================================================== =====================================================

9 Errors
========

Each error condition is handled, counted and flagged as given in the
following table.

===================================== =========================================== =====================
Condition                             Action                                      Record
===================================== =========================================== =====================
Output queue full at the slot         Record dropped, CNT_DROPPED                 LOST on the next one
Shot queue full at a trigger          No shot, CNT_OVERRUNS                       LOST on a later one
No T0 crossing in the window          Placed from the nominal offset              T0_MISSING
Gate too early                        Deferred by whole cycles                    DEFERRED
Trigger edge missing on a channel     Shot proceeds                               TRIG_SKEW
Sample valid low                      Sample replaced by 0                        SAMPLE_INVALID
Clipped samples in the surface return Fit on the filtered plateau                 SURF_CLIPPED
Fit on filter input outside the gate  Reported and flagged (sections 5.4 and 5.5)  SURF_EDGE, BOT_EDGE, START_EDGE
Merged surface and bottom             Bottom marked merged                        SHALLOW
No nav beat with the shot's tag       Latest beam sine used                       NAV_STALE
Accumulator sum at its limit          Sum held                                    SATURATED
COMMIT while busy                     Ignored                                     STATUS.COMMIT_ERR
===================================== =========================================== =====================
