#!/usr/bin/env python3
# ==============================================================================
# slr_model.py : transaction-level reference model of slr_top
# ==============================================================================
"""Transaction-level reference model of the Sliders-LRP block.

Written from the interface specification. ``Model(case).run()`` takes a
``Case`` (build, per-cycle sample bus, triggers and T0 stream, register
operations, reset and stall windows) and returns a ``Result``: the records in
queue order with their slot T, the expected response, data and mask of every
register operation, the final counters and a per-shot trace.

Usage on a case folder written by gen_cases.py:

    python3 dv/model/slr_model.py dv/tests/cases/smoke_small          # check files
    python3 dv/model/slr_model.py dv/tests/cases/smoke_small --trace  # shot trace
    python3 dv/model/slr_model.py CASE --trace --shot 3 --lanes       # one shot

The check reruns the model on the case's inputs and compares with its
expect.txt and axil.txt. Cycle 0 is the first working cycle after the initial
reset. A reset window (c, len) holds rst_n low in cycles c to c + len - 1. The
synchronizer releases the internal reset at the second edge with rst_n high,
edge c + len + 1, so cycles c to c + len + 1 take nothing and the ports work
again from cycle c + len + 2 (specification, section 3). Records pass through
the accumulator of section 5.1. ``Model(case, accumulate=False)`` makes every
record a single-shot record instead, for comparison only.

The model includes the bottom search, the range and depth, the nav tag FIFO,
the gate tracker and the decay table (sections 4.3, 5.5 to 5.7, 7).
``Model(case, range_unit=False)`` leaves them out (no bottom, no NAV_STALE,
no tracker value and a decay-table window that answers SLVERR), for
comparison only. The nav beats of a case are offered in order, each from its
first cycle until its handshake, and ``Result.nav`` gives the handshake cycle
of each.
"""

import argparse
import sys
import time
from collections import deque
from dataclasses import dataclass, field

import numpy as np

import bottom
import capture
import dsp
import ranging
import readings
import regs
from regs import FIGURES, Settings

OUTPUT_QUEUE = 16
RECORD_LATENCY = 128
OVERRUN_LEAD = 8
LOST_LIMIT = 15
NAV_FLUSH_MARGIN = 4

# The register port sees commit step 2 in cycle X = G + STEP2_LAG, G the first
# bus cycle of the marked gate (section 8.4). A table-window read with its AR
# handshake in X - TABLE_READ_LEAD or later is ordered after the swap (8.6).
STEP2_LAG = 1
TABLE_READ_LEAD = 3

FLAG_NAMES = [
    "NO_SURFACE", "SURF_NIR", "SURF_CLIPPED", "SURF_EDGE", "NO_BOTTOM",
    "BOT_EDGE", "SHALLOW", "T0_MISSING", "DEFERRED", "TRIG_SKEW",
    "SAMPLE_INVALID", "NAV_STALE", "SATURATED", "LOST", "FINAL", "START_EDGE",
]
FLAG = {name: 1 << bit for bit, name in enumerate(FLAG_NAMES)}

RECORD_FIELDS = [
    ("SEQ", 0, 32), ("TOD", 32, 64), ("FLAGS", 96, 16), ("GEN", 112, 4),
    ("LOST", 116, 4), ("K", 120, 6), ("COUNT", 126, 7), ("SURF_RANGE", 133, 24),
    ("SURF_AMP", 157, 16), ("SURF_WIDTH", 173, 6), ("WATER_PATH", 179, 18),
    ("BOT_AMP", 197, 16), ("BOT_WIDTH", 213, 6), ("CONF", 219, 5),
    ("DEPTH_MM", 224, 16), ("HORIZ_MM", 240, 16),
]


class ModelError(Exception):
    pass


# ------------------------------------------------------------------------------
# Case and results
# ------------------------------------------------------------------------------
@dataclass
class AxilOp:
    cycle: int
    kind: str
    address: int
    data: int = 0
    strobe: int = 0xF
    resp: int = None
    expect: int = None
    mask: int = None
    note: str = ""


@dataclass
class Case:
    name: str
    build: str
    cycles: int
    tod_base: int
    idle: int
    adc: np.ndarray
    adc_valid: np.ndarray
    trigger: np.ndarray
    t0: np.ndarray
    t0_valid: np.ndarray
    ops: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    stalls: list = field(default_factory=list)
    tready_random: tuple = None
    nav: list = field(default_factory=list)

    @classmethod
    def blank(cls, name, build, cycles, tod_base=0, idle=0):
        figures = FIGURES[build]
        return cls(
            name=name, build=build, cycles=cycles, tod_base=tod_base, idle=idle,
            adc=np.full((cycles, figures.channels, 4), idle, dtype=np.uint16),
            adc_valid=np.ones((cycles, figures.channels), dtype=bool),
            trigger=np.zeros((cycles, figures.channels), dtype=bool),
            t0=np.zeros((cycles, 4), dtype=np.uint16),
            t0_valid=np.ones(cycles, dtype=bool),
        )


