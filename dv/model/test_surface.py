#!/usr/bin/env python3
# ==============================================================================
# test_surface.py : directed checks of the surface fit
# ==============================================================================
"""Directed checks of the surface fraction and edge rule in dsp.py.

Every expected value below was worked out by hand from the interface
specification (section 5.4); the working is in the comments.
Run with ``python3 dv/model/test_surface.py``.
"""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import directed  # noqa: E402
import dsp  # noqa: E402
import regs  # noqa: E402
from dsp import GREEN_FIT, NIR_FIT  # noqa: E402

GATE = 64


def lane(values, gate=GATE):
    return directed.lane(gate, values)


# ------------------------------------------------------------------------------
# Fraction
# ------------------------------------------------------------------------------
def test_tail_correction():
    # GREEN_TAIL at reset: weight 80 (5/16), distance 8.
    # a = 600, p = 1000, q = 800, t = y(38) = 160: c = floor(80 * 160 / 256) = 50.
    # den = 2 (2000 - 1400) = 1200. Green num = 800 - 600 - 50 = 150, frac =
    # floor(38400 / 1200) = 32. NIR num = 200, frac = floor(51200 / 1200) = 42.
    y = lane({29: 600, 30: 1000, 31: 800, 38: 160})
    assert dsp.fraction(y, 30, GREEN_FIT) == 32
    assert dsp.fraction(y, 30, NIR_FIT) == 42

    # t = -1: c = floor(-80 / 256) = -1, num = 200 + 1 = 201, frac = floor(51456 / 1200) = 42.
    # t = -17: c = floor(-1360 / 256) = -6, num = 206, frac = floor(52736 / 1200) = 43.
    y = lane({29: 600, 30: 1000, 31: 800, 38: -1})
    assert dsp.fraction(y, 30, GREEN_FIT) == 42
    y[38] = -17
    assert dsp.fraction(y, 30, GREEN_FIT) == 43

    # Negative fraction: a = 800, q = 600, t = 160: num = -200 - 50 = -250,
    # frac = -floor(64000 / 1200) = -53.
    y = lane({29: 800, 30: 1000, 31: 600, 38: 160})
    assert dsp.fraction(y, 30, GREEN_FIT) == -53


def test_tail_setting():
    # Weight 100, distance 11: t = y(41) = 160, c = floor(16000 / 256) = 62,
    # num = 800 - 600 - 62 = 138, frac = floor(35328 / 1200) = 29. The level
    # at m + 8 is not read.
    fit = dsp.green_fit(100, 11)
    y = lane({29: 600, 30: 1000, 31: 800, 38: 5000, 41: 160})
    assert dsp.fraction(y, 30, fit) == 29
    # Weight 255, distance 1: t = q = 800, c = floor(204000 / 256) = 796,
    # num = 200 - 796 = -596, frac = -min(255, floor(152576 / 1200)) = -127.
    assert dsp.fraction(y, 30, dsp.green_fit(255, 1)) == -127
    # Distance 0 reads the peak: c = floor(80 * 1000 / 256) = 312, num = -112,
    # frac = -floor(28672 / 1200) = -23.
    assert dsp.fraction(y, 30, dsp.green_fit(80, 0)) == -23
    # The reset values of GREEN_TAIL give the fixed rule
    copy = regs.default_copy(regs.FIGURES["small"])
    assert dsp.green_fit(*regs.Settings(copy, regs.FIGURES["small"]).green_tail) == GREEN_FIT


def test_limits():
    # a = 0, p = q = 100, t = -64: c = -20, num = 120, den = 200, floor(30720 /
    # 200) = 153, under the green limit 255. The NIR lane has num = 100 and
    # floor(25600 / 200) = 128, its limit.
    y = lane({30: 100, 31: 100, 38: -64})
    assert dsp.fraction(y, 30, GREEN_FIT) == 153
    assert dsp.fraction(y, 30, NIR_FIT) == 128

    # t = -400: c = -125, num = 225, floor(57600 / 200) = 288, held at 255.
    y[38] = -400
    assert dsp.fraction(y, 30, GREEN_FIT) == 255

    # den <= 0: a = 100, p = 100, q = 100 gives den = 0, fraction 0.
    y = lane({29: 100, 30: 100, 31: 100, 38: 500})
    assert dsp.fraction(y, 30, GREEN_FIT) == 0


