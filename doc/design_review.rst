=========================
Sliders-LRP Design Review
=========================

1 Findings
==========

The waveform processor's architecture was reviewed before design by
reviewers who had no part in it, working concrete cases through the plan. A
second reading of the plan against the requirements added findings DR-9 to
DR-14. Every finding below held, and the fix is in the interface
specification. The findings, their fixes and the tests or runs that cover
them are given in the following table. The tests named are in the test list,
and the unit testbenches run with them.

====== ======== ============================================= ============================================= ==================================
Id     Severity Failing case                                  Fix                                           Covered by
====== ======== ============================================= ============================================= ==================================
DR-1   High     Tables loaded into bank 1 and committed. A    A swap-pending bit per table, set by writes   ``axil_protocol_*`` (both windows,
                later settings-only commit swaps both tables  to the inactive bank. A commit swaps only     pending and bank bits),
                back to bank 0, which was never written. A    pending tables. STATUS shows each bank.       ``shallow_*`` (settings-only
                gain-only update brings back an old decay                                                   commit keeps the decay bank),
                table.                                                                                      ``table_keep_*``
DR-2   High     500 kHz with a delay of 1,200 cycles or more. Nav beats carry the low 16 bits of the        ``nav_in_air_*`` (a sine per shot,
                The latest nav beat at gate open belongs to a sequence number, matched through a tag FIFO   a missing and a late beat),
                later shot, so depth uses the wrong angle and at the end of each gate. No match is          ``range_*`` unit testbench
                no flag is set.                               NAV_STALE.
DR-3   High     The green surface is decided when its run     The surface is the maximum within a window of ``bottom_*`` unit testbench,
                falls below threshold. Backscatter above      at most 32 bins after the crossing. The green ``bottom_basic_*``,
                threshold or a clipped plateau lets the       lane reaches the bottom detector through a    ``bottom_backscatter_*``
                bottom pass before the surface exists.        fixed delay line, and blanking counts from
                Bottoms from 1.5 m to 6 m are lost.           the start bin.
DR-4   Medium   Tracking with N = 64, or N = 1 with three     The next delay is the measured record's own   ``tracker_n1_*``,
                pulses in air. Each record adds a step before delay plus its limited surface error. Delays  ``tracker_n4_*``, ``range_*`` unit
                the last one was applied, so the gate         are bound late, when the shot is next in      testbench
                overshoots and rings.                         line.
DR-5   Medium   Limits committed in mid-sequence with the     A commit takes effect at the next sequence    ``commit_refused_*``,
                delay already latched mix gates far apart. A  start. Each shot-queue entry copies its       ``commit_timing_*``,
                T0 decision in the commit cycle places an old placement settings at its trigger.            ``reconfig_gain_*``
                shot with new settings.
DR-6   Medium   ENABLE cleared with shots in air, then        While disabled and idle, a pending commit     ``axil_protocol_*``,
                COMMIT. No trigger comes for step 1, so       completes both steps, checked every cycle.    ``commit_disabled_*``
                COMMIT_BUSY never clears.
DR-7   Medium   A symmetric 24-tap template centres at tap    A programmed per-lane offset corrects every   ``dr7_symmetric_*`` (``make
                11.5, so every position is half a bin early,  fitted position.                              accuracy``)
                against a 0.25-sample RMS target.
DR-8   Medium   The residual crosses the bottom threshold     Runs separated by fewer than 4 bins below     ``bottom_*`` unit testbench (two
                twice in one beat, so two candidates close in threshold merge, so one candidate closes per  and three narrow runs in one beat)
                one cycle.                                    beat at most, besides the gate's end.
DR-9   High     The NIR lane finds the surface, the green     The bottom search starts from the reported    ``bottom_*`` unit testbench,
                surface is below threshold, and the bottom is surface, moved into the green lane by the     ``bottom_basic_*`` (NIR start over
                taken as the green surface. The bottom is     lane offsets. The green surface is only the   a weak green surface)
                blanked and the depth lost.                   fallback.
DR-10  High     Triggers while disabled are seen by the nav   The block gives the sequence number of every  ``seq_output_*``,
                computer but not counted, so its tags run     counted trigger on ``shot_seq_number`` for    ``nav_disable_*``
                ahead and every later record uses another     the nav computer's tags. The tag FIFO is
                shot's geometry without a flag.               emptied while disabled and idle.
DR-11  High     The laser is not locked to the sample clock.  The T0 fractions of the contributing shots    ``accum_n4_*`` (random T0 phases),
                A 64-shot record ranged with the last shot's  are summed, and an N-shot record uses their   ``accum_n16_small``,
                T0 fraction alone has an RMS error of about   mean.                                         ``accum_n64_large``
                0.29 sample before noise.
