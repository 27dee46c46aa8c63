# ==============================================================================
# calibration.py : decay tables matched to noise-free returns
# ==============================================================================
"""Decay tables for the case generator (interface specification, section
5.5).

The decay table describes what follows the start bin of a return that has no
bottom: the tail of the filtered surface pulse and the volume backscatter.
Noise-free returns of the scenario, at several positions and sub-bin phases,
are passed through the model's own arithmetic, and for every offset j from
the start bin the largest ratio is kept: y(s + j) / A up to BOT_BLANK and
y(s + j) / A_r beyond it. ``entries()`` turns the ratios into table entries
whose interpolation never falls below them, so that a return without a bottom
leaves no residual above zero from its shape alone. With DECAY_MODE.PHASE the
blanked ratios are read at offset j - p / 256, and the entries are raised
further until the moved table E covers every ratio of its own phase.

``decay_table()`` makes a table from given settings, mode and returns.
``surface_table()`` makes them from stimulus waves.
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
# Decay-table entries are unsigned Q1.15
UNIT = 1 << bottom.DECAY_SHIFT
PHASES = 8
# Channel noise estimate (Q12.4) of the baseline window for the waves' noise
# of 4 counts: 63 differences of mean 4.51 over 4
NOISE_ESTIMATE = 71
# Ratios below this are left at 0
RATIO_FLOOR = 1e-4
# Default share by which the ratios are raised
DECAY_MARGIN = 0.05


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


def stimulus_returns(values, build, waves, positions, phases=PHASES):
    """Noise-free gates (samples, clip, noise, count) of the waves, without a
    bottom, at the positions (bins) and phases sub-bin phases."""
    figures = FIGURES[build]
    gate = figures.gate
    bins = np.arange(gate, dtype=np.float64)
    noise = np.full(figures.channels, NOISE_ESTIMATE, dtype=np.int64)
    clip = np.zeros((figures.channels, gate), dtype=bool)
    for wave in waves:
        for position in positions:
            for phase in range(phases):
                shifted = dataclasses.replace(wave, surface=position + phase / phases,
                                              range=None, span=None)
                samples = np.zeros((figures.channels, gate), dtype=np.int64)
                for channel in range(figures.channels):
                    shape = return_shape(shifted, bins, channel == figures.nir)
                    samples[channel] = np.rint(shape).astype(np.int64)
                yield samples, clip, noise, 1


def surface_table(values, gain_table, build, waves, positions, phases=PHASES,
                  margin=DECAY_MARGIN):
    """Decay table of the waves in the mode of values[DECAY_MODE]."""
    returns = stimulus_returns(values, build, waves, positions, phases)
    return decay_table(values, build, gain_table, returns, margin=margin, skip_empty=True)


# ------------------------------------------------------------------------------
# Ratios of returns without a bottom, by mode
# ------------------------------------------------------------------------------
class Envelope:
    """Largest ratios of noise-free returns without a bottom (section 5.5).

    A return whose largest ratio, raised by margin, exceeds what an entry
    holds is left out and counted in ``left_out``.

    ``ratio[j]`` is the largest ratio read at offset j: y(s + j) / A for j up
    to BOT_BLANK and y(s + j) / A_r beyond. With PHASE a blanked ratio at j is
    read at offset j - p / 256, so ``ratio`` holds each return's ratios
    interpolated to whole offsets, and ``moved[(j, p)]`` keeps the ratio at j
    for the check of E.
    """

    def __init__(self, copy, build, margin=DECAY_MARGIN):
        self.copy = copy
        self.margin = margin
        self.build = build
        self.figures = FIGURES[build]
        self.settings = Settings(copy, self.figures)
        self.search = bottom.BottomSettings.from_copy(copy)
        self.ratio = np.zeros(self.figures.gate)
        self.moved = {}
        self.returns = 0
        self.empty = 0
        self.unreferenced = 0
        self.left_out = 0

    def add_gate(self, samples, clip, noise, count, gain_table):
        """Passes one gate through the model's arithmetic. False when it has
        no start bin."""
        lanes = dsp.process(samples, clip, noise, count, self.settings, self.figures,
                            gain_table)
        return self.add(lanes)

    def add(self, lanes):
        """Adds the ratios of one processed gate (dsp.process). False when it
        has no start bin."""
        gate = self.figures.gate
        search = self.search
        y = lanes["green_y"]
        lane, start, _, phase, _ = bottom.start_point(y, lanes["green"], lanes["nir"], search, gate)
        if lane is None:
            self.empty += 1
            return False
        self.returns += 1
        amplitude = bottom.start_amplitude(y, start, phase, search)
        if amplitude == 0:
            return True
        tail = y[start:].astype(np.float64)
        blanked = min(tail.size, search.blank + 1)
        ratio = tail / float(amplitude)

        # Past the blanking, relative to A_r
        if search.ref and tail.size > blanked:
            reference = bottom.reference_amplitude(y, start, amplitude, search)
            if reference > 0:
                ratio[blanked:] = tail[blanked:] / float(reference)
            else:
                # No table covers these: the residual there is y itself
                if (tail[blanked:] > 0).any():
                    self.unreferenced += 1
                ratio[blanked:] = 0.0

        if ratio.max() * (1.0 + self.margin) > ENTRY_LIMIT / UNIT:
            self.left_out += 1
            return True

        if not search.phase:
            self.ratio[:ratio.size] = np.maximum(self.ratio[:ratio.size], ratio)
            return True

        # Blanked ratios, read at offset j - p / 256
        self.ratio[blanked:ratio.size] = np.maximum(self.ratio[blanked:ratio.size],
                                                    ratio[blanked:])
        shape = tail / float(amplitude)
        aligned = aligned_ratios(shape, phase, blanked, search.blank)
        self.ratio[:blanked] = np.maximum(self.ratio[:blanked], aligned)
        for offset in range(blanked):
            key = (offset, phase)
            self.moved[key] = max(self.moved.get(key, 0.0), float(shape[offset]))
        return True

    def table(self, step, margin=None):
        """1,024 entries that cover every ratio raised by margin (the
        envelope's own when None)."""
        if margin is None:
            margin = self.margin
        table = entries(self.ratio, step, margin)
        if self.search.phase and self.moved:
            table = cover_moved(table, step, self.moved, self.search.blank, margin)
        return table


def aligned_ratios(shape, phase, blanked, blank):
    """Ratios y(s + j) / A of one return, read at offset j - p / 256 and
    interpolated to the whole offsets 0 to blanked - 1.

    shape holds y(s + j) / A from j = 0. Offset 0 keeps its ratio, because
    E(0) is D(0), and so does offset BOT_BLANK for p < 0, because E(BOT_BLANK)
    then reads D(BOT_BLANK) alone."""
    share = abs(phase) / 256.0
    aligned = np.array(shape[:blanked], dtype=np.float64)
    for offset in range(1, blanked):
        if phase > 0:
            after = shape[offset + 1] if offset + 1 < shape.size else shape[offset]
            aligned[offset] = shape[offset] + share * (after - shape[offset])
        elif phase < 0 and offset < blank:
            aligned[offset] = shape[offset] + share * (shape[offset - 1] - shape[offset])
    return aligned


def wanted_entry(ratio, margin):
    if ratio < RATIO_FLOOR:
        return 0
    return int(min(np.ceil(UNIT * ratio * (1.0 + margin)), ENTRY_LIMIT))


def cover_moved(table, step, moved, blank, margin):
    """Raises entries until E(j) of every phase p lies at or above the raised
    ratio kept for (j, p). Both entries under each D that E(j) reads are
    raised by the shortfall, which raises E(j) by as much."""
    table = np.array(table, dtype=np.int64)
    phases = sorted({phase for _, phase in moved})
    wanted = {phase: np.zeros(blank + 1, dtype=np.int64) for phase in phases}
    for (offset, phase), ratio in moved.items():
        wanted[phase][offset] = max(wanted[phase][offset], wanted_entry(ratio, margin))
    for _ in range(regs.TABLE_ENTRIES):
        short_any = False
        for phase in phases:
            curve = bottom.table_curve(table, step, blank + 2)
            moved_curve = bottom.moved_curve(curve, phase, blank)
            short = wanted[phase] - moved_curve
            for offset in np.flatnonzero(short > 0):
                short_any = True
                lift = int(short[offset])
                read = {int(offset)}
                if offset > 0 and phase > 0:
                    read.add(int(offset) - 1)
                elif offset > 0 and phase < 0:
                    read.add(min(int(offset) + 1, blank))
                indices = set()
                for position in read:
                    index = min(position >> step, bottom.TABLE_LAST)
                    indices.add(index)
                    if position & ((1 << step) - 1):
                        indices.add(min(index + 1, bottom.TABLE_LAST))
                for index in indices:
                    table[index] = min(ENTRY_LIMIT, table[index] + lift)
        if not short_any:
            return table
    raise AssertionError("decay table entries do not cover the moved ratios")


# ------------------------------------------------------------------------------
# Table for given settings and mode
# ------------------------------------------------------------------------------
def decay_table(values, build, gain_table, returns, mode=None, margin=DECAY_MARGIN,
                skip_empty=False):
    """Decay table (1,024 entries) for the settings values ({offset: value},
    defaults elsewhere) in DECAY_MODE mode (values[DECAY_MODE] when None).

    returns: noise-free gates without a bottom, each (samples, clip, noise,
    count) as dsp.process takes them. A gate with no start bin raises
    ValueError unless skip_empty. With mode 0 the table equals the one that
    entries() makes from the same returns' ratios y(s + j) / y(s).
    """
    values = dict(values)
    if mode is not None:
        values[regs.DECAY_MODE] = mode
    copy = settings_copy(values, build)
    collected = Envelope(copy, build, margin)
    for samples, clip, noise, count in returns:
        if not collected.add_gate(samples, clip, noise, count, gain_table) and not skip_empty:
            raise ValueError("a calibration return has no surface")
    if collected.returns == 0:
        raise ValueError("no calibration return has a surface")
    return collected.table(copy[regs.DECAY_STEP], margin)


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
