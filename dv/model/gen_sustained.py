#!/usr/bin/env python3
# ==============================================================================
# gen_sustained.py : writes the sustained-rate cases
# ==============================================================================
"""Writes the sustained-rate cases from fixed seeds: every enabled channel
at the build's highest trigger rate for 2,048 consecutive triggers with
random content, single shots for the first half and the build's largest N
for the second.

    python3 dv/model/gen_sustained.py --out build/cases
    python3 dv/model/gen_sustained.py --out build/cases --only sustained_small

The large build runs at 500 kHz, a trigger every 768 cycles. The small build
runs at its highest rate, a trigger every 384 cycles (1 MHz): a gate of 1,024
samples takes 256 bus cycles and the next gate may open no earlier than 128
cycles after it closes. Each shot draws an ordinary return with or without a
bottom, a clipped return or an empty gate. Some triggers come early, so that
their gates are deferred, some have no T0, some nav beats come late or not at
all, and stall windows on the record port fill the output queue at times, so
that records are dropped. The generator prints the counters and stops when
one of these events does not occur. The cases are too large to commit and
are written into the build folder.
"""

import sys
import zlib

import numpy as np

import generators
import regs
from gen_cases import counters, gain_table, profile, require, setup
from regs import FIGURES
from slr_model import FLAG
from stimulus import NavPlan, Scenario, Wave

# ------------------------------------------------------------------------------
# Plan
# ------------------------------------------------------------------------------
TRIGGERS = 2048
QUEUE = 16
SETTINGS = {
    # build: trigger period in cycles, gate delay in samples, early trigger
    # lead in cycles
    "large": (768, 7200, (140, 260)),
    "small": (384, 2400, (20, 90)),
}
# Shares of the shots, per thousand
EARLY = 25
T0_MISSING = 25
NAV_MISSING = 20
NAV_LATE = 20
CLIPPED = 120
EMPTY = 120
BOTTOM = 400
# Stall windows: short ones often, and a few longer than the queue takes
SHORT_STALL = (1, 2000)
SHORT_GAP = (500, 6000)
LONG_STALLS = 4


def random_wave(rng, gate):
    draw = int(rng.integers(0, 1000))
    if draw < EMPTY:
        return "empty", Wave(kind="noise", span=(0, 64))
    surface = float(rng.uniform(80, gate - 240))
    if draw < EMPTY + CLIPPED:
        return "clipped", Wave(kind="clipped", surface=surface,
                               span=(int(surface) - 40, int(surface) + 80))
    green = float(rng.uniform(120, 900))
    nir = float(rng.uniform(0, 900)) if rng.integers(0, 4) else 0.0
    wave = Wave(surface=surface, green=green, nir=nir, nir_shift=float(rng.uniform(-0.5, 0.5)))
    high = int(surface) + 60
    if int(rng.integers(0, 1000)) < BOTTOM:
        wave.bottom = float(rng.uniform(30, 140))
        wave.bottom_amp = float(rng.uniform(60, 300))
        high = int(surface + wave.bottom) + 40
    wave.span = (int(surface) - 40, min(gate, high))
    return "ordinary", wave