DR-12  Medium   A deferred last shot at N = 1 adds zero and   At N = 1 a deferred shot streams its own      ``deferred_n1_*``,
                gives an empty record. At N > 1 its record is samples with its own placed delay. An N-shot  ``accum_deferred_*``
                ranged from its deferred placement, 40        record is ranged from the sequence's bound
                samples off.                                  delay.
DR-13  Medium   Settings written after COMMIT, before the     From the COMMIT write until step 1, setting   ``commit_refused_*``,
                next k = 0 trigger, go into the staged copy   writes are refused with SLVERR. CTRL stays    ``axil_protocol_*``
                with the committed ones, a mixture software   writable.
                never committed.
DR-14  Medium   The shallow flag compares the green return's  The width for the flag counts residual bins   ``bottom_*`` unit testbench,
                width before decay subtraction. In turbid     above the bottom threshold inside the         ``shallow_*``
                water the backscatter stays above threshold   blanking, after decay subtraction.
                for about 160 bins, so no limit separates a
                merged return from a resolved bottom.
====== ======== ============================================= ============================================= ==================================

2 Findings on the Finished Block
================================

Findings DR-15 to DR-17 came from the accuracy sets and the edge cases run
on the finished block. The surface and bottom changes that fixed them were
then reviewed in the same way, by a reviewer who had no part in them,
working cases through the interface specification alone. That review gave
DR-18 to DR-24. Faults found later in the bottom search and the register
port gave DR-25 to DR-28. The decay modes that fix DR-25 and DR-26 were
reviewed in the same way, from the requirements and the interface
specification alone, and that review gave DR-29 to DR-38. A later fault in
the table checkers of the register port gave DR-39. Merged water that the
small build missed gave DR-40, and its fix, the Q1.15 decay table with
``SHALLOW_LIMIT`` 0, was reviewed in the same way and gave DR-41 to DR-49.
Merged water that was still missed at 1.5 to 4.5 samples of water path gave
DR-50, and its fix, the start lead of ``DECAY_MODE.LEAD``, was reviewed in
the same way and gave DR-51 to DR-61. Merged water under a green start,
which that lead left unflagged, gave DR-62, and its fix, the green start
from the rising edge, was reviewed in the same way and gave DR-63 to DR-71,
whose figures come from worked sets of one green channel at 20 and 30 dB
with tables made at 16 phases, and not from the verification's model or
sets. The figures in the failing cases of
DR-51 to DR-61 come from cases worked through the arithmetic of section 5.5
with pulses of 2 samples sigma, the matched 24-tap template, a surface
window of 16 bins, ``BOT_BLANK`` 24, tables made at 16 phases, thr_b at 6
sigma and additive noise of one channel, 100 records per point, and not
from the verification's model or sets.
Where a finding has no
fix, the known-issue list of the README carries it. The findings are given in
the following table.

