# ==============================================================================
# stimulus.py : scenario builder for the case generator
# ==============================================================================
"""Scenario builder used by gen_cases.py.

A ``Scenario`` holds one case under construction: triggers, T0 pulses, the
register program, a waveform request per trigger and the nav beats.
``build()`` runs the model once to learn where each gate is placed, writes the
waveforms into the baseline window and gate of every accepted shot, and runs
the model again for the expected values. With the gate tracker the placement
follows the waveforms, so the two steps repeat, each time with the same noise,
until no gate moves.
"""

import dataclasses
import math
from dataclasses import dataclass, field

import numpy as np

import regs
from regs import FIGURES
from slr_model import AxilOp, Case, Model

REGISTER_GAP = 4
TABLE_GAP = 34
TRIGGER_WIDTH = 4
FULL_SCALE = 4095


# ------------------------------------------------------------------------------
# Waveform request of one shot
# ------------------------------------------------------------------------------
@dataclass
class Wave:
    kind: str = "ordinary"
    surface: float = 400.0
    green: float = 600.0
    nir: float = 800.0
    nir_shift: float = 0.0
    sigma: float = 1.7
    noise: float = 4.0
    invalid: list = field(default_factory=list)
    extra: list = field(default_factory=list)
    span: tuple = None
    clips: list = field(default_factory=list)
    baseline_noise: float = None
    # Green volume backscatter at the surface before the pulse blur, and its
    # 1/e length in bins
    volume: float = 0.0
    decay: float = 30.0
    # Green bottom return, bins after the surface
    bottom: float = None
    bottom_amp: float = 0.0
    bottom_sigma: float = 2.0
    # Surface given as a range in samples from the outgoing pulse: the bin is
    # range - placed delay - T0 fraction / 256 of the shot's own placement.
    # With span_half the drawn bins are the surface bin +- span_half.
    range: float = None
    span_half: int = None


def backscatter(offsets, sigma, decay):
    """exp(-u / decay) for u >= 0 blurred by a unit-area Gaussian of sigma."""
    offsets = np.asarray(offsets, dtype=np.float64)
    values = np.zeros(offsets.size)
    near = offsets > -12.0 * sigma
    x = offsets[near]
    tail = np.array([0.5 * math.erfc(-(u / sigma - sigma / decay) / math.sqrt(2.0)) for u in x])
    values[near] = np.exp(0.5 * (sigma / decay) ** 2 - x / decay) * tail
    return values


def return_shape(wave, bins, nir):
    """Noise-free return of one channel of unit scale at gate bins."""
    values = np.zeros(np.asarray(bins).size)
    if wave.kind in ("ordinary", "clipped"):
        amplitude = wave.nir if nir else wave.green
        if wave.kind == "clipped":
            amplitude = 8000.0
        centre = wave.surface + (wave.nir_shift if nir else 0.0)
        values = values + amplitude * np.exp(-0.5 * ((bins - centre) / wave.sigma) ** 2)
        if not nir and wave.volume:
            values = values + wave.volume * backscatter(bins - wave.surface, wave.sigma,
                                                        wave.decay)
        if not nir and wave.bottom is not None:
            centre = wave.surface + wave.bottom
            values = values + wave.bottom_amp * np.exp(
                -0.5 * ((bins - centre) / wave.bottom_sigma) ** 2)
    for centre, green_amp, nir_amp, sigma in wave.extra:
        amplitude = nir_amp if nir else green_amp
        values = values + amplitude * np.exp(-0.5 * ((bins - centre) / sigma) ** 2)
    return values


# ------------------------------------------------------------------------------
# Nav beats (interface specification, section 7)
# ------------------------------------------------------------------------------
def nav_word(tag, sine, reserved=0):
    return (reserved & 0xFFFFFFFF) << 32 | (sine & 0xFFFF) << 16 | tag & 0xFFFF


def beam_sine(index, phase=0.0):
    """Scanner pattern: incidence from -18 to +18 degrees, new on every shot."""
    angle = 18.0 * math.sin(2.0 * math.pi * index / 7.3 + phase)
    return int(round(32768.0 * math.sin(math.radians(angle))))


