==========================================================
Sliders-LRP Waveform and Ranging Processor: Verification
==========================================================

1 Approach
==========

The block is verified at the top level against one transaction-level
reference model. The model (``dv/model``) is written in Python from the
interface specification and computes bit-exact records and counter values
from the cycle-by-cycle port stimulus. A case generator runs the model on
seeded scenarios and writes each case as a folder of hex and text files under
``dv/tests/cases``. The SystemVerilog testbench (``dv/tb``) drives a case
into ``slr_top``, applies back-pressure on the record port, and compares
every record, its slot and the final counters with the model's. Accuracy
targets are measured against the float64 truth of the waveform generator.

The testbench runs in the simulator and in Verilator, from a random initial
state, with every bound checker's assertions enabled.

2 Case Files
============

Cycle 0 is the first cycle in which the ports work after the initial reset
(interface specification, section 3). Every cycle number below counts from
it. Each generated file opens with a comment line naming its generator
(``#`` in text files, ``//`` in ``stim.hex``), and such lines are skipped. A
case folder holds the files given in the following table.

============== ==============================================================
File           Content
============== ==============================================================
case.txt       Settings of the run, one ``key value`` pair per line
stim.hex       Sample bus, triggers and T0 stream per cycle (memory image)
axil.txt       Register operations in issue order
expect.txt     Expected records in queue order
nav.txt        Nav beats with their expected handshake cycles, when the case
               has any
truth.txt      Float64 truth per shot, for accuracy cases only
sums.hex       Summed gates of the *N*-shot records (*N* > 1), when the case
               has any
============== ==============================================================

2.1 case.txt
------------

The keys are listed in the following table. Numbers are decimal unless
marked hex.

=================== ==========================================================
Key                 Meaning
=================== ==========================================================
build               ``large`` or ``small``
cycles              Number of cycles to run from cycle 0
tod_base            ``tod_time`` in cycle 0 (hex), incremented every cycle
idle                ADC value driven on cycles without a ``stim.hex`` word
tready_random       Percentage of cycles with ``m_rec_tready`` low, and a seed
stall               Two cycle numbers: ``m_rec_tready`` is low from the first
                    to the second, inclusive (may repeat)
reset               A cycle number and a length: ``rst_n`` is low in that many
                    cycles from that cycle (may repeat)
=================== ==========================================================

A case with ``tready_random`` keeps its random back-pressure light enough
that the output queue never fills, so the model's drops depend on the
``stall`` windows only.

2.2 stim.hex
------------

``stim.hex`` is read with ``$readmemh`` into a memory indexed by cycle. Each
word is the concatenation, most significant first, of ``adc_trigger``,
``adc_valid``, ``t0_valid``, ``t0_data`` and ``adc_data``, with the arrays
packed as at the ports (sample *i* of channel *c* in bits 48\ *c* + 12\ *i*
+ 11 down to 48\ *c* + 12\ *i*). ``@`` lines set the address. A cycle
without a word drives ``adc_trigger`` 0, ``adc_valid`` all 1, ``t0_valid`` 1,
``t0_data`` 0 and every ADC sample at the ``idle`` value.

2.3 axil.txt
------------

Each line is one operation, with hex fields, the cycle included. The testbench issues each
operation in the cycle given, with AW and W together, and keeps at most one
write and one read in flight, so a read may share a cycle with a write or
wait beside it. Lines are in cycle order, and a write and a read of one cycle
may stand in either order. A register write issued in cycle *x* takes
effect in cycle *x* + 1. The generator leaves at least 2 cycles after a
register operation and 32 cycles after a table access before the next
operation of the same kind. While its valid is low each channel carries the
inverse of its last operation's address, data and strobes, every bit
changed, so a port that copies them after the handshake stores a wrong
value. The register port master of the directed tests (``axil_protocol_*``,
``reset_ports_*``) drives its channels in the same way.

========================================= ====================================
Line                                      Operation
========================================= ====================================
``CYCLE W ADDR DATA STRB RESP``           Write, expected response (0 or 2)
``CYCLE R ADDR DATA MASK RESP``           Read, expected data under the mask
========================================= ====================================

2.4 expect.txt
--------------

Each line is ``DUE RECORD``: the cycle *T* in which the record is due
(interface specification, section 4.5) in decimal, and the 256-bit record in
64 hex digits. Dropped records are not listed. A record that enters the
queue but is lost there at a reset carries a third word, ``lost``, and is
never transferred.

2.5 nav.txt
-----------

Each line is one nav beat, ``FIRST DATA TAKEN``: the first cycle in which
the beat is offered in decimal, the 64-bit ``s_nav_tdata`` in 16 hex digits,
and the cycle of the handshake that the model expects in decimal. Beats are
listed in the order they are sent. The testbench drives ``s_nav_tvalid`` high
with the beat's data from cycle ``FIRST`` on, or from the cycle after the
previous beat's handshake when that is later, and holds both until
``s_nav_tready`` is high. A handshake in any cycle other than ``TAKEN`` fails
the run, as does a beat still waiting at the end of the case. While
``rst_n`` is low no beat is offered.

The generator takes each beat's tag from the sequence number of a counted
trigger, as the navigation computer does from ``shot_seq_number``
(interface specification, section 2.2). A case without nav.txt offers no
beats, so each of its records is flagged NAV_STALE.

2.6 sums.hex
------------

``sums.hex`` holds the sum that the accumulator streams for every FINAL
record of a sequence with *N* > 1 (interface specification, section 5.1), in
gate order, dropped records included. Each sum opens with a header line,
followed by one line per beat of the gate (S / 4 lines). The header
line is given in the following table.

============ ================================================================
Word         Content
============ ================================================================
``record``   Keyword
SEQ          Sequence number of the last shot, decimal
K            Its accumulation index *k* (*N* − 1), decimal
N            Shots per sequence, decimal
COUNT        Contributing shots *n*, decimal
FRAC         Mean T0 fraction of the contributing shots, decimal
DELAY        Delay bound for the sequence, decimal
SATURATED    1 when a sum was held at its limit
OPTIONAL     1 when a reset loses the shot before its slot
NOISE        Per-channel noise sums, 22 bits each, channel 0 lowest, hex
============ ================================================================

A beat line is one hex word of CHANNELS × 84 bits: the 20-bit sums of every
channel and sample (channel CHANNELS − 1, sample 3 first, two's complement)
followed by the clip marks (bit 4\ *c* + *i* for channel *c*, sample *i*),
as the accumulator's output beat packs them without its first and last bits.
A gate marked optional is compared when it leaves the accumulator whole and
is not missed when a reset cuts it. The reconfiguration and random cases are
written without ``sums.hex``, because it would take their large folders past
the size kept for committed cases.

3 Test Plan
===========

The tests are listed in ``dv/tests/testlist.txt``, and the tests that cover
each review finding are named in the Design Review, section 1.

The cases of the register port, the commit and the input errors are written
by ``dv/model/gen_reconfig.py`` into ``dv/tests/cases``, one for each build.
Each checks its own intent against the model's run (a commit in the intended
cycle, a flag on the intended shot, a record that the other table bank would
change), and the generator stops when the model does not confirm it. The
cases are given in the following table. *G* is the first bus cycle of the
marked shot's gate, so commit step 2 falls in cycle *G* + 1.

==================== ==========================================================
Case                 Purpose
==================== ==========================================================
reconfig_gain_*      Gain table, thresholds and delay rewritten in mid-sequence
commit_timing_*      COMMIT taking effect in the cycles of the other requests
                     (interface specification, section 8.6)
commit_disabled_*    COMMIT while disabled with shots in flight (DR-6)
table_keep_*         Commits of the settings alone and of one table (DR-1)
table_swap_read_*    Gain and decay window reads with their AR handshake in
                     each cycle from *G* − 3 to *G* + 2, each of a word that
                     the commit swaps (interface specification, section 8.6). A
                     read from *G* − 2 on must return the new inactive bank and
                     one in *G* − 3 the old one.
table_read_write_*   Gain and decay window reads with their AR handshake in
                     each cycle from *X* − 4 to *X* + 4 of a write in cycle *X*
                     of the same word or of BOT_FACTOR, where a read up to *X*
                     returns the word before the write (interface
                     specification, section 8.6).
reconfig_defaults_*  Every setting read after the initial reset and again after
                     a reset that follows the records. DECAY_MODE and
                     GROUP_INDEX are written with partial strobes and read
                     back, and DECAY_MODE 3 is committed with the other
                     settings on six returns with a bottom under backscatter,
                     where the generator stops unless a record depends on it.
decay_lead_*         DECAY_MODE.LEAD 1 to 3 with each combination of REF and
                     PHASE, committed while idle, on NIR and green starts in
                     mid-gate and at the gate's first bins. The generator stops
                     unless the model shows a green start, a green start under
                     LEAD and PHASE taken from the surface's rising edge
                     (mid-gate) with the edge bin, φ, start bin and phase of
                     the interface specification (section 5.5), and one that
                     falls back to max(0, *m* − *k*) because none of the 6
                     bins before the surface lies at or below a quarter of its
                     level (at bin 2), a start held at bin 0, an NIR start
                     held at *m*\ :sub:`nir` − 16, an interpolated *A* at
                     *p* < 0 and at *p* > 0, and for each LEAD a record that
                     differs from LEAD 0.
invalid_*            ``adc_valid`` low in baseline windows and gates
skew_*               Trigger edges missing, late or early on other channels
random_1_* to        Seeded traffic that mixes the corner cases
random_3_*
==================== ==========================================================

4 Accuracy Measurement
======================

The accuracy targets of the requirements (use cases 2 and 4 and the corner
cases) are measured by ``make accuracy`` on the committed accuracy cases one
by one and on generated sets taken case by case together. Every target
applies to each build on its own.

Four committed cases measure the green lane with a pulse wider than the
test template (sigma 3 samples), written by ``dv/model/gen_accuracy.py``:
accuracy_wide_clear_large and accuracy_wide_clear_small without volume
backscatter, and accuracy_wide_turbid_large and accuracy_wide_turbid_small
with backscatter of 0.15 to 0.30 of the surface level. The NIR channel is
disabled, a third of the shots are clipped, and each case has its own
matched template. The generator fits GREEN_TAIL to the pulse with
``calibration.green_tail()``: noise-free returns at 16 sub-bin phases,
unclipped and clipped at 1.1, 1.5 and 2 times the clip level, without
backscatter and with 0.1 to 0.3 of it at 1/e lengths of 20 to 60 samples,
are filtered and fitted for every distance from 4 to 20 bins and every
weight, and the pair with the smallest RMS position error is taken, after
the mean error of the lone unclipped pulse, which the green offset absorbs.
The green offset is then found with that setting. The pulse of sigma 3
gives a weight of 44/256 at a distance of 14 bins, with 0.144 bin RMS over
the noise-free returns.

The committed bottom cases are written by ``dv/model/gen_bottom.py`` and
measured one by one. They are given in the following table with their shots
in the large and the small build. Unless the table says otherwise, the water
is coastal (backscatter of 0.15 to 0.25 of the green surface), the surface
is reported by the NIR lane, DECAY_MODE is 0, and BOT_BLANK is 20 with a
SHALLOW_LIMIT of 2, which places the SHALLOW boundary at 1.5 m.

=============================== ======== ==================================================
Case                            Shots    Content
=============================== ======== ==================================================
bottom_accuracy_*               40, 60   Bottoms at 1.6 to 30 m and 18 to 34 dB in 80% of
                                         the shots
bottom_weak_n64_large,          192, 256 Three sequences of 64 shots (large) and 16 of 16
bottom_weak_n16_small                    shots (small), bottoms of 2 to 6 dB and 4 to 7 dB
                                         per shot at 8 to 30 m, reset BOT_BLANK and
                                         SHALLOW_LIMIT
bottom_clipped_*                24, 40   Green surface at 1.2 to 2 times the clipping
                                         level, half the NIR surfaces clipped, bottoms at
                                         1.6 to 12 m and 18 to 26 dB in 85% of the shots
bottom_shallow_*                24, 40   Depths of 0.3 to 1.45 m (70%) and 1.6 to 3 m
                                         (30%), a bottom in 85% of the shots
bottom_gate_end_*               24, 40   Every bottom peak from 6 samples before the gate's
                                         last sample to 3 samples after it
bottom_backscatter_*            88, 104  Turbid water at 1.6 to 6 m, then one sequence of 64
                                         shots (large) or four of 16 (small) with bottoms
                                         of 14 to 20 dB per shot
bottom_clipped_ref_*            24, 40   The clipped surfaces and backscatter of the
                                         clipped sets (section 4.1) with DECAY_MODE.REF and
                                         BOT_BLANK 14, a bottom in 80% of the shots
bottom_merged_*                 40, 40   Every bottom 2 to 4.5 samples of water path (0.15
                                         to 0.33 m) behind the surface, with a peak of 40
                                         to 200 counts, and green and NIR surfaces three
                                         and two times the bottom
bottom_merged_near_*            40, 40   The scene of bottom_merged_* with every bottom 1.5
                                         to 2 samples of water path (0.11 to 0.15 m)
                                         behind the surface and a peak of 126.5 to 200
                                         counts, 30 to 34 dB over the noise of one channel
bottom_empty_long_*             20, 20   No bottom, backscatter of 0.1 of the surface with a
                                         1/e length of 100 samples
bottom_empty_strong_*           20, 20   No bottom, backscatter of 0.7 of the surface with a
                                         1/e length of 20 samples
bottom_decay_above_one_*        40, 40   The strong backscatter of bottom_empty_strong_*,
                                         whose decay ratios next to the start bin reach
                                         about 1.2, with bottoms at 32 to 80 samples in
                                         half the sequences
bottom_merged_green_*           40, 40   The scene of bottom_merged_* with the NIR channel
                                         enabled and without a return, so that every
                                         start is green
bottom_merged_green_near_*      40, 40   The scene of bottom_merged_near_* with the NIR
                                         channel enabled and without a return
bottom_empty_long_green_*       20, 20   The water of bottom_empty_long_* with the NIR
                                         channel enabled and without a return
bottom_empty_strong_green_*     20, 20   The water of bottom_empty_strong_* with the NIR
                                         channel enabled and without a return
=============================== ======== ==================================================

The merged, near, empty and above-one cases run DECAY_MODE.PHASE with LEAD 1 at
the reset BOT_BLANK of 24 with SHALLOW_LIMIT 0 and a bottom threshold of 6
filtered-noise deviations, the setting that the interface specification,
section 5.5, gives for merged water, and SURF_WINDOW 11 (large) and 10
(small) by the rule of section 5.4 for their strongest return. The clipped
reference cases keep the reset SHALLOW_LIMIT of 3.

The green-start cases (bottom_merged_green_*, bottom_empty_long_green_* and
bottom_empty_strong_green_*) run the same settings over merged water whose
NIR lane carries noise alone. Every start is then the green surface's, and
with LEAD 1 and PHASE it is taken from the surface's rising edge (interface
specification, section 5.5). Their decay tables are made from green starts
alone, and the generator stops when a return of the table starts from the
NIR lane, or when a record carries an NIR surface or a bottom search that
does not start green. The strongest green return is that of the merged
cases, a surface of 600 counts over a bottom of 200 or under backscatter of
0.7 of it, and the rule of section 5.4 gives *w* − 1 ≥ 9.6 (large) and 8.5
(small) for it, so the windows stay at 11 and 10 bins. The truth of these
cases carries NIR_EMPTY, and its surface SNR is that of the green lane.