====== ======== ============================================= ============================================= ========================================
Id     Severity Failing case                                  Fix                                           Covered by
====== ======== ============================================= ============================================= ========================================
DR-15  High     Green lane alone (NIR disabled or empty) in   The green fraction subtracts 5/16 of the      ``accuracy_green_*``,
                turbid water. The volume backscatter under    level eight bins after the maximum from the   ``set_surface_green_*`` (``make
                the surface return adds a rising step, and    parabola's numerator, and the green lane      accuracy``)
                the filtered maximum and its parabola move up offset absorbs the share of a lone pulse
                to 0.9 sample late.                           (section 5.4).
DR-16  High     A bottom whose peak lies past the gate's last BOT_EDGE is set when the fit reads a filter   ``bot_edge_*``, ``bottom_gate_end_*``,
                sample. The filter reads zeros past the gate, output whose input leaves the gate (m <= 11   ``set_bottom_gate_end_*`` (``make
                so the bottom is reported up to 3.6 samples   or m >= S - 13). The bottom is still reported accuracy``), ``bottom_*`` unit testbench
                early with no flag, a false bottom.           (section 5.5).
DR-17  Medium   A surface within 12 bins of either end of the SURF_EDGE is set when any bin that the lane's ``surf_edge_*``
                gate is fitted from filter outputs that read  fit reads has filter input outside the gate
                zeros outside it, with SURF_EDGE clear.       (section 5.4).
DR-18  High     Clipped green surface of a wide pulse (sigma  The tail weight and distance are settings     ``accuracy_wide_*`` (clipped shots,
                3, peak three times the clip level) with a    (GREEN_TAIL, sections 5.4 and 8.2), fitted    ``make accuracy``), ``accuracy_green_*``
                faint bottom and no NIR surface. The flat top to the pulse with clipped returns included.   ``green_tail_*``
                makes the denominator small while the tail    For sigma 3 (weight 44/256, distance 14) the
                level is large, so the corrected fraction     clipped shots of the wide cases read 0.04 to
                reaches -255 and the surface is up to one bin 0.07 sample RMS in clear water, 0.07 and
                early, which lengthens the water path.        0.31 in turbid water (known issue).
DR-19  High     Wide pulses. The green lane offset carries    None yet. A separate setting for the tail     ``set_bottom_*`` (``make accuracy``),
                the tail correction of a lone pulse, and      share is needed. Listed as a known issue with bias +0.02 to +0.04 sample
                section 5.5 adds it to the bottom's plain     the measured bias.
                parabola too. The water path is long by 6/256
                sample at the test template, and by 0.49
                sample for a pulse of sigma 3.
DR-20  Medium   The green offset depends on the sub-bin phase With the tail setting fitted to a pulse of    ``accuracy_wide_*``, ``accuracy_green_*``,
                of the calibration pulse (0.2 to 0.5 bin      sigma 3, the phase-dependent error of a lone  ``set_surface_green_*``
                between phases for sigma 3 to 3.5), and a     pulse spans 0.016 bin over 64 phases, against
                phase-dependent error of up to 0.22 bin       0.22 bin with the reset values. The case
                remains.                                      generators still average 64 phases.
DR-21  Medium   A bottom or second return within eight bins   None. Listed as a known issue.                ``shallow_*``, ``set_bottom_shallow_*``
                of the green maximum (water under about 0.6                                                 (SHALLOW flagged cases only)
                m) enters the tail level and pulls the
                surface early by up to 0.36 bin, with SHALLOW
                clear for a faint bottom.
DR-22  Medium   The tail level adds the noise of one bin. For A smaller weight at a fitted distance adds    ``accuracy_wide_*``,
                a lone pulse at 20 dB the green error grows   less noise (44/256 for sigma 3, against       ``set_surface_green_*`` (``make
                from 0.146 to 0.166 sample (sigma 2) and from 80/256). The 20 to 23 dB band of the wide     accuracy``)
                0.185 to 0.252 (sigma 3).                     cases still reads 0.11 to 0.31 sample RMS on
                                                              3 to 5 shots. Listed as a known issue.
DR-23  Medium   The start lane's edge state is not flagged.   Flag bit 15, START_EDGE, is set when the      ``start_edge_*``, ``bottom_*`` unit
                With the NIR surface far behind the green     search starts from a green surface at the     testbench
                one, the start comes from a green surface     edge while the NIR surface is reported
                straddling the gate start, and the water path (sections 5.5 and 6.2).
                is short by 0.58 sample with no flag set.
DR-24  Low      The error table of section 9 still gave the   The row points to the rules of sections 5.4   Reading of section 9
                old edge rule.                                and 5.5.
DR-25  High     A surface clipped at 1.2 to 4.9 times full    DECAY_MODE.REF scales the table past the      ``bottom_clipped_ref_*``,
                scale with green backscatter of 90 to 300     blanking by the level of the last blanked     ``set_bottom_clipped_*`` (``make
                counts drawn apart from it. y(s) is the       bin (section 5.5). The clipped sets find      accuracy``), ``bottom_*`` unit
                filtered plateau, nearly the same at any      225/225 bottoms in each build with no false   testbench
                overdrive, so A x D over- or understates the  bottom.
                backscatter and faint bottoms 40 to 135
                samples behind the surface are lost.
DR-26  High     A bottom 2 to 4.5 samples of water path       DECAY_MODE.PHASE moves the table by the       ``bottom_merged_*``,
                behind the surface (0.15 to 0.33 m). The      start's sub-bin phase inside the blanking     ``bottom_empty_*`` (no SHALLOW without a
                returns merge, and a table that covers every  (section 5.5). Bottoms within about 2         bottom), ``set_bottom_shallow_*``
                sub-bin phase subtracts the merged bottom     samples of the surface are still not flagged  (``make accuracy``), ``bottom_*`` unit
                with the surface, so SHALLOW is missed on 5   (known issue).                                testbench
                to 16 of 40 records.
DR-27  Medium   A table-window read with its AR handshake in  The bank check of the table reader covers     ``table_swap_read_*``, ``make formal``
                G - 1 meets commit step 2. The register port  writes only. The register checker checks      (commit job)
                issues it again, which section 8.6 asks, but  that a read returns a word read while its
                the table reader's checker demanded a stable  bank held and the order of section 8.6,
                bank for every access and stopped the run.    which now gives the AR cycle.
DR-28  Low      GROUP_INDEX reset to 5,620,480 (1.3400269),   The reset value is 5,620,367,                 ``axil_protocol_*``,
                a depth error of 2.0e-5 of its value.         round(1.34 x 2^22) (section 8.2).             ``reconfig_defaults_*``