def counted_triggers(result):
    """(sequence number, trigger cycle, shot or None) of every counted
    trigger in order, overruns included."""
    items = [(shot.seq, shot.trigger, shot) for shot in result.shots]
    items += [(seq, cycle, None) for seq, cycle in result.overruns]
    return sorted(items, key=lambda item: item[1])


@dataclass
class NavPlan:
    """Beats of a navigation computer that takes its tags from
    shot_seq_number: one beat per counted trigger, in sequence order, offered
    a random latency after the sequence-number pulse (trigger + 1) and never
    before the beat ahead of it. Entries are keyed by the
    index of the counted trigger. offered maps an index to a function of
    (shot, trigger cycle) giving the first cycle; extra is a function of the
    placement run giving further (first, data) beats."""
    seed: int
    latency: tuple = (24, 160)
    phase: float = 0.0
    missing: tuple = ()
    offered: dict = field(default_factory=dict)
    sines: dict = field(default_factory=dict)
    extra: object = None

    def beats(self, result):
        rng = np.random.default_rng(self.seed)
        beats = []
        previous = 0
        for index, (seq, cycle, shot) in enumerate(counted_triggers(result)):
            latency = int(rng.integers(self.latency[0], self.latency[1] + 1))
            reserved = int(rng.integers(0, 1 << 32))
            if index in self.missing:
                continue
            first = cycle + 1 + latency
            if index in self.offered:
                first = self.offered[index](shot, cycle)
            first = max(first, previous + 1)
            previous = first
            sine = self.sines.get(index, beam_sine(index, self.phase))
            beats.append((first, nav_word(seq, sine, reserved)))
        if self.extra is not None:
            beats += self.extra(result)
        return sorted(beats, key=lambda beat: beat[0])

    def sine_of(self, index):
        return self.sines.get(index, beam_sine(index, self.phase))


