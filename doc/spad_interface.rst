=====================================================
Sliders-LRP SPAD Histogrammer Interface Specification
=====================================================

1 Description
=============

The SPAD histogrammer builds one time-of-flight histogram per beam over *N*
shots for a multi-beam photon-counting sensor, corrects it for detector
pile-up and sends it on a 256-bit AXI4-Stream port. Each beam ends on a SPAD
pixel whose time-to-digital converter (TDC) reports every detected photon as a
16-bit code, counted from the shot's outgoing pulse. The block has its own top
level, ``slr_spad_top``, and shares only library modules with the waveform
processor.

Each beam has two banks of histogram memory. One bank accumulates the open
histogram at one event per beam per cycle, while the other is read out at
four bins per cycle, corrected, sent and cleared. Nothing stalls the event
bus. The only back-pressure is ``m_hist_tready``, and it only pauses the
readout of a histogram that is already in memory.

The builds are given in the following table. The reduced build is for
formal proofs only.

============================= ====================== ==========================
Parameter                     Shipped                Reduced
============================= ====================== ==========================
Beams (``BEAMS``)             16                     2
Bins per beam (``NUM_BINS``)  64 to 1,024, steps of  8 to 64, steps of 8
                              8
Bins per bank                 1,024                  64
Shots per histogram *N*       1 to 1,024             1 to 4
Histogram memory              64 fakeregfile_128x64  flops
                              macros
File list                     ``rtl/slr_spad.f``     ``rtl/slr_spad_reduced.f``
============================= ====================== ==========================

1.1 Conventions
---------------

A cycle is one rising edge of ``clk`` (384 MHz). Bit fields are written
[msb:lsb]. Division written / in formulas is exact; every fraction is
resolved by the rounding given beside it. ⌊x⌋ is the floor of x, and >>> is
an arithmetic shift right (a floor division by a power of two). Numbers in
registers and beats are unsigned unless they are called signed.

2 Ports
=======

The ports of ``slr_spad_top`` are given in the following table. All are
synchronous to ``clk``.

====================== ====== ==================== =====================================================
Port                   Dir    Width                Description
====================== ====== ==================== =====================================================
``clk``                in     1                    Clock, 384 MHz
``rst_n``              in     1                    Asynchronous reset, active low (section 3)
``tdc_shot_start``     in     1                    Shot start pulse, common to all beams
``tdc_shot_end``       in     1                    Shot end pulse, common to all beams
``tdc_event_valid``    in     ``BEAMS``            One event on beam *b* in this cycle
``tdc_event_code``     in     ``BEAMS`` x 16       Event code of each beam, in TDC codes from the
                                                   shot's outgoing pulse
``tod_time``           in     64                   Time of day, sampled at each shot start
``m_hist_tvalid``      out    1                    Histogram stream, AXI4-Stream master
``m_hist_tready``      in     1
``m_hist_tdata``       out    256                  Beat (section 6)
``m_hist_tlast``       out    1                    Last beat of a beam's histogram (its trailer),
                                                   low while ``m_hist_tvalid`` is low
``s_axil_*``           --     12-bit address,      AXI4-Lite slave (section 7)
                              32-bit data
====================== ====== ==================== =====================================================

2.1 TDC event bus
-----------------

Each beam carries at most one event per cycle, and every beam may carry one
in every cycle. ``tdc_event_code[b]`` is read only while
``tdc_event_valid[b]`` is high. The events of one beam may arrive in any order
of code within a shot.

A shot is open from the cycle of its ``tdc_shot_start`` to the cycle of its
``tdc_shot_end``, both included. In a cycle that carries both pulses, the end
closes the open shot first and the start then opens the next one, and the
cycle's events belong to the new shot (while ``CTRL.ENABLE`` is 0 they are
ignored, section 4.5). The framing errors are:

* An event in a cycle in which no shot is open is discarded.
* A shot start while a shot is open, without a shot end in the same cycle,
  ends the open shot in the previous cycle, exactly as a shot end there would,
  and then opens the new shot.