DR-29  High     REF with DECAY_STEP 2. Interpolation between  REF is used with DECAY_STEP 0 (section 5.5).  Reading of section 5.5; the REF cases
                the entries about offset BOT_BLANK mixes the                                                run at DECAY_STEP 0
                part relative to A with the part relative to
                A_r, and leaves a false candidate just past
                the blanking.
DR-30  High     REF with strong backscatter. The whole tail   None in the arithmetic. Section 5.5 names     ``set_bottom_clipped_*`` (0/300 false
                is scaled by one bin, whose noise thr_b does  the reference noise among what the            bottoms in each build); known issue
                not cover, so a low reference leaves          subtraction leaves.
                positive residuals for tens of bins.
DR-31  Medium   REF with a faint bottom within about 2 sigma  None. Section 5.5 states it. Known issue.     Reading of section 5.5
                of the filtered pulse after the blanking. It
                raises A_r and is partly subtracted from
                itself, with SHALLOW clear.
DR-32  Medium   Ratios of 1 or more, as just past the         Decay-table entries are Q1.15 and hold        ``bottom_*`` unit testbench (ratios
                reference bin or at offset 1 for an NIR       ratios up to 2 (section 5.5).                 near 2), ``bottom_decay_above_one_*``
                start with p near 256, cannot take the 5%
                margin in Q0.16 entries.
DR-33  Medium   One table made from clipped and unclipped     Section 5.5 states that such a table          Reading of section 5.5
                returns covers the clipped tail, so it        subtracts more than an unclipped return
                hides merged bottoms of unclipped returns.    leaves.
DR-34  Medium   The table procedure left off-grid offsets,    Section 5.5 states the procedure as a         ``make model-checks`` (hand-worked
                zero denominators, the normalization past     condition at every integer offset, leaves     tables)
                the blanking and rounding open.               out returns with A or A_r of 0 and rounds up.
DR-35  Medium   A bright bottom within the 32-bin surface     None. Section 5.4 states the trade-off of     ``set_surface_green_large`` (one such
                window in very shallow water, with no NIR     the window. Known issue.                      record); known issue
                surface, is taken as the surface.
DR-36  Low      PHASE was said to remove the phase            Section 5.5 gives the remainder, up to 1.6%   Reading of section 5.5
                dependence, but A is taken at bin s.          of A for a green start and 6.5% for an NIR
                                                              start.
DR-37  Low      The half plateau of a clipped return in the   Given as sigma sqrt(2 ln O) for overdrive O   Reading of section 5.4
                window rule was undefined.                    (section 5.4).
DR-38  Low      A start held at m_nir +- 16 makes p clamp     The lane offset bound for the clamp is        Reading of section 5.5
                silently.                                     stated (section 5.5).
DR-39  Medium   A table-window read with its AR handshake in  The table checkers of the register unit and   ``table_read_write_*``
                X - 3 or X - 2 beside a W handshake in X, to  of both table readers hold the data of a
                the same word or to BOT_FACTOR. The request's write request only.
                wdata follows the W register, and two
                checkers demanded it stable for reads as well
                and stopped the run.
DR-40  High     Merged water of 0.15 to 0.33 m in the small   Decay-table entries are Q1.15, so the         ``bottom_merged_*``,
                build, bottom a third of the green surface,   leftovers next to the start bin are           ``bottom_empty_*``,
                20 to 34 dB. Entries held at 65535 left       subtracted, and section 5.5 gives             ``set_bottom_merged_*``,
                ratios of 1 or more next to the start bin     ``SHALLOW_LIMIT`` 0 with thr_b at 6 sigma.    ``set_bottom_shallow_*`` (``make
                unsubtracted, so SHALLOW_LIMIT had to stay at Water within about 2 samples stays a known    accuracy``),
                3, and a residual two or three bins wide was  issue.                                        ``bottom_decay_above_one_*``
                not flagged (up to 28% of records).
DR-41  High     The limit-0 paragraph said that a return      The paragraph names the shot noise beyond     ``bottom_empty_*`` and the empty
                without a bottom leaves no above bin, while   the 5% margin as what remains (section 5.5).  waters of ``set_bottom_merged_*`` (no
                the shot noise of a strong surface and its                                                  SHALLOW, ``make accuracy``)
                backscatter is not in thr_b.
DR-42  High     An NIR start over a weak or absent green      The procedure leaves out returns whose ratio  ``make model-checks`` (table maker
                surface under backscatter gives ratios of 2   raised by 5% exceeds 65535 / 32768, and       leaves such a return out)
                to 2.7. Taken into the table, they hold its   their records keep the excess (section 5.5).
                blanked entries at 65535 and hide merged
                bottoms of every other return.
DR-43  Medium   "6 sigma of the filtered noise" could not be  sigma is the standard deviation of y in a     Reading of section 5.5; the sets'
                set from the registers, because L leaves out  gate without returns (section 5.5).           BOT_FACTOR comes from the channel
                the filter's noise gain and the noise's                                                     noise and the template
                correlation.
