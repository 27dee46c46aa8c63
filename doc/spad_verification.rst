=====================================================
Sliders-LRP SPAD Histogrammer: Verification Plan
=====================================================

1 Testbench
===========

``slr_spad_top`` is verified at its ports against the SPAD reference model
(``dv/model/spad``), which computes every output beat, the raw words of every
readout and the register values from the commands of a case. The top-level
testbench ``tb_spad`` (``dv/spad_tb``, file list ``dv/spad_tb/tb_spad.f``)
runs a case folder given with ``+case=DIR``, or a directed test given with
``+test=NAME`` whose expected values are taken from the tables of the SPAD
Histogrammer Interface Specification. The same sources build the shipped
build (test list build ``spad``) and the reduced build (``spad_reduced``).
Every run starts ``slr_spad_top`` from a random state drawn from the run's
seed, and every bound checker is active in every run.

The modules of the testbench are given in the following table.

======================== ==================================================================
Module                   Function
======================== ==================================================================
``tb_spad``              Design, end of test and the shared harness ``tb_harness`` (clock,
                         cycle count, cycle watchdog, verdict)
``tb_spad_stim``         Port drives, case runner, directed tests (``dv/spad_tb/tests``),
                         with the shared AXI4-Lite master ``tb_axil_if``, which drives
                         each channel's address, data and strobes inverted while its
                         valid is low
``tb_spad_beats``        Histogram stream monitor: every taken beat, compared in order
                         with ``expected.txt``
``tb_spad_raw_mon``      Raw monitor, bound to ``read_pileup_item``: every word item
                         compared in order with ``raw.txt``
``tb_spad_*_chk``        Bound checkers of section 3 (``dv/spad_tb/chk``), with the port
                         checkers ``tb_axil_chk``, ``tb_stream_chk`` and ``tb_reset_chk``
                         that both top-level testbenches share (``dv/common``)
``tb_spad_pkg``          Register map, defaults, beat layouts and text parsing
======================== ==================================================================

The checkers and the raw monitor are bound into ``slr_spad_top`` by
``dv/spad_tb/chk/tb_spad_bind.sv`` and connect to its ports and to the
interconnect signals named in section 8 of the specification.

1.1 Cycles and Drives
---------------------

The clock period is 10 ns. Every input changes 1 ns after a rising edge, so
a cycle is the interval from one rising edge to the next, and the outputs of
a cycle are read at the edge that ends it. One process applies all drives,
so the order in which tasks run within a time step never matters.
``rst_n`` falls 1 ns after time 0, which starts the asynchronous reset
whatever the start state, and it stays low until the first command.

1.2 Verdict and Watchdog
------------------------

Every failed check and every failed assertion counts one error. A run prints
``TEST PASSED`` only when the count is 0 at the end, and ``TEST FAILED: N
errors`` otherwise. At the end the monitors print what they compared: beats
received and expected, raw words seen and listed, handovers checked and
stored events matched, histograms sent whole.

The watchdog counts cycles, not time. Each command sets a deadline of its own
length (the cycles of ``reset``, ``idle`` and ``bus``, the MAX of ``drain``,
``latency`` and ``end``, 256 cycles for a register access, plus 256 quiet
cycles after ``end``) and 64 cycles of slack beyond it. A directed test has a
deadline of 400,000 cycles, extended in the same way by each of its waits. A
run that passes its deadline fails on the watchdog.

1.3 Gate-Level Run
------------------

The same testbench runs the synthesized and the routed netlist of the
shipped build from unknown values with the case spad_smoke (``make
pnr-gl-spad`` and ``make pnr-gl-routed-spad``, file list
``dv/gl/gl_spad.f``). A flat netlist has none of the interconnect signals
that the checkers of section 3 and the raw monitor read, so the define
``SLR_GATE_LEVEL`` leaves them out, and the run checks every beat against
``expected.txt`` and the port rules of the shared checkers alone. The
checker ``gl_known_chk`` adds that the AXI4-Lite readies and valids,
``m_hist_tvalid`` and ``m_hist_tlast`` are known in every cycle after the
internal reset. Both runs receive the 30 expected beats with every control
output known in all 1,013 cycles checked. ``m_hist_tlast`` is held low while
the output queue is empty, because the queue's storage is not reset.

2 Case Format
=============

A case is a folder, committed in ``dv/tests/cases/spad_<name>`` or generated
into ``build/cases/spad_<name>`` by ``make spad-cases``. The files are given
in the following table.

================ ====================================================================
File             Content
================ ====================================================================
``meta.txt``     ``key value`` lines: ``build`` (``spad`` or ``spad_reduced``),
                 ``seed``, ``beams``, ``tod_base`` (hex) and a one-line
                 ``description``. The testbench checks the build and the beam count.
``stim.txt``     Commands, run in order; ``#`` starts a comment
``expected.txt`` Every output beat in order: 64 hex digits of ``m_hist_tdata`` and
                 ``m_hist_tlast``
``raw.txt``      Optional. Every word item that the readout sends to the correction,
                 guard words included: beam and word index (decimal), then the four
                 counts in 16 hex digits, the count of bin 4\ *w* + 3 on top
================ ====================================================================

The commands are given in the following table. Numbers of ``write`` and
``read`` are hex, the others decimal.