Every bottom case and set has a decay table of its own, made by the procedure
of the interface specification, section 5.5, for its DECAY_MODE. The returns
are noise-free and without a bottom, taken from the case's own scenario: the
backscatter levels and 1/e lengths of its water type, its surface levels
(clipped ones included), three surface positions across its range and eight
sub-bin phases, and for a case with *N*-shot sequences also sums of eight
returns spread over one sample. They pass through the model's arithmetic,
and the table follows from their ratios with a margin of 5% and DECAY_STEP 0.

4.1 Generated Sets
------------------

The sets are too large to commit. ``dv/model/gen_sets.py`` writes them from
fixed seeds into ``build/cases`` before the tests that read them, and again
whenever it or a model source changes. Each case is drawn from its own seed
alone, and the cases are written by two worker processes. The scenes and
the register settings are those of the bottom case generator, the decay
tables are made as for the committed bottom cases, and the expected records
come from the reference model, so the sets follow the model and its
calibration as they change. Each case is
an ordinary test of ``dv/tests/testlist.txt``, in which the testbench checks
every record and its slot against the model and dumps the records for the
measurement. The sets are listed in the following table, with the records
that hold a bottom.

==================================== ===== ======= ======= ==========================================
Set                                  Cases Records Bottoms Content
==================================== ===== ======= ======= ==========================================
set_surface_nir_large                14    670     Drawn   NIR surface, clear and turbid water
set_surface_nir_small                14    670     Drawn   As the large build
set_surface_green_large              14    670     Drawn   Green surface with the NIR channel
                                                           disabled or enabled without a return