DR-44  Medium   At limit 0 a resolved bottom whose rising     Section 5.5 states it, with its reach.        ``set_bottom_shallow_*`` (resolved
                edge lies in the blanking sets SHALLOW, up to Known issue.                                  bottoms with SHALLOW, ``make
                about 2.3 m at the reset blanking.                                                          accuracy``); known issue
DR-45  Medium   Whether a merged bottom is flagged depends on Section 5.5 gives the reach for a bottom of   ``set_bottom_merged_*`` (SHALLOW per
                its amplitude against the surface's, not on   a third of the green surface. Water closer    band of water path); known issue
                the distance alone.                           than about 2 samples stays a known issue.
DR-46  High     The residual needs 26 bits signed with        The residual and the fit operands are         ``bottom_*`` unit testbench (full-
                ratios up to 2, and the text gave no range.   widened, and section 5.5 states the range.    scale A, ratios near 2)
DR-47  Low      An entry above 65535 and the end of the       An entry is held at 65535, where raising      Reading of section 5.5
                raising were not stated.                      stops (section 5.5).
DR-48  Low      With DECAY_STEP 1 or 2 or with PHASE the 5%   Section 5.5 states that the margin holds at   Reading of section 5.5
                margin holds only at the entries' offsets.    the entries' own offsets.
DR-49  Low      The paragraph said a bottom is found in the   The wording is corrected, and the other       Reading of the documents
                blanking, and Q0.16 was still named in other  documents name Q1.15.
DR-50  High     Merged water 1.5 to 4.5 samples of water path DECAY_MODE.LEAD moves the start k bins ahead  ``bottom_merged_near_*``,
                behind the surface (0.11 to 0.33 m), bottom a of the surface and reads A there at the       ``bottom_merged_*``, ``bottom_empty_*``,
                third of the green surface, NIR start. The    surface's phase, where the bottom's share is  ``bottom_decay_above_one_*``,
                bottom adds to y(s), so the scaled table      far smaller (section 5.5). The merged-water   ``set_bottom_merged_*``,
                subtracted most of it with the surface. At    setting is LEAD 1 with PHASE 1.               ``set_bottom_shallow_*`` (``make
                1.5 to 2 samples and 30 to 34 dB SHALLOW was                                                accuracy``), ``decay_lead_*``,
                missed on up to 15 of 40 records (small) and                                                ``bottom_*`` unit testbench
                5 of 40 (large), and at 2 to 2.6 samples on a
                few records at 20 to 27 dB in the small
                build.
DR-51  High     LEAD 1 with a green start (no NIR surface, or Section 5.5 first stated that LEAD serves an  As DR-62
                d_nir beyond d_green + 16) and a bottom of a  NIR start and that a green start's A moves up
                third of the surface 2 samples behind it. The the edge with the bottom. The green start
                bottom pulls the green fit about 0.46 bin     from the rising edge (DR-62) now takes a
                late, so A moves up the edge with it and      green start's reference from the edge.
                takes the same share of the bottom as at LEAD
                0 (1.30 against 1.29 times A without the
                bottom). In the worked sets at 30 and 40 dB,
                LEAD 1 and 2 flag no more records than LEAD
                0.
DR-52  High     The reach of about 2 samples at 20 dB and 1.5 The paragraph names the start lane and the dB ``make accuracy``
                at 30 dB cannot be checked. The text names    (the bottom's peak over the noise sigma of    (``bottom_merged_near_*``,
                neither the peak and noise behind the dB      one channel) and gives the reach as the       ``bottom_merged_*``,
                (surface or bottom, lane or channel, build),  merged cases and sets measure it. The README  ``set_bottom_merged_*`` per band of
                nor the start lane, the fraction flagged or   gives the figures per build with the make     water path); known issue
                the make target. Read as the green surface    target, and the water nearer than that is a
                peak over the sample noise of one channel, a  known issue.
                lone bottom of a third of it filters to 1.05
                thr_b at 20 dB. The worked NIR start at LEAD
                1 flags none below 4.5 samples at 20 dB, and
                1% at 2 samples and 33% at 2.5 at 30 dB.
                Nearer water, which the requirements ask to
                be flagged, is not mentioned. These worked
                figures come from the simplified arithmetic
                named above; the verification's model and RTL
                flag far more of the merged sets (README,
                section 4.1).