=============================== =====================================================
Command                         Action
=============================== =====================================================
``reset N``                     ``rst_n`` low for N cycles (N at least 1), then high
``idle N``                      N bus cycles without pulse or event
``bus S E VALID CODE0 ...``     One bus cycle: shot start S, shot end E (0 or 1),
                                ``tdc_event_valid`` (hex) and one hex code per beam,
                                beam 0 first
``write ADDR DATA RESP [STRB]`` AXI4-Lite write with AW and W together (STRB f when
                                not given); BRESP must equal RESP (0 OKAY, 2 SLVERR)
``read ADDR DATA MASK RESP``    AXI4-Lite read; RDATA and DATA must agree under MASK
                                and RRESP must equal RESP
``ready P``                     From now on ``m_hist_tready`` is high in a cycle with
                                probability P percent
``drain COUNT MAX``             Wait until COUNT beats have been received since the
                                case started, at most MAX cycles
``latency MAX``                 The first header taken after the most recent ``bus``
                                line with E = 1 must be taken at most MAX cycles after
                                that line's cycle
``end MAX``                     Wait until every beat of ``expected.txt`` has been
                                received, at most MAX cycles, then 256 cycles in
                                which no further beat may appear
=============================== =====================================================

``tod_time`` is ``tod_base`` plus the number of ``bus`` and ``idle`` cycles
driven before the current one, so the first ``bus`` or ``idle`` cycle of a
case drives ``tod_base``. It holds during the other commands, which leave
the event bus idle. ``m_hist_tready`` is high until the first ``ready``
line. Its random pattern comes from a 32-bit xorshift generator that is
seeded once from the run's seed and advances every cycle, so it is the same
in both simulators for a seed. ``rst_n`` is high again from the first command
that is not ``reset``; the internal reset still holds for the two cycles
that follow (specification, section 3).

A malformed line stops the run with an error, as does a failed ``drain``,
``latency`` or ``end`` wait. Commands after an ``end`` run as usual (the
committed cases read the counters there), and a case without an ``end`` that
completed fails. A case passes when every command's check held, every beat
matched, every line of ``raw.txt`` was seen and matched, no assertion failed
and the watchdog did not fire. A beat mismatch reports the beat index, the
line of ``expected.txt``, both beats and their decoded fields. At most eight
differing beats and eight differing raw words are reported in full, and the
rest are counted.

The raw monitor numbers the words of a packet from 0 at its header, guard
words first. It also checks the structure of the item stream against the
settings of the histogram under readout (``read_desc``): the guard flag is
set on exactly the first ⌈\ ``DEAD_BINS``/4⌉ words in dead-time mode and on
none otherwise, every packet holds (*B* + *G*)/4 words, and no word or
trailer falls outside a packet.

3 Bound Checkers
================

Every property is concurrent SVA with an action block that counts the error.
No property uses the sequence operators ``or``, ``within`` or ``[->N]``.
Port checkers derive the internal reset from ``rst_n`` through a two-stage
model of the synchronizer and read it as sampled at the edge, so the edge
that ends the reset still sees the outputs of the last reset cycle. The
interconnect checkers use the design's own internal reset. The reset checker
starts after the first rising edge, because with a random start state the
internal reset may already be low at time 0 and its fall then never reaches
the flops behind it.

The properties are given in the following table. The section numbers are
those of the interface specification.

=================== ================================ ===========================================================
Checker             Property                         Asserts
=================== ================================ ===========================================================
tb_axil_chk         a_awready_rule, a_wready_rule,   Each ready is high exactly while its half may be taken:
                    a_arready_rule                   from the reset's end, and again from the cycle after the
                                                     response handshake (7.1)
\                   a_bvalid_timing, a_rvalid_timing BVALID in the cycle after the later of AW and W, RVALID in
                                                     the cycle after AR (7.1)
\                   a_b_for_taken_write,             A response only for a request taken and not yet answered
                    a_r_for_taken_read
\                   a_bvalid_held, a_rvalid_held     A response and its data stable until taken
\                   a_bresp_legal, a_rresp_legal     OKAY or SLVERR only (7.1)
\                   a_control_known                  No unknown ready or valid out of reset
\                   a_one_write_address,             One request of each kind outstanding at a time
                    a_one_write_data, a_one_read
\                   a_awvalid_held, a_wvalid_held,   The testbench's own master side holds its requests
                    a_arvalid_held
tb_stream_chk       a_tvalid_held, a_beat_stable     ``m_hist_tvalid`` held and the beat unchanged until taken
                                                     (6.1)
\                   a_tvalid_known, a_beat_known     No unknown valid, no unknown bit on a valid beat
tb_reset_chk        g_quiet[i].a_low_in_reset        Every ready and valid of section 3 low during the internal
                                                     reset, so no port takes a transfer
tb_spad_bank_chk    a_event_not_in_readout_bank      No ``frame_hist_event`` to the bank under readout, from its
                                                     ``frame_read_desc_valid`` to ``read_frame_done`` (4.4, 7.4)
\                   a_read_in_owned_bank,            Readout reads and clears touch the bank under readout only
                    a_clear_in_owned_bank            (8)