set_surface_green_small              14    670     Drawn   As the large build
set_surface_sum_nir_large            32    2,048   Drawn   NIR surface, one sequence of 64 shots
                                                           per case
set_surface_sum_nir_small            32    2,048   Drawn   NIR surface, four sequences of 16 shots
                                                           per case
set_surface_sum_green_large          32    2,048   Drawn   Green surface, one sequence of 64 shots
                                                           per case
set_surface_sum_green_small          32    2,048   Drawn   Green surface, four sequences of 16
                                                           shots per case
set_bottom_large                     4     400     270     Coastal, turbid, gate-end and clear deep
                                                           water
set_bottom_small                     4     400     270     As the large build
set_bottom_clipped_large             5     300     225     Clipped surfaces over faint bottoms,
                                                           DECAY_MODE.REF
set_bottom_clipped_small             5     300     225     As the large build
set_bottom_shallow_large             3     300     210     Depths from 0 m, DECAY_MODE.PHASE
                                                           with LEAD 1
set_bottom_shallow_small             3     300     210     As the large build
set_bottom_merged_large              5     400     300     Bottoms 0 to 4.5 samples of water path
                                                           behind the surface, and water with
                                                           long or strong backscatter and no bottom
set_bottom_merged_small              5     400     300     As the large build
set_bottom_merged_far_large          12    480     480     Bottoms 2 to 4.5 samples of water path
                                                           at 20 to 34 dB
set_bottom_merged_far_small          12    480     480     As the large build
set_bottom_merged_near_large         16    640     640     Bottoms 1.5 to 2 samples of water path
                                                           at 30 to 34 dB
set_bottom_merged_near_small         16    640     640     As the large build
set_bottom_merged_green_far_large    12    480     480     Bottoms 2 to 4.5 samples of water path
                                                           under a green start
set_bottom_merged_green_far_small    12    480     480     As the large build
set_bottom_merged_green_near_large   16    640     640     Bottoms 1.5 to 2 samples of water path
                                                           at 30 to 34 dB under a green start
set_bottom_merged_green_near_small   16    640     640     As the large build
set_bottom_empty_green_large         2     100     0       Long or strong backscatter and no
                                                           bottom under a green start
set_bottom_empty_green_small         2     100     0       As the large build
set_weak_n64_large                   10    1,920   1,920   30 sequences of 64 shots
set_weak_n16_small                   3     480     480     30 sequences of 16 shots
==================================== ===== ======= ======= ==========================================

