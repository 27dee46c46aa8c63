#!/usr/bin/env python3
# ==============================================================================
# test_bottom_range.py : directed checks of the bottom and range models
# ==============================================================================
"""Directed checks of bottom.py, ranging.py and the decay tables of
calibration.py.

Every expected value below was worked out by hand from the interface
specification (sections 5.5, 5.6, 5.7 and 7); the working is in the comments.
Run with ``python3 dv/model/test_bottom_range.py``.
"""

import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import bottom  # noqa: E402
import directed  # noqa: E402
import ranging  # noqa: E402
from bottom import BottomSettings, LaneSurface  # noqa: E402
from directed import lane  # noqa: E402

NONE = LaneSurface(False)


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------
def flat_gain(gate):
    return np.full(gate, 4096, dtype=np.int64)


def zero_decay():
    return np.zeros(1024, dtype=np.int64)


# Threshold used throughout unless noted: L = 100, G = 4096, BOT_FACTOR = 4096,
# so thr_b = floor(floor(100 * 4096 / 4096) * 4096 / 4096) = 100.
NOISE = 100
FACTOR = 4096


def summary(candidate):
    return (candidate.opened, candidate.closed, candidate.width, candidate.peak,
            candidate.amplitude, candidate.conf)


# ------------------------------------------------------------------------------
# Runs and merging (DR-8)
# ------------------------------------------------------------------------------
def test_runs_in_one_beat():
    # Green start s = m_green = 10, blank 4, so bins 10..14 are blanked and
    # candidates start at bin 15. The decay table is 0, so r = y.
    gate = 64
    y = lane(gate, {
        8: 150, 9: 300, 10: 500, 11: 300, 12: 150,
        20: 200, 22: 300,                       # two runs in beat 20..23
        30: 150, 34: 160,                       # gap of 3: merge
        40: 200, 45: 250,                       # gap of 4: two candidates
        52: 120, 54: 130, 55: 20, 56: 140, 57: 60,  # three runs from a beat start
    })
    settings = BottomSettings(blank=4, factor=FACTOR, window=4)
    green = LaneSurface(True, start=8, peak=10, position=2560)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)

    assert result.start_lane == "green" and result.start == 10 and result.start_amp == 500
    # Merged width over bins 11..14 (s + 1 to s + BOT_BLANK): r(11) = 300 and
    # r(12) = 150 are above, r(13) = r(14) = 0 are not. r(10) = 500 is the
    # start bin and is not counted. 2 is not above SHALLOW_LIMIT 3.
    assert result.merged == 2 and not result.shallow
    # (opened, closed, width, m, amp, conf)
    # 20 A, 21 -, 22 A, 23 -, 24 -, 25 -, 26 - (fourth): closes at 26, conf 1200/100
    # 30 A, 31..33 -, 34 A, 35..38 -: one candidate closing at 38, conf 640/100
    # 40 A, 41..44 -: closes at 44; 45 A, 46..49 -: closes at 49
    # 52 A, 53 -, 54 A, 55 -, 56 A, 57..60 -: closes at 60, conf 560/100
    expected = [
        (20, 26, 2, 22, 300, 12),
        (30, 38, 2, 34, 160, 6),
        (40, 44, 1, 40, 200, 8),
        (45, 49, 1, 45, 250, 10),
        (52, 60, 3, 56, 140, 5),
    ]
    assert [summary(c) for c in result.candidates] == expected, \
        [summary(c) for c in result.candidates]
    closing_beats = [c.closed // 4 for c in result.candidates]
    assert len(set(closing_beats)) == len(closing_beats)
    assert len(result.kept) == 5

    # Largest m is 56. Fit a = r(55) = 20, p = 140, q = r(57) = 60: num = 40,
    # den = 2 (280 - 80) = 400, frac = floor(10240 / 400) = 25.
    # pos = 256 * 56 + 25 = 14361, water_path = 14361 - 2560 = 11801.
    # m = 56 >= S - 13 = 51, so the bottom is flagged BOT_EDGE and still fitted.
    assert result.found and result.peak == 56 and result.fraction == 25
    assert result.position == 14361 and result.water_path == 11801
    assert result.amplitude == 140 and result.width == 3 and result.conf == 5
    assert result.edge
    assert result.fields() == {"WATER_PATH": 11801, "BOT_AMP": 140, "BOT_WIDTH": 3, "CONF": 5}


def test_blanking_edge():
    # s = 10, blank 4: bin 14 is blanked although it is the largest, the
    # candidate opens at 15. Merged width over bins 11..14: only r(14) = 400
    # is above, so 1. 15 A, 16 A, 17..20 -: closes at 20, width 2,
    # m = 16 (300 > 200). Fit a = 200, p = 300, q = 0: num = -200,
    # den = 2 (600 - 200) = 800, frac = -min(128, floor(51200 / 800)) = -64.
    # pos = 4096 - 64 = 4032, water_path = 4032 - 2560 = 1472.
    gate = 64
    y = lane(gate, {10: 500, 14: 400, 15: 200, 16: 300})
    settings = BottomSettings(blank=4, factor=FACTOR, window=4)
    green = LaneSurface(True, start=8, peak=10, position=2560)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    assert [summary(c) for c in result.candidates] == [(15, 20, 2, 16, 300, 12)]
    assert result.merged == 1
    assert result.fraction == -64 and result.position == 4032 and result.water_path == 1472


# ------------------------------------------------------------------------------
# Ranking of eight
# ------------------------------------------------------------------------------
def test_overflow_past_eight():
    # s = 4 (y = 1000), blank 4, candidates from bin 9. Ten one-bin candidates
    # at 10, 20, ..., 100 with amplitudes below. Ranked by amplitude, equal
    # amplitudes earlier first: c6 600, c0 500, c1 400, c2 300, c3 200, c4 150,
    # c5 150, c7 150 | c8 150 (later tie), c9 110. c8 and c9 are not kept.
    gate = 128
    amplitudes = [500, 400, 300, 200, 150, 150, 600, 150, 150, 110]
    values = {4: 1000}
    values.update({10 + 10 * i: a for i, a in enumerate(amplitudes)})
    y = lane(gate, values)
    green = LaneSurface(True, start=2, peak=4, position=1024)

    settings = BottomSettings(blank=4, factor=FACTOR, window=4)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    assert len(result.candidates) == 10
    assert [c.order for c in result.kept] == [0, 1, 2, 3, 4, 5, 6, 7]
    # Largest kept m is c7 at bin 80, not c8 or c9. conf = floor(600 / 100) = 6.
    # pos = 20480, water_path = 20480 - 1024 = 19456.
    assert result.selected.order == 7 and result.peak == 80
    assert result.amplitude == 150 and result.conf == 6
    assert result.position == 20480 and result.water_path == 19456

    # BOT_CONF_MIN 7: conf = floor(4 a / 100) is 20 16 12 8 6 6 24 6 for the
    # kept c0..c7, so c6 at bin 70 is the last with conf >= 7.
    # pos = 17920, water_path = 16896.
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, conf_min=7)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    assert result.peak == 70 and result.conf == 24 and result.water_path == 16896

    # BOT_WIDTH minimum 2: every candidate is one bin wide, so no bottom.
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, width_min=2)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    assert not result.found and result.fields()["WATER_PATH"] == 0
    assert len(result.kept) == 8


# ------------------------------------------------------------------------------
# Start rule (DR-9)
# ------------------------------------------------------------------------------
def test_nir_start_weak_green():
    # The green surface is too weak, so the green lane's "surface" is the
    # bottom at b0 = 150. NIR: b0 = 96, m = 100, pos = 26000. With w = 8,
    # d_nir = 103 <= d_green + 16 = 157 + 16, so the start is the NIR lane.
    # s = 100 + floor((384 - 128 + 128) / 256) = 101.
    # Decay table 0.5 everywhere: A = y(101) = 80, so r = y - floor(80 * 16384 / 32768) = y - 40.
    gate = 256
    y = lane(gate, {99: 40, 100: 60, 101: 80, 102: 50,
                    150: 200, 151: 260, 152: 300, 153: 220, 154: 120})
    decay = np.full(1024, 16384, dtype=np.int64)
    settings = BottomSettings(blank=16, factor=FACTOR, window=8,
                              offset_green=128, offset_nir=384)
    green = LaneSurface(True, start=150, peak=152, position=39040)
    nir = LaneSurface(True, start=96, peak=100, position=26000)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, decay, green, nir)
    assert result.start_lane == "nir" and result.start == 101 and result.start_amp == 80
    assert result.start_position == 26000
    # Bins 102..117: r(102) = 10, the others -40, none above: merged 0
    assert result.merged == 0 and not result.shallow
    # r: 150 160, 151 220, 152 260, 153 180, 154 80 (not above), others -40.
    # Candidate 150..157, width 4, m = 152, amp 260, conf floor(1040 / 100) = 10.
    assert [summary(c) for c in result.candidates] == [(150, 157, 4, 152, 260, 10)]
    # Fit a = 220, p = 260, q = 180: num = -40, den = 2 (520 - 400) = 240,
    # frac = -floor(10240 / 240) = -42. pos = 38912 - 42 + 128 = 38998.
    # water_path = 38998 - 26000 = 12998.
    assert result.fraction == -42 and result.position == 38998
    assert result.water_path == 12998 and result.amplitude == 260

    # The same gate started from the green surface blanks that bottom.
    green_only = bottom.search(y, flat_gain(gate), NOISE, settings, decay, green, NONE)
    assert green_only.start_lane == "green" and green_only.start == 152
    assert not green_only.found