\                   a_one_bank_in_readout            No handover while a bank is under readout (4.4)
\                   a_done_after_handover            ``read_frame_done`` only for a bank under readout
\                   a_no_event_in_clear              No stored event and no handover while the banks are cleared
                                                     after reset (3)
\                   a_init_clear_before_done         ``read_frame_init_done`` stays high, with no clear after it
tb_spad_credit_chk  a_credit_bound                   Items that take a credit (header, first of each pair of
                                                     output words, trailer) minus ``pack_read_credit`` pulses
                                                     never exceed ``OUT_QUEUE_DEPTH`` (6.1, 8)
\                   a_credit_returned_once           No credit returned while none is in use
tb_spad_order_chk   a_packets_in_order               Taken beats follow the handovers in order: per enabled beam a
                                                     header whose fields all match the handed descriptor, *B*/8
                                                     bin beats without tlast and a trailer with tlast whose beam,
                                                     SEQ, PREGATE and SHORT, DROPS and PREGATE_FULL flags match
                                                     it (6.1 to 6.3, 8)
\                   a_done_per_handover              One ``pack_read_done`` per handover (8)
tb_spad_event_chk   a_events_conserved               At each handover, every port event of the histogram's shots
                                                     on an enabled beam in the gate was stored exactly once, in
                                                     the stored bin of section 4.2 and the handed bank, and
                                                     nothing else went to that bank (2.1, 4.2, 4.4)
\                   a_handover_drained               The handover comes at least ``DRAIN_CYCLES`` after the port
                                                     cycle of the histogram's last shot end (4.4)
=================== ================================ ===========================================================

The event checker numbers the shot starts at the ports as section 4.1 does
(every start while ``regs_frame_enable`` is high, accepted or dropped),
assigns each cycle's events to their shot by the rules of section 2.1 and
keeps them until the handover of the histogram whose descriptor names them
(``seq_first`` to ``seq_first`` + ``shots`` − 1). Events of other shots,
dropped shots included, are discarded there, and any of them stored in a
bank shows as a difference. Every shot start ends an open shot, and only a
start while enabled opens a new one, whose events are those of its own cycle
on (sections 2.1 and 4.5).

3.1 Checkers Against Broken Inputs
----------------------------------

Each checker was run once on a deliberately broken copy of one of its inputs
before it was relied on. These are deliberate test bugs: a throw-away bench,
not committed, wrapped each checker so that it saw the broken copy while the
design ran unchanged, on one committed case in the simulator (run seed 1,
shipped build). The broken inputs and the outcome are given in the following
table. The run without a broken input passed.

=================================== =================== ======================================= ==========
Broken input                        Case                Property that fired                     Fired
=================================== =================== ======================================= ==========
``s_axil_awready`` held high        spad_registers      a_awready_rule                          295 times
``s_axil_bvalid`` one cycle late    spad_registers      a_bvalid_timing                         40 times
``s_axil_rvalid`` one cycle late    spad_registers      a_rvalid_timing                         yes
``m_hist_tvalid`` low after a stall spad_backpressure   a_tvalid_held                           74 times
``m_hist_tdata`` changed after a    spad_backpressure   a_beat_stable                           74 times
stall
``s_axil_arready`` high in reset    spad_reset          a_arready_reset                         12 times
``m_hist_tvalid`` high in reset     spad_reset          a_tvalid_reset                          12 times
Event on beam 0 into the bank       spad_back_to_back   a_event_not_in_readout_bank             204 times
being read
Read command to the other bank      spad_back_to_back   a_read_in_owned_bank                    204 times
Clear command to the other bank     spad_back_to_back   a_clear_in_owned_bank                   yes
Second handover after each done     spad_back_to_back   a_one_bank_in_readout                   3 times
Second done after each done         spad_back_to_back   a_done_after_handover                   yes
Event on beam 0 during the clear    spad_smoke          a_no_event_in_clear                     yes
after reset
``pack_read_credit`` never pulsed   spad_back_to_back   a_credit_bound                          965 times
``pack_read_credit`` doubled        spad_back_to_back   a_credit_returned_once                  1 time
``m_hist_tlast`` held low           spad_back_to_back   a_packets_in_order                      111 times
``seq_first`` of the descriptor + 1 spad_back_to_back   a_packets_in_order                      24 times
``pack_read_done`` doubled          spad_back_to_back   a_done_per_handover                     7 times
``tod_first`` of the descriptor + 1 spad_back_to_back   a_packets_in_order                      12 times
``short_hist`` of the descriptor    spad_short          a_packets_in_order                      9 times
inverted
Fourth stored event of beam 1       spad_back_to_back   a_events_conserved                      1 time
removed
Fourth stored event of beam 1 moved spad_back_to_back   a_events_conserved                      1 time
to the next lane
``tdc_shot_end`` four cycles late   spad_back_to_back   a_handover_drained                      1 time
A raw count + 1                     spad_smoke          raw monitor compare                     yes
Guard flag cleared                  spad_pregate        raw monitor guard check                 yes
=================================== =================== ======================================= ==========

An entry of "yes" fired at least once; its count was not kept. A first
attempt to break ``a_rvalid_timing`` shortened RVALID to one cycle, which
changes nothing while RREADY is high, so it was replaced by the late RVALID
above. The broken inputs were not run in Verilator. The watchdog was shown
to fire in the same way: a throw-away copy of the case runner whose ``idle``
command waited forever stopped spad_smoke with a watchdog error at cycle 69.