@dataclass
class Shot:
    seq: int
    trigger: int
    tod: int
    k: int
    shots: int
    gen: int
    copy: Settings
    marked: bool
    skew: bool
    previous: "Shot" = None
    window: tuple = None
    crossing: tuple = None
    decide: int = None
    decision: int = None
    t0_sample: int = None
    t0_fraction: int = 0
    t0_missing: bool = False
    binding: int = None
    bound_delay: int = None
    nominal: int = None
    deferral: int = 0
    first: int = None
    placed_delay: int = None
    last: int = None
    slot: int = None
    baseline: list = None
    noise: list = None
    invalid: bool = False
    lanes: dict = None
    flags: int = 0
    lost: int = 0
    record: int = None
    fate: str = "pending"
    delay_source: str = None
    bottom: object = None
    nav: object = None
    depth: object = None

    def describe(self, lanes=False):
        lines = [
            f"shot seq={self.seq} trig={self.trigger} k={self.k}/{self.shots} gen={self.gen}"
            f"{' marked' if self.marked else ''}{' skew' if self.skew else ''} fate={self.fate}"
        ]
        if self.decision is not None:
            lines.append(
                f"  t0 window={self.window} decided={self.decision} sample={self.t0_sample}"
                f" frac={self.t0_fraction}{' MISSING' if self.t0_missing else ''}")
        if self.first is not None:
            lines.append(
                f"  bind B={self.binding} D={self.bound_delay} G={self.nominal} d={self.deferral}"
                f" first={self.first} (cycle {self.first // 4}) placed={self.placed_delay}"
                f" E={self.last} T={self.slot}")
        if self.baseline is not None:
            lines.append(f"  baseline={self.baseline} noise={self.noise} invalid={self.invalid}")
        if self.lanes is not None:
            info = self.lanes
            lines.append(f"  lane noise={info['lane_noise']} thr green={info['thr_green_range']}"
                         f" nir={info['thr_nir']}")
            for name in ("green", "nir"):
                surf = info[name]
                if surf.found:
                    lines.append(
                        f"  {name:5s} b0={surf.start} m={surf.peak} frac={surf.fraction}"
                        f" pos={surf.position} width={surf.width} amp={surf.amplitude}"
                        f" clip={int(surf.clipped)} edge={int(surf.edge)}")
                else:
                    lines.append(f"  {name:5s} none")
            if lanes:
                for name in ("green", "nir"):
                    y = info[name + "_y"]
                    peak = info[name].peak if info[name].found else int(np.argmax(y))
                    low = max(0, peak - 6)
                    lines.append(f"  {name} y[{low}:{low + 13}]={y[low:low + 13].tolist()}")
        if self.bottom is not None:
            lines.append(self.bottom.describe())
        if self.nav is not None:
            lines.append(f"  nav tag={self.nav.tag} sine={self.nav.sine}"
                         f" dropped={len(self.nav.dropped)}{' STALE' if self.nav.stale else ''}"
                         f" delay source={self.delay_source}")
        if self.record is not None:
            names = [n for n in FLAG_NAMES if self.flags & FLAG[n]]
            lines.append(f"  record T={self.slot} lost={self.lost} flags={'|'.join(names)}")
            lines.append(f"  {self.record:064x}")
        return "\n".join(lines)


@dataclass
class Result:
    records: list
    ops: list
    shots: list
    overruns: list
    counters: list
    warnings: list
    events: dict
    nav: list = field(default_factory=list)


def unpack_record(value):
    return {name: value >> low & ((1 << width) - 1) for name, low, width in RECORD_FIELDS}


def pack_record(fields):
    value = 0
    for name, low, width in RECORD_FIELDS:
        item = fields.get(name, 0)
        if item < 0 or item >> width:
            raise ModelError(f"record field {name}={item} does not fit {width} bits")
        value |= item << low
    return value


# ------------------------------------------------------------------------------
# Table banks
# ------------------------------------------------------------------------------
class TableBanks:
    """Both banks of the gain or the decay table. The register port writes
    and reads the inactive bank, and the second commit step swaps the banks
    when a write is pending. The contents survive a reset."""

    def __init__(self, name):
        self.name = name
        self.entries = np.zeros((2, regs.TABLE_ENTRIES), dtype=np.int64)
        self.known = np.zeros((2, regs.TABLE_ENTRIES), dtype=bool)
        self.clear()

    def clear(self):
        self.bank = 0
        self.pending = False

    def read(self, word, bank=None):
        """Data and compare mask of a word of the inactive bank, or of the
        bank given, unwritten entries masked."""
        if bank is None:
            bank = self.bank ^ 1
        entries = self.entries[bank, 2 * word:2 * word + 2]
        known = self.known[bank, 2 * word:2 * word + 2]
        data = int(entries[0]) | int(entries[1]) << 16
        mask = (0xFFFF if known[0] else 0) | (0xFFFF0000 if known[1] else 0)
        return data & mask, mask

    def write(self, word, data):
        bank = self.bank ^ 1
        self.entries[bank, 2 * word] = data & 0xFFFF
        self.entries[bank, 2 * word + 1] = data >> 16 & 0xFFFF
        self.known[bank, 2 * word:2 * word + 2] = True
        self.pending = True

    def swap(self):
        """Swaps the banks when a write is pending. Returns whether it did."""
        if not self.pending:
            return False
        self.bank ^= 1
        self.pending = False
        return True

    def require_written(self, used, seq):
        if not self.known[self.bank, used].all():
            raise ModelError(f"shot seq={seq} reads {self.name}-table entries never written"
                             f" (bank {self.bank})")

    def active(self):
        return self.entries[self.bank].copy()