def test_start_rule_cases():
    gate = 256
    y = lane(gate, {72: 900, 100: 700})
    gain = flat_gain(gate)
    nir = LaneSurface(True, start=96, peak=100, position=25600)

    def start(settings, green, nir_surface):
        result = bottom.search(y, gain, NOISE, settings, zero_decay(), green, nir_surface)
        return result.start_lane, result.start

    settings = BottomSettings(window=8)
    # d_nir = 103. Green b0 = 70 gives d_green = 77 and 103 > 93: green start.
    assert start(settings, LaneSurface(True, start=70, peak=72, position=18432), nir) == ("green", 72)
    # Green b0 = 80: d_green = 87, 103 <= 103: NIR start, shift 0.
    assert start(settings, LaneSurface(True, start=80, peak=82, position=20992), nir) == ("nir", 100)
    # Green b0 = 79: d_green = 86, 103 > 102: green start.
    assert start(settings, LaneSurface(True, start=79, peak=81, position=20736), nir) == ("green", 81)
    # No green surface: NIR start. No surface at all: no start, no flags.
    assert start(settings, NONE, nir) == ("nir", 100)
    result = bottom.search(y, gain, 0, settings, zero_decay(), NONE, NONE)
    assert result.start is None and not result.found and not result.shallow

    # START_EDGE: a green start whose surface is at the edge under an NIR
    # surface. Neither a green start without NIR nor an NIR start sets it.
    def start_edge(green, nir_surface):
        return bottom.search(y, gain, NOISE, settings, zero_decay(), green, nir_surface).start_edge

    assert start_edge(LaneSurface(True, start=70, peak=72, position=18432, edge=True), nir)
    assert not start_edge(LaneSurface(True, start=70, peak=72, position=18432), nir)
    assert not start_edge(LaneSurface(True, start=70, peak=72, position=18432, edge=True), NONE)
    assert not start_edge(LaneSurface(True, start=80, peak=82, position=20992, edge=True), nir)

    # Offset shift, rounded down: floor((-129 + 128) / 256) = -1, floor(0 / 256) = 0.
    assert start(BottomSettings(offset_nir=-129), NONE, nir) == ("nir", 99)
    assert start(BottomSettings(offset_nir=-128), NONE, nir) == ("nir", 100)
    assert start(BottomSettings(offset_nir=128), NONE, nir) == ("nir", 101)
    # floor((32767 + 32768 + 128) / 256) = 256, held at m + 16 = 116;
    # floor((-32768 - 32767 + 128) / 256) = -256, held at m - 16 = 84.
    assert start(BottomSettings(offset_nir=32767, offset_green=-32768), NONE, nir) == ("nir", 116)
    assert start(BottomSettings(offset_nir=-32768, offset_green=32767), NONE, nir) == ("nir", 84)
    # Held within 0 to S - 1 as well.
    low = LaneSurface(True, start=3, peak=5, position=1280)
    high = LaneSurface(True, start=248, peak=250, position=64000)
    assert start(BottomSettings(offset_nir=-32768, offset_green=32767), NONE, low) == ("nir", 0)
    assert start(BottomSettings(offset_nir=32767, offset_green=-32768), NONE, high) == ("nir", 255)


# ------------------------------------------------------------------------------
# Shallow and the decay table (DR-14)
# ------------------------------------------------------------------------------
def test_shallow_turbid():
    # Green start s = 20 with y(20) = 1024 and a turbid backscatter tail
    # y(20 + j) = 1000 - 20 j for j = 1..49. A = 1024, so the subtraction is
    # floor(1024 D / 32768) = floor(D / 32). BOT_BLANK 16, so the merged width
    # counts bins 21..36 and candidates start at bin 37. SHALLOW_LIMIT 3.
    gate = 128
    values = {20: 1024}
    values.update({20 + j: 1000 - 20 * j for j in range(1, 50)})
    y = lane(gate, values)
    green = LaneSurface(True, start=17, peak=20, position=5120)
    settings = BottomSettings(blank=16, factor=FACTOR, window=4, shallow_limit=3)

    # Table that describes the water: D(0) = 32767, just under 1, and
    # D(j) = 32 (1000 - 20 j). r(20) = 1024 - floor(1023.97) = 1,
    # r(20 + j) = 0: merged 0, no flag, no bottom.
    described = np.zeros(1024, dtype=np.int64)
    described[0] = 32767
    for j in range(1, 50):
        described[j] = 32 * (1000 - 20 * j)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, described, green, NONE)
    assert result.residual[20] == 1 and not result.residual[21:].any()
    assert result.merged == 0 and not result.shallow
    assert not result.candidates and not result.found

    # Without the table the tail stays above: 1000 - 20 j > 100 for j < 45,
    # so all 16 bins 21..36 are above, 16 > 3 and SHALLOW is set. The tail
    # also gives a candidate from bin 37 (660) to 64 (120), closing at 68
    # after bins 65..68 (100, 80, 60, 40): width 28, conf
    # min(31, floor(2640 / 100)) = 26. Fit a = r(36) = 680, p = 660,
    # q = 640: den = 2 (1320 - 1320) = 0, frac 0, pos = 9472,
    # water_path = 9472 - 5120 = 4352.
    result = bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    assert result.merged == 16 and result.shallow
    assert [summary(c) for c in result.candidates] == [(37, 68, 28, 37, 660, 26)]
    assert result.water_path == 4352

    # A merged shallow bottom adds 300 to bins 21..60. The table starts at
    # D(0) = 0 here, so r(20) = 1024 and r(20 + j) = 300 for j = 1..40, then
    # 0. Bins 21..36 are all above: merged 16, SHALLOW. Candidate 37..60
    # closes at 64, width 24, m = 37 (first of the equal residuals), amp 300,
    # conf 12; a = p = q = 300 gives den 0 and frac 0.
    tail_only = described.copy()
    tail_only[0] = 0
    merged = y.copy()
    merged[21:61] += 300
    result = bottom.search(merged, flat_gain(gate), NOISE, settings, tail_only, green, NONE)
    assert result.merged == 16 and result.shallow
    assert [summary(c) for c in result.candidates] == [(37, 64, 24, 37, 300, 12)]
    assert result.found and result.fraction == 0 and result.water_path == 4352
    # The flag needs the width to exceed the limit: 16 > 16 does not hold,
    # 16 > 15 does.
    for limit, flagged in ((16, False), (15, True)):
        changed = BottomSettings(blank=16, factor=FACTOR, window=4, shallow_limit=limit)
        result = bottom.search(merged, flat_gain(gate), NOISE, changed, tail_only, green, NONE)
        assert result.merged == 16 and result.shallow == flagged

    # Only the bins inside the blanking count: a bottom of 300 in bins 40..44
    # of the described water lies after s + BOT_BLANK = 36 and sets no flag.
    # With BOT_BLANK 24 the same bins are counted: 5 > 3.
    resolved = y.copy()
    resolved[40:45] += 300
    result = bottom.search(resolved, flat_gain(gate), NOISE, settings, described, green, NONE)
    assert result.merged == 0 and not result.shallow and result.peak == 40
    wide = BottomSettings(blank=24, factor=FACTOR, window=4, shallow_limit=3)
    result = bottom.search(resolved, flat_gain(gate), NOISE, wide, described, green, NONE)
    assert result.merged == 5 and result.shallow and not result.found

    # The merged width is not capped at 255: with BOT_BLANK 300 and bins
    # 20..320 at 500 (decay 0, so r = y), bins 21..320 give 300. At the
    # largest SHALLOW_LIMIT, 255, the flag is still set. BOT_BLANK 255 counts
    # bins 21..275, 255, which does not exceed 255.
    long_gate = 512
    long_y = lane(long_gate, {b: 500 for b in range(20, 321)})
    for blank, merged_width, flagged in ((300, 300, True), (255, 255, False), (1023, 300, True)):
        changed = BottomSettings(blank=blank, shallow_limit=255, factor=FACTOR)
        result = bottom.search(long_y, flat_gain(long_gate), NOISE, changed, zero_decay(),
                               green, NONE)
        assert result.merged == merged_width and result.shallow == flagged, (blank, result.merged)


# ------------------------------------------------------------------------------
# Decay interpolation
# ------------------------------------------------------------------------------
def test_decay_interpolation():
    # DECAY_STEP 2, T[0] = 40001, T[1] = 20000, T[2] = 0. With A = 32768 the
    # subtraction is D itself, so r(0) = 32768 - 40001 = -7233. D(1) = 40001 + floor(-20001 / 4) = 35000,
    # D(2) = 40001 + floor(-40002 / 4) = 30000, D(3) = 40001 + floor(-60003 / 4)
    # = 25000, D(4) = 20000, D(5) = 15000, D(6) = 10000, D(7) = 5000, D(8) = 0.
    gate = 64
    y = lane(gate, {0: 32768})
    table = np.zeros(1024, dtype=np.int64)
    table[0], table[1] = 40001, 20000
    settings = BottomSettings(decay_step=2, factor=FACTOR)
    green = LaneSurface(True, start=0, peak=0, position=0)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, table, green, NONE)
    assert result.residual[:9].tolist() == [-7233, -35000, -30000, -25000, -20000,
                                            -15000, -10000, -5000, 0]

    # Index held at 1,023: step 0, T[1022] = 2000, T[1023] = 1000, so
    # D(1022) = 2000, D(1023) = 1000, D(1500) = 1000. Step 1: D(2045) =
    # 2000 + floor(-1000 / 2) = 1500, D(2046) = D(2047) = 1000.
    gate = 2048
    y = lane(gate, {0: 32768})
    table = np.zeros(1024, dtype=np.int64)
    table[1022], table[1023] = 2000, 1000
    result = bottom.search(y, flat_gain(gate), NOISE, BottomSettings(factor=FACTOR), table,
                           green, NONE)
    assert (result.residual[1022], result.residual[1023], result.residual[1500]) == (-2000, -1000, -1000)
    result = bottom.search(y, flat_gain(gate), NOISE, BottomSettings(decay_step=1, factor=FACTOR),
                           table, green, NONE)
    assert result.residual[2044:2048].tolist() == [-2000, -1500, -1000, -1000]


def test_decay_above_one():
    # Green start s = 10 with A = y(10) = 1000 on the rising edge: the return
    # peaks at y(11) = 1200 and its strong backscatter past BOT_BLANK 4 rises
    # to y(15) = 1150. Entries above 32768 hold those ratios:
    # T = 32768, 39322, 36045, 22938, 13108, 37684, 29492 (1, 1.2, 1.1, 0.7,
    # 0.4, 1.15, 0.9, rounded up), and floor(1000 T / 32768) = 1000, 1200,
    # 1100, 700, 400, 1150, 900, so every residual from s is 0.
    # SHALLOW_LIMIT 0: merged 0, no flag, no candidate.
    gate = 64
    y = lane(gate, {10: 1000, 11: 1200, 12: 1100, 13: 700, 14: 400, 15: 1150, 16: 900})
    green = LaneSurface(True, start=8, peak=10, position=2560)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, shallow_limit=0)
    table = np.zeros(1024, dtype=np.int64)
    table[:7] = [32768, 39322, 36045, 22938, 13108, 37684, 29492]
    result = bottom.search(y, flat_gain(gate), NOISE, settings, table, green, NONE)
    assert not result.residual[10:17].any()
    assert result.merged == 0 and not result.shallow and not result.candidates

    # The same table with its entries cut at 32767, just under 1:
    # floor(1000 * 32767 / 32768) = 999, so r(11) = 201 and r(12) = 101 are
    # above thr 100 in the blanking: merged 2 > 0, SHALLOW. Past it r(15) =
    # 151 is above and r(16) = 0 is not: candidate 15..19, width 1, m = 15,
    # conf floor(604 / 100) = 6. Fit a = r(14) = 0, p = 151, q = r(16) = 0:
    # num = 0, frac 0. pos = 3840, water_path = 3840 - 2560 = 1280.
    cut = np.minimum(table, 32767)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, cut, green, NONE)
    assert result.residual[10:17].tolist() == [1, 201, 101, 0, 0, 151, 0]
    assert result.merged == 2 and result.shallow
    assert [summary(c) for c in result.candidates] == [(15, 19, 1, 15, 151, 6)]
    assert result.found and result.fraction == 0 and result.water_path == 1280