3.2 Cover Points
----------------

The checkers also hold the cover points given in the following table. They
are counted by Verilator in ``make coverage``.

=========================================== =================================================================
Cover point                                 Scenario
=========================================== =================================================================
``tb_axil_chk.c_aw_before_w``               Write address taken before its data
``tb_axil_chk.c_w_before_aw``               Write data taken before its address
``tb_axil_chk.c_read_beside_write``         A read and a whole write taken in one cycle
``tb_axil_chk.c_slverr``                    A write answered with SLVERR
``tb_stream_chk.c_stall``                   A beat waiting on ``m_hist_tready``
``tb_spad_bank_chk.c_event_beside_readout`` Events stored in one bank while the other is read out (SR-2)
``tb_spad_bank_chk.c_handover_after_done``  A handover in the cycle after the previous readout freed its bank
``tb_spad_credit_chk.c_credits_exhausted``  Every credit in use, so the readout waits for the output queue
=========================================== =================================================================

4 Tests
=======

4.1 Directed Tests
------------------

The directed tests are given in the following table. Each runs in both
builds, listed as ``spad_<test>`` and ``spad_<test>_reduced``, and its
expected values are those of the specification's tables and rules, never the
design's.

================== ===================================================================
Test               Content
================== ===================================================================
regs_access        ID (also at offsets 1 to 3), BUILD, RELEASE; the default of every
                   setting and the value of every read-only register after reset;
                   STATUS.CLEARING through the bank clear and clear after it; unused
                   bits of every setting; every GATE_START apart; byte strobes (one
                   byte, none, unused bytes); SLVERR and no effect for writes to every
                   read-only register; SLVERR with data 0 for reads and writes of
                   unmapped offsets, GATE_START[BEAMS] included
regs_commit        Each rule of section 7.3 broken once (SHOTS 0 and above the largest
                   *N*, NUM_BINS 0, below the smallest, above the bank and not a
                   multiple of 8, MODE 3, DEAD_BINS 0 in dead-time mode, guard beyond
                   the bank, BEAM_MASK 0) with SLVERR, COMMIT_ERR set, kept by a write
                   of 0 and cleared by a write of 1; the edges that keep the rules
                   (guard filling the bank, DEAD_BINS 0 in raw mode, no guard in
                   first-photon mode, largest *N* with the smallest NUM_BINS);
                   COMMIT_PENDING set, kept by refused commits and writes; a setting
                   written while pending changes the software copy only; a shot start
                   and an event while disabled ignored; the pending commit taken at the
                   first accepted shot start (STATUS, SEQ_NEXT), and its histogram
                   checked beat by beat (header fields, raw bins 0, 3 twice in
                   consecutive cycles and the last bin, a pre-gate event in the
                   trailer, an event beyond the gate and one on a disabled beam
                   ignored); header within 64 cycles of the closing shot end; the
                   counters after it; framing errors; CLEAR_COUNTERS
reset_ports        Outputs low through a 16-cycle reset and the two synchronizer
                   cycles; a write, a read, a shot start and an event in the first
                   cycle after the reset, with every ready high in it and the read
                   returning the value before the write; reset while a histogram
                   accumulates; rst_n dropped half way through a cycle during a readout,
                   outputs low 1 ns later; every setting and counter at its default
                   after each reset; no beat of the cut histogram after the reset; a
                   full histogram of one shot after the clear, numbered from 0 again,
                   checked beat by beat on every beam, so no count survives the resets;
                   its last trailer at most one cycle per word of every beam plus 128
                   cycles after the shot end (4,158 cycles for 16 beams of 1,024 bins
                   in the shipped build, seed 1, ``make test``)
axil_order         AW three and one cycles before W, W three and one cycles before AW,
                   both together; B and R taken late (OKAY and SLVERR); a read and a
                   write of one register together (the read returns the old value); a
                   split write beside a read of another register; back-to-back writes
                   beside a read whose R is held
requests_meet      Rows of section 7.4: a COMMIT taken in the cycle of the shot start
                   that opens a histogram (the histogram takes the staged copy from
                   before, the new one stays pending and goes to the next histogram);
                   ENABLE written to 0 with a shot start in its response cycle (ignored)
                   and in the cycle before (taken), checked by SEQ_NEXT and the headers;
                   ENABLE 0 in use at the *N*-th shot end (full histogram) and at an
                   earlier one (SHORT, true shot count)
drops_saturate     Histogram A read out behind ``m_hist_tready`` low, B waiting, then
                   65,540 dropped shots (five with an event); STATUS, CNT_SHOTS,
                   CNT_DROPPED_SHOTS, CNT_EVENTS_DROPPED, CNT_EVENTS_IN and SEQ_NEXT;
                   no beat while the ready is low; after the release, A and B with
                   DROPPED 0 and C with DROPPED 65,535, the DROPS flag and the sequence
                   number that follows the dropped ones
================== ===================================================================

4.2 Model Cases
---------------