The surface sets draw the peak SNR of the reporting lane in seven bands per
water type: 20 to 23, 23 to 28, 28 to 34, 34 to 40, 40 to 47 and 47 to 54 dB,
and 54 dB up to the lane's full scale, the peak at which the first of its
channels reaches 4,095 (about 62 to 63 dB). Each band is one case per water,
which holds 60 records at 20 to 23 dB, 50 at 23 to 28 dB and 45 in every
other band. The green sets alternate the disabled and the empty NIR channel
from case to case. A bottom of 12 to 30 dB is drawn in 80% of the sequences
of every surface set, so the number of bottoms follows from the seeds.

The *N*-shot surface sets run sequences of the build's largest *N*. The
large build's sets hold 2,016 single-shot records and 32 *N*-shot records,
and the small build's 1,920 and 128. The single-shot peak SNR is drawn once
per sequence, from 20 to 34 dB in 8 cases, from 34 to 47 dB in 8 and from
47 dB to full scale in 16, with clear and turbid water in alternate cases.
Within a sequence the surface moves by 0.3 sample RMS from shot to shot. The
large build's *N*-shot sets run at COMBINE_SHIFT 7 with the NIR weight 64
(2 in the other cases), so that a 64-shot sum of full-scale channels fits
the lane and the NIR lane keeps its single-shot resolution. The small
build's 16-shot sums fit at the COMBINE_SHIFT of 1 that the other cases use.
Every accuracy case and set except the merged sets programs SURF_WINDOW 32,
the value that the rule of the interface specification, section 5.4, gives
for every peak that the sums can hold. The merged sets program the window
that the same rule gives for their strongest return, 11 bins in the large
build and 10 in the small.

The bottom sets draw every bottom at a single-shot peak SNR of 20 dB or more
and at 1.6 m or more, and place the gate-end bottoms from 20 samples before
the gate's last sample to 3 samples after it. Their clear-water case draws
bottoms from 8 m at the reset BOT_BLANK and SHALLOW_LIMIT.

The clipped sets draw the surface levels of the green channels and of the
NIR channel apart, from 5,000 to 20,000 counts per unit channel gain, so
that every channel clips. Their backscatter of 90 to 300 counts per unit
gain is drawn apart from the surface and rises with a time constant of 1.5
samples and decays with a 1/e length of 60 samples. Their bottoms peak at 40
to 200 counts per unit gain, at water paths of 40 to 500 samples. They run
DECAY_MODE.REF with BOT_BLANK 14 and SHALLOW_LIMIT 3. Each case holds 45
records with a bottom and 15 without.

The shallow sets draw depths from 0 m in four bands, 0 to 0.15 m (15% of the
bottoms), 0.15 to 0.35 m (15%), 0.35 to 0.75 m (20%) and 0.75 to 1.45 m
(20%), and resolved bottoms at 1.6 to 3 m (30%), all at 20 to 34 dB in
coastal water. They run DECAY_MODE.PHASE with LEAD 1, the reset BOT_BLANK of 24,
SHALLOW_LIMIT 0 and a bottom threshold of 6 filtered-noise deviations, the
settings that the interface specification, section 5.5, gives for merged
water. Each case holds 70 records with a bottom and 30 without.

The merged sets take the scenario of the merged bottom cases, a bottom peak
of 40 to 200 counts per unit channel gain with green and NIR surfaces three
and two times the bottom, and draw the bottom from 0 to 4.5 samples of water
path (0 to 0.33 m) behind the surface. Three cases per build hold 100 such
records each. Two further cases hold 50 records without a bottom each, one
in the water of bottom_empty_long_* and one in that of bottom_empty_strong_*,
each with the decay table of its own water. The merged sets run the settings
of the shallow sets. The far and near merged sets repeat the scenes of
bottom_merged_* and bottom_merged_near_* in cases of 40 records with the
same settings, 480 and 640 bottoms per build.

The green-start sets repeat the far and near scenes with the NIR channel
enabled and without a return, so that every record starts from the green
surface, in 12 and 16 cases of 40 records per build. Their empty sets hold
50 records without a bottom in the water of bottom_empty_long_* and 50 in
that of bottom_empty_strong_*, each with the decay table of its own water.
They run the settings of the merged sets, with the window that the rule
gives for the strongest green return of all of them, which the generator
checks against the window of the committed green-start cases. Their truth
lines carry NIR_EMPTY and the green lane's surface SNR.

The weak sets draw bottoms of 2 to 6 dB (64 shots) and 4 to 7 dB (16 shots)
per shot, so that only the sum reaches the detection threshold. The small
build runs at 500 kHz to keep its cases short.

Each case folder holds ``truth.txt`` with a line per record in the format of
the committed accuracy cases. Its first comment lines name the case, its set
and its seed. The truth flags are listed in the following table.

============= ===============================================================
Flag          Meaning
============= ===============================================================
CLEAR         Clear water (backscatter 0.03 to 0.08 of the surface)
COASTAL       Coastal water (0.15 to 0.25)
TURBID        Turbid water (0.65 to 0.75)
VOLUME        Backscatter drawn apart from the surface (90 to 300 counts)
MERGED        Backscatter of 0.15 of the surface, 1/e length 60 samples
LONG          Backscatter of 0.1 of the surface, 1/e length 100 samples
STRONG        Backscatter of 0.7 of the surface, 1/e length 20 samples
NIR_OFF       The NIR channel is disabled
NIR_EMPTY     The NIR channel is enabled and has no return
SURF_CLIPPED  The reporting lane's surface is clipped
GREEN_CLIPPED The green surface is clipped
NO_BOTTOM     No bottom in the water
SHALLOW       Water under 1.5 m
GATE_END      The filtered bottom peak lies within 16 bins of an end of the
              gate, where the 24-tap filter reads beyond the gate
BEYOND_GATE   The filtered bottom peak lies past the gate's last bin
SUM           The record holds an *N*-shot sum
WEAK          The sum's bottom is too weak for single shots
============= ===============================================================

4.2 Counting Rules
------------------

A surface is measured on every record whose truth SNR is 20 dB or more. Its
error is SURF_RANGE minus the truth range, and the target is an RMS of 0.25
sample. Single-shot records and *N*-shot records (truth flag SUM) are
measured apart, each kind with a target of its own. The truth
of an *N*-shot record is the mean range of its shots and their SNR plus
10 log10(*N*). In the sets, every SNR band of each kind is also a target of
its own. The bands are 20 to 23, 23 to 28, 28 to 34, 34 to 40, 40 to 47, 47
to 54, 54 to 64 and 64 to 72 dB, and 72 dB up. The RMS is printed per band
in every measurement, and per water type, NIR condition and clipped lane.
A measured record without a surface, with the surface of the other lane or
with the shot count of the other kind fails the single-shot target of its
measurement (the *N*-shot target where it has no single-shot records). A record
more than 1 sample off is printed as a miss.