# ------------------------------------------------------------------------------
# Gate end, limits and confidence
# ------------------------------------------------------------------------------
def end_search(green, blank, gate=64):
    """Search of a gate whose green surface of 1,000 peaks at green.peak, with
    the bins given to the returned function added."""
    settings = BottomSettings(blank=blank, factor=FACTOR, window=4)

    def run(values):
        y = lane(gate, {green.peak: 1000, **values})
        return bottom.search(y, flat_gain(gate), NOISE, settings, zero_decay(), green, NONE)
    return run


def test_gate_end():
    run = end_search(LaneSurface(True, start=2, peak=4, position=1024), blank=4)

    # Open at 61 and still above at 63: closes at the last bin, m = 63, no fit,
    # BOT_EDGE. pos = 16128, water_path = 15104.
    result = run({61: 150, 62: 200, 63: 250})
    assert [summary(c) for c in result.candidates] == [(61, 63, 3, 63, 250, 10)]
    assert result.edge and result.fraction == 0
    assert result.position == 16128 and result.water_path == 15104

    # Peak at S - 2 is fitted with q = r(63): a = 150, p = 300, q = 200,
    # num = 50, den = 500, frac = floor(12800 / 500) = 25. pos = 15897.
    # BOT_EDGE, because m >= S - 13 = 51.
    result = run({61: 150, 62: 300, 63: 200})
    assert result.edge and result.fraction == 25 and result.position == 15897
    assert result.water_path == 14873

    # Two candidates close in the gate's last beat (60..63): 57 closes at its
    # fourth bin below (61), 62 opens and closes at the last bin 63.
    result = run({57: 200, 62: 180})
    assert [summary(c) for c in result.candidates] == [(57, 61, 1, 57, 200, 8),
                                                       (62, 63, 1, 62, 180, 7)]
    assert result.peak == 62 and result.edge and result.water_path == 14848

    # A one-bin candidate at the last bin alone.
    result = run({63: 101})
    assert [summary(c) for c in result.candidates] == [(63, 63, 1, 63, 101, 4)]
    assert result.edge

    # The last bin clear of the edge is S - 14 = 50, whose fit reads y(51),
    # filtered from input bins 40 to 63. m = 51 reads y(52), which needs bin 64.
    result = run({50: 200})
    assert result.peak == 50 and not result.edge
    result = run({51: 200})
    assert result.peak == 51 and result.edge


def test_gate_start():
    # s = 0, blank 0: candidates open from bin 1. The fit at m reads y(m - 1),
    # filtered from input bins m - 12 on, so m <= 11 is flagged BOT_EDGE and
    # m = 12 is the first bin clear of it. Single bins of 200 have no fraction.
    run = end_search(LaneSurface(True, start=0, peak=0, position=0), blank=0)

    for peak, edge in ((1, True), (11, True), (12, False), (13, False)):
        result = run({peak: 200})
        assert result.found and result.peak == peak and result.edge == edge, (peak, result.edge)
        assert result.fraction == 0 and result.position == 256 * peak

    # m = 1 is fitted with a = r(0) = 1000, p = 300, q = r(2) = 200: den =
    # 2 (600 - 1200) < 0, so the fraction is 0.
    result = run({1: 300, 2: 200})
    assert result.peak == 1 and result.edge and result.fraction == 0


def test_limits_and_confidence():
    gate = 2048
    green = LaneSurface(True, start=0, peak=0, position=0)
    # Water path held at 2^18 - 1: pos = 256 * 2000 = 512000.
    y = lane(gate, {0: 1000, 2000: 500})
    result = bottom.search(y, flat_gain(gate), NOISE, BottomSettings(factor=FACTOR),
                           zero_decay(), green, NONE)
    assert result.position == 512000 and result.water_path == 262143

    # Position held at 0: 256 * 30 - 32768 < 0, water path 0.
    y = lane(gate, {0: 1000, 30: 500})
    result = bottom.search(y, flat_gain(gate), NOISE,
                           BottomSettings(factor=FACTOR, offset_green=-32768),
                           zero_decay(), green, NONE)
    assert result.position == 0 and result.water_path == 0

    # Bottom ahead of the start position: water path held at 0.
    ahead = LaneSurface(True, start=0, peak=0, position=100000)
    result = bottom.search(y, flat_gain(gate), NOISE, BottomSettings(factor=FACTOR),
                           zero_decay(), ahead, NONE)
    assert result.position == 7680 and result.water_path == 0

    # Confidence capped at 31: floor(4 * 5000 / 100) = 200. With thr 0
    # (noise 0) any positive residual is above and conf is 31.
    y = lane(gate, {0: 1000, 40: 5000, 80: 5})
    result = bottom.search(y, flat_gain(gate), NOISE, BottomSettings(factor=FACTOR),
                           zero_decay(), green, NONE)
    assert [c.conf for c in result.candidates] == [31]
    result = bottom.search(y, flat_gain(gate), 0, BottomSettings(factor=FACTOR),
                           zero_decay(), green, NONE)
    assert [(c.peak, c.conf) for c in result.candidates] == [(40, 31), (80, 31)]

    # Threshold from gain and factor: L = 300, G = 6144, BOT_FACTOR = 1024:
    # floor(floor(300 * 6144 / 4096) * 1024 / 4096) = floor(450 / 4) = 112.
    # A residual of 112 is not above, 113 is: conf floor(452 / 112) = 4.
    gain = np.full(gate, 6144, dtype=np.int64)
    y = lane(gate, {0: 1000, 40: 112, 80: 113})
    result = bottom.search(y, gain, 300, BottomSettings(factor=1024), zero_decay(), green, NONE)
    assert [summary(c) for c in result.candidates] == [(80, 84, 1, 80, 113, 4)]

    # Wide candidate: 70 bins above, width held at 63; the limit compares
    # the held width, so BOT_WIDTH maximum 62 rejects it and 63 keeps it.
    y = lane(gate, {0: 1000, **{b: 200 for b in range(100, 170)}})
    result = bottom.search(y, flat_gain(gate), NOISE,
                           BottomSettings(factor=FACTOR, width_max=62), zero_decay(), green, NONE)
    assert [c.width for c in result.candidates] == [63] and not result.found
    result = bottom.search(y, flat_gain(gate), NOISE,
                           BottomSettings(factor=FACTOR, width_max=63), zero_decay(), green, NONE)
    assert result.found and result.width == 63 and result.peak == 100


def test_settings_from_copy():
    import regs

    settings = BottomSettings.from_copy(regs.default_copy(regs.FIGURES["small"]))
    assert settings == BottomSettings(blank=24, factor=1024, width_min=1, width_max=63,
                                      conf_min=0, shallow_limit=3, decay_step=0,
                                      offset_green=0, offset_nir=0, window=8)
    copy = regs.default_copy(regs.FIGURES["large"])
    copy[regs.LANE_OFFSET] = 0xFF80_0080
    copy[regs.BOT_WIDTH] = 0x2A05
    settings = BottomSettings.from_copy(copy)
    assert (settings.offset_green, settings.offset_nir) == (128, -128)
    assert (settings.width_min, settings.width_max) == (5, 42)


# ------------------------------------------------------------------------------
# Decay modes: reference amplitude (DECAY_MODE.REF)
# ------------------------------------------------------------------------------
def ref_table():
    # T[0..4] = 8193, just over 0.25, T[5] = 24576, T[6] = 16384, T[7] = 8192
    # (0.75, 0.5, 0.25), the rest 0. DECAY_STEP 0, so D(j) = T[j].
    table = np.zeros(1024, dtype=np.int64)
    table[:5] = 8193
    table[5], table[6], table[7] = 24576, 16384, 8192
    return table


def test_ref_inside_gate():
    # s = m_green = 10, BOT_BLANK 4, A = y(10) = 1000, A_r = y(14) = 401.
    # Blanked, floor(1000 * 8193 / 32768) = floor(250.03) = 250:
    # r(10..14) = 750, 250, 50, 0, 151.
    # Past the blanking with A_r: floor(401 * 24576 / 32768) = floor(300.75) = 300,
    # floor(401 * 16384 / 32768) = floor(200.5) = 200,
    # floor(401 * 8192 / 32768) = floor(100.25) = 100, then 0:
    # r(15) = 300 - 300 = 0, r(16) = 500 - 200 = 300, r(17) = 100 - 100 = 0,
    # r(20) = 150.
    gate = 64
    y = lane(gate, {8: 200, 10: 1000, 11: 500, 12: 300, 13: 250, 14: 401,
                    15: 300, 16: 500, 17: 100, 20: 150})
    green = LaneSurface(True, start=8, peak=10, position=2560)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, ref=True)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, ref_table(), green, NONE)
    assert result.start == 10 and result.start_amp == 1000 and result.reference_amp == 401
    assert result.residual[10:21].tolist() == [750, 250, 50, 0, 151, 0, 300, 0, 0, 0, 150]
    # Merged width over 11..14 against thr 100: 250 and 151 are above, so 2.
    # Candidate: 16 above, 17..19 not, 20 above, 21..24 not: closes at 24,
    # width 2, m = 16, amp 300, conf floor(1200 / 100) = 12.
    assert result.merged == 2 and not result.shallow
    assert [summary(c) for c in result.candidates] == [(16, 24, 2, 16, 300, 12)]

    # REF 0 takes A_r = A = 1000: floor(1000 * 24576 / 32768) = 750,
    # floor(1000 * 16384 / 32768) = 500, floor(1000 * 8192 / 32768) = 250:
    # r(15) = -450, r(16) = 0, r(17) = -150, r(20) = 150. The blanking is the
    # same. One candidate at 20 closing at 24, conf floor(600 / 100) = 6.
    settings = BottomSettings(blank=4, factor=FACTOR, window=4)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, ref_table(), green, NONE)
    assert result.reference_amp == 1000
    assert result.residual[10:21].tolist() == [750, 250, 50, 0, 151, -450, 0, -150, 0, 0, 150]
    assert [summary(c) for c in result.candidates] == [(20, 24, 1, 20, 150, 6)]


def test_ref_negative_level():
    # A_r = max(0, y(14)) = max(0, -50) = 0, so past the blanking r = y:
    # r(15) = 300, r(16) = 500. The blanking still uses A = 1000:
    # r(14) = -50 - 250 = -300.
    gate = 64
    y = lane(gate, {10: 1000, 14: -50, 15: 300, 16: 500})
    green = LaneSurface(True, start=8, peak=10, position=2560)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, ref=True)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, ref_table(), green, NONE)
    assert result.reference_amp == 0
    assert result.residual[14:18].tolist() == [-300, 300, 500, 0]