# ------------------------------------------------------------------------------
# Scenario
# ------------------------------------------------------------------------------
class Scenario:
    def __init__(self, name, build, cycles, seed, idle=180, tod_base=None):
        self.figures = FIGURES[build]
        self.rng = np.random.default_rng(seed)
        if tod_base is None:
            tod_base = int(self.rng.integers(0, 1 << 62)) * 4 + 1
        self.case = Case.blank(name, build, cycles, tod_base, idle)
        self.next_op = 16
        self.waves = {}
        self.intent = {}
        channels = self.figures.channels
        self.base = self.rng.integers(idle - 40, idle + 120, size=channels)
        self.scale = self.rng.uniform(0.7, 1.2, size=channels)
        self.trigger_cycles = []
        self.nav = None

    # --------------------------------------------------------------------------
    # Register program
    # --------------------------------------------------------------------------
    def op(self, kind, address, data=0, strobe=0xF, at=None, resp=None, note="", beside=None):
        """Operation in cycle at, after every earlier one has been answered,
        or with beside, an operation of the other kind already placed, in
        flight together with that one."""
        if at is None:
            at = self.next_op
        if beside is not None:
            if beside.kind == kind or at < beside.cycle:
                raise ValueError(f"{self.case.name}: {kind} at {at} cannot run beside"
                                 f" {beside.kind} at {beside.cycle}")
        elif at < self.next_op:
            raise ValueError(f"{self.case.name}: operation at {at} before {self.next_op}")
        operation = AxilOp(at, kind, address, data & 0xFFFFFFFF, strobe, note=note)
        self.case.ops.append(operation)
        if resp is not None:
            self.intent[id(operation)] = resp
        table = address >= regs.GAIN_TABLE
        self.next_op = max(self.next_op, at + (TABLE_GAP if table else REGISTER_GAP))
        return operation

    def write(self, address, data, **options):
        return self.op("W", address, data, **options)

    def read(self, address, **options):
        return self.op("R", address, **options)

    def settings(self, values):
        for address, value in values.items():
            self.write(address, value)

    def load_gain(self, table, entries):
        """Write entries 0..entries-1 (rounded up to whole words)."""
        self.load_table(regs.GAIN_TABLE, table, entries)

    def load_decay(self, table, entries):
        self.load_table(regs.DECAY_TABLE, table, entries)

    def load_table(self, window, table, entries):
        for word in range((entries + 1) // 2):
            data = int(table[2 * word]) | int(table[2 * word + 1]) << 16
            self.write(window + 4 * word, data)

    def read_counters(self):
        for index in range(len(regs.COUNTERS)):
            self.read(regs.COUNTER_BASE + 4 * index)
        self.read(regs.SEQ_NEXT)
        self.read(regs.STATUS)
        self.read(regs.CTRL)

    def skip(self, cycles):
        self.next_op += cycles

    # --------------------------------------------------------------------------
    # Triggers and T0
    # --------------------------------------------------------------------------
    def trigger(self, cycle, wave=None, missing=(), late=(), t0=True, t0_delay=3,
                t0_peak=3600, t0_shift=None, width=TRIGGER_WIDTH):
        """Rising trigger edge in cycle on every channel but those in missing or
        late (late ones rise a cycle later), with a T0 pulse t0_delay cycles on."""
        for other in self.trigger_cycles:
            if abs(cycle - other) < max(width, TRIGGER_WIDTH) + 3:
                raise ValueError(f"{self.case.name}: triggers at {other} and {cycle}")
        self.trigger_cycles.append(cycle)
        for channel in range(self.figures.channels):
            if channel in missing:
                continue
            start = cycle + (1 if channel in late else 0)
            self.case.trigger[start:start + width, channel] = True
        if t0:
            if t0_shift is None:
                t0_shift = float(self.rng.uniform(0, 4))
            self.t0_pulse(4 * (cycle + t0_delay) + t0_shift, t0_peak)
        self.waves[cycle] = wave if wave is not None else Wave()

    def t0_pulse(self, centre, peak, sigma=1.6):
        first = int(math.floor(centre - 6))
        index = np.arange(first, first + 14)
        values = np.rint(peak * np.exp(-0.5 * ((index - centre) / sigma) ** 2))
        values = np.clip(values, 0, FULL_SCALE).astype(np.uint16)
        self.case.t0[index // 4, index % 4] = np.maximum(self.case.t0[index // 4, index % 4],
                                                         values)

    def t0_values(self, first_sample, values):
        index = first_sample + np.arange(len(values))
        self.case.t0[index // 4, index % 4] = values

    def stall(self, first, last):
        self.case.stalls.append((first, last))

    def reset(self, cycle, length):
        self.case.resets.append((cycle, length))

    # --------------------------------------------------------------------------
    # Waveforms
    # --------------------------------------------------------------------------
    def resolve(self, wave, shot):
        """The wave with its surface bin and span taken from the shot's placement."""
        if wave.range is None or shot is None:
            return wave
        surface = wave.range - shot.placed_delay - shot.t0_fraction / 256.0
        wave = dataclasses.replace(wave, surface=surface)
        if wave.span_half is not None:
            low = max(0, int(surface) - wave.span_half)
            high = min(self.figures.gate, int(surface) + wave.span_half + 1)
            wave = dataclasses.replace(wave, span=(low, high))
        return wave

    def fill(self, first, wave, shot=None):
        wave = self.resolve(wave, shot)
        if wave.span is not None:
            self.fill_span(first, wave)
            return
        figures = self.figures
        low = first - 64 - 8
        high = first + figures.gate + 8
        index = np.arange(low, high)
        cycles = index // 4
        lanes = index % 4
        bins = index - first
        for channel in range(figures.channels):
            nir = channel == figures.nir
            if wave.kind == "full":
                values = np.full(index.size, float(FULL_SCALE))
            elif wave.kind == "empty":
                values = np.full(index.size, float(self.base[channel]))
            else:
                spread = np.full(index.size, wave.noise)
                if wave.baseline_noise is not None:
                    spread[bins < 0] = wave.baseline_noise
                values = self.base[channel] + spread * self.rng.standard_normal(index.size)
                values = values + self.scale[channel] * return_shape(wave, bins, nir)
            values = np.clip(np.rint(values), 0, FULL_SCALE).astype(np.uint16)
            self.case.adc[cycles, channel, lanes] = values
        for channel, offset in wave.invalid:
            self.case.adc_valid[first // 4 + offset, channel] = False
        self.mark_clips(first, wave)

    def fill_span(self, first, wave):
        """Noise and returns only in the baseline window and in the gate bins
        wave.span. Every channel rests at the idle level, and each baseline
        window is trimmed to average exactly to it, so the rest of the gate
        is 0 after baseline removal and stim.hex holds only the busy cycles."""
        figures = self.figures
        idle = self.case.idle
        lead = np.arange(first - 64 - 8, first)
        low, high = wave.span
        index = np.arange(first + low, first + high)
        bins = index - first
        spread = wave.noise if wave.baseline_noise is None else wave.baseline_noise
        for channel in range(figures.channels):
            nir = channel == figures.nir
            window = idle + spread * self.rng.standard_normal(lead.size)
            window = np.clip(np.rint(window), 0, FULL_SCALE).astype(np.int64)
            # Trim the 64 samples of the baseline window to a sum of 64 idle
            excess = int(window[8:].sum()) - 64 * idle
            whole, rest = divmod(abs(excess), 64)
            sign = 1 if excess > 0 else -1
            window[8:] -= sign * whole
            window[8 + self.rng.permutation(64)[:rest]] -= sign
            if window.min() < 0 or window.max() >= FULL_SCALE:
                raise ValueError(f"{self.case.name}: baseline window out of range")
            self.case.adc[lead // 4, channel, lead % 4] = window

            values = idle + wave.noise * self.rng.standard_normal(index.size)
            values = values + self.scale[channel] * return_shape(wave, bins, nir)
            values = np.clip(np.rint(values), 0, FULL_SCALE).astype(np.uint16)
            self.case.adc[index // 4, channel, index % 4] = values
        self.mark_clips(first, wave)

    def mark_clips(self, first, wave):
        """Full-scale samples at (channel, gate bin) of wave.clips."""
        for channel, bin_ in wave.clips:
            sample = first + bin_
            self.case.adc[sample // 4, channel, sample % 4] = FULL_SCALE

    def settle(self, keep=True):
        """Run the model for placement, write the waveforms and nav beats, run
        it again, and repeat until the gates stay where they are. Returns the
        last run. With keep False the scenario is left as it was."""
        self.case.ops.sort(key=lambda op: op.cycle)
        adc = self.case.adc.copy()
        valid = self.case.adc_valid.copy()
        state = self.rng.bit_generator.state
        placement = Model(self.case).run()
        for _ in range(len(placement.shots) + 2):
            self.rng.bit_generator.state = state
            self.case.adc[:] = adc
            self.case.adc_valid[:] = valid
            self.case.nav = self.nav.beats(placement) if self.nav is not None else []
            for shot in placement.shots:
                if shot.first is not None and shot.trigger in self.waves:
                    self.fill(shot.first, self.waves[shot.trigger], shot)
            result = Model(self.case).run()
            if gates(result) == gates(placement):
                break
            placement = result
        else:
            raise AssertionError(f"{self.case.name}: the gates do not settle")
        if not keep:
            self.rng.bit_generator.state = state
            self.case.adc[:] = adc
            self.case.adc_valid[:] = valid
            self.case.nav = []
        return result

    def build(self, cycles=None):
        """The settled run, checked against the scenario's register responses."""
        if cycles is not None:
            self.resize(cycles)
        return self.checked(self.settle())

    def checked(self, result):
        """The result, once its register responses are the scenario's and the
        model has warned of nothing."""
        for op in result.ops:
            wanted = self.intent.get(id(op))
            if wanted is not None and wanted != op.resp:
                raise AssertionError(f"{self.case.name}: {op.kind} 0x{op.address:x} at"
                                     f" {op.cycle} answers {op.resp}, scenario wants {wanted}")
        if result.warnings:
            raise AssertionError(f"{self.case.name}: " + "; ".join(result.warnings))
        return result

    def resize(self, cycles):
        """Shorten or lengthen the case; added cycles drive the idle word."""
        old = self.case
        if cycles <= old.cycles:
            for name in ("adc", "adc_valid", "trigger", "t0", "t0_valid"):
                setattr(old, name, getattr(old, name)[:cycles])
            old.cycles = cycles
            return
        fresh = Case.blank(old.name, old.build, cycles, old.tod_base, old.idle)
        for name in ("adc", "adc_valid", "trigger", "t0", "t0_valid"):
            getattr(fresh, name)[:old.cycles] = getattr(old, name)
        old.__dict__.update({name: getattr(fresh, name) for name in
                             ("adc", "adc_valid", "trigger", "t0", "t0_valid")})
        old.cycles = cycles


def gates(result):
    return [(shot.first, shot.placed_delay, shot.t0_fraction) for shot in result.shots]