DR-53  Medium   LEAD changed by a commit of settings alone.   Section 5.5 states that a table holds for the Reading of sections 5.5 and 8.5; no test
                The decay table is kept (section 8.5), but a  LEAD, PHASE, REF, DECAY_STEP, BOT_BLANK and   commits LEAD without its table
                table made for another LEAD is read k bins    lane offsets it was made with, so a commit
                off at every offset. A table made at LEAD 0   that changes one of them must also swap in a
                and run at LEAD 1 (NIR start, backscatter     table made for the new values.
                0.15 of the surface, no bottom, no noise)
                leaves 13% of A above 0 at offset 4, about
                1.3 thr_b at 30 dB, so every such record is
                flagged SHALLOW.
DR-54  Medium   PHASE 0 with LEAD above 0 is allowed, and A   Section 5.5 states that LEAD is used with     Reading of section 5.5
                is then y(s) on the steep edge. For a green   PHASE 1 and DECAY_STEP 0, and that A is
                start A spans 0.87 to 0.98 of the peak over   independent of the sub-bin position with
                the sub-bin phase at LEAD 1 and 0.47 to 0.68  PHASE 1.
                at LEAD 3, against 0.98 to 1 at LEAD 0, and
                the table must cover that spread. The
                paragraph says that A does not depend on the
                sub-bin position, which holds only with PHASE
                1.
DR-55  Medium   LEAD 1 with DECAY_STEP 2. The surface peak    As DR-54, LEAD is used with DECAY_STEP 0      Reading of section 5.5
                lies at offset 1, between entries 0 and 1     (section 5.5).
                (offsets 0 and 4), so the linear
                interpolation must reach over it. For a
                noise-free pulse at one phase, the pair with
                the least entry 0 (1.19 and 0.91) over-
                subtracts offsets 3 and 4, where merged
                bottoms lie, by 15% and 31% of A, against 8%
                and 11% for the same choice at LEAD 0.
DR-56  Medium   The prose reads A between bin s and its       A is read between bin s and bin s + sgn p     ``bottom_*`` unit testbench (both signs
                neighbour on the surface's side, which is bin (section 5.5).                                of p, p = 0, neighbours outside the
                s + 1 whenever k is above 0. The formula                                                    gate), ``decay_lead_*``
                takes bin s + sgn p, which is s − 1 when p is
                below 0. An implementation from the prose
                interpolates toward s + 1 and reads A up to
                one bin late for every surface before bin s +
                k.
DR-57  Medium   The hold within m_nir +- 16 follows the term  s is given as one clamp, clamp(m_nir + o - k, ``bottom_*`` unit testbench (lead cut by
                − k, so it may hold s or the bin before k is  max(0, m_nir - 16), min(S - 1, m_nir + 16)),  the NIR hold, k = 0 to 3),
                taken off. With an offset of −16 bins and k = and section 5.5 states when the clamp of p    ``decay_lead_*`` (NIR hold at m_nir -
                1 the first gives s = m_nir − 16 with p       changes p.                                    16)
                clamped from about −256, the second s = m_nir
                − 17 with the true phase. The stated bound on
                the lane offsets plus 256 k is sufficient
                only, because k moves s one way. p also
                reaches −256 and clamps without a hold
                (offset difference 128, NIR fraction −128).
DR-58  Low      A start held at bin 0 (a green m below k, or  Not changed in the design. Section 5.5 states ``decay_lead_*`` (starts held at bin 0);
                an NIR start with o − k below −m_nir) reads A that a start held at bin 0 reads A and p away known issue
                at bin 0 instead of k bins before the         from the surface, and that LEAD 3 filters A
                surface, p clamps at −255 and the table is    partly from outside the gate for a surface
                read up to k bins off. An NIR start with      bin up to 15. Known issue.
                m_nir of 12 or more sets no flag. At LEAD 3,
                A reads y(m − 4), whose filter support leaves
                the gate for m up to 15, past the SURF_EDGE
                rule.
DR-59  Medium   LEAD ends the blanking k bins earlier behind  Section 5.5 states that BOT_BLANK counts from Reading of section 5.5
                the surface for the same BOT_BLANK. REF's     s and is raised by k for a blanking that must
                reference bin moves onto the filtered tail,   end at a given distance past the surface.
                the rule that BOT_BLANK reach past that tail
                and the reach of DR-44 change, and with
                BOT_BLANK below k plus the surface window the
                surface peak lies in the candidate search.
                The merged width also counts bins s + 1 to s
                + k, ahead of the surface, where no bottom
                lies.
DR-60  Medium   The table's first step takes each ratio at    Section 5.5 states that under PHASE each      Reading of section 5.5; ``make model-
                its offset, but with PHASE a return gives     return's ratios are interpolated linearly     checks`` (table maker)
                ratios at j − p/256, at an integer offset     between its own offsets, and that a shortfall
                only where p = 0, so one maker takes almost   raises every entry that E(j) or D(j) reads by
                no ratio and no 5% margin and another takes   the shortfall, as the table maker of the
                the nearest offset. The raising names no      verification does.
                entry. With p near 256 in magnitude E(j)
                hardly moves with D(j). In a worked 16-phase
                table at LEAD 0 with surfaces on the rising
                edge (window 8), raising D(j) first drove
                entries 1, 3 and 5 to 65535, where raising
                the heavier entry gives 1.24, 0.94 and 0.43.