def test_ref_beyond_gate():
    # s = 40 in a gate of 64 (S - 1 = 63). BOT_BLANK 23 puts the reference
    # bin at 63, inside: A_r = y(63) = 77. BOT_BLANK 24 puts it at 64, beyond
    # S - 1: A_r = 0. Every bin from s on is blanked in both, so the residual
    # uses A = 1000 with D = 0 past T[7]: r(40) = 1000 - 250 = 750,
    # r(63) = 77 - 0 = 77.
    gate = 64
    y = lane(gate, {40: 1000, 63: 77})
    green = LaneSurface(True, start=38, peak=40, position=10240)
    for blank, reference in ((23, 77), (24, 0)):
        settings = BottomSettings(blank=blank, factor=FACTOR, window=4, ref=True)
        result = bottom.search(y, flat_gain(gate), NOISE, settings, ref_table(), green, NONE)
        assert result.start == 40 and result.reference_amp == reference, blank
        assert result.residual[40] == 750 and result.residual[63] == 77
        assert result.candidates == []


# ------------------------------------------------------------------------------
# Decay modes: table moved by the start's phase (DECAY_MODE.PHASE)
# ------------------------------------------------------------------------------
def phase_table():
    # D(0..6) = 30000, 20000, 15000, 10000, 5000, 4000, 2000 (DECAY_STEP 0)
    table = np.zeros(1024, dtype=np.int64)
    table[:7] = [30000, 20000, 15000, 10000, 5000, 4000, 2000]
    return table


def phase_search(position, green_offset=0, phase=True, nir=NONE, start_peak=10,
                 nir_offset=0):
    """A = y(s) = 32768 and y = 0 after s, so r(s) = 32768 - E(0) and
    r(s + j) = -E(j) up to BOT_BLANK 4, then -D(j)."""
    gate = 64
    y = lane(gate, {start_peak: 32768})
    green = NONE if nir.found else LaneSurface(True, start=8, peak=start_peak,
                                               position=position)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, phase=phase,
                              offset_green=green_offset, offset_nir=nir_offset)
    return bottom.search(y, flat_gain(gate), NOISE, settings, phase_table(), green, nir)


def test_phase_positive():
    # pos = 2660, s = 10: p = 2660 - 2560 - 0 = 100. E(j) = D(j) +
    # floor(100 (D(j - 1) - D(j)) / 256):
    # E(1) = 20000 + floor(1000000 / 256) = 20000 + floor(3906.25) = 23906
    # E(2) = 15000 + floor(500000 / 256) = 15000 + floor(1953.13) = 16953
    # E(3) = 10000 + 1953 = 11953
    # E(4) = 5000 + 1953 = 6953 (j = BOT_BLANK reads D(3))
    # E(0) = D(0) = 30000, and j = 5, 6 keep D: 4000, 2000.
    result = phase_search(2660)
    assert result.phase == 100
    assert result.moved.tolist() == [30000, 23906, 16953, 11953, 6953]
    assert result.residual[10:17].tolist() == [2768, -23906, -16953, -11953, -6953,
                                               -4000, -2000]


def test_phase_negative():
    # pos = 2460: p = -100. E(j) = D(j) + floor(100 (D(j + 1) - D(j)) / 256):
    # E(1) = 20000 + floor(-500000 / 256) = 20000 + floor(-1953.13) = 18046
    # E(2) = 15000 - 1954 = 13046
    # E(3) = 10000 - 1954 = 8046
    # E(4) = 5000 + floor(100 (D(4) - D(4)) / 256) = 5000, because D(5) is
    # taken as D(4) at j = BOT_BLANK. j = 5 keeps D(5) = 4000.
    result = phase_search(2460)
    assert result.phase == -100
    assert result.moved.tolist() == [30000, 18046, 13046, 8046, 5000]
    assert result.residual[10:16].tolist() == [2768, -18046, -13046, -8046, -5000, -4000]


def test_phase_zero_and_off():
    # pos = 2560: p = 0 and E = D.
    result = phase_search(2560)
    assert result.phase == 0
    assert result.residual[10:16].tolist() == [2768, -20000, -15000, -10000, -5000, -4000]
    # PHASE 0 with p = 100 in the trace: E = D all the same.
    result = phase_search(2660, phase=False)
    assert result.phase == 100
    assert result.residual[10:16].tolist() == [2768, -20000, -15000, -10000, -5000, -4000]


def test_phase_clamp():
    # pos = 2860: 300 is held at 255.
    # E(1) = 20000 + floor(255 * 10000 / 256) = 20000 + floor(9960.94) = 29960
    # E(2) = 15000 + floor(255 * 5000 / 256) = 15000 + floor(4980.47) = 19980
    # E(3) = 14980, E(4) = 9980
    result = phase_search(2860)
    assert result.phase == 255
    assert result.residual[10:16].tolist() == [2768, -29960, -19980, -14980, -9980, -4000]
    # pos = 2260: -300 is held at -255.
    # E(1) = 20000 + floor(-1275000 / 256) = 20000 + floor(-4980.47) = 15019
    # E(2) = 10019, E(3) = 5019, E(4) = D(4) = 5000
    result = phase_search(2260)
    assert result.phase == -255
    assert result.residual[10:16].tolist() == [2768, -15019, -10019, -5019, -5000, -4000]
    # Exactly 255 and -255 are not changed: pos = 2815 and 2305.
    assert phase_search(2815).phase == 255 and phase_search(2305).phase == -255
    # 256 is held: E(1) = 29960 as above
    assert phase_search(2816).residual[11] == -29960


def test_phase_lane_offsets():
    # Green offset -40 with a green start: pos = 2600, s = 10,
    # p = 2600 - 2560 + 40 = 80.
    # E(1) = 20000 + floor(80 * 10000 / 256) = 20000 + 3125 = 23125
    # E(4) = 5000 + floor(80 * 5000 / 256) = 5000 + floor(1562.5) = 6562
    result = phase_search(2600, green_offset=-40)
    assert result.phase == 80 and result.residual[11] == -23125 and result.residual[14] == -6562

    # NIR start: m_nir = 10, offsets NIR 128 and green -40:
    # s = 10 + floor((128 + 40 + 128) / 256) = 10 + 1 = 11. pos_start = 2700,
    # p = 2700 - 256 * 11 + 40 = -76. y(11) = 32768.
    # E(1) = 20000 + floor(76 * (15000 - 20000) / 256) = 20000 + floor(-1484.38) = 18515
    # E(2) = 13515, E(3) = 8515, E(4) = D(4) = 5000 (j = BOT_BLANK, p < 0)
    nir = LaneSurface(True, start=8, peak=10, position=2700)
    result = phase_search(0, green_offset=-40, nir=nir, start_peak=11, nir_offset=128)
    assert result.start_lane == "nir" and result.start == 11 and result.phase == -76
    assert result.residual[11:17].tolist() == [2768, -18515, -13515, -8515, -5000, -4000]


def test_phase_interpolated_step():
    # DECAY_STEP 1, T[0] = 30000, T[1] = 20000, T[2] = 10000:
    # D(0) = 30000, D(1) = 30000 + floor(-10000 / 2) = 25000, D(2) = 20000,
    # D(3) = 15000, D(4) = 10000. p = 128, BOT_BLANK 4:
    # E(1) = 25000 + floor(128 * 5000 / 256) = 27500, E(2) = 22500,
    # E(3) = 17500, E(4) = 12500. D(5) = 10000 + floor(-10000 / 2) = 5000.
    gate = 64
    y = lane(gate, {10: 32768})
    table = np.zeros(1024, dtype=np.int64)
    table[:3] = [30000, 20000, 10000]
    green = LaneSurface(True, start=8, peak=10, position=2688)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, phase=True, decay_step=1)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, table, green, NONE)
    assert result.phase == 128
    assert result.residual[10:16].tolist() == [2768, -27500, -22500, -17500, -12500, -5000]


def test_phase_and_ref():
    # Both bits. A = 32768, A_r = max(0, y(14)) = 16384. p = 100 as in
    # test_phase_positive, so the blanking sees E with y(14) added:
    # r(14) = 16384 - 6953 = 9431. Past it: floor(16384 * 4000 / 32768) = 2000,
    # floor(16384 * 2000 / 32768) = 1000: r(15) = -2000, r(16) = -1000.
    gate = 64
    y = lane(gate, {10: 32768, 14: 16384})
    green = LaneSurface(True, start=8, peak=10, position=2660)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, phase=True, ref=True)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, phase_table(), green, NONE)
    assert result.reference_amp == 16384 and result.phase == 100
    assert result.residual[10:17].tolist() == [2768, -23906, -16953, -11953, 9431, -2000, -1000]


def test_decay_mode_from_copy():
    import regs

    copy = regs.default_copy(regs.FIGURES["small"])
    assert copy[regs.DECAY_MODE] == 0 and regs.DECAY_MODE == 0x1A0
    assert copy[regs.GROUP_INDEX] == 5620367
    for mode, ref, phase in ((0, False, False), (1, True, False), (2, False, True),
                             (3, True, True)):
        copy[regs.DECAY_MODE] = mode
        settings = BottomSettings.from_copy(copy)
        assert (settings.ref, settings.phase) == (ref, phase), mode
    # LEAD in bits 9:8, so the mask is 0x303: 0x302 is PHASE with k = 3, and
    # bits 2 to 7 and 10 up are dropped from a written 0xFFFF_FC05
    for mode, phase, lead in ((0x100, False, 1), (0x202, True, 2), (0x302, True, 3)):
        copy[regs.DECAY_MODE] = mode
        settings = BottomSettings.from_copy(copy)
        assert (settings.ref, settings.phase, settings.lead) == (False, phase, lead), mode
    name, mask, default = regs.setting_table(regs.FIGURES["large"])[regs.DECAY_MODE]
    assert (name, mask, default) == ("DECAY_MODE", 0x303, 0)
    import calibration

    masked = calibration.settings_copy({regs.DECAY_MODE: 0xFFFFFC05}, "large")
    assert masked[regs.DECAY_MODE] == 0x001


# ------------------------------------------------------------------------------
# Decay modes: start ahead of the surface (DECAY_MODE.LEAD)
# ------------------------------------------------------------------------------
# Lane of the NIR-start and gate-end checks: y(17..21) = 500, 1000, 3000,
# 8000, 9000, zero elsewhere in a gate of 64 bins, BOT_BLANK 4.
EDGE = {17: 500, 18: 1000, 19: 3000, 20: 8000, 21: 9000}

# Green surface of the green-start checks at m = 20, y(20) = 8000, so
# y_q = floor(8000 / 4) = 2000. Searching down from bin 19: 7700, 6600, 4800 and
# 2800 lie above y_q, and y(15) = 1000 is the first at or below it, so b_e = 16
# and phi = min(255, floor(256 (2800 - 2000) / (2800 - 1000))) = floor(113.78)
# = 113. pos_edge = 256 x 16 - 113 + 1209 = 5192 = 256 x 20 + 72, so the
# reference lies 72/256 bin after the surface bin.
RISE = {14: 400, 15: 1000, 16: 2800, 17: 4800, 18: 6600, 19: 7700, 20: 8000,
        21: 7600, 22: 6400, 23: 4600, 24: 2800}
RISE_GREEN = LaneSurface(True, start=17, peak=20, position=5200)


