#!/usr/bin/env python3
# ==============================================================================
# gen_tracker.py : writes the gate tracker cases at the largest N
# ==============================================================================
"""Writes the gate tracker cases of the largest shot count of each build
(N = 64 large, N = 16 small) from fixed seeds.

    python3 dv/model/gen_tracker.py --out build/cases
    python3 dv/model/gen_tracker.py --out build/cases --only tracker_n16_small

One sequence follows another, and the surface of each is drawn at a planned
range from the outgoing pulse: on target, a step, a ramp, a step past
DELAY_MAX, lost surfaces up to TRACK_HOLD, a step past DELAY_MIN and the way
back. The delay bound for every sequence is checked against an independent
tracker computed from the model's FINAL records, against DELAY_MIN and
DELAY_MAX, and against the delay that each FINAL record's SURF_RANGE carries.
The cases are too large to commit and are written into the build folder.
"""

import dataclasses
import sys

import generators
import regs
from gen_cases import (counters, gain_table, profile, reported, require,
                       require_one_record_per_trigger, setup)
from regs import FIGURES
from slr_model import FLAG, Model, unpack_record
from stimulus import Scenario, Wave

# ------------------------------------------------------------------------------
# Plan
# ------------------------------------------------------------------------------
PERIOD = 768
TARGET_BIN = 400
TRACK_STEP = 100
TRACK_HOLD = 2
SPAN_HALF = 96
# Planned surface bin error against the target in samples, a sequence each.
# None draws no surface.
PLAN = (
    [("on", 0)] * 2
    + [("step", 250)] * 4
    + [("ramp", 280), ("ramp", 310), ("ramp", 340)]
    + [("over max", 600)] * 2
    + [("miss", None), ("over max", 600), ("miss", None), ("miss", None)]
    + [("under min", -250)] * 3
    + [("back", 0)] * 3
)
GATE_DELAY = {"large": 7200, "small": 6200}
ABOVE_MAX = 350
BELOW_MIN = 150
# The surface is drawn one sample past the planned error. A sequence's mean T0
# fraction, about half a sample, takes it back to the middle of the sample, so
# that the floor in the tracker's error gives the planned value.
CENTRE = 1.0


def limits(build):
    delay = GATE_DELAY[build]
    return delay - BELOW_MIN, delay + ABOVE_MAX


def planned_delays(build):
    """Delay bound for every sequence when each record measures its planned
    error exactly (section 5.7), used as the first placement guess."""
    low, high = limits(build)
    value, misses, delays = None, 0, []
    for kind, offset in PLAN:
        bound = min(max(GATE_DELAY[build] if value is None else value, low), high)
        delays.append(bound)
        error = None if offset is None else GATE_DELAY[build] + offset - bound
        value, misses = track(value, misses, bound, error)
    return delays


def track(value, misses, bound, error):
    """Tracker value and miss count after a sequence bound to delay bound
    whose surface is error samples off the target, or missed (error None)."""
    if error is None:
        misses += 1
        return (None if misses >= TRACK_HOLD else value), misses
    return max(0, min(0xFFFF, bound + max(-TRACK_STEP, min(TRACK_STEP, error)))), 0


# ------------------------------------------------------------------------------
# Placement
# ------------------------------------------------------------------------------
def gates(shots):
    return [(shot.first, shot.placed_delay, shot.t0_fraction) for shot in shots]