The bottom range of a record is SURF_RANGE + WATER_PATH. A record reports a
bottom when NO_BOTTOM is clear, and it is flagged when BOT_EDGE or SHALLOW
is set. Every record is judged against its own truth line as follows:

1. A record detects its bottom when it reports a bottom within 3 samples of
   the truth, flagged or not.
2. A flagged record detects its bottom by its flag when the flag fits the
   truth: SHALLOW where the water is under 1.5 m, BOT_EDGE where the truth
   carries GATE_END. It then counts as detected wherever its bottom lies, or
   without one.
3. A false bottom is an unflagged record that reports a bottom and has no
   truth bottom within 3 samples. A flagged record is never a false bottom.
4. A flagged record that neither detects its bottom nor has a fitting flag
   is a wrong flag. Wrong flags are counted and printed, with no target.

The detection rate is taken over the records whose truth bottom lies inside
the gate at a peak SNR of 20 dB or more. A bottom past the gate's last bin
is left out of it, but a wrong bottom reported for it still counts as false.
The false-bottom rate is taken over every record of the set. The range RMS is
taken over the records that detect their bottom by rule 1, carry no flag and
have a truth SNR of 20 dB or more. A flagged bottom is left out because its
flag marks the position as unreliable. Every record with water under 1.5 m
and a bottom at 20 dB or more in the gate must carry SHALLOW, and no record
without a bottom may carry it. The SHALLOW rate is printed per depth band (0
to 0.15, 0.15 to 0.35, 0.35 to 0.75 and 0.75 to 1.5 m), on the bottoms of
1.5 m or more and on the records without a bottom. The shallow and merged
sets and the committed green-start cases also print it per band of 0.25
sample of water path and per band of 2 dB of bottom SNR, each with the
smallest value from which every record under 1.5 m carries SHALLOW, and per
band of both together. They print how many records under 1.5 m report a
bottom, and the rate on the records without a bottom per water type. The
sets leave out depths from 1.45 to 1.6 m, where either outcome is right.

Merged water under a green start is judged by the same rules. Every bottom of
the green-start sets and cases lies under 1.5 m, so each record with a bottom
must carry SHALLOW (the shallow target), and one that carries neither SHALLOW
nor a bottom within 3 samples of the truth also misses the detect target. A
record that reports its bottom without SHALLOW is detected by rule 1 and
still misses the shallow target. No record of the green-start empty sets and
cases may carry SHALLOW (the noshallow target). A miss is listed in
``dv/tests/known_issues.txt`` with its counts per band of water path and SNR.

In the weak sets, the detection rate is taken over the *N*-shot records
(every SNR), and the rate at which the single-shot records of the same
sequences detect the bottom is printed beside it to show that a single shot
does not. Every miss, false bottom, wrong flag and missing SHALLOW is printed
with its case, seed, SEQ and record.

4.3 Targets
-----------

``dv/model/accuracy_report.py`` reads the dumped records and the truth of
every measured case, prints the figures, and names each target as the
measurement followed by the target, as in the following table. With
``--model`` it reads the expected records of each case folder instead of the
dumps, which gives the reference model's figures without a simulation.

============ =============================================== =====================
Target       Met when                                        Requirement
============ =============================================== =====================
rms          Surface RMS ≤ 0.25 sample over the single-shot  Use case 2
             records (surface), or bottom range RMS ≤ 0.25
             sample (bottom)
sum_rms      Surface RMS ≤ 0.25 sample over the *N*-shot     Use case 2
             records
rms_L_H      Surface RMS ≤ 0.25 sample over the single-shot  Use case 2
             records of a set from L to H dB (rms_20_23 to
             rms_64_72, and rms_72_up)
sum_rms_L_H  As rms_L_H, over the *N*-shot records of a set  Use case 2
detect       Detection ≥ 95%                                 Use case 2
false        False bottoms ≤ 1% of the records               Use case 2
shallow      SHALLOW on every record under 1.5 m             Corner cases
noshallow    No SHALLOW on a record without a bottom         Corner cases
weak         Detection ≥ 90% of the *N*-shot records         Use case 4
input        The record dumps and truth files of the         None
             measurement are complete and readable
============ =============================================== =====================

A band target exists for every band that holds records of its kind, and
sum_rms only where a measurement holds *N*-shot records. For example,
``set_bottom_large_false`` is the false-bottom target of the large bottom
set, and ``set_surface_sum_nir_small_sum_rms_64_72`` the target of the
16-shot sums from 64 to 72 dB in the small build's *N*-shot NIR set. A
missed target fails ``make accuracy`` unless its name is listed in
``dv/tests/known_issues.txt``, and the report ends with ``N passed, N
failed``. ``.ci/run`` runs ``make accuracy`` after ``make test``
on the records of that test run (section 4.4).

4.4 Record Dumps
----------------

Every test with ``+record_dump`` is an ordinary test of ``make test``, so
each case is simulated once and its records are measured from that run. The
test runner removes a test's dump before the test starts and afterwards
writes a stamp beside it (``CASE.records.run``) with the run id, the
simulator, the test and whether the test passed. The run id is taken from
``TEST_RUN_ID``, which ``.ci/run`` sets once for all its targets, or made up
of the time and the process.

With ``TEST_RUN_ID`` set, ``make accuracy`` and ``make depth-accuracy``
simulate nothing and measure the dumps of that run. Without it they first run
their own cases under a new run id, as a check on its own. Either way
``run_tests.py --records-of`` then checks every dump that the target reads,
and the target fails if a stamp is missing, names another run or simulator,
records a failed test, or does not match the dump's size and time. A dump
left from an older run or by a failed or killed test is therefore never
measured.

The set tests carry the word ``nocoverage`` in the test list, which leaves
them out of ``make coverage``. The committed accuracy and bottom cases stay
in the coverage run.

5 Accumulator, Tracker and Sustained-Rate Tests
===============================================

5.1 Accumulator Output Monitor
------------------------------

The records carry peaks, not sums, so the *N*-shot sums of use case 4 are
compared where they leave the accumulator. The monitor ``tb_accum_mon``
(``dv/tb/tb_accum_mon.sv``) is bound into ``slr_accum`` in the top-level
testbench. It keeps the shot descriptor of every gate that enters the
accumulator and pairs it, in order, with the gate that leaves. For every gate
with *k* = *N* − 1 and *N* > 1 it compares the following with the next sum
of ``sums.hex`` (section 2.6):