def lead_search(lead, green=NONE, nir=NONE, phase=True, ref=False, green_offset=0,
                nir_offset=0, values=EDGE, table=None):
    gate = 64
    y = lane(gate, values)
    settings = BottomSettings(blank=4, factor=FACTOR, window=4, phase=phase, ref=ref,
                              lead=lead, offset_green=green_offset, offset_nir=nir_offset)
    decay = zero_decay() if table is None else table
    return bottom.search(y, flat_gain(gate), NOISE, settings, decay, green, nir)


def edge_search(values, peak, lead=1, position=None):
    """Green start at bin peak with PHASE 1 in a gate of 64 bins."""
    if position is None:
        position = 256 * peak
    green = LaneSurface(True, start=max(0, peak - 3), peak=peak, position=position)
    return lead_search(lead, green=green, values=values)


def start_of(result):
    return (result.start, result.phase, result.start_amp, result.edge_bin,
            result.edge_fraction)


def test_lead_green_start():
    # k = 1: s = min(floor(5192 / 256) - 1, 63) = 19, p = 5192 - 256 x 20 = 72,
    # neighbour y(20): A = 7700 + floor(72 (8000 - 7700) / 256)
    # = 7700 + floor(84.38) = 7784. The rule of the surface bin would have
    # given the same s with p = 5200 - 256 x 20 = 80.
    result = lead_search(1, green=RISE_GREEN, values=RISE)
    assert (result.start_lane, result.lead) == ("green", 1)
    assert start_of(result) == (19, 72, 7784, 16, 113)
    # A_r = A with REF 0, and the water path is measured from the green
    # surface's own position
    assert result.reference_amp == 7784 and result.start_position == 5200
    assert " k=1 " in result.describe() and " e=16 phi=113 " in result.describe()
    # k = 2: s = 18, p = 5192 - 256 x 20 = 72 (s + k is unchanged), neighbour
    # y(19): A = 6600 + floor(72 (7700 - 6600) / 256) = 6600 + floor(309.38) = 6909.
    result = lead_search(2, green=RISE_GREEN, values=RISE)
    assert start_of(result) == (18, 72, 6909, 16, 113)
    # k = 3: s = 17, neighbour y(18):
    # A = 4800 + floor(72 (6600 - 4800) / 256) = 4800 + floor(506.25) = 5306.
    result = lead_search(3, green=RISE_GREEN, values=RISE)
    assert start_of(result) == (17, 72, 5306, 16, 113)
    # The surface's sub-bin position moves neither s nor p: pos = 4900, for
    # which rule 2 would give p = 4900 - 5120 = -220, gives the same start,
    # and pos_start = 4900.
    green = LaneSurface(True, start=17, peak=20, position=4900)
    result = lead_search(1, green=green, values=RISE)
    assert start_of(result) == (19, 72, 7784, 16, 113) and result.start_position == 4900


def test_lead_green_start_unchanged():
    # k = 0 keeps rule 2: s = m_green = 20, p = 5200 - 256 x 20 = 80, A = y(20) = 8000.
    result = lead_search(0, green=RISE_GREEN, values=RISE)
    assert start_of(result) == (20, 80, 8000, None, 0)
    assert " e=" not in result.describe()
    # PHASE 0 with k = 1 keeps rule 2: s = 19, p = 80 in the trace, A = y(19) = 7700.
    result = lead_search(1, green=RISE_GREEN, values=RISE, phase=False)
    assert start_of(result) == (19, 80, 7700, None, 0)
    # REF alone with k = 1 is PHASE 0 as well: A = y(19) = 7700, and
    # A_r = y(19 + 4) = y(23) = 4600.
    result = lead_search(1, green=RISE_GREEN, values=RISE, phase=False, ref=True)
    assert start_of(result) == (19, 80, 7700, None, 0) and result.reference_amp == 4600


def test_lead_edge_search():
    # Each lane below: green surface at m with k = 1 and PHASE 1 unless noted,
    # y_q = floor(y(m) / 4). pos_edge = 256 b_e - phi + 1209, and 1209 =
    # 4 x 256 + 185, so floor(pos_edge / 256) is b_e + 4 for phi <= 185 and
    # b_e + 3 above.

    # Crossing at m - 1: m = 20, y_q = 250, y(19) = 200 <= 250, so b_e = m = 20,
    # phi = floor(256 (1000 - 250) / (1000 - 200)) = 240. pos_edge = 5120 - 240
    # + 1209 = 6089 = 256 x 23 + 201. k = 1: s = 22, p = 201, neighbour y(23):
    # A = 600 + floor(201 (300 - 600) / 256) = 600 + floor(-235.55) = 364.
    # k = 3: s = 20, p = 201, neighbour y(21):
    # A = 1000 + floor(201 (900 - 1000) / 256) = 1000 + floor(-78.52) = 921.
    crossing = {19: 200, 20: 1000, 21: 900, 22: 600, 23: 300}
    assert start_of(edge_search(crossing, 20)) == (22, 201, 364, 20, 240)
    assert start_of(edge_search(crossing, 20, lead=3)) == (20, 201, 921, 20, 240)

    # Crossing at m - 6, the last bin searched: y(19..15) = 800 down to 300 lie
    # above 250 and y(14) = 100 does not, so b_e = 15,
    # phi = floor(256 (300 - 250) / (300 - 100)) = 64. pos_edge = 3840 - 64
    # + 1209 = 4985 = 256 x 19 + 121. s = 18, p = 121, neighbour y(19):
    # A = 600 + floor(121 (800 - 600) / 256) = 600 + floor(94.53) = 694.
    slope = {15: 300, 16: 400, 17: 500, 18: 600, 19: 800, 20: 1000}
    result = edge_search({**slope, 14: 100}, 20)
    assert start_of(result) == (18, 121, 694, 15, 64)

    # The seventh bin is not searched: y(14) = 260 lies above y_q and
    # y(13) = 100 is at m - 7, so rule 2 applies. s = 19, pos = 5200 gives
    # p = 80, and A = 800 + floor(80 (1000 - 800) / 256) = 800 + floor(62.5) = 862.
    result = edge_search({**slope, 13: 100, 14: 260}, 20, position=5200)
    assert start_of(result) == (19, 80, 862, None, 0)

    # y(m - 6) exactly y_q: y(14) = 250 is at or below it, so b_e = 15 and
    # phi = min(255, floor(256 x 50 / 50)) = min(255, 256) = 255. pos_edge =
    # 3840 - 255 + 1209 = 4794 = 256 x 18 + 186. s = 17, p = 186, neighbour
    # y(18): A = 500 + floor(186 (600 - 500) / 256) = 500 + floor(72.66) = 572.
    result = edge_search({**slope, 14: 250}, 20)
    assert start_of(result) == (17, 186, 572, 15, 255)

    # y(b_e - 1) exactly y_q: y(20) = 1004, y_q = 251, y(19) = 600 lies above it
    # and y(18) = 251 does not, so b_e = 19 and phi = min(255, floor(256 x 349
    # / 349)) = 255, where 256 would give pos_edge 5817 and p = 185. pos_edge =
    # 4864 - 255 + 1209 = 5818 = 256 x 22 + 186. s = 21, p = 186, neighbour
    # y(22): A = 900 + floor(186 (700 - 900) / 256) = 900 + floor(-145.31) = 754.
    level = {17: 100, 18: 251, 19: 600, 21: 900, 22: 700}
    result = edge_search({**level, 20: 1004}, 20)
    assert start_of(result) == (21, 186, 754, 19, 255)
    # y(20) = 1003 gives y_q = floor(250.75) = 250, so y(18) = 251 lies above it
    # and y(17) = 100 is the crossing: b_e = 18, phi = floor(256 / 151) = 1.
    # pos_edge = 4608 - 1 + 1209 = 5816 = 256 x 22 + 184. s = 21, p = 184,
    # A = 900 + floor(184 (700 - 900) / 256) = 900 + floor(-143.75) = 756.
    result = edge_search({**level, 20: 1003}, 20)
    assert start_of(result) == (21, 184, 756, 18, 1)

    # Surface bin 0: no bin lies before it, so rule 2 applies. s = max(0, -1)
    # = 0, pos = 100 gives p = 100 - 256 = -156, and y(-1) lies outside the
    # gate, so A = y(0) = 1000.
    result = edge_search({0: 1000, 1: 800, 2: 500}, 0, position=100)
    assert start_of(result) == (0, -156, 1000, None, 0)

    # Surface bin 1: bin 0 alone is searched. y(0) = 100 <= 250 gives b_e = 1,
    # phi = floor(256 x 750 / 900) = floor(213.33) = 213. pos_edge = 256 - 213
    # + 1209 = 1252 = 256 x 4 + 228. k = 1: s = 3, p = 228, neighbour y(4):
    # A = 700 + floor(228 (400 - 700) / 256) = 700 + floor(-267.19) = 432.
    # k = 3: s = 1, neighbour y(2):
    # A = 1000 + floor(228 (900 - 1000) / 256) = 1000 + floor(-89.06) = 910.
    first = {1: 1000, 2: 900, 3: 700, 4: 400}
    assert start_of(edge_search({**first, 0: 100}, 1)) == (3, 228, 432, 1, 213)
    assert start_of(edge_search({**first, 0: 100}, 1, lead=3)) == (1, 228, 910, 1, 213)
    # y(0) = 300 lies above y_q: rule 2, s = 0, pos = 300 gives p = 300 - 256 = 44,
    # A = 300 + floor(44 (1000 - 300) / 256) = 300 + floor(120.31) = 420.
    result = edge_search({**first, 0: 300}, 1, position=300)
    assert start_of(result) == (0, 44, 420, None, 0)

    # s held at S - 1: m = 63, y(62) = 100 <= 250, b_e = 63, phi = 213 as
    # above. pos_edge = 16128 - 213 + 1209 = 17124 = 256 x 66 + 228.
    # k = 1: 66 - 1 = 65 is held at 63, p = 17124 - 256 x 64 = 740, held at 255.
    # k = 2: 64 is held at 63, p = 17124 - 256 x 65 = 484, held at 255.
    # k = 3: s = min(63, 63) = 63 is not held, p = 17124 - 256 x 66 = 228.
    # y(64) lies outside the gate, so A = y(63) = 1000 in all three.
    last = {62: 100, 63: 1000}
    assert start_of(edge_search(last, 63)) == (63, 255, 1000, 63, 213)
    assert start_of(edge_search(last, 63, lead=2)) == (63, 255, 1000, 63, 213)
    assert start_of(edge_search(last, 63, lead=3)) == (63, 228, 1000, 63, 213)


def test_lead_start_lanes():
    # NIR start over the same green lane, offsets 0, k = 1, PHASE 1: rule 1 is
    # unchanged. s = 20 + 0 - 1 = 19, pos_start = 5200 gives p = 80, and
    # A = 7700 + floor(80 (8000 - 7700) / 256) = 7700 + floor(93.75) = 7793.
    # Both decision bins are 20 (window 4 from b0 = 17).
    nir = LaneSurface(True, start=17, peak=20, position=5200)
    result = lead_search(1, green=RISE_GREEN, nir=nir, values=RISE)
    assert result.start_lane == "nir" and start_of(result) == (19, 80, 7793, None, 0)
    # An NIR surface decided more than 16 bins after the green one gives a
    # green start: d_nir = 40 + 3 = 43 > 20 + 16. The start is the edge's.
    nir = LaneSurface(True, start=40, peak=42, position=10800)
    result = lead_search(1, green=RISE_GREEN, nir=nir, values=RISE)
    assert result.start_lane == "green" and start_of(result) == (19, 72, 7784, 16, 113)
    assert result.start_position == 5200