# ------------------------------------------------------------------------------
# Case
# ------------------------------------------------------------------------------
def case_sustained(build, name, seed):
    figures = FIGURES[build]
    period, delay, early = SETTINGS[build]
    gate_cycles = figures.gate // 4
    cycles = 16000 + period * TRIGGERS + 4 * delay
    scn = Scenario(name, build, cycles, seed)
    rng = scn.rng
    values = profile(build, {
        regs.SHOTS: 1,
        regs.GATE_DELAY: delay,
        regs.T0_NOMINAL: 14,
    })

    # Nav beats: most follow their trigger, some never come, some come after
    # the shot's gate has ended
    missing = tuple(int(i) for i in np.flatnonzero(rng.integers(0, 1000, TRIGGERS) < NAV_MISSING))
    late_draw = rng.integers(0, 1000, TRIGGERS) < NAV_LATE
    late_after = rng.integers(3, 200, TRIGGERS)
    offered = {}
    for index in np.flatnonzero(late_draw):
        index = int(index)
        if index in missing:
            continue
        offered[index] = (lambda shot, cycle, wait=int(late_after[index]):
                          cycle + 40 if shot is None or shot.last is None
                          else shot.last + wait)
    scn.nav = NavPlan(zlib.crc32((name + " nav").encode()), latency=(24, 300),
                      missing=missing, offered=offered)
    start = setup(scn, values, gain_table(seed))

    kinds = []
    early_cycles = []
    cycle = start
    for index in range(TRIGGERS):
        at = cycle
        if index and int(rng.integers(0, 1000)) < EARLY:
            at -= int(rng.integers(early[0], early[1] + 1))
            early_cycles.append(at)
        kind, wave = random_wave(rng, figures.gate)
        kinds.append(kind)
        t0 = int(rng.integers(0, 1000)) >= T0_MISSING
        scn.trigger(at, wave, t0=t0)
        cycle += period
    last_trigger = cycle - period

    # The second half accumulates the build's largest N
    halfway = start + period * (TRIGGERS // 2) + period // 2
    scn.write(regs.SHOTS, figures.max_shots, at=halfway)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)

    # Stall windows on the record port
    stall_at = start + 2000
    long_starts = set(int(c) for c in np.linspace(start + 20 * period, last_trigger - 40 * period,
                                                  LONG_STALLS))
    while stall_at < last_trigger:
        if long_starts and stall_at >= min(long_starts):
            long_starts.discard(min(long_starts))
            length = QUEUE * period + int(rng.integers(2 * period, 6 * period))
        else:
            length = int(rng.integers(SHORT_STALL[0], SHORT_STALL[1] + 1))
        scn.stall(stall_at, stall_at + length - 1)
        stall_at += length + int(rng.integers(SHORT_GAP[0], SHORT_GAP[1] + 1))

    # Counters after the last slot
    scn.next_op = last_trigger + delay // 4 + gate_cycles + 128 + 2000
    scn.read_counters()
    scn.resize(scn.next_op + 16)
    result = scn.build()

    # Intent
    shots = result.shots
    count = counters(result)
    flags = [shot.flags for shot in shots if shot.record is not None]
    events = {
        "triggers": len(shots) + len(result.overruns),
        "records": len(result.records),
        "dropped": sum(1 for shot in shots if shot.fate.startswith("dropped")),
        "overruns": len(result.overruns),
        "deferred": sum(1 for shot in shots if shot.deferral),
        "t0 missing": sum(1 for shot in shots if shot.t0_missing),
        "nav stale": sum(1 for f in flags if f & FLAG["NAV_STALE"]),
        "clipped surfaces": sum(1 for f in flags if f & FLAG["SURF_CLIPPED"]),
        "no surface": sum(1 for f in flags if f & FLAG["NO_SURFACE"]),
        "bottoms": sum(1 for f in flags if not f & FLAG["NO_BOTTOM"]),
        "lost flags": sum(1 for f in flags if f & FLAG["LOST"]),
        "sums": sum(1 for shot in shots if shot.shots > 1 and shot.k == shot.shots - 1
                    and shot.record is not None),
        "early triggers": len(early_cycles),
        "nav beats missing": len(missing),
        "nav beats late": len(offered),
    }
    in_air = [sum(1 for other in shots[max(0, i - 8):i] if other.last is not None
                  and other.last >= shot.trigger) for i, shot in enumerate(shots)]
    before_close = sum(1 for n in in_air if n)
    events["triggers before the previous gate closes"] = before_close
    events["most shots in air"] = max(in_air) + 1

    require(events["triggers"] >= 2000, "2,000 triggers")
    require(count["TRIGGERS"] == len(shots) and count["RECORDS"] == events["records"],
            "TRIGGERS and RECORDS counters")
    require(count["DROPPED"] == events["dropped"] > 0, "records dropped")
    require(count["DEFERRED"] == events["deferred"] > 0, "gates deferred")
    require(count["T0_MISSING"] == events["t0 missing"] > 0, "missing T0")
    require(count["NAV_STALE"] == events["nav stale"] > 0, "stale nav")
    require(events["records"] + events["dropped"] == len(shots), "a record or a drop a shot")
    require(events["clipped surfaces"] > 0 and events["no surface"] > 0, "clipped and empty")
    require(events["bottoms"] > 0 and events["lost flags"] > 0, "bottoms and LOST")
    require(events["most shots in air"] >= 2 and before_close > TRIGGERS // 2, "pulses in air")
    late_stale = 0
    by_seq = {shot.seq: shot for shot in shots}
    for first, data, taken in result.nav:
        shot = by_seq.get(data & 0xFFFF)
        if shot is not None and shot.last is not None and taken > shot.last + 1:
            late_stale += bool(shot.flags & FLAG["NAV_STALE"])
    require(late_stale > 0, "a late nav beat leaves its shot stale")

    # Sums with deferred shots and dropped records inside their sequences
    many = [shot for shot in shots if shot.shots == figures.max_shots]
    require(len(many) > TRIGGERS // 3 and events["sums"] > 0, "second half accumulates")
    require(any(shot.deferral for shot in many), "deferred shots inside sequences")
    require(any(shot.fate.startswith("dropped") for shot in many), "drops while accumulating")
    events["deferred while accumulating"] = sum(1 for shot in many if shot.deferral)
    events["dropped while accumulating"] = sum(1 for shot in many
                                               if shot.fate.startswith("dropped"))
    events["stale from late beats"] = late_stale
    for slot, _, shot in result.records:
        require(slot == shot.last + 128, f"seq {shot.seq}: slot {slot}")
    return scn, result, events


CASES = {
    "sustained_large": "large",
    "sustained_small": "small",
}


def summary(name, scn, result, events, size, seconds):
    text = ", ".join(f"{key} {value}" for key, value in events.items())
    return (f"{name}: {scn.case.cycles} cycles, {size / 1e6:.2f} MB,"
            f" {seconds:.1f} s\n  {text}\n  counters {counters(result)}")


def main():
    return generators.pooled_main(
        __doc__.splitlines()[0], CASES,
        "Generated by dv/model/gen_sustained.py. Do not edit by hand.", case_sustained, summary)


if __name__ == "__main__":
    sys.exit(main())