def test_tail_outside_gate():
    # m = 56, m + 8 = 64 > S - 1: t = 0, so the green num is q - a = 200 and
    # the fraction is floor(51200 / 1200) = 42, as in the NIR lane.
    y = lane({55: 600, 56: 1000, 57: 800})
    assert dsp.fraction(y, 56, GREEN_FIT) == 42
    # m + 8 = 63 = S - 1 is read: t = 160, frac 32.
    y = lane({54: 600, 55: 1000, 56: 800, 63: 160})
    assert dsp.fraction(y, 55, GREEN_FIT) == 32
    # No fit at the gate's ends.
    y = lane({0: 1000, 1: 500, 63: 1000, 62: 500})
    assert dsp.fraction(y, 0, GREEN_FIT) == 0
    assert dsp.fraction(y, 63, NIR_FIT) == 0


# ------------------------------------------------------------------------------
# Edge
# ------------------------------------------------------------------------------
def test_edge_bins():
    # Bin b is filtered from input bins b - 11 to b + 12. Both lanes read m - 1,
    # so m < 12 is at the edge. The NIR lane reads m + 1: edge for m > S - 14
    # = 50. The green lane reads m + 8: edge for m > S - 21 = 43.
    for m, nir, green in ((11, True, True), (12, False, False), (43, False, False),
                          (44, False, True), (50, False, True), (51, True, True),
                          (63, True, True)):
        assert dsp.fit_at_edge(m, GATE, NIR_FIT) == nir, (m, "nir")
        assert dsp.fit_at_edge(m, GATE, GREEN_FIT) == green, (m, "green")
    # Distance 12: m + 12 > S - 13 for m > 39. Distance 0 and 1 read no bin
    # past m + 1, so the NIR limit holds.
    for m, green in ((39, False), (40, True)):
        assert dsp.fit_at_edge(m, GATE, dsp.green_fit(80, 12)) == green, (m, 12)
    for distance in (0, 1):
        for m, green in ((50, False), (51, True)):
            assert dsp.fit_at_edge(m, GATE, dsp.green_fit(80, distance)) == green, (m, distance)


def test_surface_edge_flag():
    # A return crossing the threshold of 100 at b0 = 40 and peaking at m = 44,
    # window 8: the green lane is at the edge, the NIR lane is not.
    y = lane({40: 150, 41: 300, 42: 600, 43: 900, 44: 1000, 45: 700, 46: 300})
    threshold = np.full(GATE, 100, dtype=np.int64)
    clip = np.zeros(GATE, dtype=bool)
    green = dsp.surface(y, threshold, clip, 8, 128, GREEN_FIT)
    nir = dsp.surface(y, threshold, clip, 8, 128, NIR_FIT)
    assert green.start == nir.start == 40 and green.peak == nir.peak == 44
    assert green.edge and not nir.edge
    # a = 900, p = 1000, q = 700, t = y(52) = 0: num = -200, den = 2 (2000 -
    # 1600) = 800, frac = -64 in both lanes. pos = 11264 - 64 + 128 = 11328.
    assert green.fraction == nir.fraction == -64 and green.position == 11328
    # The crossing at bin 0 is at the edge whatever the peak.
    y = lane({0: 150, 1: 300, 20: 1000})
    start = dsp.surface(y, threshold, clip, 32, 0, NIR_FIT)
    assert start.start == 0 and start.peak == 20 and start.edge


def main():
    return directed.run_tests(globals())


if __name__ == "__main__":
    sys.exit(main())