def test_lead_amplitude_phases():
    # An edge start's p lies from 0 to 255 unless s is held. Each lane has
    # m = 20, y(20) = 1000, y_q = 250 and k = 1.
    # phi = 0: y(19) = 251 lies above y_q and y(18) = -10 does not, b_e = 19,
    # phi = floor(256 x 1 / 261) = 0. pos_edge = 4864 + 1209 = 6073 = 256 x 23
    # + 185, s = 22, p = 185, neighbour y(23):
    # A = 700 + floor(185 (100 - 700) / 256) = 700 + floor(-433.59) = 266.
    result = edge_search({18: -10, 19: 251, 20: 1000, 21: 900, 22: 700, 23: 100}, 20)
    assert start_of(result) == (22, 185, 266, 19, 0)
    # phi = 185 gives p = 0: y(19) = 910, y(18) = 0, phi = floor(256 x 660 / 910)
    # = floor(185.67) = 185. pos_edge = 4864 - 185 + 1209 = 5888 = 256 x 23,
    # s = 22, p = 0, so A = y(22) = 600 with no neighbour.
    result = edge_search({18: 0, 19: 910, 20: 1000, 21: 900, 22: 600, 23: 100}, 20)
    assert start_of(result) == (22, 0, 600, 19, 185)
    # phi = 186 gives p = 255 a bin earlier: y(19) = 920, phi = floor(256 x 670
    # / 920) = floor(186.43) = 186. pos_edge = 5887 = 256 x 22 + 255, s = 21,
    # p = 255, neighbour y(22): A = 900 + floor(255 (600 - 900) / 256)
    # = 900 + floor(-298.83) = 601.
    result = edge_search({18: 0, 19: 920, 20: 1000, 21: 900, 22: 600, 23: 100}, 20)
    assert start_of(result) == (21, 255, 601, 19, 186)
    # A held at 0: y(18) = 100 gives b_e = 19, phi = floor(256 x 350 / 500)
    # = floor(179.2) = 179. pos_edge = 4864 - 179 + 1209 = 5894 = 256 x 23 + 6,
    # s = 22, p = 6, neighbour y(23) = 0:
    # A = -3000 + floor(6 (0 + 3000) / 256) = -3000 + 70 = -2930 -> 0.
    result = edge_search({18: 100, 19: 600, 20: 1000, 21: -2000, 22: -3000}, 20)
    assert start_of(result) == (22, 6, 0, 19, 179)
    # p < 0 comes from rule 2 and NIR starts only (test_lead_nir_start,
    # test_lead_gate_ends).


def test_lead_residual():
    # RISE with k = 1 as in test_lead_green_start: s = 19, p = 72, A = 7784.
    # D(0) = 32768, D(1) = 16384, D(2..) = 0, PHASE 1, p > 0 reads D(j - 1):
    # E(0) = 32768, E(1) = 16384 + floor(72 (32768 - 16384) / 256) = 16384
    # + 4608 = 20992, E(2) = 0 + floor(72 x 16384 / 256) = 4608, E(3) = E(4) = 0.
    # r(19) = 7700 - floor(7784 x 32768 / 32768) = -84
    # r(20) = 8000 - floor(7784 x 20992 / 32768) = 8000 - floor(4986.63) = 3014
    # r(21) = 7600 - floor(7784 x 4608 / 32768) = 7600 - floor(1094.63) = 6506
    # r(22..23) = y = 6400, 4600, and past the blanking r(24) = y(24) = 2800.
    # Blanking 19 to 23: bins 20 to 23 lie above thr_b 100, merged 4 > 3.
    table = zero_decay()
    table[:2] = [32768, 16384]
    result = lead_search(1, green=RISE_GREEN, values=RISE, table=table)
    assert result.moved.tolist() == [32768, 20992, 4608, 0, 0]
    assert result.residual[19:25].tolist() == [-84, 3014, 6506, 6400, 4600, 2800]
    assert result.residual[18] == 0
    assert result.merged == 4 and result.shallow is True


def test_lead_nir_start():
    # m_nir = 20, offsets NIR 128 and green -40: floor((128 + 40 + 128) / 256) = 1,
    # k = 2: s = 20 + 1 - 2 = 19, within 20 +- 16.
    # pos_start = 5200: p = 5200 - 256 (19 + 2) + 40 = -136, neighbour y(18):
    # A = 3000 + floor(136 (1000 - 3000) / 256) = 3000 + floor(-1062.5) = 1937.
    nir = LaneSurface(True, start=17, peak=20, position=5200)
    result = lead_search(2, nir=nir, green_offset=-40, nir_offset=128)
    assert (result.start_lane, result.start, result.lead) == ("nir", 19, 2)
    assert (result.phase, result.start_amp, result.reference_amp) == (-136, 1937, 1937)
    assert result.edge_bin is None
    # REF 1 with BOT_BLANK 4: A_r = max(0, y(19 + 4)) = y(23) = 0, A is unchanged
    result = lead_search(2, nir=nir, green_offset=-40, nir_offset=128, ref=True)
    assert (result.start_amp, result.reference_amp) == (1937, 0)
    # k = 3: s = 18, p = 5200 - 256 x 21 + 40 = -136 as before (s + k is
    # unchanged), neighbour y(17): A = 1000 + floor(136 (500 - 1000) / 256)
    # = 1000 + floor(-265.6) = 734.
    result = lead_search(3, nir=nir, green_offset=-40, nir_offset=128)
    assert (result.start, result.phase, result.start_amp) == (18, -136, 734)


def test_lead_nir_hold():
    # m_nir = 20, NIR offset -3800: floor((-3800 + 128) / 256) = floor(-14.34) = -15.
    # k = 0: s = 5. k = 1: s = 4 = m_nir - 16. k = 2 and 3: 3 and 2 are held
    # at m_nir - 16 = 4. p = pos - 256 (4 + k) with pos = 5200 is held at 255.
    nir = LaneSurface(True, start=17, peak=20, position=5200)
    starts = [lead_search(k, nir=nir, nir_offset=-3800).start for k in range(4)]
    assert starts == [5, 4, 4, 4]
    result = lead_search(3, nir=nir, nir_offset=-3800)
    assert result.phase == 255
    # y(4) = 0, y(5) = 0: A = 0 + floor(255 (0 - 0) / 256) = 0
    assert result.start_amp == 0


def test_lead_gate_ends():
    # Green start at m_green = 1 with k = 3. y_q = floor(900 / 4) = 225 and
    # y(0) = 700 lies above it, so the start keeps rule 2: s = max(0, 1 - 3)
    # = 0. pos = 300: p = 300 - 256 (0 + 3) = -468 -> -255. The neighbour
    # y(-1) lies outside the gate, so y(0) is taken:
    # A = 700 + floor(255 (700 - 700) / 256) = 700.
    values = {0: 700, 1: 900, 2: 600}
    green = LaneSurface(True, start=0, peak=1, position=300)
    result = lead_search(3, green=green, values=values)
    assert (result.start, result.phase, result.start_amp) == (0, -255, 700)
    assert result.edge_bin is None
    # NIR start at m_nir = 2, offsets 0, k = 3: s = 2 + 0 - 3 = -1, within
    # 2 +- 16, then held at 0. pos = 600: p = 600 - 768 = -168, A = y(0) = 700.
    nir = LaneSurface(True, start=0, peak=2, position=600)
    result = lead_search(3, nir=nir, values=values)
    assert (result.start_lane, result.start, result.phase, result.start_amp) == (
        "nir", 0, -168, 700)
    # NIR start at the last bin: m_nir = 63, NIR offset 256: floor(384 / 256) = 1,
    # k = 1: s = 63 = S - 1. pos = 16400: p = 16400 - 256 x 64 = 16 > 0, and
    # y(64) lies outside the gate: A = y(63) = 400.
    nir = LaneSurface(True, start=60, peak=63, position=16400)
    result = lead_search(1, nir=nir, nir_offset=256, values={62: 200, 63: 400})
    assert (result.start, result.phase, result.start_amp) == (63, 16, 400)


def test_lead_decay_table():
    # The table procedure takes s, A and p as the search does. LEAD 1 with
    # PHASE, BOT_BLANK 3, m_green = 10, y(10) = 10000, y_q = 2500. Bins 9, 8
    # and 7 lie above y_q and y(6) = 1500 does not: b_e = 7,
    # phi = floor(256 (3000 - 2500) / (3000 - 1500)) = floor(85.33) = 85.
    # pos_edge = 1792 - 85 + 1209 = 2916 = 256 x 11 + 100, so s = 10, p = 100,
    # neighbour y(11): A = 10000 + floor(100 (8000 - 10000) / 256)
    # = 10000 + floor(-781.25) = 9218. Blanked ratios over A at j = 0 to 3:
    # 10000, 8000, 5000 and 2500 over 9218. The surface's position moves none
    # of them: pos 2624 and 2432 (p = 64 and -128 by rule 2) give the same
    # ratios at p = 100.
    shape = {5: 500, 6: 1500, 7: 3000, 8: 5000, 9: 7500, 10: 10000, 11: 8000, 12: 5000,
             13: 2500, 14: 1000, 15: 400}
    mode = 2 | 1 << 8
    for position in (2624, 2432):
        envelope = collected_envelope(mode, shape, position)
        assert envelope.returns == 1 and envelope.left_out == 0
        assert {phase for _, phase in envelope.moved} == {100}
        for offset, level in enumerate((10000, 8000, 5000, 2500)):
            assert abs(envelope.moved[(offset, 100)] - level / 9218) < 1e-12
    # The search with that table subtracts the whole return. Offset 0 is not
    # moved, D(0) = ceil(32768 x 10000 / 9218) = ceil(35547.84) = 35548, and
    # r(10) = 10000 - floor(9218 x 35548 / 32768) = 10000 - floor(10000.04) = 0.
    table = envelope.table(0)
    assert table[0] == 35548
    gate = 1024
    y = lane(gate, shape)
    green = LaneSurface(True, start=8, peak=10, position=2432)
    settings = BottomSettings(blank=3, factor=FACTOR, window=8, phase=True, lead=1)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, table, green, NONE)
    assert start_of(result) == (10, 100, 9218, 7, 85)
    assert result.residual[10] == 0
    assert (result.residual[10:14] <= 0).all() and (result.residual[10:] <= 0).all()
    assert result.merged == 0

    # An edge longer than 6 bins keeps rule 2 in the procedure as well:
    # y(9) down to y(4) lie above y_q = 2500 and y(3) = 2400 at m - 7 is not
    # searched, so s = 9, pos = 2624 gives p = 2624 - 256 x 10 = 64 and
    # A = 8000 + floor(64 (10000 - 8000) / 256) = 8500.
    long_edge = {1: 1000, 2: 2000, 3: 2400, 4: 2800, 5: 3000, 6: 3500, 7: 4500, 8: 6000,
                 9: 8000, 10: 10000, 11: 5000, 12: 2000}
    envelope = collected_envelope(mode, long_edge, 2624)
    assert {phase for _, phase in envelope.moved} == {64}
    assert abs(envelope.moved[(0, 64)] - 8000 / 8500) < 1e-12
    assert abs(envelope.moved[(1, 64)] - 10000 / 8500) < 1e-12