def guessed(shots, delays, shots_per_record):
    """Shots moved to the planned delays, keeping their T0."""
    moved = []
    for index, shot in enumerate(shots):
        if shot.first is None or shot.t0_sample is None:
            moved.append(shot)
            continue
        delay = delays[min(index // shots_per_record, len(delays) - 1)]
        moved.append(dataclasses.replace(shot, first=shot.t0_sample + delay, placed_delay=delay))
    return moved


def settle(scn, placement_shots, limit=40):
    """Waveforms drawn at the given placement, the model run, and again until
    no gate moves. Starting from the planned delays saves a model run per
    sequence."""
    case = scn.case
    case.ops.sort(key=lambda op: op.cycle)
    adc = case.adc.copy()
    valid = case.adc_valid.copy()
    state = scn.rng.bit_generator.state
    first = Model(case).run()
    case.nav = scn.nav.beats(first)
    shots = placement_shots(first.shots)
    for _ in range(limit):
        scn.rng.bit_generator.state = state
        case.adc[:] = adc
        case.adc_valid[:] = valid
        for shot in shots:
            if shot.first is not None and shot.trigger in scn.waves:
                scn.fill(shot.first, scn.waves[shot.trigger], shot)
        result = Model(case).run()
        if gates(result.shots) == gates(shots):
            return result
        shots = result.shots
    raise AssertionError(f"{case.name}: the gates do not settle")


# ------------------------------------------------------------------------------
# Intent
# ------------------------------------------------------------------------------
def record_delay(final):
    """Delay carried by a FINAL record's SURF_RANGE (section 5.4)."""
    fields = unpack_record(final.record)
    surface = reported(final)
    rest = fields["SURF_RANGE"] - surface.position - final.streamed.fraction
    require(rest % 256 == 0, f"seq {final.seq}: SURF_RANGE {fields['SURF_RANGE']}")
    return rest // 256


def check_tracking(result, build, shots_per_record):
    require_one_record_per_trigger(result)
    low, high = limits(build)
    shots = result.shots
    sequences = [shots[i:i + shots_per_record] for i in range(0, len(shots), shots_per_record)]
    require(len(sequences) == len(PLAN), f"{len(sequences)} sequences")
    require(all(s.shots == shots_per_record for s in shots), "N")
    in_air = max(sum(1 for other in shots if other.trigger <= shot.trigger <= other.last)
                 for shot in shots)
    require(in_air >= 3, f"{in_air} shots in air")

    value, misses = None, 0
    bound, sources, kinds = [], [], []
    for (kind, offset), sequence in zip(PLAN, sequences):
        first, final = sequence[0], sequence[-1]
        where = f"{kind} seq {first.seq}"
        require([s.k for s in sequence] == list(range(shots_per_record)), f"{where}: k")
        require(len({s.bound_delay for s in sequence}) == 1, f"{where}: one delay a sequence")
        require(not any(s.deferral for s in sequence), f"{where}: deferred")
        expected = min(max(GATE_DELAY[build] if value is None else value, low), high)
        require(first.bound_delay == expected,
                f"{where}: delay {first.bound_delay}, independent tracker {expected}")
        require(low <= first.bound_delay <= high, f"{where}: delay outside the limits")
        require(first.delay_source == ("GATE_DELAY" if value is None else "tracker"),
                f"{where}: source {first.delay_source}")
        bound.append(first.bound_delay)
        sources.append(first.delay_source)
        kinds.append(kind)

        fields = unpack_record(final.record)
        require(fields["FLAGS"] & FLAG["FINAL"] and fields["COUNT"] == shots_per_record,
                f"{where}: FINAL record of {shots_per_record} shots")
        surface = reported(final)
        require(surface.found == (offset is not None), f"{where}: surface {surface.found}")
        error = None
        if offset is not None:
            require(record_delay(final) == first.bound_delay, f"{where}: SURF_RANGE delay")
            error = (surface.position - TARGET_BIN * 256) // 256
            require(error == GATE_DELAY[build] + offset - first.bound_delay,
                    f"{where}: measured error {error}, planned"
                    f" {GATE_DELAY[build] + offset - first.bound_delay}")
        value, misses = track(value, misses, first.bound_delay, error)

    # Every part of the plan shows what it is for
    delay = GATE_DELAY[build]
    rises = [b - a for a, b in zip(bound[2:6], bound[3:7])]
    require(bound[3] == delay + TRACK_STEP and rises[:2] == [TRACK_STEP] * 2,
            f"step limited to TRACK_STEP: {bound[:7]}")
    require(max(bound) == high and bound.count(high) >= 3, f"held at DELAY_MAX: {bound}")
    require(min(bound) == low and bound.count(low) >= 2, f"held at DELAY_MIN: {bound}")
    ramp = [bound[i] for i, k in enumerate(kinds) if k == "ramp"]
    require(ramp[1] - ramp[0] == 30 and ramp[2] - ramp[1] == 30, f"ramp followed: {ramp}")
    held = [i for i, k in enumerate(kinds) if k == "miss"]
    require(sources[held[0] + 1] == "tracker" and bound[held[0] + 1] == high,
            "value held after one miss")
    require(sources[held[-1] + 1] == "GATE_DELAY" and bound[held[-1] + 1] == delay,
            f"GATE_DELAY after {TRACK_HOLD} misses")
    require(bound[-1] == delay, f"back on target: {bound[-3:]}")
    return bound


# ------------------------------------------------------------------------------
# Case
# ------------------------------------------------------------------------------
def case_tracker(build, name, seed):
    figures = FIGURES[build]
    shots_per_record = figures.max_shots
    delay = GATE_DELAY[build]
    low, high = limits(build)
    cycles = 12000 + PERIOD * shots_per_record * len(PLAN)
    scn = Scenario(name, build, cycles, seed)
    values = profile(build, {
        regs.SHOTS: shots_per_record,
        regs.GATE_DELAY: delay,
        regs.DELAY_MIN: low,
        regs.DELAY_MAX: high,
        regs.TRACK_CTRL: TRACK_HOLD << 8 | 1,
        regs.TRACK_TARGET: TARGET_BIN * 256,
        regs.TRACK_STEP: TRACK_STEP,
    })
    start = setup(scn, values, gain_table(seed))
    cycle = start
    for kind, offset in PLAN:
        for _ in range(shots_per_record):
            at = cycle + int(scn.rng.integers(0, 20))
            if offset is None:
                wave = Wave(kind="noise", span=(0, 64))
            else:
                wave = Wave(range=delay + TARGET_BIN + offset + CENTRE, span_half=SPAN_HALF)
            scn.trigger(at, wave)
            cycle += PERIOD
    # Counters after the last slot
    scn.next_op = cycle + 4000
    scn.read_counters()
    scn.resize(scn.next_op + 16)

    delays = planned_delays(build)
    result = settle(scn, lambda shots: guessed(shots, delays, shots_per_record))
    for op in result.ops:
        wanted = scn.intent.get(id(op))
        if wanted is not None and wanted != op.resp:
            raise AssertionError(f"{name}: {op.kind} 0x{op.address:x} answers {op.resp}")
    if result.warnings:
        raise AssertionError(f"{name}: " + "; ".join(result.warnings))
    slots = [slot for slot, _, _ in result.records]
    require(max(slots) + 40 < scn.case.cycles - 200, "counters read after the last slot")
    bound = check_tracking(result, build, shots_per_record)
    return scn, result, bound


CASES = {
    "tracker_n64_large": "large",
    "tracker_n16_small": "small",
}


def summary(name, scn, result, bound, size, seconds):
    return (f"{name:20s} {scn.case.cycles:8d} cycles {len(result.records):5d} records"
            f" {size / 1e6:6.2f} MB {seconds:6.1f} s  delays {bound}  {counters(result)}")


def main():
    return generators.pooled_main(
        __doc__.splitlines()[0], CASES,
        "Generated by dv/model/gen_tracker.py. Do not edit by hand.", case_tracker, summary)


if __name__ == "__main__":
    sys.exit(main())
