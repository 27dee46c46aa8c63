# ==============================================================================
# dsp.py : accumulation, gain, matched filter and surface
# ==============================================================================
"""Processing arithmetic of the reference model (interface specification,
sections 5.1 to 5.4), vectorized over the bins of one gate.
"""

import math
from dataclasses import dataclass

import numpy as np

import readings

LIMIT_20 = (1 << 20) - 1
LIMIT_24 = (1 << 24) - 1
AMP_LIMIT = 0xFFFF
WIDTH_LIMIT = 63
TABLE_LAST = 1023


# ------------------------------------------------------------------------------
# Fixed-point helpers
# ------------------------------------------------------------------------------
def rshr(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def root_gain(count):
    """R(n) = round(32768 / sqrt(n)), half up, and R(0) = 0."""
    if count == 0:
        return 0
    # Largest r with (r - 1/2) sqrt(n) <= 32768, in integers
    estimate = int(32768 / math.sqrt(count)) + 2
    while (2 * estimate - 1) ** 2 * count > 4 * 32768 ** 2:
        estimate -= 1
    return estimate


# ------------------------------------------------------------------------------
# Accumulator (section 5.1)
# ------------------------------------------------------------------------------
SUM_LOW = -(1 << 19)
SUM_HIGH = (1 << 19) - 1


@dataclass
class Streamed:
    samples: np.ndarray
    clip: np.ndarray
    noise: np.ndarray
    count: int
    fraction: int
    saturated: bool
    final: bool


class Accumulator:
    """Sums of one sequence per channel and bin."""

    def __init__(self, channels, gate):
        self.sums = np.zeros((channels, gate), dtype=np.int64)
        self.clip = np.zeros((channels, gate), dtype=bool)
        self.noise = np.zeros(channels, dtype=np.int64)
        self.count = 0
        self.fractions = 0
        self.saturated = False

    def shot(self, k, shots, deferred, samples, clip, noise, fraction):
        contributes = not deferred or (shots == 1 and readings.N1_IS_SINGLE_SHOT)
        written = contributes or (k == 0 and not readings.DEFERRED_FIRST_WRITES_ZERO)
        added = samples if written else np.zeros_like(samples)
        if k == 0:
            total = added.astype(np.int64)
            self.clip[:] = False
            self.noise[:] = 0
            self.count = 0
            self.fractions = 0
            self.saturated = False
        else:
            total = self.sums + added
        held = np.clip(total, SUM_LOW, SUM_HIGH)
        self.saturated |= bool((held != total).any())
        if contributes:
            self.clip |= clip
            self.noise = np.minimum(self.noise + noise, (1 << 22) - 1)
            self.count += 1
            self.fractions += fraction
        if k < shots - 1:
            self.sums = held
            return Streamed(samples, clip, noise, 1, fraction, False, False)
        average = self.fractions // self.count if self.count else 0
        return Streamed(held, self.clip.copy(), self.noise.copy(), self.count,
                        average, self.saturated, True)


# ------------------------------------------------------------------------------
# Channel combination and gain (section 5.2)
# ------------------------------------------------------------------------------
def gain_curve(table, step, gate):
    bins = np.arange(gate)
    index = bins >> step
    rest = bins - (index << step)
    first = table[np.minimum(index, TABLE_LAST)]
    second = table[np.minimum(index + 1, TABLE_LAST)]
    return first + (((second - first) * rest) >> step)


def table_entries_used(step, gate):
    top = min(((gate - 1) >> step) + 1, TABLE_LAST)
    return np.arange(top + 1)


def combine(samples, clip, noise, count, settings, figures, table):
    enable = settings.ch_enable
    weights = settings.weights
    shift = settings.combine_shift
    green = [c for c in figures.green if enable[c]]
    nir = figures.nir

    green_sum = np.zeros(figures.gate, dtype=np.int64)
    green_clip = np.zeros(figures.gate, dtype=bool)
    green_noise = 0
    for channel in green:
        green_sum += weights[channel] * samples[channel]
        green_clip |= clip[channel]
        green_noise += weights[channel] * int(noise[channel])
    green_c = sat(rshr(green_sum, shift), 18)

    if enable[nir]:
        nir_c = sat(rshr(weights[nir] * samples[nir].astype(np.int64), shift), 18)
        nir_clip = clip[nir].copy()
        nir_noise = weights[nir] * int(noise[nir])
    else:
        nir_c = np.zeros(figures.gate, dtype=np.int64)
        nir_clip = np.zeros(figures.gate, dtype=bool)
        nir_noise = 0

    gain = gain_curve(table, settings.gain_step, figures.gate)
    green_lane = sat(rshr(green_c * gain, 12), 18)
    nir_lane = sat(rshr(nir_c * settings.nir_gain, 12), 18)

    root = root_gain(count)
    lane_noise = [min(LIMIT_20, (total * root) >> (15 + shift))
                  for total in (green_noise, nir_noise)]
    return (green_lane, nir_lane), (green_clip, nir_clip), lane_noise, gain


# ------------------------------------------------------------------------------
# Matched filter (section 5.3)
# ------------------------------------------------------------------------------
def matched_filter(lane, coefficients, shift):
    padded = np.concatenate([np.zeros(11, dtype=np.int64), lane.astype(np.int64),
                             np.zeros(12, dtype=np.int64)])
    taps = np.asarray(coefficients, dtype=np.int64)
    total = np.correlate(padded, taps, mode="valid")
    return sat(rshr(total, shift), 24)


# ------------------------------------------------------------------------------
# Surface (section 5.4)
# ------------------------------------------------------------------------------
# Filter support of output bin b: input bins b - 11 to b + 12 (section 5.3)
FILTER_LEAD = 11
FILTER_LAG = 12


@dataclass(frozen=True)
class Fit:
    """Fraction rule of a lane: tail correction c = floor(weight t / 256),
    with t = y(m + lead), and the fraction limit."""
    limit: int = 128
    tail_lead: int = None
    tail_weight: int = 0


NIR_FIT = Fit()
# GREEN_TAIL reset values: weight 80 (5/16) and distance 8
GREEN_FIT = Fit(limit=255, tail_lead=8, tail_weight=80)


def green_fit(weight, distance):
    """Green fraction rule of a GREEN_TAIL setting (section 5.4)."""
    return Fit(limit=255, tail_lead=distance, tail_weight=weight)


def fit_bins(peak, fit):
    bins = [peak - 1, peak, peak + 1]
    if fit.tail_lead is not None:
        bins.append(peak + fit.tail_lead)
    return bins


def fit_at_edge(peak, gate, fit):
    """A bin read by the fit is filtered from input outside the gate."""
    return any(b - FILTER_LEAD < 0 or b + FILTER_LAG > gate - 1 for b in fit_bins(peak, fit))


def fraction(filtered, peak, fit):
    gate = len(filtered)
    if not 0 < peak < gate - 1:
        return 0
    a = int(filtered[peak - 1])
    p = int(filtered[peak])
    q = int(filtered[peak + 1])
    correction = 0
    if fit.tail_lead is not None and peak + fit.tail_lead <= gate - 1:
        correction = (fit.tail_weight * int(filtered[peak + fit.tail_lead])) >> 8
    numerator = q - a - correction
    denominator = 2 * (2 * p - a - q)
    if denominator <= 0:
        return 0
    magnitude = min(fit.limit, (256 * abs(numerator)) // denominator)
    return magnitude if numerator >= 0 else -magnitude


@dataclass
class Surface:
    found: bool
    start: int = 0
    peak: int = 0
    fraction: int = 0
    position: int = 0
    width: int = 0
    amplitude: int = 0
    clipped: bool = False
    edge: bool = False


def thresholds(settings, lane_noise, gain):
    green_factor, nir_factor = settings.surf_factor
    green = ((lane_noise[0] * gain) >> 12) * green_factor >> 12
    nir = ((lane_noise[1] * settings.nir_gain) >> 12) * nir_factor >> 12
    return green, nir


def surface(filtered, threshold, clip, window, offset, fit=NIR_FIT):
    gate = len(filtered)
    above = filtered > threshold
    hits = np.flatnonzero(above)
    if hits.size == 0:
        return Surface(False)
    start = int(hits[0])
    end = min(start + window - 1, gate - 1)
    peak = start + int(np.argmax(filtered[start:end + 1]))

    fitted = fraction(filtered, peak, fit)
    position = min(max(256 * peak + fitted + offset, 0), LIMIT_20)

    below = np.flatnonzero(~above[start:])
    width = int(below[0]) if below.size else gate - start
    return Surface(
        found=True,
        start=start,
        peak=peak,
        fraction=fitted,
        position=position,
        width=min(width, WIDTH_LIMIT),
        amplitude=int(filtered[peak]),
        clipped=bool(clip[start:end + 1].any()),
        edge=start == 0 or fit_at_edge(peak, gate, fit),
    )


def process(samples, clip, noise, count, settings, figures, table):
    """Lane surfaces of one streamed gate. Returns a dict for the trace."""
    lanes, lane_clip, lane_noise, gain = combine(
        samples, clip, noise, count, settings, figures, table)
    green_shift, nir_shift = settings.filt_shift
    green_y = matched_filter(lanes[0], settings.coef_green, green_shift)
    nir_y = matched_filter(lanes[1], settings.coef_nir, nir_shift)
    green_thr, nir_thr = thresholds(settings, lane_noise, gain)
    green_offset, nir_offset = settings.lane_offset
    window = settings.surf_window
    green = surface(green_y, green_thr, lane_clip[0], window, green_offset,
                    green_fit(*settings.green_tail))
    nir = surface(nir_y, np.full(figures.gate, nir_thr), lane_clip[1], window, nir_offset,
                  NIR_FIT)
    return {
        "lane_noise": lane_noise,
        "thr_nir": int(nir_thr),
        "thr_green_range": (int(green_thr.min()), int(green_thr.max())),
        "green": green,
        "nir": nir,
        "green_y": green_y,
        "nir_y": nir_y,
        "green_thr": green_thr,
    }