# ------------------------------------------------------------------------------
# Model
# ------------------------------------------------------------------------------
class Model:
    def __init__(self, case, accumulate=True, range_unit=True):
        self.case = case
        self.figures = FIGURES[case.build]
        self.accumulate = accumulate
        self.range_unit = range_unit
        figures = self.figures
        cycles = case.cycles

        valid = case.adc_valid.astype(bool)
        samples = np.where(valid[:, :, None], case.adc.astype(np.int64), 0)
        self.samples = samples.transpose(1, 0, 2).reshape(figures.channels, 4 * cycles)
        self.valid = np.repeat(valid.T, 4, axis=1)
        self.clip = (self.samples == 4095) & self.valid
        t0 = np.where(case.t0_valid[:, None], case.t0.astype(np.int64), 0)
        self.t0 = t0.reshape(4 * cycles)
        self.trigger = case.trigger.astype(bool)

        self.dead = np.zeros(cycles, dtype=bool)
        for start, length in case.resets:
            # rst_n low in [start, start + length); ports work from start + length + 2
            self.dead[start:min(cycles, start + length + 2)] = True
        self.tready = np.ones(cycles, dtype=bool)
        for first, last in case.stalls:
            self.tready[first:last + 1] = False

        self.tables = {"gain": TableBanks("gain"), "decay": TableBanks("decay")}
        self.nav_stream = ranging.NavStream(case.nav)

        self.records = []
        self.shots = []
        self.overruns = []
        self.warnings = []
        self.events = {
            "counter": [], "step1": [], "step2": [], "commit": [], "idle_commit": [],
            "seq": [], "enable": [], "boundary": [], "swap": [], "reset": [],
            "nav_taken": [], "nav_flush": [],
        }
        self.effects = {}
        self.clear_state()

    # --------------------------------------------------------------------------
    # State
    # --------------------------------------------------------------------------
    def clear_state(self):
        figures = self.figures
        self.enable = False
        self.software = regs.default_copy(figures)
        self.staged = dict(self.software)
        self.active = dict(self.software)
        self.generation = 0
        self.active_generation = 0
        self.commit_pending = False
        self.commit_busy = False
        self.commit_error = False
        self.busy_through = None
        self.table_reads = []
        for table in self.tables.values():
            table.clear()
        self.nav = ranging.NavMatcher()
        self.tracker = ranging.Tracker()
        self.match_at = {}
        self.unplaced = []
        self.flushing = True
        self.counters = [0] * len(regs.COUNTERS)
        self.seq = 0
        self.last_shot = None
        self.enable_was_zero = True
        self.shot_queue = []
        self.flight = []
        self.search = None
        self.gate_open_at = {}
        self.slot_at = {}
        self.queue = deque()
        self.held_previous = 0
        self.pending_drops = 0
        self.pending_overruns = []
        self.previous_trigger = np.zeros(figures.channels, dtype=bool)

    def reset(self, cycle):
        for shot in self.flight:
            if shot.fate == "pending":
                shot.fate = f"lost by reset at {cycle}"
        for shot in self.queue:
            shot.fate = f"in queue at reset {cycle}"
        self.events["reset"].append(cycle)
        self.effects = {key: value for key, value in self.effects.items() if key < cycle}
        self.clear_state()

    def warn(self, cycle, text):
        self.warnings.append(f"cycle {cycle}: {text}")

    def count(self, name, low, high=None):
        index = regs.COUNTERS.index(name)
        self.counters[index] = min(self.counters[index] + 1, regs.COUNTER_MAX)
        self.events["counter"].append((index, low, low if high is None else high))

    # --------------------------------------------------------------------------
    # Cycle loop
    # --------------------------------------------------------------------------
    def run(self):
        case = self.case
        # A read and a write may share a cycle, because AR and AW/W are
        # independent channels (section 8.1)
        ops_at = {}
        for op in case.ops:
            due = ops_at.setdefault(op.cycle, [])
            if any(other.kind == op.kind for other in due):
                raise ModelError(f"two register {op.kind} operations in cycle {op.cycle}")
            due.append(op)
        self.check_op_spacing(case.ops)

        was_dead = False
        for cycle in range(case.cycles):
            if self.dead[cycle]:
                if not was_dead:
                    self.reset(cycle)
                was_dead = True
                if cycle in ops_at:
                    raise ModelError(f"register operation in reset cycle {cycle}")
                continue
            was_dead = False

            for effect in self.effects.pop(cycle, ()):
                effect(cycle)
            if not self.enable:
                self.enable_was_zero = True

            for op in ops_at.get(cycle, ()):
                self.issue(op, cycle)

            level = self.trigger[cycle]
            edges = level & ~self.previous_trigger
            self.previous_trigger = level
            if edges[0] and self.enable:
                self.counted_trigger(cycle, edges)

            if self.search is not None and self.search.decide == cycle:
                self.decide(self.search, cycle, forced=False)
            if self.unplaced:
                self.place_due(cycle)

            shot = self.gate_open_at.pop(cycle, None)
            if shot is not None:
                self.open_gate(shot, cycle)

            shot = self.slot_at.pop(cycle, None)
            if shot is not None:
                self.record_slot(shot, cycle)

            held = len(self.queue)
            if held and self.tready[cycle]:
                self.queue.popleft().fate = f"transferred at {cycle}"
            self.held_previous = held

            if self.range_unit:
                self.nav_cycle(cycle)

            if self.commit_pending and not self.enable and not self.in_flight(cycle):
                self.idle_commit(cycle)

        for shot in self.flight:
            if shot.fate == "pending":
                self.warn(case.cycles, f"shot seq={shot.seq} not finished at the end of the case")
        self.check_races(case.ops)
        if self.range_unit:
            self.check_nav_races()
        return Result(self.records, case.ops, self.shots, self.overruns,
                      list(self.counters), self.warnings, self.events,
                      self.nav_beats())

    def in_flight(self, cycle):
        self.flight = [s for s in self.flight if s.slot is None or s.slot + readings.IN_FLIGHT_AFTER_SLOT >= cycle]
        return any(s.trigger < cycle for s in self.flight)

    # --------------------------------------------------------------------------
    # Trigger (section 4.1)
    # --------------------------------------------------------------------------
    def counted_trigger(self, cycle, edges):
        figures = self.figures
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFFFFFF
        self.events["seq"].append(cycle)

        self.shot_queue = [s for s in self.shot_queue if s.last is None or s.last >= cycle]
        if len(self.shot_queue) >= figures.queue:
            self.count("OVERRUNS", cycle)
            self.overruns.append((seq, cycle))
            self.pending_overruns.append(cycle)
            return

        self.count("TRIGGERS", cycle)
        if self.search is not None:
            self.decide(self.search, cycle, forced=True)

        previous = self.last_shot
        if previous is None or self.enable_was_zero:
            k = 0
        else:
            k = previous.k + 1 if previous.k + 1 < previous.shots else 0
        self.enable_was_zero = False

        marked = False
        if self.commit_pending and k == 0:
            self.step1(cycle)
            marked = True
        copy = Settings(self.staged, figures)
        skew = any(copy.ch_enable[c] and not edges[c] for c in range(figures.channels))
        tod = (self.case.tod_base + cycle) & ((1 << 64) - 1)
        shot = Shot(seq=seq, trigger=cycle, tod=tod, k=k, shots=copy.shots,
                    gen=self.generation, copy=copy, marked=marked, skew=skew,
                    previous=previous)
        if skew:
            self.count("SKEW", cycle)
        self.shots.append(shot)
        self.shot_queue.append(shot)
        self.flight.append(shot)
        self.events["boundary"].append(cycle)
        self.last_shot = shot

        start = cycle + copy.t0_start
        end = start + copy.t0_length - 1
        shot.window = (start, end)
        shot.crossing = capture.t0_crossing(self.t0, start, end, copy.t0_threshold)
        shot.decide = shot.crossing[0] // 4 if shot.crossing else end
        self.search = shot
        if shot.decide == cycle:
            self.decide(shot, cycle, forced=False)

    # --------------------------------------------------------------------------
    # T0 decision and placement (sections 4.2 and 4.3)
    # --------------------------------------------------------------------------
    def decide(self, shot, cycle, forced):
        self.search = None
        shot.decision = cycle
        if shot.crossing is not None and shot.crossing[0] // 4 == cycle:
            shot.t0_sample, shot.t0_fraction = shot.crossing
        else:
            if not forced and cycle != shot.window[1]:
                raise ModelError("T0 search decided early")
            shot.t0_missing = True
            shot.t0_sample = 4 * shot.trigger + shot.copy.t0_nominal
            shot.t0_fraction = 0
            self.count("T0_MISSING", cycle)
        if self.range_unit:
            self.unplaced.append(shot)
            self.place_due(cycle)
        else:
            self.place(shot)

    def binding_cycle(self, shot):
        previous = shot.previous
        binding = shot.decision
        if previous is not None:
            binding = max(binding, previous.binding)
            if shot.copy.tracking and shot.k == 0:
                binding = max(binding, previous.last + capture.TRACKER_LATENCY)
        return binding

    def place_due(self, cycle):
        """Place decided shots in order once their binding cycle B is reached.

        With tracking, B can lie after the T0 decision, and the delay takes the
        tracker value held in cycle B (section 4.3).
        """
        while self.unplaced:
            shot = self.unplaced[0]
            previous = shot.previous
            if previous is not None and previous.last is None:
                raise ModelError(f"shot seq={shot.seq} decided before seq={previous.seq} was placed")
            if self.binding_cycle(shot) > cycle:
                return
            self.unplaced.pop(0)
            self.place(shot)

    def place(self, shot):
        copy = shot.copy
        previous = shot.previous
        binding = shot.decision
        if previous is not None:
            binding = max(binding, previous.binding)
            if copy.tracking and shot.k == 0:
                binding = max(binding, previous.last + capture.TRACKER_LATENCY)
        shot.binding = binding
        if shot.k == 0 and self.range_unit:
            source = self.tracker.source(copy.tracking, copy.gate_delay)
            tracked = copy.tracking and self.tracker.value is not None
            shot.delay_source = "tracker" if tracked else "GATE_DELAY"
            shot.bound_delay = capture.clamp(source, copy.delay_min, copy.delay_max)
        elif shot.k == 0:
            # No tracker value exists without the range unit
            shot.bound_delay = capture.clamp(copy.gate_delay, copy.delay_min, copy.delay_max)
        else:
            shot.bound_delay = previous.bound_delay
        shot.nominal = shot.t0_sample + shot.bound_delay
        previous_last = previous.last if previous is not None else None
        shot.deferral, shot.first = capture.place(shot.t0_sample, shot.bound_delay,
                                                  binding, previous_last)
        shot.placed_delay = min(shot.bound_delay + 4 * shot.deferral, capture.DELAY_LIMIT)
        shot.last = (shot.first + self.figures.gate - 1) // 4
        shot.slot = shot.last + RECORD_LATENCY
        if shot.deferral:
            self.count("DEFERRED", binding, shot.first // 4)
        open_cycle = shot.first // 4
        if open_cycle in self.gate_open_at or shot.slot in self.slot_at:
            raise ModelError(f"two gates meet at cycle {open_cycle}")
        self.gate_open_at[open_cycle] = shot
        self.slot_at[shot.slot] = shot
        if self.range_unit:
            self.match_at[shot.last + ranging.MATCH_LAG] = shot
        self.events["boundary"].append(shot.slot)

    # --------------------------------------------------------------------------
    # Gate (section 4.4) and processing (section 5)
    # --------------------------------------------------------------------------
    def open_gate(self, shot, cycle):
        figures = self.figures
        if shot.marked:
            self.step2(cycle)
        active = Settings(self.active, figures)
        if active[regs.CH_ENABLE] != shot.copy[regs.CH_ENABLE]:
            raise ModelError("active and placement copies differ in CH_ENABLE")
        first = shot.first
        end = first + figures.gate
        if end > self.samples.shape[1]:
            return
        shot.active = active
        window = self.samples[:, first - capture.WINDOW:first]
        baseline, noise = capture.baseline_and_noise(window)
        gate = capture.gate_samples(self.samples, self.valid, first, figures.gate, baseline)
        clip = self.clip[:, first:end]
        enabled = np.array(active.ch_enable)
        shot.invalid = bool((~self.valid[enabled, first - capture.WINDOW:end]).any())
        shot.baseline = baseline.tolist()
        shot.noise = noise.tolist()
        if shot.invalid:
            self.count("INVALID", shot.trigger, shot.slot)

        used = dsp.table_entries_used(active.gain_step, figures.gate)
        self.tables["gain"].require_written(used, shot.seq)
        table = self.tables["gain"].active()
        if self.accumulate:
            if shot.k == 0:
                self.accumulator = dsp.Accumulator(figures.channels, figures.gate)
            streamed = self.accumulator.shot(shot.k, shot.shots, shot.deferral > 0, gate, clip,
                                             noise, shot.t0_fraction)
        else:
            streamed = dsp.Streamed(gate, clip, noise, 1, shot.t0_fraction, False, False)
        shot.streamed = streamed
        shot.lanes = dsp.process(streamed.samples, streamed.clip, streamed.noise,
                                 streamed.count, active, figures, table)
        if self.range_unit:
            self.search_bottom(shot, active, table)
            if shot.k == shot.shots - 1:
                self.schedule(shot.last + capture.TRACKER_LATENCY,
                              lambda c, s=shot: self.track(s))

    # --------------------------------------------------------------------------
    # Record slot and output queue (sections 4.5, 6)
    # --------------------------------------------------------------------------
    def record_slot(self, shot, cycle):
        if shot.lanes is None:
            raise ModelError(f"shot seq={shot.seq} reaches its slot unprocessed")
        if self.held_previous >= OUTPUT_QUEUE:
            shot.fate = f"dropped at {cycle}"
            self.pending_drops += 1
            self.count("DROPPED", cycle)
            return
        counted = [c for c in self.pending_overruns if c + OVERRUN_LEAD <= cycle]
        self.pending_overruns = [c for c in self.pending_overruns if c + OVERRUN_LEAD > cycle]
        shot.lost = self.pending_drops + len(counted)
        self.pending_drops = 0
        shot.record = self.pack(shot)
        shot.fate = "queued"
        self.queue.append(shot)
        self.records.append((cycle, shot.record, shot))
        self.count("RECORDS", cycle)
        for name in ("NAV_STALE", "SATURATED"):
            if shot.flags & FLAG[name]:
                self.count(name, cycle)

    def pack(self, shot):
        lanes = shot.lanes
        nir = lanes["nir"]
        green = lanes["green"]
        reported = nir if nir.found else green
        flags = FLAG["NO_BOTTOM"]
        if self.range_unit:
            flags = self.range_flags(shot)
        if not reported.found:
            flags |= FLAG["NO_SURFACE"]
        if nir.found:
            flags |= FLAG["SURF_NIR"]
        if reported.found and reported.clipped:
            flags |= FLAG["SURF_CLIPPED"]
        if reported.found and reported.edge:
            flags |= FLAG["SURF_EDGE"]
        if shot.t0_missing:
            flags |= FLAG["T0_MISSING"]
        if shot.deferral:
            flags |= FLAG["DEFERRED"]
        if shot.skew:
            flags |= FLAG["TRIG_SKEW"]
        if shot.invalid:
            flags |= FLAG["SAMPLE_INVALID"]
        if readings.NAV_STALE_WHILE_UNBUILT and not self.range_unit:
            flags |= FLAG["NAV_STALE"]
        if shot.streamed.saturated:
            flags |= FLAG["SATURATED"]
        if shot.lost:
            flags |= FLAG["LOST"]
        if shot.k == shot.shots - 1:
            flags |= FLAG["FINAL"]
        shot.flags = flags

        streamed = shot.streamed
        fields = {
            "SEQ": shot.seq, "TOD": shot.tod, "FLAGS": flags, "GEN": shot.gen,
            "LOST": min(shot.lost, LOST_LIMIT), "K": shot.k, "COUNT": streamed.count,
        }
        delay, fraction = self.record_delay(shot)
        if reported.found:
            surf_range = 256 * delay + reported.position + fraction
            fields["SURF_RANGE"] = min(max(surf_range, 0), dsp.LIMIT_24)
            fields["SURF_AMP"] = min(reported.amplitude, dsp.AMP_LIMIT)
            fields["SURF_WIDTH"] = reported.width
        if self.range_unit:
            fields.update(self.range_fields(shot))
        return pack_record(fields)

    def record_delay(self, shot):
        """Delay and T0 fraction of the record (section 5.4)."""
        streamed = shot.streamed
        single = shot.shots == 1 and readings.N1_IS_SINGLE_SHOT
        if streamed.final and not single:
            return shot.bound_delay, streamed.fraction
        return shot.placed_delay, shot.t0_fraction

    # --------------------------------------------------------------------------
    # Bottom, range and tracker (sections 5.5 to 5.7)
    # --------------------------------------------------------------------------
    def search_bottom(self, shot, active, table):
        lanes = shot.lanes
        gain = dsp.gain_curve(table, active.gain_step, self.figures.gate)
        settings = bottom.BottomSettings.from_copy(active.copy)
        green, nir = lanes["green"], lanes["nir"]
        if green.found or nir.found:
            used = dsp.table_entries_used(settings.decay_step, self.figures.gate)
            self.tables["decay"].require_written(used, shot.seq)
        decay = self.tables["decay"].active()
        shot.bottom = bottom.search(lanes["green_y"], gain, lanes["lane_noise"][0], settings,
                                    decay, green, nir)

    def range_flags(self, shot):
        if shot.nav is None:
            raise ModelError(f"shot seq={shot.seq} reaches its slot without a nav match")
        result = shot.bottom
        flags = 0 if result.found else FLAG["NO_BOTTOM"]
        if result.found and result.edge:
            flags |= FLAG["BOT_EDGE"]
        if result.shallow:
            flags |= FLAG["SHALLOW"]
        if result.start_edge:
            flags |= FLAG["START_EDGE"]
        if shot.nav.stale:
            flags |= FLAG["NAV_STALE"]
        return flags

    def range_fields(self, shot):
        result = shot.bottom
        fields = result.fields()
        if result.found:
            group_index = shot.active[regs.GROUP_INDEX]
            shot.depth = ranging.depth_detail(result.water_path, shot.nav.sine, group_index)
            fields["DEPTH_MM"] = shot.depth.depth_mm
            fields["HORIZ_MM"] = shot.depth.horiz_mm & 0xFFFF
        return fields

    def track(self, shot):
        if shot.lanes is None:
            return
        active = shot.active
        reported = shot.lanes["nir"] if shot.lanes["nir"].found else shot.lanes["green"]
        delay, _ = self.record_delay(shot)
        self.tracker.final_record(
            reported.found, reported.position, delay,
            active[regs.TRACK_TARGET] & 0xFFFFF,
            active[regs.TRACK_STEP] & 0xFFFF,
            active[regs.TRACK_CTRL] >> 8 & 0xFF)

    def nav_cycle(self, cycle):
        tvalid, data = self.nav_stream.offer(cycle)
        shot = self.match_at.pop(cycle, None)
        flush = not self.enable and not self.in_flight(cycle)
        if flush != self.flushing:
            self.events["nav_flush"].append(cycle)
            self.flushing = flush
        taken, match = self.nav.step(tvalid, data, None if shot is None else shot.seq, flush)
        if taken:
            self.nav_stream.accept(cycle)
            self.events["nav_taken"].append(cycle)
        if match is not None:
            shot.nav = match

    def nav_beats(self):
        """(first cycle, data, handshake cycle or None) of every beat, in order."""
        beats = [(first, data, taken) for first, taken, data in self.nav_stream.taken]
        beats += [(first, data, None) for first, data in self.nav_stream.pending]
        return beats

    def check_nav_races(self):
        """A beat taken next to a change of the flush condition can go either way."""
        margin = NAV_FLUSH_MARGIN
        edges = self.events["nav_flush"]
        for taken in self.events["nav_taken"]:
            if any(abs(taken - edge) <= margin for edge in edges):
                self.warn(taken, "nav beat taken next to a change of the FIFO flush condition")

    # --------------------------------------------------------------------------
    # Commit (section 8.4)
    # --------------------------------------------------------------------------
    def step1(self, cycle):
        self.staged = dict(self.software)
        self.generation = (self.generation + 1) % 16
        self.commit_pending = False
        self.events["step1"].append(cycle)

    def step2(self, cycle, gated=True):
        """Step 2 at the marked gate's first bus cycle G, where the model
        processes the marked shot. The register port sees it in cycle X = G +
        STEP2_LAG: COMMIT_BUSY holds through X, and table reads taken from X -
        TABLE_READ_LEAD on return the new inactive bank."""
        self.active = dict(self.staged)
        self.active_generation = self.generation
        seen = cycle + STEP2_LAG if gated else cycle
        for kind, table in self.tables.items():
            if table.swap():
                self.events["swap"].append(cycle)
                if gated:
                    self.order_table_reads(kind, seen)
        self.table_reads = [read for read in self.table_reads
                            if read[0] >= seen - TABLE_READ_LEAD]
        self.commit_busy = False
        if gated:
            self.busy_through = seen
        self.events["step2"].append(cycle)

    def order_table_reads(self, kind, seen):
        """Reads already taken in or after X - TABLE_READ_LEAD are served
        after the swap, from the words held in their AR cycle."""
        table = self.tables[kind]
        for taken, read_kind, op, words in self.table_reads:
            if read_kind == kind and taken >= seen - TABLE_READ_LEAD:
                op.expect, op.mask = words[table.bank ^ 1]

    def busy(self, cycle):
        """COMMIT_BUSY in cycle: from the cycle after the COMMIT write to X."""
        return self.commit_busy or (self.busy_through is not None and cycle <= self.busy_through)

    def idle_commit(self, cycle):
        self.step1(cycle)
        self.step2(cycle, gated=False)
        self.events["idle_commit"].append(cycle)

    # --------------------------------------------------------------------------
    # Register port (sections 8.1 to 8.6)
    # --------------------------------------------------------------------------
    def check_op_spacing(self, ops):
        """The testbench keeps one read and one write in flight, so each
        operation leaves room for the response of the one of its kind before
        it."""
        previous = {}
        for op in ops:
            last = previous.get(op.kind)
            if last is not None:
                kind, _ = regs.decode(last.address, self.figures)
                gap = 32 if kind in ("gain", "decay") else 2
                if op.cycle - last.cycle < gap:
                    raise ModelError(f"register operation at {op.cycle} follows"
                                     f" {last.cycle} by less than {gap} cycles")
            previous[op.kind] = op
        for op in ops:
            for start, length in self.case.resets:
                if start - 4 <= op.cycle < start + length + 2:
                    raise ModelError(f"register operation at {op.cycle} meets reset at {start}")

    def status_word(self, cycle):
        idle = not self.in_flight_now
        if readings.IDLE_NEEDS_DISABLED:
            idle = idle and not self.enable
        return (int(self.busy(cycle)) * regs.STATUS_BUSY
                | int(self.commit_error) * regs.STATUS_ERR
                | int(idle) * regs.STATUS_IDLE
                | self.tables["gain"].bank << 4
                | int(self.tables["gain"].pending) << 5
                | self.tables["decay"].bank << 6
                | int(self.tables["decay"].pending) << 7
                | self.active_generation << 8
                | self.generation << 12)

    def issue(self, op, cycle):
        figures = self.figures
        kind, detail = regs.decode(op.address, figures)
        full = 0xFFFFFFFF
        if op.kind == "R":
            resp, data, mask = regs.OKAY, 0, full
            if kind == "const":
                data = detail
            elif kind == "ctrl":
                data = int(self.enable)
            elif kind == "status":
                self.in_flight_now = self.in_flight(cycle)
                data = self.status_word(cycle)
            elif kind == "seq":
                data = self.seq
            elif kind == "setting":
                data = self.software[op.address & 0x1FFC]
            elif kind == "counter":
                data = self.counters[detail]
            elif kind == "gain" or (kind == "decay" and self.range_unit):
                table = self.tables[kind]
                data, mask = table.read(detail)
                words = [table.read(detail, bank) for bank in (0, 1)]
                self.table_reads = [read for read in self.table_reads
                                    if read[0] >= cycle - TABLE_READ_LEAD]
                self.table_reads.append((cycle, kind, op, words))
            elif kind == "decay":
                resp = regs.SLVERR
                mask = full if readings.DECAY_READ_DATA_CHECKED else 0
            else:
                resp = regs.SLVERR
            op.resp, op.expect, op.mask = resp, data, mask
            return

        address = op.address & 0x1FFC
        lanes = regs.strobe_mask(op.strobe)
        op.expect, op.mask = None, None
        if kind == "ctrl":
            op.resp = regs.OKAY
            self.schedule(cycle + 1, lambda c, d=op.data, s=op.strobe: self.write_ctrl(c, d, s))
        elif kind == "status":
            op.resp = regs.OKAY
            if op.strobe & 1 and op.data & regs.STATUS_ERR:
                self.schedule(cycle + 1, lambda c: setattr(self, "commit_error", False))
        elif kind == "setting":
            if self.commit_pending:
                op.resp = regs.SLVERR
                return
            op.resp = regs.OKAY
            mask = detail[1]

            def write_setting(c, a=address, d=op.data, m=mask, l=lanes):
                self.software[a] = (self.software[a] & ~l | d & l) & m
            self.schedule(cycle + 1, write_setting)
        elif kind == "gain" or (kind == "decay" and self.range_unit):
            if op.strobe != 0xF or self.busy(cycle):
                op.resp = regs.SLVERR
                return
            op.resp = regs.OKAY
            self.schedule(cycle + 1,
                          lambda c, t=self.tables[kind], w=detail, d=op.data: t.write(w, d))
        else:
            op.resp = regs.SLVERR

    def schedule(self, cycle, effect):
        self.effects.setdefault(cycle, []).append(effect)

    def write_ctrl(self, cycle, data, strobe):
        if not strobe & 1:
            return
        enable = bool(data & regs.CTRL_ENABLE)
        if enable != self.enable:
            self.events["enable"].append(cycle)
        self.enable = enable
        if data & regs.CTRL_CLEAR:
            self.counters = [0] * len(regs.COUNTERS)
        if data & regs.CTRL_COMMIT:
            self.events["commit"].append(cycle)
            # Busy is taken in the cycle of the write, before its effect
            if self.busy(cycle - 1):
                self.commit_error = True
            else:
                self.commit_busy = True
                self.commit_pending = True

    # --------------------------------------------------------------------------
    # Races: operations whose outcome the specification leaves to a few cycles
    # --------------------------------------------------------------------------
    def check_races(self, ops):
        events = self.events
        margin = readings.RACE_MARGIN
        idle_windows = [(c, c + readings.IDLE_COMMIT_MARGIN) for c in events["idle_commit"]]
        # The idle commit may complete any time after COMMIT took effect
        for c in events["idle_commit"]:
            earlier = [e for e in events["commit"] if e <= c]
            if earlier:
                idle_windows.append((earlier[-1], c + readings.IDLE_COMMIT_MARGIN))

        def near(cycles, x, low=margin, high=margin):
            return any(x - low <= c <= x + high for c in cycles)

        def in_windows(x, low=margin, high=margin):
            return any(a - low <= x <= b + high for a, b in idle_windows)

        commit_cycles = events["step1"] + events["step2"] + events["commit"]
        for op in ops:
            kind, detail = regs.decode(op.address, self.figures)
            x = op.cycle
            where = f"{op.kind} {regs.name_of(op.address, self.figures)} at {x}"
            if kind == "status" and op.kind == "R":
                if near(commit_cycles, x) or in_windows(x):
                    self.warn(x, f"{where} meets a commit step")
                moving = events["boundary"] + events["enable"]
                if near(moving, x, readings.IDLE_MARGIN, readings.IDLE_MARGIN):
                    op.mask &= ~regs.STATUS_IDLE
            if kind == "seq" and near(events["seq"], x):
                self.warn(x, f"{where} meets a counted trigger")
            if kind == "counter" and op.kind == "R":
                for index, low, high in events["counter"]:
                    if index == detail and low - margin <= x <= high + margin:
                        self.warn(x, f"{where} meets a counter event")
            if kind == "ctrl" and op.kind == "W" and op.strobe & 1:
                if op.data & regs.CTRL_CLEAR:
                    for index, low, high in events["counter"]:
                        if low - margin <= x + 1 <= high + margin:
                            self.warn(x, f"{where} clears counters next to an event")
                if op.data & regs.CTRL_COMMIT:
                    gated = [c for c in events["step2"] if c not in events["idle_commit"]]
                    foreign = any(a != x + 1 and a - margin <= x <= b + margin
                                  for a, b in idle_windows)
                    if near(gated, x) or foreign:
                        self.warn(x, f"{where} writes COMMIT next to a commit step")
                if x + 1 in events["enable"] and in_windows(x + 1):
                    self.warn(x, f"{where} changes ENABLE inside an idle commit")
            if kind == "setting" and op.kind == "W":
                if near(events["step1"], x) or in_windows(x):
                    self.warn(x, f"{where} meets commit step 1")
            if kind == "gain" or (kind == "decay" and self.range_unit):
                # Table reads are ordered against a gated step 2 (section 8.6)
                gated = [c for c in events["step2"] if c not in events["idle_commit"]]
                if (op.kind == "W" and near(gated, x, margin, margin + 8)) or in_windows(x):
                    self.warn(x, f"{where} meets commit step 2")


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def main():
    import casefile

    parser = argparse.ArgumentParser(description="Run the reference model on a case folder")
    parser.add_argument("case", help="case folder")
    parser.add_argument("--trace", action="store_true", help="print the per-shot trace")
    parser.add_argument("--shot", type=int, action="append", help="only this sequence number")
    parser.add_argument("--lanes", action="store_true", help="print filter output around peaks")
    parser.add_argument("--no-range-unit", action="store_true",
                        help="leave out the bottom, range, nav and tracker units")
    args = parser.parse_args()

    started = time.time()
    case, expected = casefile.read_case(args.case)
    loaded = time.time()
    result = Model(case, range_unit=not args.no_range_unit).run()
    finished = time.time()

    if args.trace:
        for shot in result.shots:
            if args.shot and shot.seq not in args.shot:
                continue
            print(shot.describe(lanes=args.lanes))
        for seq, cycle in result.overruns:
            print(f"overrun seq={seq} at {cycle}")
    for text in result.warnings:
        print("warning:", text)

    errors = casefile.compare(result, expected)
    for text in errors[:40]:
        print("mismatch:", text)
    print(f"{case.name}: {len(result.records)} records, counters"
          f" {dict(zip(regs.COUNTERS, result.counters))}")
    print(f"read {loaded - started:.2f} s, model {finished - loaded:.2f} s,"
          f" {'files match the model' if not errors else f'{len(errors)} mismatches'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