The model cases are listed in ``dv/tests/testlist.txt``. Each committed case
runs on seeds 1 to 3 in its build, and so does each generated set, because
the seed draws the start state and the back-pressure pattern. No test is
marked ``nocoverage``, because the coverage that each adds was not measured. The
coverage of the specification's features is given in the following table
(tests without a build suffix run in the shipped build, those ending in
``_reduced`` in the reduced build).

=============================== ==========================================================
Feature (section)               Tests
=============================== ==========================================================
Framing errors (2.1)            spad_framing, spad_framing_reduced, spad_stray_mask, the
                                random framing stress cases spad_stress_01 to 24,
                                regs_commit
Reset, clear after reset (3)    spad_reset, spad_reset_reduced, reset_ports, regs_access
Sequence numbers, time (4.1)    every case (header SEQ and TOD), regs_commit
Binning, gate, guard (4.2)      spad_smoke, spad_same_bin, spad_bin_width,
                                spad_bin_width_large, spad_pregate, spad_full_rate_dead;
                                the event checker in every run
Count saturation (4.2)          spad_saturation, spad_saturation_reduced
Close, short histograms (4.3)   spad_short, spad_short_reduced
Handover, drain (4.4)           spad_back_to_back, spad_word0, spad_latency; the bank and
                                event checkers in every run
Drops (4.5)                     spad_drops, spad_drops_reduced, spad_reset, drops_saturate,
                                spad_stress_01 to 24
Correction (5.1, 5.2)           spad_pregate, spad_bin_width, spad_armed_limits,
                                spad_backpressure, spad_recovery_sets,
                                spad_recovery_rtl_first, spad_recovery_rtl_dead, the
                                pile-up unit test spad_pileup
Bin classes (5.3)               spad_armed_limits, spad_saturation, spad_pileup
Stream order, timing (6.1)      spad_backpressure, spad_latency, spad_full_rate_raw,
                                spad_full_rate_dead; the stream, credit and order checkers
Beat layouts (6.2, 6.3)         every case; regs_commit and reset_ports from the tables
Register port (7.1)             axil_order, regs_access, reset_ports; the AXI4-Lite checker
Map and defaults (7.2)          regs_access, spad_registers, spad_registers_reduced
Commit (7.3)                    regs_commit, spad_settings_midway, spad_registers
Requests that meet (7.4)        requests_meet, axil_order (read and write together),
                                regs_commit (write while pending), spad_back_to_back (end and start in one
                                cycle), spad_same_bin, spad_word0
Histogram memory unit           spad_hist
=============================== ==========================================================

4.3 Review Findings
-------------------

The case that fails on the fault of each review finding of the SPAD
architecture review is given in the following table.

======= ==================================== ==================================================
Finding Failing case                         Check that fails
======= ==================================== ==================================================
SR-1    spad_latency                         ``latency 64`` after the last shot end of a run
                                             with no further shot start, and ``end``, which
                                             fails when that histogram never leaves
SR-2    spad_word0, spad_back_to_back        Beats and raw words of word 0; a_events_conserved
                                             and a_event_not_in_readout_bank
SR-3    spad_pregate, spad_pregate_large     Corrected bins and the trailer's PREGATE in both
                                             modes, raw words of the guard
SR-4    spad_bin_width, spad_bin_width_large Corrected bins at BIN_SHIFT 0 to 3 against a dead
                                             time applied in codes by the generator
SR-5    spad_recovery_sets,                  Bit-exact beats of seeded photon streams; the
        spad_recovery_rtl_first,             recovery figures themselves come from
        spad_recovery_rtl_dead               ``make spad-recovery``
SR-6    spad_armed_limits,                   Corrected bins and the NO_INFO, SATURATED and
        spad_armed_limits_reduced            NEGATIVE classes at A = 0, A < 0 and h = A
SR-7    spad_short, spad_short_reduced       Header SHOTS (true count), SHORT flag and bins
                                             corrected with the true count
======= ==================================== ==================================================

5 Targets
=========

The targets of the block's verification and the make target that measures
each are given in the following table.

================================== ============================================= ========================
Target                             Figure                                        Make target
================================== ============================================= ========================
Top-level and unit tests           Every test of the SPAD section passes, or is  ``make test``
                                   listed in ``dv/tests/known_issues.txt``
Smoke tests in Verilator           spad_smoke, spad_regs_access and the unit     ``make test-verilator``
                                   smoke tests pass
Line and branch coverage           90% of the SPAD RTL's lines and branches,     ``make coverage``
                                   every exclusion with a reason
Raw histograms                     Bit-exact over every case (raw monitor)       ``make test``
Corrected counts                   Bit-exact with the model, and within 0.1% or  ``make test``,
                                   1/64 count of float64 Coates                  ``make spad-cases``
Pile-up recovery                   Within 3% and 0.1 bin (SR-5)                  ``make spad-recovery``
Mutants                            Each of the 30 drawn faults caught by its     ``make mutants``
                                   test, at most two waived on an equivalence
                                   proof
Formal proofs                      Every job proved, the eight of section 7      ``make formal``
                                   among them
================================== ============================================= ========================

5.1 Mutants
-----------