* A shot end while no shot is open is ignored.

Each is counted in ``CNT_FRAMING`` (section 7.2). A cycle counts at most one
error for the pulses and one for the stray events, whatever their number; the
stray events themselves are counted in ``CNT_EVENTS_NO_SHOT``.

While ``CTRL.ENABLE`` is 0, while the block is in reset and while the banks are
cleared after reset (section 3), events and shot starts are handled as in
section 4.5.

3 Clock and Reset
=================

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer. The internal reset is asserted as soon as ``rst_n`` falls and
is released at the second rising edge of ``clk`` at which ``rst_n`` is high.
While the internal reset is asserted no port takes a transfer:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid`` and ``m_hist_tvalid`` are low, and the event bus is
ignored.

A reset clears all control state: the open shot and histogram, the closed
histogram waiting for readout, the readout, the correction pipeline, the
output queue (beats not yet transferred are lost without being counted), the
counters, the sequence number and every setting (to the defaults of section
7.2). The banks are not cleared by the reset itself. In the first cycle after
the internal reset ends, the readout starts to clear both banks of every beam,
one word of each bank per cycle, in 256 cycles in the shipped build (16 in the
reduced build). ``STATUS.CLEARING`` is 1 until the last word has been written.
No shot is accepted before that (section 4.5). There is one clock domain, so a
reset of one part of the block alone does not exist.

4 Shots and Histograms
======================

4.1 Sequence numbers and time
-----------------------------

Every shot start that the block sees while enabled, whether the shot is
accepted or dropped, takes the next 32-bit shot sequence number, starting at 0
after reset and wrapping after 2^32 − 1. ``SEQ_NEXT`` reads the number that
the next shot start will take. ``tod_time`` is sampled in the cycle of each
accepted shot start. A histogram's header gives the sequence number and the
time of its first shot.

4.2 Binning and the gate
------------------------

Each accepted event on an enabled beam *b* is binned with the settings of its
histogram (section 7.3). Let *S* be ``BIN_SHIFT``, *G* the number of guard
bins and *B* ``NUM_BINS``. The guard is held only in dead-time mode, where
*G* is ``DEAD_BINS`` rounded up to a multiple of four, and *G* = 0 in the
other modes. The event's stored bin is

   *k* = ((code − ``GATE_START[b]``) >>> *S*) + *G*

with the difference taken as a signed 17-bit number. The event is stored in
the beam's bank at bin *k* when 0 ≤ *k* < *B* + *G*, and *k* < 0 makes it a
pre-gate event. Stored bin *k* is bin *k* − *G* of the output, so output bin
0 starts at code ``GATE_START[b]`` and each bin is 2^S codes wide. Guard
bins (*k* < *G*) are held for the correction and never sent. The rounding
of *G* keeps output bin 0 on a word boundary, so *B* + *G* ≤ 1,024 is a
rule of the commit (section 7.3).

Bins are kept four to a 64-bit word, bin *k* in word *k* >> 2 at bits
[16(*k* mod 4) + 15 : 16(*k* mod 4)]. Each count is 16 bits and stops at
65,535. Events on the same word, or the same bin, in consecutive cycles are
all counted.

The event classes are counted per cycle over the enabled beams:
``CNT_EVENTS_IN`` counts stored events (guard bins included),
``CNT_EVENTS_OUT`` the other events of accepted shots (pre-gate, and *k* ≥
*B* + *G*), ``CNT_EVENTS_NO_SHOT`` the events outside any shot and
``CNT_EVENTS_DROPPED`` the events of dropped shots. Events on disabled beams
are ignored and not counted.

Each beam also counts its pre-gate events of the open histogram, 16 bits,
stopping at 65,535. The count is sent in the beam's trailer in every mode,
and first-photon mode uses it in the correction (section 5).

4.3 Histogram close
-------------------

