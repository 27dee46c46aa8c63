# ==============================================================================
# calibration.py : decay tables matched to noise-free returns
# ==============================================================================
"""Decay tables for the case generator (interface specification, section
5.5).

The decay table describes what follows the start bin of a return that has no
bottom: the tail of the filtered surface pulse and the volume backscatter.
``envelope()`` passes noise-free versions of the scenario's waves through the
model's own arithmetic at several positions and sub-bin phases, and keeps, for
every offset from the start bin, the largest ratio y(s + j) / y(s).
``entries()`` turns it into table entries whose interpolation never falls
below the envelope, so that a return without a bottom leaves no residual above
zero from its shape alone.
"""

import dataclasses

import numpy as np

import bottom
import dsp
import regs
import waveforms
from regs import FIGURES, Settings
from stimulus import return_shape

ENTRY_LIMIT = 0xFFFF
UNIT = 65536
PHASES = 8
# Channel noise estimate (Q12.4) of the baseline window for the waves' noise
# of 4 counts: 63 differences of mean 4.51 over 4
NOISE_ESTIMATE = 71
# Ratios below this are left at 0
RATIO_FLOOR = 1e-4


# Green lane offset: sub-bin phases of the lone pulse, its peak in lane counts
# and the bins around it
OFFSET_PHASES = 64
OFFSET_AMPLITUDE = 1000.0
OFFSET_SPAN = 96


def green_offset(coefficients, shift, sigma, phases=OFFSET_PHASES, fit=dsp.GREEN_FIT):
    """Q8.8 green LANE_OFFSET of a lane without delay (section 5.4): the mean
    of 256 c - (256 m + frac) over sub-bin phases of a noise-free Gaussian of
    sigma at c, through the matched filter and the green fraction of fit."""
    coefficients = [c - 4096 if c & 0x800 else c for c in (int(c) & 0xFFF for c in coefficients)]
    bins = np.arange(OFFSET_SPAN, dtype=np.float64)
    total = 0.0
    for phase in range(phases):
        centre = OFFSET_SPAN / 2 + phase / phases
        lane = np.rint(OFFSET_AMPLITUDE * np.exp(-0.5 * ((bins - centre) / sigma) ** 2))
        filtered = dsp.matched_filter(lane.astype(np.int64), coefficients, shift)
        peak = int(np.argmax(filtered))
        fitted = dsp.fraction(filtered, peak, fit)
        total += 256.0 * centre - (256 * peak + fitted)
    return int(round(total / phases))


# Green tail setting: sub-bin phases, backscatter over the surface level and
# its 1/e lengths (samples), and clip levels as fractions of the peak, of the
# noise-free returns it is fitted to. Distances and weights searched.
TAIL_PHASES = 16
TAIL_VOLUMES = (0.0, 0.1, 0.2, 0.3)
TAIL_DECAYS = (20.0, 40.0, 60.0)
TAIL_CLIPS = (None, 1 / 1.1, 1 / 1.5, 1 / 2.0)
TAIL_DISTANCES = range(4, 21)
TAIL_WEIGHTS = range(0, 256)