The block has its own 30 mutants, deliberate test bugs drawn by
``dv/mutants/draw_mutants.sh`` with ``MUTANT_SET=spad`` into
``dv/mutants/spad_mutants.tsv``, with the shares of
``dv/mutants/spad_allocation.txt`` (half in control logic; the packer has no
line that a datapath operator changes, and the histogram unit one). Each
is applied to a copy of the design and run against the tests named in its
row. Two rows that did not build (an elaboration loop and a stage check that
stops elaboration) left the table for ``dv/mutants/spad_left.tsv`` and were
drawn again. S03 survived its first run and is caught by ``spad_stray_mask``,
which was written for it, and S08 by the histogram unit's checker of held
read data. S27 and S30 add an address base that is a multiple of 16 instead
of subtracting it before the cut to the index width, so they are equivalent, and are waived
in ``dv/mutants/spad_waivers.txt`` on eqy proofs in both SPAD builds.


6 Runs
======

The runs behind this plan are given in the following table. The recovery
figures were not measured for this plan.

================================================================= ==============================================
Run                                                               Outcome
================================================================= ==============================================
Test runner in the simulator, the 67 tests whose names start with 201 runs passed
spad\_, seeds 1 to 3 (the tests of ``make test`` for this block),
generated sets written by their generators into a private folder
Test runner in Verilator, the same 67 tests, seeds 1 to 3         201 runs passed (in two runs: the 46
                                                                  earlier tests, then the stray-event and
                                                                  stress cases)
The steps of ``make coverage`` over the 46 earlier tests, first   46 runs passed; SPAD RTL lines 98.9% (1,166 of
seed only, in Verilator                                           1,179), branches 99.4% (673 of 677); every
                                                                  cover point of section 3.2 hit
Checkers against broken inputs (section 3.1)                      25 broken inputs caught, the run without one
                                                                  passed
``make formal`` with JOBS=2, the four jobs of the waveform        12 passed, 0 failed; the times of section 7
processor and the eight of section 7
Proofs against broken RTL (section 7.3)                           29 broken copies caught
================================================================= ==============================================

The cover points of section 3.2 were hit as follows in that run:
c_aw_before_w 4 times, c_w_before_aw 6, c_read_beside_write 6, c_slverr
128, c_stall 132,927, c_event_beside_readout 11,516, c_handover_after_done
15 and c_credits_exhausted 198,543. The whole test list, with the waveform
processor's tests, was not run for this plan, so the block-wide figures of
``make coverage`` are not given here.

6.1 Failures Found
------------------

The failures that these tests found while the block was built are given in
the following table. Each has since been corrected and its test passes.

=================================== ===========================================================
Test                                Failure
=================================== ===========================================================
spad_short, spad_short_reduced      Short histograms corrected with the SHOTS setting instead
                                    of their true shot count (sections 4.3 and 5.1)
spad_requests_meet,                 COMMIT_PENDING cleared when a COMMIT was taken in the cycle
spad_requests_meet_reduced          of the shot start that opens a histogram (section 7.4)
spad_drops_reduced,                 Expected values written for an output queue of 32 beats
spad_reset_reduced                  after the specification had set 16 (model, section 6.1)
spad_latency, spad_short            An ``end`` command before the last histogram of the case
                                    (case writer, section 2 of this plan)
=================================== ===========================================================

7 Formal Proofs
===============

``make formal`` proves six properties of the block by k-induction on the
reduced build (``rtl/slr_spad_reduced.f``: two beams, 64 bins per bank and
at most 4 shots per histogram), beside the proofs of the waveform processor.
Each SymbiYosys job in ``formal`` takes one unit, or the frame unit with the
histogram units, with every input free but for the assumptions of section
7.2, which hold what the specification guarantees at that input. Every job
is a full proof by k-induction at the depth given, not a bounded one, and a
failed, undecided or timed-out proof fails the target. The properties are
immediate assertions in the harnesses ``formal/slr_fv_spad_*.sv``. The
assertions whose names start with ``h_`` are invariants of the units' state
that let the induction close at a small depth, and they are proved with the
rest.

The jobs are given in the following table, with the times of one run of
``make formal`` with two parallel jobs (JOBS=2). Run alone with one process
(``sby -j 1``), no job took more than 8 s.

============ ===================== =============================== ============ ===== =====
Job          Units                 Property                        Engine       Depth Time
============ ===================== =============================== ============ ===== =====
spad_seq     slr_spad_frame        Sequence numbers                smtbmc yices 3     1 s
spad_framing slr_spad_frame        Framing errors                  smtbmc yices 3     2 s
spad_bank    slr_spad_frame, both  Bank handover and ownership     smtbmc yices 4     7 s
             slr_spad_hist
spad_hist    slr_spad_hist         Event counts                    smtbmc yices 8     4 s
spad_read    slr_spad_read         Output flow control (readout    smtbmc yices 6     2 s
                                   credits), bank ownership
                                   (readout side)
spad_pileup  slr_spad_pileup       Output flow control (item path) smtbmc yices 2     7 s
spad_pack    slr_spad_pack         Output flow control (output     smtbmc yices 4     2 s
                                   queue)
spad_regs    slr_spad_regs         Counters and settings           smtbmc yices 3     3 s
============ ===================== =============================== ============ ===== =====

7.1 Properties
--------------

The properties, the assertions that prove them and their concurrent forms in
the bound checkers are given in the following table. The section numbers are
those of the interface specification.