A histogram opens at its first accepted shot start and holds the shots up to
its *N*-th shot end, where *N* is ``SHOTS`` of its settings. It closes in the
cycle of that shot end. ``CTRL.ENABLE`` is examined at every shot end and in
every cycle in which no shot is open. When it is 0 there, the open histogram
closes at once (at the shot end, or in that cycle when no shot is open). A
histogram closed by ENABLE with fewer than *N* shots is short. It is sent with
its true shot count, which the correction also uses, and the SHORT flag. A
histogram that reaches its *N*-th shot end in the cycle ENABLE is examined at
0 is a full histogram.

4.4 Bank handover
-----------------

Each beam has banks 0 and 1, and all beams use the same bank for a
histogram. A bank is free, accumulating, closed or under readout. Every
event is tagged with the bank of its shot when it is binned, so events of a
closed histogram still in the update pipeline go to the right bank.

A closed histogram is handed to the readout in the first cycle in which all
three hold: ``DRAIN_CYCLES`` (8) cycles have passed since the cycle of its
closing shot end, no bank is under readout, and the readout has finished
sending the previous histogram. The handover never waits for a later shot
start. The readout reads each word once, writes it back as zero, and frees
the bank when the last word of the last enabled beam has been cleared and the
last trailer has entered the output queue.

Both banks can hold closed histograms at once, when a histogram opened in the
free bank closes while the other one still drains. They are handed over in
the order in which they closed, and no shot is accepted until the first one
has been read out and its bank freed.

4.5 Shot acceptance and drops
-----------------------------

A shot start is accepted when the block is enabled, the bank clear after
reset has ended, and either a histogram is open or a bank is free (the free
bank then takes the new histogram). The shot is dropped when no histogram is
open and no bank is free, that is while one bank holds a closed histogram and
the other is under readout or holds a closed histogram too. A dropped shot takes its sequence
number, its events are discarded and counted in ``CNT_EVENTS_DROPPED``, and
``CNT_DROPPED_SHOTS`` counts it. The next histogram's header gives the number
of shots dropped since the previous histogram opened, in 16 bits stopping at
65,535, and sets the DROPS flag of its trailers.

Shot starts while the clear after reset runs are dropped in the same way,
but only while ENABLE is 1. While ENABLE is 0, shot starts are not accepted,
take no sequence number and count nothing, and events are ignored, except
that a shot already open runs to its end with its events counted and
histogrammed. A shot start that meets such an open shot still ends it in the
previous cycle and counts a framing error (section 2.1), and opens no shot.
When the open shot's end and a shot start share a cycle, the end closes the
shot and no shot opens. In both cases the events of the start's cycle are
ignored.
A shot end that finds no shot open while ENABLE is 0 is ignored and counts
no framing error.

5 Pile-up Correction
====================

5.1 Estimate
------------

A SPAD with a non-paralyzable dead time of *d* bins (``DEAD_BINS``) cannot
detect a photon for that long after a detection in the same shot. A detection
in stored bin *i* − *d* kills on average half of bin *i*, and a detection in
stored bins *i* − *d* + 1 to *i* − 1 kills all of it. For output bin *j*,
stored bin *i* = *j* + *G*, raw counts *h* and *N* the histogram's true shot
count, twice the number of shots armed at bin *i* is the signed integer

   2\ *A*\ :sub:`i` = 2\ *N* − *h*\ [*i* − *d*] − 2 (*h*\ [*i* − *d* + 1] + … + *h*\ [*i* − 1])

in dead-time mode (the guard bins supply the counts before output bin 0), and

   2\ *A*\ :sub:`i` = 2\ *N* − 2\ *P* − 2 (*h*\ [0] + … + *h*\ [*i* − 1])

in first-photon mode, with *P* the beam's pre-gate count. The arithmetic is
exact and never overflows. A bin is corrected from raw counts only. Each
output bin then reads, as a 32-bit unsigned UQ16.16 value:

======================================= ==========================================
Condition (tested in this order)        Output bin
======================================= ==========================================
Raw mode                                *h*\ :sub:`i` × 2^16
2\ *A*\ :sub:`i` ≤ 0 (no information)   0
2\ *h*\ :sub:`i` ≥ 2\ *A*\ :sub:`i`     0xFFFF_FFFF (saturated)
otherwise                               *N* λ\ :sub:`i` in UQ16.16 (section 5.2)
======================================= ==========================================

