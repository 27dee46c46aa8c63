# ==============================================================================
# stimulus.py : scenario builder for the case generator
# ==============================================================================
"""Scenario builder used by gen_cases.py.

A ``Scenario`` holds one case under construction: triggers, T0 pulses, the
register program and a waveform request per trigger. ``build()`` runs the
model once to learn where each gate is placed, writes the waveforms into the
baseline window and gate of every accepted shot, and runs the model again for
the expected values.
"""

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

    # --------------------------------------------------------------------------
    # Register program
    # --------------------------------------------------------------------------
    def op(self, kind, address, data=0, strobe=0xF, at=None, resp=None, note=""):
        if at is None:
            at = self.next_op
        if at < self.next_op:
            raise ValueError(f"{self.case.name}: operation at {at} before {self.next_op}")
        operation = AxilOp(at, kind, address, data & 0xFFFFFFFF, strobe, note=note)
        self.case.ops.append(operation)
        if resp is not None:
            self.intent[id(operation)] = resp
        table = address >= regs.GAIN_TABLE
        self.next_op = at + (TABLE_GAP if table else REGISTER_GAP)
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
        for word in range((entries + 1) // 2):
            data = int(table[2 * word]) | int(table[2 * word + 1]) << 16
            self.write(regs.GAIN_TABLE + 4 * word, data)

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
    def fill(self, first, wave):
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
                if wave.kind in ("ordinary", "clipped"):
                    amplitude = (wave.nir if nir else wave.green) * self.scale[channel]
                    if wave.kind == "clipped":
                        amplitude = 8000.0 * self.scale[channel]
                    centre = wave.surface + (wave.nir_shift if nir else 0.0)
                    values = values + amplitude * np.exp(-0.5 * ((bins - centre) / wave.sigma) ** 2)
                for centre, green_amp, nir_amp, sigma in wave.extra:
                    amplitude = (nir_amp if nir else green_amp) * self.scale[channel]
                    values = values + amplitude * np.exp(-0.5 * ((bins - centre) / sigma) ** 2)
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
            if wave.kind == "ordinary":
                amplitude = (wave.nir if nir else wave.green) * self.scale[channel]
                centre = wave.surface + (wave.nir_shift if nir else 0.0)
                values = values + amplitude * np.exp(-0.5 * ((bins - centre) / wave.sigma) ** 2)
            for centre, green_amp, nir_amp, sigma in wave.extra:
                amplitude = (nir_amp if nir else green_amp) * self.scale[channel]
                values = values + amplitude * np.exp(-0.5 * ((bins - centre) / sigma) ** 2)
            values = np.clip(np.rint(values), 0, FULL_SCALE).astype(np.uint16)
            self.case.adc[index // 4, channel, index % 4] = values
        self.mark_clips(first, wave)

    def mark_clips(self, first, wave):
        """Full-scale samples at (channel, gate bin) of wave.clips."""
        for channel, bin_ in wave.clips:
            sample = first + bin_
            self.case.adc[sample // 4, channel, sample % 4] = FULL_SCALE

    def build(self, cycles=None):
        """Run the model for placement, write the waveforms, run it again."""
        if cycles is not None:
            self.resize(cycles)
        self.case.ops.sort(key=lambda op: op.cycle)
        placement = Model(self.case).run()
        for shot in placement.shots:
            if shot.first is not None and shot.trigger in self.waves:
                self.fill(shot.first, self.waves[shot.trigger])
        result = Model(self.case).run()
        for op in result.ops:
            wanted = self.intent.get(id(op))
            if wanted is not None and wanted != op.resp:
                raise AssertionError(f"{self.case.name}: {op.kind} 0x{op.address:x} at"
                                     f" {op.cycle} answers {op.resp}, scenario wants {wanted}")
        if result.warnings:
            raise AssertionError(f"{self.case.name}: " + "; ".join(result.warnings))
        return result

    def resize(self, cycles):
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
