# ==============================================================================
# capture.py : T0 search, gate placement, baseline and gate samples
# ==============================================================================
"""Capture arithmetic of the reference model (interface specification,
sections 4.2 to 4.4). The functions are pure and work on whole arrays; the
cycle loop in ``slr_model`` decides when they are called.
"""

import numpy as np

from readings import T0_BEFORE_START

WINDOW = 64
SPACING = 128
BASELINE_LEAD = 8
TRACKER_LATENCY = 100
DELAY_LIMIT = 0xFFFF


# ------------------------------------------------------------------------------
# T0 search
# ------------------------------------------------------------------------------
def t0_crossing(t0_samples, first_cycle, last_cycle, threshold):
    """First crossing in bus cycles first_cycle..last_cycle.

    Returns (sample, fraction) or None. t0_samples holds 4 samples per cycle,
    0 where t0_valid was low.
    """
    first = 4 * first_cycle
    last = min(4 * last_cycle + 3, len(t0_samples) - 1)
    if last < first:
        return None
    values = t0_samples[first:last + 1].astype(np.int64)
    before = np.empty_like(values)
    before[1:] = values[:-1]
    before[0] = t0_samples[first - 1] if first > 0 else T0_BEFORE_START
    hits = np.flatnonzero((values >= threshold) & (before < threshold))
    if hits.size == 0:
        return None
    index = int(hits[0])
    value = int(values[index])
    previous = int(before[index])
    fraction = (256 * (value - threshold)) // (value - previous)
    return first + index, fraction


# ------------------------------------------------------------------------------
# Placement
# ------------------------------------------------------------------------------
def clamp(value, low, high):
    if value < low:
        return low
    if value > high:
        return high
    return value


def place(t0_sample, delay, binding, previous_last):
    """Deferral d and first gate sample for nominal first sample t0 + delay.

    previous_last is the previous gate's last bus cycle, or None.
    """
    nominal = t0_sample + delay
    nominal_cycle = nominal // 4
    deferral = max(0, binding + BASELINE_LEAD + WINDOW // 4 - nominal_cycle)
    if previous_last is not None:
        deferral = max(deferral, previous_last + SPACING - nominal_cycle)
    return deferral, nominal + 4 * deferral


# ------------------------------------------------------------------------------
# Baseline, noise and gate samples
# ------------------------------------------------------------------------------
def baseline_and_noise(window):
    """window: [channels, 64] samples, 0 where invalid."""
    window = window.astype(np.int64)
    baseline = (window.sum(axis=1) + 32) // 64
    noise = np.abs(np.diff(window, axis=1)).sum(axis=1) // 4
    return baseline, noise


def gate_samples(samples, valid, first, gate, baseline):
    """Baseline-subtracted gate, 0 where invalid. samples, valid: [channels, n]."""
    raw = samples[:, first:first + gate].astype(np.int64)
    ok = valid[:, first:first + gate]
    return np.where(ok, raw - baseline[:, None], 0)
