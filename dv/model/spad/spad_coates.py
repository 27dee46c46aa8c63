# ==============================================================================
# spad_coates.py : pile-up correction, fixed point and float64
# ==============================================================================
"""Coates pile-up correction of one beam's raw histogram.

``correct_beam`` is the integer arithmetic of the interface specification,
section 5 (table T, L(x), D and the rounding to UQ16.16), and
``coates_float`` is the same estimate in float64 from the same raw counts.
Counts are indexed by stored bin, guard bins first.
"""

import math

import numpy as np

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------
MODE_RAW = 0
MODE_DEAD = 1
MODE_FIRST = 2

COUNT_MAX = 0xFFFF
CORR_SATURATED = 0xFFFF_FFFF
LOG_FRAC = 24
LN2_Q24 = 11_629_080
LOG_TABLE = [math.floor(2.0**LOG_FRAC * math.log2(1.0 + m / 256.0) + 0.5) for m in range(257)]

assert LN2_Q24 == math.floor(2.0**LOG_FRAC * math.log(2.0) + 0.5)


def guard_bins(mode, dead_bins):
    """Guard bins ahead of output bin 0: DEAD_BINS rounded up to a word."""
    return ((dead_bins + 3) & ~3) if mode == MODE_DEAD else 0


# ------------------------------------------------------------------------------
# Fixed point
# ------------------------------------------------------------------------------
def log2_q24(x):
    """L(x): log2 of an integer 1 <= x < 4096 in Q4.24."""
    if not 1 <= x < 4096:
        raise ValueError(f"L(x) is defined for 1 <= x < 4096, not {x}")
    exponent = x.bit_length() - 1
    fraction = (x << (11 - exponent)) & 0x7FF
    index = fraction >> 3
    step = fraction & 7
    low = LOG_TABLE[index]
    high = LOG_TABLE[index + 1]
    return (exponent << LOG_FRAC) + low + (((high - low) * step) >> 3)


def corrected_value(twice_armed, count, shots):
    """Output word of one bin from 2A, h and N (correction modes)."""
    if twice_armed <= 0:
        return 0
    if 2 * count >= twice_armed:
        return CORR_SATURATED
    difference = log2_q24(twice_armed) - log2_q24(twice_armed - 2 * count)
    return (difference * LN2_Q24 * shots + (1 << 31)) >> 32


def twice_armed(counts, mode, dead_bins, shots, pregate, guard):
    """2A of every output bin, as Python ints."""
    counts = [int(c) for c in counts]
    outputs = len(counts) - guard
    result = []
    if mode == MODE_DEAD:
        prefix = [0]
        for c in counts:
            prefix.append(prefix[-1] + c)
        for j in range(outputs):
            i = j + guard
            half = counts[i - dead_bins]
            whole = prefix[i] - prefix[i - dead_bins + 1]
            result.append(2 * shots - half - 2 * whole)
    else:
        running = 0
        for j in range(outputs):
            result.append(2 * shots - 2 * pregate - 2 * running)
            running += counts[j]
    return result


def correct_beam(counts, mode, dead_bins, shots, pregate):
    """Output words and bin classes of one beam.

    counts holds the stored bins (guard first). Returns the list of 32-bit
    output words and a dict with no_info, saturated, negative and full.
    """
    guard = guard_bins(mode, dead_bins)
    output_counts = [int(c) for c in counts[guard:]]
    classes = {"no_info": 0, "saturated": 0, "negative": 0,
               "full": sum(1 for c in output_counts if c == COUNT_MAX)}
    if mode == MODE_RAW:
        return [c << 16 for c in output_counts], classes
    values = []
    for count, armed in zip(output_counts,
                            twice_armed(counts, mode, dead_bins, shots, pregate, guard)):
        if armed <= 0:
            classes["no_info"] += 1
            if armed < 0:
                classes["negative"] += 1
        elif 2 * count >= armed:
            classes["saturated"] += 1
        values.append(corrected_value(armed, count, shots))
    return values, classes


# ------------------------------------------------------------------------------
# float64 reference
# ------------------------------------------------------------------------------
def coates_float(counts, mode, dead_bins, shots, pregate):
    """float64 A and N lambda of every output bin (NaN where A <= h)."""
    guard = guard_bins(mode, dead_bins)
    armed = np.array(twice_armed(counts, mode, dead_bins, shots, pregate, guard),
                     dtype=np.float64) / 2.0
    h = np.asarray(counts[guard:], dtype=np.float64)
    estimate = np.full(h.shape, np.nan)
    usable = armed > h
    estimate[usable] = shots * (np.log(armed[usable]) - np.log(armed[usable] - h[usable]))
    return armed, estimate


def tolerance_errors(values, counts, mode, dead_bins, shots, pregate):
    """Bins whose fixed-point value misses float64 by more than the tolerance.

    The tolerance is 0.1% or 1/64 count, whichever is larger, for every bin
    with A > h. Returns a list of (bin, fixed, float) tuples.
    """
    if mode == MODE_RAW:
        return []
    armed, estimate = coates_float(counts, mode, dead_bins, shots, pregate)
    errors = []
    for j, value in enumerate(values):
        if not armed[j] > counts[j + guard_bins(mode, dead_bins)]:
            continue
        fixed = value / 65536.0
        limit = max(1e-3 * estimate[j], 1.0 / 64.0)
        if abs(fixed - estimate[j]) > limit:
            errors.append((j, fixed, float(estimate[j])))
    return errors