The estimate is λ\ :sub:`i` = ln(*A*\ :sub:`i`) − ln(*A*\ :sub:`i` −
*h*\ :sub:`i`) photons per shot (Coates), evaluated as ln(2\ *A*) − ln(2\ *A*
− 2\ *h*) so that both arguments are integers from 1 to 2\ *N*.

5.2 Fixed-point arithmetic
--------------------------

The logarithm of an integer *x* (1 ≤ *x* < 2^12) is taken in base 2 from a
table of 257 entries T[*m*] = round(2^24 log2(1 + *m*/256)), *m* = 0 to 256,
each 25 bits wide. The table is the one generated constant of the RTL
(``rtl/slr_spad_log_table.sv``, written by its generator beside it). With *e*
the position of the leading one of *x* (0 to 11) and *f* = (*x* << (11 −
*e*)) mod 2^11 the 11 bits below it, *m* = *f* >> 3 and *t* = *f* mod 8:

   L(*x*) = *e* × 2^24 + T[*m*] + ⌊(T[*m* + 1] − T[*m*]) × *t* / 8⌋

L is log2(*x*) in Q4.24 and never decreases with *x*. Then

   *D* = L(2\ *A*) − L(2\ *A* − 2\ *h*)  (unsigned, 28 bits)

   output = ⌊(*D* × K × *N* + 2^31) / 2^32⌋ with K = 11,629,080 = round(2^24 ln 2)

*D* × K × *N* is exact (63 bits), and the output is at most 7,809 × 2^16, so
it never reaches the saturated code. The interpolation error of L is below
3 × 10^−6 and the quantization below 10^−7, so the output is within 1/64
count of float64 Coates for every *N*, and well within 0.1% wherever that is
the larger.

5.3 Bin classes
---------------