* every beat on ``accum_gain_beat``, that is the sum and clip mark of every
  channel and bin;
* the descriptor ``accum_gain_desc`` (shot count and noise sums);
* the result ``accum_regs_result`` that follows the last beat (FINAL, sum
  record, SATURATED, count, mean T0 fraction and the sequence's delay).

A mismatch names the cycle, the sequence number of the shot, the beat, the
channel, the bin and the line of ``sums.hex``. At most eight differing beats
are reported for one sum. A summed gate without a sum in the file, a sum
that never leaves the accumulator, a beat outside a gate and a last flag on
the wrong beat are errors. A reset clears the gates in flight, and the beats
compared before it stand. At the end of a test the monitor prints how many
sums and beats it compared. The plusargs are given in the following table.

================== ==============================================================
Plusarg            Effect
================== ==============================================================
``+accum_sums``    The case must have ``sums.hex`` and at least one sum must be
                   compared. Without it a case without the file is not compared,
                   and the log says so.
``+delay_min=D``   Every *N*-shot result must carry a delay of at least D. It is
                   given together with ``+delay_max``.
``+delay_max=D``   Every *N*-shot result must carry a delay of at most D
================== ==============================================================

The tests with ``+accum_sums`` are the accum_n4, accum_n16, accum_n64,
accum_deferred and accum_disable tests, tracker_n4_small, tracker_n4_large,
bottom_weak_n64_large, bottom_weak_n16_small, the weak sets of section 4.1
and the tracker tests of section 5.2. Any other case that has ``sums.hex``
is compared as well.

5.2 Gate Tracker at the Largest N
---------------------------------

``dv/model/gen_tracker.py`` writes tracker_n64_large (*N* = 64) and
tracker_n16_small (*N* = 16) into ``build/cases``. Each runs 21 sequences
with a trigger every 768 cycles and three shots in the air. GATE_DELAY is
7,200 samples (large) or 6,200 (small), TRACK_TARGET is bin 400, TRACK_STEP
is 100 and TRACK_HOLD is 2. DELAY_MIN is GATE_DELAY − 150 and DELAY_MAX is
GATE_DELAY + 350. Every shot of a sequence draws its surface at one planned
range from the outgoing pulse. The sequences and the delays bound for them
are given in the following table, both relative to GATE_DELAY.

========= ======================== ======================= ==========================================
Sequences Surface error (samples)  Delay bound (samples)   Purpose
========= ======================== ======================= ==========================================
1 to 2    0                        0, 0                    On target
3 to 6    +250                     0, +100, +200, +250     Step limited by TRACK_STEP
7 to 9    +280, +310, +340         +250, +280, +310        Ramp, followed one sequence behind
10 to 11  +600                     +340, +350              Step past DELAY_MAX
12 to 15  none, +600, none, none   +350 each               Value held over one miss
16 to 18  −250                     0, −100, −150           GATE_DELAY after TRACK_HOLD misses, then
                                                           a step past DELAY_MIN
19 to 21  0                        −150, −50, 0            Return to the target
========= ======================== ======================= ==========================================

For every sequence the generator stops unless every shot has the same delay
bound, no gate is deferred, and that delay equals the value of its own
tracker, which it computes from the model's FINAL records by the rule of
the interface specification, section 5.7. The delay must also lie within
DELAY_MIN and DELAY_MAX and equal the delay that the FINAL record's
SURF_RANGE carries, and the measured surface error must be the planned one.
The testbench compares every record, every sum and the delay of every
sequence with the model, and checks that delay against the limits through
``+delay_min`` and ``+delay_max``.

5.3 Sustained Rate
------------------

``dv/model/gen_sustained.py`` writes sustained_large and sustained_small into
``build/cases``. Each runs 2,048 consecutive triggers with every channel
enabled, with *N* = 1 for the first half and the build's largest *N* (64
large, 16 small) after a commit in flight for the second half, so that the
sums are checked at the full rate. The large build gets a trigger every 768 cycles (500 kHz)
with a GATE_DELAY of 7,200 samples. The small build runs at its highest
rate. Its gate of 1,024 samples takes 256 bus cycles, and the next gate may
open no earlier than 128 cycles after the last bus cycle of a gate
(interface specification, section 4.3), so it takes a trigger every 384
cycles (1 MHz) with a GATE_DELAY of 2,400 samples. At that rate a gate whose
T0 falls a few samples earlier in its beat than the previous shot's T0 is
deferred by a cycle. The random content is given in the following table, in
shots per thousand.

===================== ======= ===================================================
Content               Share   Detail
===================== ======= ===================================================
Empty gate            120     Noise only
Clipped return        120     Surface above full scale
Ordinary return       760     Random surface bin and lane amplitudes, a bottom in
                              400 of 1,000
Early trigger         25      140 to 260 cycles early (large), 20 to 90 (small)
Missing T0            25      No T0 pulse
Nav beat missing      20      Never offered
Nav beat late         20      Offered after the shot's gate has ended
===================== ======= ===================================================

Stall windows on the record port last 1 to 2,000 cycles, 500 to 6,000
cycles apart. Four of them last 16 trigger periods plus 2 to 6 more, so the
output queue fills and records are dropped. The events that ``make cases``
printed are given in the following table.

============================================ ======= =======
Event                                        Large   Small
============================================ ======= =======
Triggers                                     2,048   2,048
Records                                      2,034   2,030
Records dropped (DROPPED)                    14      18
Records flagged LOST                         4       4
Deferred gates (DEFERRED)                    54      347
Missing T0 (T0_MISSING)                      38      50
Stale nav (NAV_STALE)                        69      90
Clipped surfaces                             255     241
Records without a surface                    215     220
Records with a bottom                        649     672
Early triggers                               56      56
Triggers before the previous gate closes     2,047   2,047
Most shots in the air                        4       3
Trigger overruns                             0       0
*N*-shot records                             15      63
Deferred shots in the second half            22      172
Dropped records in the second half           9       9
============================================ ======= =======

The generator stops unless DROPPED, DEFERRED, T0_MISSING and NAV_STALE
each match its own count and are above 0, every shot has a record or a
drop, clipped and empty gates, bottoms and LOST records occur, more than
half the triggers come before the previous gate closes, a late nav beat
leaves its shot stale, the second half has *N*-shot records with deferred
shots and dropped records among its shots, and every record's slot is 128
cycles after its gate's last bus cycle. The testbench checks every record
and its slot, the nav handshakes, the final counters and every sum against
the model.