def green_tail(coefficients, shift, sigma):
    """GREEN_TAIL weight (Q0.8) and distance for a pulse of sigma (section 5.4).

    Noise-free green returns of the pulse, with and without volume backscatter
    and clipped and unclipped, are passed through the matched filter at several
    sub-bin phases. For every distance and weight the position error of the
    green fit, less its mean over the lone unclipped pulses (which the lane
    offset absorbs), is taken over all returns, and the pair with the smallest
    RMS error is chosen. Returns (weight, distance, RMS error in bins).
    """
    coefficients = [c - 4096 if c & 0x800 else c for c in (int(c) & 0xFFF for c in coefficients)]
    bins = np.arange(OFFSET_SPAN + 32, dtype=np.float64)
    times = bins
    rows = []
    for clip in TAIL_CLIPS:
        for volume in TAIL_VOLUMES:
            for decay in (TAIL_DECAYS if volume else TAIL_DECAYS[:1]):
                for phase in range(TAIL_PHASES):
                    centre = OFFSET_SPAN / 2 + phase / TAIL_PHASES
                    shape = np.exp(-0.5 * ((times - centre) / sigma) ** 2)
                    if volume:
                        shape = shape + volume * waveforms.backscatter(times, centre, sigma, decay)
                    if clip is not None:
                        shape = np.minimum(shape, clip)
                    lane = np.rint(OFFSET_AMPLITUDE * shape).astype(np.int64)
                    filtered = dsp.matched_filter(lane, coefficients, shift)
                    peak = int(np.argmax(filtered))
                    lone = clip is None and not volume
                    rows.append((filtered, peak, centre, lone))
    best = None
    for distance in TAIL_DISTANCES:
        for weight in TAIL_WEIGHTS:
            fit = dsp.green_fit(weight, distance)
            errors = np.array([256 * peak + dsp.fraction(filtered, peak, fit) - 256.0 * centre
                               for filtered, peak, centre, _ in rows])
            lone = np.array([row[3] for row in rows])
            errors -= errors[lone].mean()
            rms = float(np.sqrt(np.mean(errors ** 2))) / 256.0
            if best is None or rms < best[2]:
                best = (weight, distance, rms)
    return best


def settings_copy(values, build):
    table = regs.setting_table(FIGURES[build])
    copy = regs.default_copy(FIGURES[build])
    for address, value in values.items():
        copy[address] = value & table[address][1]
    return copy


def envelope(values, gain_table, build, waves, positions, phases=PHASES):
    """Largest y(s + j) / y(s) over the waves, positions and phases."""
    figures = FIGURES[build]
    copy = settings_copy(values, build)
    settings = Settings(copy, figures)
    search = bottom.BottomSettings.from_copy(copy)
    gate = figures.gate
    bins = np.arange(gate, dtype=np.float64)
    noise = np.full(figures.channels, NOISE_ESTIMATE, dtype=np.int64)
    clip = np.zeros((figures.channels, gate), dtype=bool)
    ratio = np.zeros(gate)
    for wave in waves:
        for position in positions:
            for phase in range(phases):
                shifted = dataclasses.replace(wave, surface=position + phase / phases,
                                              range=None, span=None)
                samples = np.zeros((figures.channels, gate), dtype=np.int64)
                for channel in range(figures.channels):
                    shape = return_shape(shifted, bins, channel == figures.nir)
                    samples[channel] = np.rint(shape).astype(np.int64)
                lanes = dsp.process(samples, clip, noise, 1, settings, figures, gain_table)
                lane, start, _ = bottom.start_bin(lanes["green"], lanes["nir"], search, gate)
                if lane is None:
                    continue
                y = lanes["green_y"].astype(np.float64)
                amplitude = max(0.0, y[start])
                if amplitude == 0.0:
                    continue
                tail = y[start:] / amplitude
                ratio[:tail.size] = np.maximum(ratio[:tail.size], tail)
    return ratio


def entries(ratio, step, margin=0.05):
    """1,024 table entries for DECAY_STEP step. The envelope is raised by
    margin, and entries are raised until the interpolation of section 5.2
    lies at or above it at every offset."""
    wanted = np.where(ratio >= RATIO_FLOOR, np.ceil(UNIT * ratio * (1.0 + margin)), 0.0)
    wanted = np.minimum(wanted, ENTRY_LIMIT).astype(np.int64)
    span = 1 << step
    length = wanted.size
    table = np.zeros(regs.TABLE_ENTRIES, dtype=np.int64)
    for index in range(regs.TABLE_ENTRIES):
        offset = index * span
        table[index] = wanted[offset] if offset < length else 0
    for _ in range(regs.TABLE_ENTRIES):
        curve = bottom.table_curve(table, step, length)
        short = wanted - curve
        if short.max() <= 0:
            return table
        for offset in np.flatnonzero(short > 0):
            index = min(offset >> step, bottom.TABLE_LAST)
            lift = int(short[offset])
            for entry in (index, min(index + 1, bottom.TABLE_LAST)):
                table[entry] = min(ENTRY_LIMIT, table[entry] + lift)
    raise AssertionError("decay table entries do not cover the envelope")