DR-61  Low      Ratios past the entry limit are said to come  The sentence names LEAD 2 and 3 under strong  Reading of section 5.5
                from an NIR start over a weak green surface.  backscatter among the sources (section 5.5).
                At LEAD 3 the worked tables of a green start
                reach entries of 1.86 without backscatter and
                1.92 with backscatter of 0.15 of the surface,
                so under stronger backscatter LEAD 2 and 3
                leave returns out as well, and their records
                keep the excess and can set SHALLOW.
DR-62  High     Merged water under a green start (no NIR      A green start under LEAD and PHASE takes its  ``bottom_merged_green_*``,
                surface), bottom a third of the green surface reference from the rising edge, at the        ``bottom_merged_green_near_*``,
                1.5 to 4.5 samples of water path behind it,   crossing of a quarter of y(m) moved by        ``bottom_empty_*_green_*``,
                LEAD 1 with PHASE 1. The bottom pulls the     1209/256 bin to where the fit of a lone pulse ``set_bottom_merged_green_*`` (``make
                green maximum and fit late, so s, p and A     lies (section 5.5). The edge moves 0.17 to    accuracy``), ``decay_lead_*``,
                moved with it and the scaled table subtracted 0.29 bin with the bottom, against 0.35 to     ``bottom_*`` unit testbench, ``make
                the bottom with the surface. In the green-    0.58 for the maximum. The water nearer than   model-checks``
                start sets the model of release 1.4 set       the figures of the README is a known issue.
                SHALLOW on 341 and 314 of 480 bottoms (large,
                small) at 2 to 4.5 samples and on none of 640
                at 1.5 to 2 samples and 30 to 34 dB.
DR-63  High     The first form of the edge start placed its   The reference lies 1209/256 bin after the     Reading of section 5.5; no case makes a
                reference 4 bins after the crossing, 0.72 bin crossing, where the fit of a lone pulse of 2  table from both start lanes
                before the surface. A table made from NIR and samples sigma lies, so both start lanes align
                green starts, as the procedure asks for a     in one table (section 5.5).
                survey that uses both, then covers two
                alignments and over-subtracts NIR starts:
                merged bottoms at 20 dB were flagged on 0 of
                400 at 1.5 to 4.5 samples, against 17 to 392
                of 400 with an NIR-only table.
DR-64  High     A green start still misses merged water close Section 5.5 states that a green start flags   ``make accuracy``
                to the surface. In the worked sets of one     merged water less closely than an NIR start,  (``set_bottom_merged_green_*``); known
                channel the edge start flags none of 100      and why. The README gives the measured reach  issue
                bottoms at 1.5 to 2.5 samples at 20 and 30    per build and start, and the nearer water is
                dB, and gains only from about 3 samples.      a known issue.
DR-65  Medium   With the reference 0.72 bin before the        Fixed with DR-63. At the fitted maximum the   Reading of section 5.5
                surface, LEAD 3 (and LEAD 2 or 3 with pulses  largest ratio at LEAD 3 is 1.94.
                of 3 samples sigma) reads A so low on the
                edge that a lone pulse's largest ratio is
                2.04 to 2.44. Every return is left out of the
                table, which stays empty, and every green-
                start record sets SHALLOW.
DR-66  Medium   On a weak surface correlated noise can lift   The search covers 6 bins, one more than the   Known issue; no case of the test list
                the rising edge, so the nearest bin at or     crossing of a lone pulse of 2 samples sigma   holds surfaces that weak
                below the quarter level lies 2 to 4 bins      needs, and an edge longer than that falls
                early. A is then read low on the edge and the back to rule 2 (section 5.5). A probe of the
                residual passes thr_b: in the worked sets 21  model on 400 surfaces of 18 to 60 counts
                to 29 of 4,000 surfaces at 1.5 to 2.3         without a bottom per build gave 1 false
                thresholds set SHALLOW without a bottom,      SHALLOW (small) with 8 bins and none with 6.
                against none with the fit's start.            A lifted edge within 6 bins can still set
                                                              SHALLOW.
DR-67  Medium   The quarter level, the distance of 1209/256   Section 5.5 states that the distances suit    Reading of section 5.5; known issue
                and the 6 bins suit pulses of about 2 samples pulses of about 2 samples sigma with a
                sigma. Wider or clipped pulses switch between matched template, and that a wider or clipped
                the edge and rule 2 with the sub-bin phase,   pulse falls back or places its reference off
                and merged bottoms at 5 to 7 samples behind a its fitted maximum.
                pulse of 3 samples sigma push 31 to 43 of 200
                records into the fallback.