# ------------------------------------------------------------------------------
# Decay tables by mode (section 5.5 procedure)
# ------------------------------------------------------------------------------
def collected_envelope(mode, y_values, position, margin=0.0):
    import calibration
    import regs

    values = {regs.BOT_BLANK: 3, regs.DECAY_MODE: mode, regs.SURF_WINDOW: 8}
    envelope = calibration.Envelope(calibration.settings_copy(values, "small"), "small", margin)
    y = lane(1024, y_values)
    green = LaneSurface(True, start=8, peak=10, position=position)
    assert envelope.add({"green": green, "nir": NONE, "green_y": y})
    return envelope


def collected_table(mode, y_values, position, margin=0.0):
    return collected_envelope(mode, y_values, position, margin).table(0)


def test_decay_table_ref():
    # s = 10, BOT_BLANK 3, y(10..15) = 10000, 5000, 4500, 1000, 800, 400,
    # margin 0, so each entry is ceil(32768 * ratio), at most 65535.
    # Blanked, over A = 10000: 1 -> 32768, 0.5 -> 16384, 0.45 -> ceil(14745.6)
    # = 14746, 0.1 -> ceil(3276.8) = 3277.
    # Past it, REF 0 over A: 0.08 -> ceil(2621.44) = 2622, 0.04 -> ceil(1310.72) = 1311.
    # REF 1 over A_r = y(13) = 1000: 0.8 -> ceil(26214.4) = 26215,
    # 0.4 -> ceil(13107.2) = 13108.
    shape = {10: 10000, 11: 5000, 12: 4500, 13: 1000, 14: 800, 15: 400}
    table = collected_table(0, shape, 2560)
    assert table[:7].tolist() == [32768, 16384, 14746, 3277, 2622, 1311, 0]
    table = collected_table(1, shape, 2560)
    assert table[:7].tolist() == [32768, 16384, 14746, 3277, 26215, 13108, 0]
    # Margin 5%: 0.5 -> ceil(17203.2) = 17204, 0.8 -> ceil(27525.12) = 27526
    table = collected_table(1, shape, 2560, margin=0.05)
    assert table[1] == 17204 and table[4] == 27526


def test_decay_table_above_one():
    # A green return that peaks after its start bin: y(10..14) = 10000, 12000,
    # 11000, 7000, 3000, BOT_BLANK 3. Ratios above 1 are kept up to
    # 65535 / 32768: 1.2 -> ceil(39321.6) = 39322, 1.1 -> ceil(36044.8) = 36045,
    # 0.7 -> ceil(22937.6) = 22938, 0.3 -> ceil(9830.4) = 9831. Margin 5%:
    # 1.26 -> ceil(41287.68) = 41288.
    shape = {10: 10000, 11: 12000, 12: 11000, 13: 7000, 14: 3000}
    table = collected_table(0, shape, 2560)
    assert table[:6].tolist() == [32768, 39322, 36045, 22938, 9831, 0]
    assert collected_table(0, shape, 2560, margin=0.05)[1] == 41288
    # Margin 5%: a ratio of 1.9 gives 1.995 -> ceil(65372.16) = 65373, which an
    # entry holds. Ratios of 1.95 (2.0475 with the margin) and 2.5 exceed
    # 65535 / 32768, so those returns are left out and the table stays 0.
    assert collected_table(0, {10: 10000, 11: 19000}, 2560, margin=0.05)[1] == 65373
    for high in (19500, 25000):
        envelope = collected_envelope(0, {10: 10000, 11: high}, 2560, margin=0.05)
        assert envelope.left_out == 1
        assert not envelope.table(0).any()


def test_decay_table_phase():
    # pos = 2432: p = -128, shape 1, 0.5, 0.45, 0.1 over A, BOT_BLANK 3.
    # Read at offset j + 0.5 and interpolated to whole offsets:
    # offset 1: 0.5 + 0.5 (1 - 0.5) = 0.75 -> 24576
    # offset 2: 0.45 + 0.5 (0.5 - 0.45) = 0.475 -> ceil(15564.8) = 15565
    # offset 3 = BOT_BLANK with p < 0 keeps 0.1 -> 3277, offset 0 keeps 32768.
    # E of p = -128 must cover ceil(32768 r(j)) = 16384, 14746, 3277:
    # E(1) = 24576 + floor(128 (15565 - 24576) / 256) = 24576 - 4506 = 20070, covered
    # E(2) = 15565 + floor(128 (3277 - 15565) / 256) = 15565 - 6144 = 9421,
    #   short by 5325, so D(2) and D(3) are raised to 20890 and 8602
    # E(3) = D(3), covered.
    # Again: E(1) = 24576 + floor(128 (20890 - 24576) / 256) = 22733,
    # E(2) = 20890 + floor(128 (8602 - 20890) / 256) = 14746, E(3) = 8602.
    # Offset 4 over A: 800 / 10000 = 0.08 -> 2622 (REF 0).
    shape = {10: 10000, 11: 5000, 12: 4500, 13: 1000, 14: 800}
    table = collected_table(2, shape, 2432)
    assert table[:6].tolist() == [32768, 24576, 20890, 8602, 2622, 0]
    # The moved table of the search covers the return: with A = 10000,
    # floor(10000 E(j) / 32768) = 6937, 4500, 2625 against y = 5000, 4500, 1000.
    import regs

    gate = 1024
    y = lane(gate, shape)
    green = LaneSurface(True, start=8, peak=10, position=2432)
    settings = BottomSettings(blank=3, factor=FACTOR, window=8, phase=True)
    result = bottom.search(y, flat_gain(gate), NOISE, settings, table, green, NONE)
    assert result.moved.tolist() == [32768, 22733, 14746, 8602]
    assert result.residual[10:14].tolist() == [0, 5000 - 6937, 0, 1000 - 2625]
    assert regs.DECAY_MODE_PHASE == 2


# ------------------------------------------------------------------------------
# Depth (section 5.6)
# ------------------------------------------------------------------------------
def test_depth_directed():
    # W = 256, sigma = 0, n = 2^22 (1.0): sin_w = 0,
    # cos_w = floor((isqrt(2^38) + 1) / 2) = floor(524289 / 2) = 262144,
    # P = floor(256 * 409316608 / 4194304) = floor(104785051648 / 4194304) = 24982,
    # depth = floor((24982 * 262144 + 2^25) / 2^26) = floor(6582304768 / 67108864) = 98.
    assert ranging.depth(256, 0, 1 << 22) == (98, 0)
    detail = ranging.depth_detail(256, 0, 1 << 22)
    assert (detail.sin_w, detail.cos_w, detail.path) == (0, 262144, 24982)

    # W = 76800 (300 samples), sigma = 16384 (30 degrees), n = 5620480 (1.34):
    # sin_w = floor((2^40 + 5620480) / 11240960) = floor(1099517248256 / 11240960)
    # = 97813 (remainder 5227776).
    # cos_w: 4 * 97813^2 = 38269531876, 2^38 - 38269531876 = 236608375068,
    # isqrt = 486424 (486424^2 = 236608307776, 486425^2 = 236609280625),
    # cos_w = floor(486425 / 2) = 243212,
    # P = floor(76800 * 409316608 / 5620480) = floor(31435515494400 / 5620480)
    # = 5593030 (remainder 2240000),
    # depth = floor((5593030 * 243212 + 2^25) / 2^26)
    # = floor(1360325566792 / 67108864) = 20270,
    # horiz = floor((5593030 * 97813 + 2^25) / 2^26)
    # = floor(547104597822 / 67108864) = 8152.
    detail = ranging.depth_detail(76800, 16384, 5620480)
    assert (detail.sin_w, detail.cos_w, detail.path) == (97813, 243212, 5593030)
    assert ranging.depth(76800, 16384, 5620480) == (20270, 8152)
    assert ranging.depth(76800, -16384, 5620480) == (20270, -8152)

    # sigma = -32768, n = 2^22: sin_w = min(262143, floor((2^41 + 2^22) / 2^23))
    # = min(262143, 262144) = 262143, 4 * 262143^2 = 274875809796,
    # 2^38 - 274875809796 = 2097148, isqrt = 1448, cos_w = floor(1449 / 2) = 724.
    # W = 256: depth = floor((24982 * 724 + 2^25) / 2^26) = floor(51641400 / 2^26) = 0,
    # horiz = -floor((24982 * 262143 + 2^25) / 2^26) = -98.
    detail = ranging.depth_detail(256, -32768, 1 << 22)
    assert (detail.sin_w, detail.cos_w) == (262143, 724)
    assert ranging.depth(256, -32768, 1 << 22) == (0, -98)

    # Rounding of sin_w: n = 2^22 gives sin_w = 8 |sigma|. With n = 3 * 2^21
    # (1.5), sigma = 1 gives floor((2^26 + 6291456) / 12582912) = 5 (5.33) and
    # sigma = 2 gives floor((2^27 + 6291456) / 12582912) = 11 (10.67 rounded up).
    assert ranging.depth_detail(256, 1, 1 << 22).sin_w == 8
    assert ranging.depth_detail(256, 1, 3 << 21).sin_w == 5
    assert ranging.depth_detail(256, 2, 3 << 21).sin_w == 11
    # cos_w rounded: sin_w = 2^17 (sigma 16384, n 2^22): 4 sin_w^2 = 2^36,
    # isqrt(2^38 - 2^36) = isqrt(206158430208) = 454046, cos_w = floor(454047 / 2)
    # = 227023; sqrt(2^36 - 2^34) = 227023.36.
    assert ranging.depth_detail(256, 16384, 1 << 22).cos_w == 227023

    # W = 2^18 - 1, n = 2^22: P = floor(262143 * 409316608 / 4194304) = 25582190,
    # depth = floor(25582190 / 256 + 1/2) = 99930, held at 65535. sigma 32767
    # gives sin_w = 262136 and a horizontal offset of about 99927, held at 32767.
    assert ranging.depth(262143, 0, 1 << 22) == (65535, 0)
    assert ranging.depth(262143, 32767, 1 << 22)[1] == 32767
    assert ranging.depth(262143, -32767, 1 << 22)[1] == -32767
    assert ranging.depth(0, 12345, 5620480) == (0, 0)

    try:
        ranging.depth(256, 0, 0)
    except ValueError:
        pass
    else:
        raise AssertionError("GROUP_INDEX 0 accepted")