=================== ============================================== ==========================================
Property            Proved by (job: assertions)                    Concurrent form (checker: assertions)
=================== ============================================== ==========================================
Sequence numbers    spad_seq: a_seq_reset, a_seq_step,             None. The SEQ field of every header and
(4.1)               a_seq_wrap. SEQ_NEXT is 0 after reset, and     trailer is compared with the model in
                    each value is the one before plus 1, modulo    every case.
                    2^32, when a shot start was seen while
                    enabled in the port cycle two cycles before,
                    and the one before otherwise.
Framing errors      spad_framing: a_framing_count. Each port       None. The cases read ``CNT_FRAMING``.
(2.1, 4.5)          cycle counts one error for a start that ends
                    an open shot or an end with no shot open
                    while enabled, and one for events on beams of
                    the active settings with no shot open while
                    enabled.
Bank handover and   spad_bank: a_handover_due, a_handover_bank (a  slr_spad_frame_chk: a_handover_idle,
ownership           closed histogram is handed over in the first   a_event_not_readout,
(3, 4.1, 4.3, 4.4,  cycle in which it has drained and no bank is   a_descriptor_shots,
7.4)                under readout, in the order of closing),       a_handover_after_drain.
                    a_handover_idle, a_handover_once (no handover  slr_spad_hist_chk: a_event_bank_not_read,
                    while a bank is under readout, one for each    a_readout_no_update, a_init_no_event.
                    histogram opened), a_update_not_owned,         slr_spad_read_chk: a_read_bank,
                    a_write_not_owned (no event from the bank read a_clear_bank. tb_spad_bank_chk: all.
                    to the bank write in a bank from its handover  tb_spad_event_chk: a_handover_drained.
                    to its freed pulse), a_update_not_clearing,    tb_spad_order_chk: a_packets_in_order
                    a_write_not_clearing (none during the clear
                    after reset), a_handover_first,
                    a_handover_shots (the number of the opening
                    shot start, and the true shot count, short
                    exactly when below SHOTS),
                    a_handover_cleared, a_handover_settings.
                    spad_read: a_read_owned, a_clear_owned (reads
                    and clears only in the bank under readout,
                    none during the clear after reset),
                    a_done_busy, a_init_held, a_init_clear
Event counts        spad_hist: a_bin_count. For any bin, once no   slr_spad_hist_chk: a_update_write,
(4.2, 7.4)          update of its word is in flight, the bank      a_write_data. tb_spad_event_chk:
                    holds every event stored in the bin since the  a_events_conserved
                    last clear of its word, events on one word or
                    bin in consecutive cycles included, stopping
                    at 65,535.
Output flow control spad_read: a_credit_rule, a_credit_only_item   slr_spad_read_chk: a_credit_range,
(6.1, 8)            (an item takes a credit exactly when it is a   a_credit_taken, a_credit_returned,
                    header, the first of a pair of output words    a_credit_step. slr_spad_pileup_chk:
                    or a trailer), a_credit_bound, a_credit_range. a_out_valid, a_out_fields.
                    spad_pileup: a_item_valid, a_item_fields       slr_spad_pack_chk: a_queue_room,
                    (every item but a guard word leaves 16 cycles  a_credit_per_beat. tb_spad_credit_chk:
                    later, in order). spad_pack: a_queue_room,     a_credit_bound, a_credit_returned_once
                    a_queue_bound, a_credit_per_beat,
                    a_credit_returned
Counters and        spad_regs: a_counter_step, a_counter_stop, for slr_spad_regs_chk: a_active_on_take,
settings (7.2, 7.3) each of the ten counters (a counter steps by   a_take_gets_offered, a_staged_on_commit.
                    the events of the cycle before and stops at    The counters have none, and the cases
                    2^32 − 1, and after ``CLEAR_COUNTERS`` it      read them.
                    holds the events of the clearing cycle).
                    a_staged, a_commit_error, a_active,
                    a_cfg_legal (the staged copy takes the whole
                    software copy at a commit that keeps the
                    rules and changes at no other time, a refused
                    commit sets COMMIT_ERR, the active copy
                    changes only when a histogram opens, and the
                    settings offered to the frame unit keep the
                    rules).
=================== ============================================== ==========================================

The bank and event count properties hold the proofs that the SPAD
architecture review asked for its findings SR-1 (no histogram left waiting:
the handover never waits for a later shot start) and SR-2 (no count lost on
word 0 at the handover, and exclusive ownership of the bank under readout).

The sequence number, the counters and the bin counts are checked against
their own values in an earlier cycle, and the induction starts from any
state, with these registers free in it. The step from 2^32 − 1 to 0 of the
sequence number, the stop of every counter at 2^32 − 1 and the stop of a
bin at 65,535 are therefore proved, although no simulation reaches the first
two.

7.2 Assumptions
---------------

The assumptions of the jobs and the proofs that discharge them are given in
the following table. spad_seq, spad_framing, spad_pileup and spad_regs have
none. The assumptions are discharged job by job, not by a proof of the units
together, and the proofs that pass through the correction rely on spad_pileup
for its items: the packer receives an item only after it left the readout,
and guard words, which take no credit, leave nothing.