The correction counts four classes over the output bins of each beam, 16 bits
each in the trailer (section 6.3): no-information bins (2\ *A* ≤ 0), saturated
bins (2\ *A* > 0 and 2\ *h* ≥ 2\ *A*), negative bins (2\ *A* < 0, a subset of
the no-information bins, which shows afterpulsing or a ``DEAD_BINS`` longer than
the detector's dead time) and full bins (raw count 65,535). Raw mode counts
full bins only. ``CNT_SATURATED_BINS`` and ``CNT_FULL_BINS`` add the saturated
and full bins of every beam as the correction produces them, before their
beats are queued or sent.

6 Histogram Stream
==================

6.1 Order and timing
--------------------

Each closed histogram is sent as one packet per enabled beam, in ascending
beam order. A packet is a header beat, *B*/8 bin beats and a trailer beat,
with ``m_hist_tlast`` on the trailer. Histograms leave in the order in which
they closed. The readout reads one word (four bins) per cycle, guard words
included, while the output queue of ``OUT_QUEUE_DEPTH`` (16) beats has room
for what it reads, so back-pressure loses nothing and a full histogram of 16
beams x 1,024 bins is read in about 4,100 cycles with ``m_hist_tready`` high.
The header of the first beam is on the port within 64 cycles of the cycle of
the closing shot end at the ports, when no bank is under readout and
``m_hist_tready`` is high. ``m_hist_tvalid``, once high, stays high until the
beat is taken, and the beat does not change meanwhile.

6.2 Header beat
---------------

The header beat is given in the following table. Reserved bits are 0.

========= ============== =====================================================
Bits      Field          Content
========= ============== =====================================================
3:0       KIND           1
7:4       FORMAT         1
11:8      BEAM           Beam number
13:12     MODE           Correction mode of the histogram (section 7.2)
18:16     BIN_SHIFT      Of the histogram
31:24     DEAD_BINS      Of the histogram
42:32     NUM_BINS       Of the histogram
58:48     SHOTS          True shot count of the histogram
79:64     DROPPED        Shots dropped since the previous histogram opened
95:80     GATE_START     Of this beam, of the histogram
127:96    SEQ            Sequence number of the first shot
191:128   TOD            ``tod_time`` at the first shot start
========= ============== =====================================================

6.3 Bin beats and trailer
-------------------------

Bin beat *q* of a packet holds output bins 8\ *q* to 8\ *q* + 7, bin 8\ *q* +
*r* at bits [32\ *r* + 31 : 32\ *r*], in the format of section 5.1.

The trailer beat is given in the following table. Reserved bits are 0.

========= ============== =====================================================
Bits      Field          Content
========= ============== =====================================================
3:0       KIND           2
7:4       FORMAT         1
11:8      BEAM           Beam number
23:16     FLAGS          Flags below
47:32     NO_INFO        No-information bins
63:48     SATURATED      Saturated bins
79:64     NEGATIVE       Negative bins
95:80     FULL           Full bins
111:96    PREGATE        Pre-gate events of the beam
159:128   SEQ            Sequence number of the first shot
========= ============== =====================================================

The trailer's flag bits are given in the following table.

==== ============== ==========================================================
Bit  Name           Set when
==== ============== ==========================================================
0    SHORT          The histogram was closed by ENABLE with fewer than *N* shots
1    DROPS          DROPPED is not 0
2    NO_INFO        NO_INFO is not 0
3    SATURATED      SATURATED is not 0
4    NEGATIVE       NEGATIVE is not 0
5    FULL           FULL is not 0
6    PREGATE_FULL   PREGATE is 65,535
==== ============== ==========================================================

7 Registers
===========

7.1 Access
----------

The register port is an AXI4-Lite slave with 32-bit data and a 12-bit byte
address. Address bits 1:0 are ignored. AW and W may arrive in either order or
together, and a write is in the cycle of its later handshake. The slave takes
one write and one read at a time: ``s_axil_awready`` and ``s_axil_wready``
are high while no write is in progress and the other half of the write has
not yet been taken, and ``s_axil_arready`` is high while no read is in
progress. ``s_axil_bvalid`` rises in the cycle after the write, and the new
value is in use from that cycle on. ``s_axil_rvalid`` rises in the cycle after
the AR handshake. The readies are high in the first cycle after reset.
``WSTRB`` is honoured per byte. A read of an unmapped address returns 0 with
SLVERR. A write to an unmapped or read-only address and a CTRL write with a
refused commit (section 7.3) are ignored and answered with SLVERR.

7.2 Map
-------

The register map is given in the following table. Settings return their
software copy.

=============== =================== ====== ===================================================
Offset          Name                Access Fields (default)
=============== =================== ====== ===================================================
0x000           ID                  RO     0x534C5348
0x004           BUILD               RO     [7:0] beams, [15:8] log2 bins per bank,
                                           [23:16] log2 largest *N*
0x008           CTRL                RW     [0] ENABLE (0), [1] COMMIT (W1, reads 0),
                                           [2] CLEAR_COUNTERS (W1, reads 0)
0x00C           STATUS              RO/W1C [0] COMMIT_PENDING, [1] COMMIT_ERR (W1C),
                                           [2] CLEARING, [3] SHOT_OPEN, [4] HIST_OPEN,
                                           [5] HIST_WAITING, [6] READOUT_BUSY
0x010           SEQ_NEXT            RO     Sequence number of the next shot start
0x014           RELEASE             RO     [15:8] major, [7:0] minor (0.1)
0x100           SHOTS               RW     [10:0] *N* (1)
0x104           NUM_BINS            RW     [10:0] *B* (bins per bank)
0x108           BIN_SHIFT           RW     [2:0] *S* (0)
0x10C           MODE                RW     [1:0] 0 raw, 1 dead time, 2 first photon (0)
0x110           DEAD_BINS           RW     [7:0] *d* (1)
0x114           BEAM_MASK           RW     [BEAMS−1:0] beam enables (all 1)
0x140 + 4\ *b*  GATE_START[*b*]     RW     [15:0] first code of output bin 0 (0), *b* < BEAMS
0x200           CNT_SHOTS           RO     Accepted shots
0x204           CNT_DROPPED_SHOTS   RO     Dropped shots
0x208           CNT_FRAMING         RO     Framing errors (section 2.1)
0x20C           CNT_EVENTS_IN       RO     Stored events
0x210           CNT_EVENTS_OUT      RO     Events of accepted shots not stored
0x214           CNT_EVENTS_NO_SHOT  RO     Events outside any shot
0x218           CNT_EVENTS_DROPPED  RO     Events of dropped shots
0x21C           CNT_SATURATED_BINS  RO     Saturated output bins corrected (section 5.3)
0x220           CNT_FULL_BINS       RO     Full output bins corrected (section 5.3)
0x224           CNT_HISTOGRAMS      RO     Packets whose trailer has been transferred
=============== =================== ====== ===================================================

The counters are 32 bits and stop at 2^32 − 1. ``CTRL.CLEAR_COUNTERS`` sets
all of them to 0, and an event in the cycle of the clearing write is counted
after it. Unused bits read as 0 and ignore writes. ``SHOT_OPEN`` is 1 while a
shot is open on the bus (section 2.1), accepted or dropped, up to two cycles
late. ``HIST_OPEN``, ``HIST_WAITING`` (a closed histogram waits for the
readout) and ``READOUT_BUSY`` show the state of sections 4.3 and 4.4.

7.3 Settings and commit
-----------------------

Every setting but ``CTRL.ENABLE`` has a software copy, written through the
register port, a staged copy and an active copy. Writing 1 to
``CTRL.COMMIT`` checks the software copy against the rules below. If it
keeps them, the staged copy takes the whole software copy and
``STATUS.COMMIT_PENDING`` is set, and a further COMMIT before the pending one
has taken effect replaces the staged copy. If it breaks one, the commit is
refused with SLVERR and the whole CTRL write is ignored, its ENABLE and
CLEAR_COUNTERS bits included. The staged copy is kept and the sticky
``STATUS.COMMIT_ERR`` is set.

===================== ================================================================
Setting               Rule
===================== ================================================================
SHOTS                 1 ≤ *N* ≤ largest *N* of the build
NUM_BINS              A multiple of 8, from the build's smallest to its bins per bank
MODE                  0, 1 or 2
DEAD_BINS             At least 1 in dead-time mode, and *B* + *G* ≤ bins per bank
BEAM_MASK             At least one beam enabled
===================== ================================================================

A pending commit takes effect at the next accepted shot start that opens a
histogram: the active copy takes the staged copy, COMMIT_PENDING clears, and
that histogram and every one of its shots use the new settings. The settings
of a histogram therefore never change while it is open, and its readout,
correction and packets use the same copy. ``CTRL.ENABLE`` is not shadowed
and takes effect when written (section 4.3).

7.4 Requests that meet
----------------------

The outcome wherever two requests meet on one register or resource is given
in the following table.

=========================================================== =====================================================
Requests                                                    Outcome
=========================================================== =====================================================
A read and a write of one register in the same cycle        The read returns the value before the write
A COMMIT write and an opening shot start in one cycle       The histogram takes the staged copy from before the
                                                            write, and the new staged copy stays pending
A settings write while a commit is pending                  Changes the software copy only
A counter event and CLEAR_COUNTERS in one cycle             The event is counted after the clear
Shot end and shot start in one cycle                        The end is applied first (section 2.1)
The *N*-th shot end and ENABLE examined at 0                A full histogram, not short
A shot start, one bank closed and the other under readout   The shot is dropped (section 4.5)
A shot start, one bank closed and draining, the other free  The shot opens a histogram in the free bank
An event and the readout on one bank                        Cannot meet: an event goes only to the bank of its
                                                            shot, and the readout takes a bank only after its
                                                            drain
Events on one word or bin in consecutive cycles             All are counted
A shot start and a write of ENABLE in one cycle             The shot start sees the value before the write
=========================================================== =====================================================

8 Units
=======

The units and the interfaces between them are given here, because the bound
checkers and the accumulation monitor of the testbench observe them. Every
interface below is a packed struct of ``slr_spad_pkg``.

=================== ==========================================================================
Unit                Function
=================== ==========================================================================
``slr_spad_frame``  Shot framing and its errors, sequence numbers, time stamps, the open
                    histogram's shot count, close, bank states, handover and drop decisions,
                    per-beam gate test and binning, pre-gate counts, event class counts
``slr_spad_hist``   One per beam: read-modify-write of one event per cycle into the bank of
                    the event's tag, forwarding on word and bank, saturating counts; read and
                    clear ports of the other bank for the readout; both banks cleared by word
``slr_spad_read``   Clear of both banks after reset; readout of the enabled beams in order,
                    one word per cycle, each word written back as zero; credits against the
                    output queue; bank freed after the last clear and the last trailer
``slr_spad_pileup`` Correction of four bins per cycle (section 5), bin classes
``slr_spad_pack``   Header, bin and trailer beats, output queue, AXI4-Stream master
``slr_spad_regs``   AXI4-Lite slave, software, staged and active settings, commit, counters
=================== ==========================================================================

The interfaces are given in the following table.

=============================== ========================= ======================================================
Signal                          Type                      Meaning
=============================== ========================= ======================================================
``regs_frame_cfg``              ``spad_cfg_t``            The staged copy while a commit is pending, else the
                                                          active copy
``frame_regs_cfg_take``         pulse                     One cycle after the port cycle of a shot start that
                                                          opens a histogram, in which the frame unit sampled
                                                          ``regs_frame_cfg``; the active copy takes what was
                                                          sampled
``frame_hist_event[b]``         ``spad_bin_event_t``      One stored event of beam *b*: bank, word, lane
``frame_read_desc``,            ``spad_hist_desc_t``      Handover of a closed histogram (one-cycle valid): bank,
``frame_read_desc_valid``                                 first sequence number and time, true shot count,
                                                          dropped shots, short, pre-gate counts, settings
``read_frame_done``             pulse                     The bank under readout is free
``read_frame_init_done``        level                     The clear after reset has ended
``read_hist_rd_cmd``            ``spad_word_cmd_t``       Read of a word of a bank of a beam; the word is on
                                                          ``hist_read_data[beam]`` ``HIST_READ_LATENCY`` (2)
                                                          cycles later and stays there until the next read of
                                                          that beam
``read_hist_clr_cmd``           ``spad_word_cmd_t``       Write of zero to a word of a bank of a beam
``read_hist_init_clear``,       level, word               Write of zero to this word of both banks of every
``read_hist_init_word``                                   beam
``read_desc``                   ``spad_hist_desc_t``      Descriptor of the histogram under readout, held from
                                                          its handover until ``pack_read_done``
``read_pileup_item``            ``spad_raw_item_t``       Header, word (four raw counts, guard marked) or
                                                          trailer item; ``last`` on the last trailer
``pileup_pack_item``            ``spad_corr_item_t``      The same items corrected, guard words removed, bin
                                                          classes on trailers, after a fixed latency
``pack_read_credit``            pulse                     One beat left the output queue
``pack_read_done``              pulse                     The last trailer of the histogram entered the queue
=============================== ========================= ======================================================

The readout takes one credit for each header, for the first of each pair of
output words, and for each trailer, and starts with ``OUT_QUEUE_DEPTH``
credits. Guard words take none.

9 Memories
==========

Each bank of a beam is ``BINS_MAX``/4 words of 64 bits in a 1R1W RAM behind
the wrapper ``slr_ram_1r1w``, which maps arrays over 4,096 bits to
fakeregfile_128x64 macros (two per bank in the shipped build) and keeps
smaller ones in flops. The read-modify-write of the accumulating bank uses
its read and write ports, and the readout uses the read and write ports of
the other bank. The read data of a macro is valid in the cycle after the
read, and a read of the word being written in the same cycle returns the old
word.