6 Depth Measurement
===================

The refraction-corrected depth of use case 3 is measured through the records
by ``make depth-accuracy``. ``dv/model/gen_depth.py`` writes depth_large and
depth_small into ``build/cases``. Each runs 192 single-shot sequences in six
segments. Every segment has its own group index, drawn from an equal slice of
1.33 to 1.36 with the two ends of the range in the first and last segments,
and written to GROUP_INDEX (rounded to Q2.22) by a commit while the block is
disabled. Every shot draws a true vertical depth, an incidence angle in air
of 0 to 30 degrees with a random sign, and the bottom return at the two-way
in-water slant path of that geometry. One shot in ten lies within 0.01
degree of 0 or 30 degrees, and one in ten lies in water of 0.2 to 1.45 m.
The shot's nav beat carries the beam sine rounded to Q1.15. No angle or
group index of the cases is held exactly by its code. The waveforms, scenes and detection
settings are those of the bottom accuracy cases. The case parameters are
given in the following table.

============ ======= =========== ======= ======================================
Case         Rate    Depth       Shots   Surface in the gate
============ ======= =========== ======= ======================================
depth_large  500 kHz 0 to 60 m   192     Bins 250 to 550 of 2,048
depth_small  500 kHz 0 to 50 m   192     Bins 60 to 120 of 1,024
============ ======= =========== ======= ======================================

The small build's gate of 1,024 samples holds a slant path of about 63 m
behind a surface at bin 120 (group index 1.36), less than the 64.5 m of a
60 m depth at 30 degrees. Its depth therefore stops at 50 m, and the
generator stops unless every bottom lies at least 24 samples before the
gate end.

The testbench checks every record bit-exact against the model, as in every
case, and dumps it. ``dv/model/depth_accuracy.py`` then computes, for every
record with a bottom, the float64 depth and signed horizontal offset from the
record's own WATER_PATH in two ways: from the codes sent at the ports (the
nav beat's BEAM_SINE and GROUP_INDEX), which measures the arithmetic alone,
and from the exact angle and group index before their quantization:

    *P* = *W* / 256 × *c* / (2 × 1.536 GHz) / *n*, depth = *P* cos θ\
    :sub:`w`, offset = sign(σ) × *P* sin θ\ :sub:`w`, sin θ\ :sub:`w` = \|sin
    θ\| / *n*

The DEPTH_MM and HORIZ_MM fields must lie within 2 mm of both. The worst
error of each is printed with its case, and the error against the true depth
of the waveform is printed for information only, because it contains the
range error of the detectors. A miss from the codes sent always fails. A
miss from the exact geometry fails unless *case*\ ``_float64`` is listed in
``dv/tests/known_issues.txt``. The target ends with ``N passed, N failed``,
and ``.ci/run`` runs it after ``make test`` on the dumps of that run, checked
as in section 4.4. For each case it prints the records with and without a
bottom, the worst error from the codes sent, the worst depth and offset
errors from the exact geometry, and the worst and RMS error against the true
depth. Records without a bottom carry no depth and are not counted.

The range unit's own testbench sweeps the whole range with ``make
range-accuracy``. ``dv/unit/range/range_reference.py`` writes 2,792 vectors
into ``dv/tests/cases/range_vectors``: a grid of 16 incidence angles from 0
to 30 degrees, 8 group indices from 1.33 to 1.36 and 14 depths from 0 to
60 m, and 1,000 points drawn from a fixed seed over the same ranges. The
grid holds values that no code holds exactly (for example 1.3371 and 17.31
degrees). Each vector carries the codes sent (BEAM_SINE rounded to Q1.15,
GROUP_INDEX rounded to Q2.22) and the float64 depth and offset from the
exact angle and index, and the test fails when either field of any vector
lies more than 2 mm from them. The results of ``make range-accuracy`` are
given in the following table.

=============== ========== ====================================================
Field           Worst (mm) Vector
=============== ========== ====================================================
Depth           0.800      *W* = 226,121, σ = 15,131, *n* = 5,662,310 (60.0 m)
Offset          1.244      *W* = 201,895, σ = 7,177, *n* = 5,660,699 (9.3 m)
=============== ========== ====================================================

7 Formal Proofs
===============

``make formal`` runs every SymbiYosys job in ``formal`` on the reduced build
(two channels, 64-sample gates, 4 shots at most, a shot queue of 2), and
``.ci/run`` runs it after ``make test``. Each job must end in PASS. A failed,
undecided or timed-out proof (900 s a job) fails the target, as does a
missing tool, and the target ends with ``N passed, N failed``. The proofs
take the RTL as it is, so a change to a unit is proved again by the next
run. Yosys proves only immediate assertions, so every property has a second,
concurrent form in the bound checkers that run in every simulation. The jobs
are given in the following table, with the times of one run with two
parallel jobs.

============ ============== ============================= ======= ===========
Job          Harness        Engine                        Depth   Time
============ ============== ============================= ======= ===========
capture      slr_fv_capture smtbmc bitwuzla, 7 tasks      1       65 s
record_slot  slr_fv_slot    smtbmc yices                  4       3 s
accum        slr_fv_accum   smtbmc yices                  8       4 s
commit       slr_fv_commit  smtbmc yices                  4       71 s
============ ============== ============================= ======= ===========

Every job is a full k-induction proof at the depth given, not a bounded
one. The capture harness holds one invariant bit per property and helper
lemma. Each of its seven tasks proves a slice of the bits while it assumes
that every bit held in the cycle before, so that the tasks together prove
all bits inductive from the first cycle after reset.

7.1 Properties
--------------

The five properties, the assertions that prove them and their concurrent
forms are given in the following table. Checker assertions are in
``rtl/chk``.

=================== ======================================== ============================================
Property            Proved by (job: assertion)               Concurrent form (checker: assertion)
=================== ======================================== ============================================
One record per      capture: RETIRE_OLDEST, REF_COUNT and     slr_capture_chk: a_count_step,
trigger             the REF chain (each accepted trigger      a_retire_occupied, a_one_gate_end.
                    leaves the shot queue once, in order),    slr_regs_chk: a_slot_after_gate_end,
                    GATE_END_SHOT. record_slot: a_slot_time,  a_slot_only_after_gate_end,
                    a_slot_one_outcome, a_owed,               a_slot_exclusive, a_single_slot
                    a_record_shot (one push or drop per end
                    of gate, of its shot), a_records_counted
                    and a_dropped_counted