========== ================================================== =====================================
Job        Assumption                                         Discharged by
========== ================================================== =====================================
spad_bank  ``read_frame_done`` only while a bank is under     spad_read: a_done_busy
           readout
spad_bank  ``read_frame_init_done`` stays high once high, and spad_read: a_init_held, a_init_clear
           ``read_hist_init_clear`` is its inverse
spad_bank  ``regs_frame_cfg`` keeps the commit rules          spad_regs: a_cfg_legal
spad_hist  No read or clear of the readout in a bank with an  spad_bank: a_update_not_owned;
           event between its bank read and its bank write     spad_read: a_read_owned,
                                                              a_clear_owned
spad_hist  The clear after reset alone, with no event in      spad_bank: a_update_not_clearing;
           flight and no read or clear of the readout         spad_read: a_read_owned,
                                                              a_clear_owned
spad_read  A handover only while no bank is under readout,    spad_bank: a_handover_idle,
           and after the clear after reset                    a_handover_cleared
spad_read  The settings of a handed histogram keep the commit spad_bank: a_handover_settings
           rules
spad_read  ``pack_read_credit`` only while items that left    spad_pack: a_credit_returned, with
           the readout hold credits                           spad_pileup
spad_pack  Items that take a credit, less the credits         spad_read: a_credit_bound, with
           returned, never exceed ``OUT_QUEUE_DEPTH``         spad_pileup
========== ================================================== =====================================

7.3 Proofs Against Broken RTL
-----------------------------

Each job was run on deliberately broken copies of its unit. These are
deliberate test bugs, applied by a throw-away script to a copy of the RTL
outside the repository and not committed. The broken copies and the
assertions that failed are given in the following table. Every copy failed
its job, in the induction step unless the table gives a step of the base
case (a trace from reset), and the RTL as it is proves every job.

======================================================= ============ ===================================
Broken copy                                             Job          Assertions that failed
======================================================= ============ ===================================
Sequence number held at 2^32 − 1 instead of wrapping    spad_seq     a_seq_step, a_seq_wrap
Shot starts numbered while disabled                     spad_seq     a_seq_step
Shot end with no shot open counted while disabled       spad_framing a_framing_count
Both errors of a cycle counted as one                   spad_framing a_framing_count
``DRAIN_CYCLES`` of 5                                   spad_bank    a_update_not_owned
Handover while a bank is under readout                  spad_bank    a_handover_idle, a_handover_due
Bank returned to closed instead of free after readout   spad_bank    h_opened, h_closed_shots
Shots accepted during the clear after reset             spad_bank    h_cleared
Shot count not stepped at the closing shot end          spad_bank    h_closed_shots
SHORT left clear on a close by ENABLE at a shot end     spad_bank    h_closed_shots
First shot number one above the opening start's         spad_bank    h_first
Handover only in the cycle of a shot start (SR-1)       spad_bank    a_handover_due
Implicit end drained from the start's port cycle        spad_bank    h_passed
Newest closed histogram handed over first               spad_bank    h_older
No forwarding from the update written a cycle before    spad_hist    h_writing (base case, step 7)
Counts wrap instead of stopping at 65,535               spad_hist    h_writing
Forwarding on the word alone, not the bank (SR-2)       spad_hist    h_writing (base case, step 5)
Older forwarded update preferred to the newer           spad_hist    h_writing (base case, step 7)
Guard words take credits                                spad_read    a_credit_rule
Words issued without a credit                           spad_read    a_credit_range, h_credit_sum
One credit more than ``OUT_QUEUE_DEPTH`` after reset    spad_read    a_credit_range, h_credit_sum (base
                                                                     case, step 2)
Reads sent to the other bank                            spad_read    a_read_owned, h_read_cmd
Guard words leave the correction                        spad_pileup  a_item_valid
Credit returned for each beat pushed, not taken         spad_pack    a_credit_per_beat
Queue of ``m_hist_tlast`` one beat short                spad_pack    a_queue_room
Counters wrap instead of stopping                       spad_regs    a_counter_step, a_counter_stop
Commit kept without the rules                           spad_regs    a_staged
Active copy loaded from the copy offered at the take    spad_regs    a_active
Guard bins left out of the rule of ``DEAD_BINS``        spad_regs    a_cfg_legal, a_staged,
                                                                     h_staged_legal
======================================================= ============ ===================================

A failure in the induction step may start from a state that cannot be
reached, but each of these copies breaks a rule of the specification. A
copy that frees the bank without waiting for the last clear to leave was not
caught, because that clear is written in the cycle before the freed pulse.
To show that the assumptions leave the properties something to check, the
same harnesses with cover statements were run in cover mode, outside the
repository. Under each job's assumptions they reached a handover of each
bank, an update written beside a readout, a bin counted to 3 with events in
consecutive cycles, every credit in use (step 47), a full output queue, a
guard word, a kept and a refused commit, and a framing count of 2.

7.4 Limits
----------

The proofs run on the reduced build only. They do not cover the binning of
an event's code into its bin, the values of the correction, the beat
contents or the register read path, which the testbench compares with the
model. The helper invariants and some properties read internal signals of
the units (pipeline stages, bank states, credit counts), and spad_framing
takes the beam mask of the active settings from the frame unit.