DR-68  Medium   Rule 2 left the start lane of an edge start   Rule 2 names the green lane for both green    Reading of section 5.5
                open, and with it START_EDGE, and p and A     starts, and p and A are defined from the
                were still defined from the surface.          start's reference (section 5.5).
DR-69  Low      "First" means the lowest index elsewhere in   The text takes the highest of the bins        Reading of section 5.5; ``make model-
                the specification, which here would take a    searched, states y(b_e) > y_q >= y(b_e - 1),  checks``
                bin far down the edge. The fallback's causes  and names the fallback's causes.
                were not all named.
DR-70  Low      The symbols h, e and p of the first form      The quarter level is y_q and the edge bin     Reading of section 5.5
                clashed with the filter coefficients, the     b_e.
                table's e0 and e1 and the fit's p.
DR-71  Low      A surface within about 5 bins of the gate's   Section 5.5 names the case, which SURF_EDGE   ``decay_lead_*`` (green starts without
                first bin has no bin at or below the quarter  flags.                                        an edge)
                level and falls back to rule 2, with A 1.12
                times the edge start's.
====== ======== ============================================= ============================================= ========================================

3 Budgets
=========

The reviewers recomputed and confirmed these budgets: 640 of the 768 cycles
of a 500 kHz shot period for a large-build gate and its spacing, sums that
stay below 2^19, one access per cycle on each accumulator bank with an odd
read-to-write latency, the memory sizes, and a post-gate latency below 128
cycles with the bottom delay line included.

4 SPAD Histogrammer
===================

The plan of the SPAD histogrammer was reviewed in the same way before its
design, by a reviewer who worked concrete cases through it. Every finding
below held, and the fix is in the SPAD Histogrammer Interface Specification.
The findings, their fixes and the tests or runs that cover them are given in
the following table.

====== ======== ============================================= ============================================= ========================================
Id     Severity Failing case                                  Fix                                           Covered by
====== ======== ============================================= ============================================= ========================================
SR-1   Serious  N = 8: the 8th shot ends and the laser stops. The closed bank is handed to the readout as   ``spad_latency`` (``latency 64`` after
                The closed bank went to the readout only at a soon as it has closed, its events have        the last shot of a run with no further
                later shot start, so the histogram waited     drained and the other bank is free (section   shot start), the testbench's handover
                forever.                                      4.4).                                         checker
SR-2   Serious  Last event of shot 8 at t, shot end at t + 1, The readout starts only after the update      ``spad_word0``, ``spad_back_to_back``,
                shot 9 start at t + 2: the readout read word  pipeline has drained (DRAIN_CYCLES), and      the event-conservation and bank-
                0 while its read-modify-write was in flight.  every event carries its bank tag, which the   ownership checkers, ``spad_hist`` unit
                                                              forwarding compares as well as the word.      testbench
SR-3   Serious  First-photon mode with pre-gate background:   A per-beam pre-gate count starts W in first-  ``spad_pregate``, ``spad_pregate_large``
                most shots fire before the gate, yet A = N,   photon mode; dead-time mode holds DEAD_BINS   (both modes), ``make spad-recovery``
                so every corrected bin reads low.             guard bins before output bin 0.               (pre-gate background in every condition)
SR-4   Serious  BIN_SHIFT = 3 with a dead time of one bin     The farthest bin of W counts half (A in half  ``spad_bin_width``,
                starting mid-bin: whole-bin dead time over-   counts), and the generator applies the dead   ``spad_bin_width_large``, ``make
                corrects by 19%.                              time in TDC codes.                            spad-recovery`` (bin widths 1 to 8)
SR-5   Serious  0.1 photons per shot, N = 100: a per-         The target is taken over K seeded histograms  ``make spad-recovery``; eight
                histogram 3% and 0.1-bin target fails on      with K x lambda x N of at least 10,000, and   conditions at 3 photons per shot and
                honest data.                                  the raw histograms are shown to miss at 1 to  N = 100 miss (known issues)
                                                              3 photons per shot.
SR-6   Minor    First-photon mode after every shot has fired: A is signed; A <= 0 reads 0 (no               ``spad_armed_limits``,
                A = 0 and h = 0 match both rules; W > N wraps information) and is tested first, then h >= A ``spad_armed_limits_reduced``,
                an unsigned A.                                reads the saturated code; negative A is       ``spad_pileup`` unit testbench
                                                              counted.
SR-7   Minor    ENABLE shadowed like the other settings, so   ENABLE acts at the end of the open shot,      ``spad_short``, ``spad_short_reduced``
                disabling after shot 10 of 1,024 never makes  outside the commit rule, and the histogram is
                a short histogram.                            sent with its true shot count.
====== ======== ============================================= ============================================= ========================================