Latency bound       capture: GATE_END_LATENCY_OK (end of      slr_capture_chk: a_gate_end_latency.
                    gate 2 cycles after the last bus          slr_regs_chk: a_slot_after_gate_end,
                    cycle). record_slot: a_slot_time (push    a_slot_only_after_gate_end,
                    or drop 125 edges later), so the record   a_record_visible
                    is offered 128 cycles after the gate
No accumulator      accum: a_no_wrap, a_no_overflow,          slr_accum_chk: a_no_wrap
wrap                a_sum_bound, for any bin and sequences
                    of 1 to MAX_SHOTS shots
Atomic shadow       commit: a_staged, a_active, a_sw_locked,  slr_regs_chk: a_settings_locked,
updates             a_gain_bank, a_decay_bank, a_shot_copy.   a_staged_at_step1, a_active_at_step2,
                    capture: STEP2_MARKED                     a_staged_whole_at_step1,
                                                              a_active_whole_at_step2,
                                                              a_generation_ahead.
                                                              slr_capture_chk:
                                                              a_shot_one_generation
Tracked gate within capture: DELAY_LIMITS, for any value      slr_capture_chk: a_delay_limits,
its limits          on the tracker input                      a_placed_delay. slr_range_chk:
                                                              a_track_within_step
=================== ======================================== ============================================

The commit job's a_shot_copy, whose concurrent form is
a_shot_one_generation, states that every accepted shot takes all its
placement settings from one generation of the staged copy.

7.2 Cuts and Assumptions
------------------------

Each harness cuts the design at a unit boundary and constrains the cut
inputs by assumptions. Every assumption is a property that another job
proves, as given in the following table. The tracker value, the sample bus,
T0, the triggers, the register port and the record port's ready are left
free.

=============== =================================================== =========================
Harness         Assumption at the cut                               Discharged by
=============== =================================================== =========================
slr_fv_slot     End-of-gate pulses come GATE_SPACING + GATE_BEATS   capture: GATE_END_SPACING
                − 1 cycles or more apart
slr_fv_accum    Gates of GATE_BEATS beats on consecutive cycles,    capture: OUT_FRAME,
                first and last beats marked, GATE_GAP_MIN (4)       GATE_SPACING_OK (128
                idle cycles or more between gates                   cycles or more)
slr_fv_accum    *N* of 1 to MAX_SHOTS, *k* below *N*, and each      capture: OUT_SEQUENCE
                shot starts a sequence or follows the shot before
                it in the same sequence
slr_fv_accum    Baseline-subtracted samples within ±4,095           capture: OUT_SAMPLES
slr_fv_accum    The followed bin is held constant                   None needed: the bin is
                                                                    free, so the result holds
                                                                    for every bin
slr_fv_commit   The capture unit is not idle in the cycle after     capture: NOT_IDLE
                it accepts a trigger
slr_fv_capture  The staged copy changes only at commit step 1, to   commit: a_staged
                the software copy, or with the block disabled and
                idle
slr_fv_capture  The software copy holds while a commit waits for    commit: a_sw_locked
                step 1
slr_fv_capture  All invariant bits held in the cycle before         The seven tasks together
=============== =================================================== =========================

The properties are not proved on the large and small builds. There the
bound checkers check their concurrent forms in every simulation.

8 Mutants
=========

``make mutants`` applies each one-line fault of ``dv/mutants/mutants.tsv``
to a copy of the design and runs its catching test on the first seed. The
rows are deliberate test bugs, drawn by ``dv/mutants/draw_mutants.sh`` and
never switches in the product. A row whose line has moved is found by its
text, at the occurrence nearest the drawn line where the text repeats. A row
whose text is gone is not run and fails the target until it leaves the
table. A mutant is killed when its test fails, by a check or by the
testbench's cycle watchdog. A build error or a wall-clock time-out is no
kill. The target ends with ``N passed, N failed``.

A surviving mutant is waived only when it is proved equivalent to the
design. Each waiver in ``dv/mutants/waivers.txt`` names an eqy job in
``dv/mutants/eqy``, and ``make mutants`` runs that job for both builds
whatever the mutant's test does. The runner writes the build's file list
as the reference and the same list with the unit's file replaced by a copy
that carries the row's new text as the mutated design. Submodules whose
source is the same file on both sides are black boxes in both, so their
ports are still compared. Each partition is proved by temporal induction of
up to 5 steps. A proof that fails, cannot run or does not finish in 600 s
fails the waiver and the target. The waiver is given in the following
table.

====== ======================== ====================== =====================================
Row    Unit file                eqy job                Reason it is equivalent
====== ======================== ====================== =====================================
M19    rtl/slr_surf_fit.sv      M19.eqy (632           The lane index is one bit wide, so
                                partitions, 4 min)     NUM_LANES + 1 and NUM_LANES − 1 are
                                                       the same value
====== ======================== ====================== =====================================

The job fails, as it must, on the non-equivalent row M20 of the same unit.

One-line faults reported from outside the draws are kept in
``dv/mutants/reported.tsv``, deliberate test bugs as well, written by hand
with the test that catches each, and run by ``make mutants`` with the
drawn rows. They have no waiver list. The rows are given in the following
table.

====== ============================ ======================= =====================================
Row    Fault                        Catching test           What the test shows
====== ============================ ======================= =====================================
R01    rtl/slr_regs_axil.sv: W      ``axil_protocol_*``     A register write with W before AW
       data and strobes copied in                           keeps the old value (the copy holds
       every cycle without a W                              the inverted strobes), and gain-table
       handshake                                            words read back inverted
====== ============================ ======================= =====================================

9 Coverage
==========

``make coverage`` runs the test list in Verilator, merges the line, branch
and cover-point data of the passing runs, and reads it with
``dv/scripts/coverage_report.py``. Tests marked ``nocoverage`` are left out.
Lines and branches of ``rtl/*.sv`` must each reach 90%. An exclusion in
``dv/tests/coverage_waivers.txt`` removes unreached lines that no input can
reach, each with its reason, and an exclusion that no longer covers an
unreached line fails the target, so one that an edit has moved is found.
Every cover point of ``dv/tests/cover_points.txt`` must be hit by a passing
run. The waveform processor's checkers hold 19 of these points. The target
ends with ``N passed, N failed``, and prints the figures of each measure.
The targets of ``make coverage`` are given in the following table.

============== =============================================================
Measure        Target
============== =============================================================
Runs           Every run of the test list passes
Lines          90%
Branches       90%
Cover points   Every point hit
Exclusions     Each of the 7 exclusions covers an unreached line and gives
               its reason
============== =============================================================