def test_depth_float64():
    # Requirement: |fixed - float64| <= 2 mm over 0 to 30 degrees, n 1.33 to
    # 1.36 and depth 0 to 60 m. The float64 depth and offset take the exact
    # angle and index, which the port codes only approximate (sigma rounded to
    # Q1.15, n to Q2.22), and the water path W as the record gives it. Both
    # fields are held to the limit.
    sample_mm = 299792458000.0 / (2 * 1.536e9)
    worst = (0.0, None)
    worst_horiz = (0.0, None)
    over = 0
    checked = 0
    for angle in np.linspace(0.0, 30.0, 121) + 0.0371:
        angle = min(float(angle), 30.0)
        sin_air = math.sin(math.radians(angle))
        sigma = min(32767, int(round(sin_air * 32768)))
        for n_real in np.linspace(1.33, 1.36, 13) + 0.00071:
            n_real = min(float(n_real), 1.36)
            n_q = int(round(n_real * (1 << 22)))
            sin_water = sin_air / n_real
            cos_water = math.sqrt(1.0 - sin_water ** 2)
            w_top = int(60000 / cos_water * n_real / sample_mm * 256)
            for w_q in np.linspace(0, w_top, 151).round().astype(int):
                path = w_q / 256 * sample_mm / n_real
                for sign in (1, -1):
                    depth_mm, horiz_mm = ranging.depth(int(w_q), sign * sigma, n_q)
                    error = abs(depth_mm - path * cos_water)
                    horiz_error = abs(horiz_mm - sign * path * sin_water)
                    over += (error > 2.0) + (horiz_error > 2.0)
                    checked += 1
                    where = (round(angle, 4), round(n_real, 5), int(w_q))
                    if error > worst[0]:
                        worst = (error, where)
                    if horiz_error > worst_horiz[0]:
                        worst_horiz = (horiz_error, where)
    print(f"  {checked} points, {over} fields above 2 mm, worst depth {worst[0]:.3f} mm at"
          f" (degrees, n, W) = {worst[1]}, worst offset {worst_horiz[0]:.3f} mm at"
          f" {worst_horiz[1]}")
    assert worst[0] <= 2.0, f"depth error {worst[0]:.3f} mm above 2 mm at {worst[1]}"
    assert worst_horiz[0] <= 2.0, (f"offset error {worst_horiz[0]:.3f} mm above 2 mm at"
                                   f" {worst_horiz[1]}")


# ------------------------------------------------------------------------------
# Nav tag FIFO (section 7)
# ------------------------------------------------------------------------------
def beat(tag, sine):
    return (sine & 0xFFFF) << 16 | tag & 0xFFFF | 0xDEAD_BEEF << 32


def drive(nav, stream, cycles, match=None):
    """Beats of stream offered to nav in cycles, and the match of a sequence
    number where match gives (cycle, seq). Returns the matches by cycle and
    the cycles of the beats taken."""
    matches = {}
    taken_cycles = []
    for cycle in cycles:
        tvalid, data = stream.offer(cycle)
        match_seq = match[1] if match is not None and cycle == match[0] else None
        taken, found = nav.step(tvalid, data, match_seq=match_seq)
        if taken:
            stream.accept(cycle)
            taken_cycles.append(cycle)
        if found:
            matches[cycle] = found
    return matches, taken_cycles


def test_nav_match():
    nav = ranging.NavMatcher()
    for tag, sine in ((5, 100), (6, 200), (7, 300)):
        taken, _ = nav.step(True, beat(tag, sine))
        assert taken
    # Shot 6: tag 5 is earlier and dropped, tag 6 is taken with sine 200.
    _, match = nav.step(False, 0, match_seq=6)
    assert not match.stale and match.sine == 200 and len(match.dropped) == 1
    assert [b & 0xFFFF for b in nav.fifo] == [7]
    # Shot 8: tag 7 dropped, FIFO empty: stale with the latest sine 200.
    _, match = nav.step(False, 0, match_seq=8)
    assert match.stale and match.sine == 200 and not nav.fifo
    # Shot 9 with tag 10 at the head: (9 - 10) mod 2^16 = 65535 is not earlier,
    # so the beat stays and the shot is stale.
    nav.step(True, beat(10, -300))
    _, match = nav.step(False, 0, match_seq=9)
    assert match.stale and match.sine == 200 and len(nav.fifo) == 1
    # Shot 10 takes it; the negative sine comes back signed.
    _, match = nav.step(False, 0, match_seq=10)
    assert not match.stale and match.sine == -300 and nav.latest == -300


def test_nav_wrap_and_window():
    nav = ranging.NavMatcher()
    for tag in (0xFFFE, 0xFFFF, 0x0000, 0x0001):
        nav.step(True, beat(tag, tag & 0x7FFF))
    # Shot 0x10001 has tag 1: differences 3, 2, 1 drop three beats, then equal.
    _, match = nav.step(False, 0, match_seq=0x10001)
    assert not match.stale and len(match.dropped) == 3 and match.sine == 1

    # Difference 32767 is earlier (dropped), 32768 is not (kept, stale).
    nav = ranging.NavMatcher()
    nav.step(True, beat(0, 11))
    _, match = nav.step(False, 0, match_seq=32767)
    assert match.stale and len(match.dropped) == 1 and not nav.fifo
    nav.step(True, beat(0, 11))
    _, match = nav.step(False, 0, match_seq=32768)
    assert match.stale and not match.dropped and len(nav.fifo) == 1
    assert match.sine == 0  # nothing matched since reset


def test_nav_timing():
    # Gate ends in E = 100, match in 102. A beat taken in 101 counts.
    nav = ranging.NavMatcher()
    stream = ranging.NavStream([(101, beat(3, 77))])
    results, _ = drive(nav, stream, range(95, 106), (102, 3))
    assert stream.taken == [(101, 101, beat(3, 77))]
    assert not results[102].stale and results[102].sine == 77

    # A beat offered in E + 2 comes too late: the shot is stale, the beat stays.
    nav = ranging.NavMatcher()
    stream = ranging.NavStream([(102, beat(3, 77))])
    results, _ = drive(nav, stream, range(95, 106), (102, 3))
    assert results[102].stale and results[102].sine == 0
    assert [b & 0xFFFF for b in nav.fifo] == [3]

    # One beat a cycle: three beats offered in cycle 0 are taken in 0, 1 and 2.
    nav = ranging.NavMatcher()
    stream = ranging.NavStream([(0, beat(1, 1)), (0, beat(2, 2)), (0, beat(3, 3))])
    drive(nav, stream, range(5))
    assert [entry[1] for entry in stream.taken] == [0, 1, 2]


def test_nav_full_and_flush():
    nav = ranging.NavMatcher()
    stream = ranging.NavStream([(0, beat(tag, tag)) for tag in range(20)])
    # Shot 0 is matched in cycle 17, which frees one place.
    _, taken_cycles = drive(nav, stream, range(20), (17, 0))
    # 16 beats in 0..15; full in 16 and 17 (room before the pop), taken again in 18.
    assert taken_cycles == list(range(16)) + [18]
    assert len(nav.fifo) == 16 and not nav.tready

    # Flush empties the FIFO, a beat in the flush cycle goes with it, and the
    # latest sine stays.
    assert nav.latest == 0
    _, match = nav.step(False, 0, match_seq=1)
    assert match.sine == 1 and nav.latest == 1
    taken, _ = nav.step(True, beat(40, 9), flush=True)
    assert taken and not nav.fifo and nav.latest == 1
    nav.reset()
    assert not nav.fifo and nav.latest == 0 and nav.tready


# ------------------------------------------------------------------------------
# Gate tracker (section 5.7)
# ------------------------------------------------------------------------------
def test_tracker():
    tracker = ranging.Tracker()
    assert tracker.value is None and tracker.source(True, 256) == 256
    target = 256 * 40
    # p = 12830: e = floor(2590 / 256) = 10, value 1000 + 10.
    assert tracker.final_record(True, 12830, 1000, target, 64, 8) == 1010
    assert tracker.source(True, 256) == 1010 and tracker.source(False, 256) == 256
    # p = target - 1: e = floor(-1 / 256) = -1.
    assert tracker.final_record(True, target - 1, 1000, target, 64, 8) == 999
    # e = 100 held at 64; e = -40 held at -16.
    assert tracker.final_record(True, target + 25600, 1000, target, 64, 8) == 1064
    assert tracker.final_record(True, 0, 1000, target, 16, 8) == 984
    # Value held at 0 and 65535.
    assert tracker.final_record(True, 0, 10, target, 64, 8) == 0
    assert tracker.final_record(True, target + 2560, 65530, target, 64, 8) == 65535
    # Target above 2^16 samples (20-bit Q12.8): p = 0, target 0xFFFFF, e = -4096 held at -64.
    assert tracker.final_record(True, 0, 5000, 0xFFFFF, 64, 8) == 4936

    # Misses: TRACK_HOLD 3 drops the value at the third miss in a row, and a
    # surface clears the count.
    tracker = ranging.Tracker()
    tracker.final_record(True, target, 500, target, 64, 3)
    tracker.final_record(False, 0, 0, target, 64, 3)
    tracker.final_record(False, 0, 0, target, 64, 3)
    assert tracker.value == 500
    tracker.final_record(True, target + 256, 500, target, 64, 3)
    assert tracker.value == 501 and tracker.misses == 0
    tracker.final_record(False, 0, 0, target, 64, 3)
    tracker.final_record(False, 0, 0, target, 64, 3)
    assert tracker.value == 501
    tracker.final_record(False, 0, 0, target, 64, 3)
    assert tracker.value is None and tracker.source(True, 256) == 256

    # TRACK_HOLD 0 and 1 both drop at the first miss.
    for hold in (0, 1):
        tracker = ranging.Tracker()
        tracker.final_record(True, target, 700, target, 64, hold)
        tracker.final_record(False, 0, 0, target, 64, hold)
        assert tracker.value is None

    tracker = ranging.Tracker()
    tracker.final_record(True, target, 700, target, 64, 8)
    tracker.reset()
    assert tracker.value is None and tracker.misses == 0


# ------------------------------------------------------------------------------
# Bottom to depth
# ------------------------------------------------------------------------------
def test_bottom_to_depth():
    # The DR-9 gate gives water_path 12998. With sigma 0 and n 2^22:
    # P = floor(12998 * 409316608 / 4194304) = floor(5320297270784 / 4194304) = 1268457,
    # depth = floor((1268457 * 262144 + 2^25) / 2^26) = floor(1268457 / 256 + 1/2) = 4955.
    assert ranging.depth(12998, 0, 1 << 22) == (4955, 0)


# Failing checks that stay in, with the reason. A listed check that passes is
# reported, so that the list is kept true.
KNOWN_ISSUES = {}


def main():
    return directed.run_tests(globals(), KNOWN_ISSUES)


if __name__ == "__main__":
    sys.exit(main())
