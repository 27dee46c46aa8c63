#!/usr/bin/env python3
# ==============================================================================
# gen_cases.py : writes the top-level test cases
# ==============================================================================
"""Writes every top-level case folder under dv/tests/cases from fixed seeds.

    python3 dv/model/gen_cases.py                 # all cases
    python3 dv/model/gen_cases.py --only smoke_small --only smoke_large
    python3 dv/model/gen_cases.py --list

Each case is built by running the reference model twice (placement, then
expected values) and checking the scenario's own intent, for example that a
write is refused or that a record carries LOST. A case whose intent the model
does not confirm stops the generator.
"""

import dataclasses
import math
import sys
import time
import zlib
from pathlib import Path

import numpy as np

import calibration
import case_settings
import dsp
import generators
import regs
from case_settings import decay_entries_for, entries_for
from regs import FIGURES
from slr_model import FLAG, Model, unpack_record
from stimulus import NavPlan, Scenario, Wave, nav_word

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
BUILDS = ("small", "large")


# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
# FILT_SHIFT, SURF_FACTOR and BOT_FACTOR of each build. BOT_FACTOR keeps the
# filtered noise of a whole gate below the bottom threshold: a noise-only gate
# needs about 2,900 (large) and 7,800 (small)
LANE_SETTINGS = {
    "large": (7 | 5 << 8, 6000 | 46000 << 16, 4500),
    "small": (7 | 6 << 8, 14000 | 30000 << 16, 11000),
}


def gain_table(seed, low=4096, high=12288, ripple=600, jitter=40):
    return case_settings.gain_table(seed, low, high, ripple, jitter)


def profile(build, changes=None):
    """Settings of a case as {offset: value}, in the order they are written."""
    return case_settings.profile(build, *LANE_SETTINGS[build], decay_step=3, changes=changes)


def surface_decay(values, table, build, waves=None, positions=None, margin=0.05):
    """Decay table of the waves' surface tail and volume backscatter."""
    gate = regs.FIGURES[build].gate
    if waves is None:
        waves = [Wave(), Wave(nir_shift=0.4), Wave(nir=0.0)]
    if positions is None:
        positions = [0.1 * gate, 0.45 * gate, 0.8 * gate]
    return calibration.surface_table(values, table, build, waves, positions, margin=margin)


def nav_seed(scn):
    return zlib.crc32((scn.case.name + " nav").encode())


def register_checks(scn):
    """Responses and field rules of the register port (section 8.1)."""
    okay, error = regs.OKAY, regs.SLVERR
    scn.read(0x014, resp=error)
    scn.read(0x2E0, resp=error)
    scn.write(0x400, 0xFFFFFFFF, resp=error)
    for address in (regs.ID, regs.BUILD, regs.SEQ_NEXT, regs.COUNTER_BASE):
        scn.write(address, 0x5A5A5A5A, resp=error)
    scn.read(regs.ID)
    scn.write(regs.SHOTS, 0xFFFFFFFF, resp=okay)
    scn.read(regs.SHOTS)
    scn.write(regs.GATE_DELAY, 0x12345678, strobe=0x2, resp=okay)
    scn.read(regs.GATE_DELAY + 1)
    scn.write(regs.CTRL, regs.CTRL_ENABLE, strobe=0x0, resp=okay)
    scn.read(regs.CTRL)
    scn.write(regs.GAIN_TABLE + 4, 0x11112222, strobe=0x7, resp=error)
    scn.write(regs.DECAY_TABLE + 4, 0x11112222, strobe=0xB, resp=error)
    scn.read(regs.DECAY_TABLE + 8, resp=okay)
    scn.write(regs.DECAY_TABLE, 0x10001000, resp=okay)
    scn.read(regs.DECAY_TABLE, resp=okay)
    scn.read(regs.STATUS)


def setup(scn, values, table, commit_while_disabled=True, entries=None, decay=None):
    """Load the gain and decay tables, write the settings, commit and enable.
    The decay table is the surface tail's unless given. Nav beats follow
    every counted trigger unless the scenario has its own. Returns a cycle
    from which triggers may follow."""
    build = scn.case.build
    if scn.nav is None:
        scn.nav = NavPlan(nav_seed(scn))
    if decay is None:
        decay = surface_decay(values, table, build)
    scn.read(regs.ID)
    scn.read(regs.BUILD)
    scn.read(regs.GATE_DELAY)
    scn.read(regs.STATUS)
    scn.load_gain(table, entries or entries_for(values, build))
    scn.read(regs.GAIN_TABLE + 4)
    scn.load_decay(decay, decay_entries_for(values, build))
    scn.read(regs.DECAY_TABLE + 4)
    scn.read(regs.STATUS)
    scn.settings(values)
    scn.read(regs.GATE_DELAY)
    scn.read(regs.SURF_FACTOR)
    if commit_while_disabled:
        scn.write(regs.CTRL, regs.CTRL_COMMIT)
        scn.skip(40)
        scn.read(regs.STATUS)
        scn.write(regs.CTRL, regs.CTRL_ENABLE)
    else:
        scn.write(regs.CTRL, regs.CTRL_ENABLE)
        scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
        scn.read(regs.STATUS)
    return scn.next_op + 40


def start_case(build, name, seed, cycles, changes=None):
    """Scenario on the profile with its changes and a seeded gain table,
    committed and enabled. Returns the scenario, its settings and a cycle from
    which triggers may follow."""
    scn = Scenario(name, build, cycles, seed)
    values = profile(build, changes)
    return scn, values, setup(scn, values, gain_table(seed))


def random_surface(scn):
    """Ordinary return at a random bin clear of both ends of the gate."""
    return Wave(surface=float(scn.rng.uniform(40, scn.figures.gate - 60)))


def spaced_triggers(scn, start, spacing, count):
    """count triggers spacing cycles apart from start, each with a random
    surface."""
    for index in range(count):
        scn.trigger(start + spacing * index, random_surface(scn))


def run(scn):
    """Placement run of the scenario as it stands."""
    scn.case.ops.sort(key=lambda op: op.cycle)
    return Model(scn.case).run()


def complete(scn, checks, one_record_per_trigger=False):
    """Final counter reads after the last slot, then the expected values,
    checked by checks and, where asked, for one record per trigger."""
    result = scn.settle(keep=False)
    slots = [s.slot for s in result.shots if s.slot is not None]
    scn.next_op = max([scn.next_op] + [slot + 40 for slot in slots])
    scn.read_counters()
    scn.resize(scn.next_op + 16)
    result = scn.build()
    for shot in result.shots:
        shot.wave = scn.waves.get(shot.trigger)
    checks(result)
    if one_record_per_trigger:
        require_one_record_per_trigger(result)
    plan = scn.nav
    if plan is not None and not (plan.missing or plan.offered or plan.extra):
        require_nav_in_time(result)
    return scn, result


def require_nav_in_time(result):
    """Every beat of a regular nav stream is taken when first offered and
    every record matches its beat."""
    waited = [(first, taken) for first, _, taken in result.nav if taken != first]
    require(not waited, f"nav beats held back: {waited[:4]}")
    stale = [shot.seq for _, _, shot in result.records if shot.flags & FLAG["NAV_STALE"]]
    require(not stale, f"records flagged NAV_STALE: {stale}")


# ------------------------------------------------------------------------------
# Checks of a scenario's intent
# ------------------------------------------------------------------------------
def require(condition, text):
    if not condition:
        raise AssertionError(text)


def reported(shot):
    lanes = shot.lanes
    return lanes["nir"] if lanes["nir"].found else lanes["green"]


def require_surfaces(result, tolerance=3.0):
    """Ordinary shots report a surface near the requested bin."""
    for slot, value, shot in result.records:
        wave = shot.wave
        if wave is None or wave.kind != "ordinary" or wave.green == 0:
            continue
        surface = reported(shot)
        require(surface.found, f"seq {shot.seq}: no surface")
        found = surface.position / 256.0
        expected = wave.surface + (wave.nir_shift if shot.lanes["nir"].found else 0.0)
        require(abs(found - expected) < tolerance,
                f"seq {shot.seq}: surface at {found:.2f}, placed at {expected:.2f}")


def require_one_record_per_trigger(result):
    require(not result.overruns, "no overruns")
    require(len(result.records) == len(result.shots), "one record per trigger")
    for slot, value, shot in result.records:
        require(slot == shot.last + 128 and shot.lost == 0, f"seq {shot.seq} slot")


def planned_shots(result, plan):
    """Index, plan entry, shot and message prefix of every planned shot."""
    for index, entry in enumerate(plan):
        shot = result.shots[index]
        yield index, entry, shot, f"seq {shot.seq}"


def counters(result):
    return dict(zip(regs.COUNTERS, result.counters))


def read_value(result, address, after=0):
    for op in result.ops:
        if op.kind == "R" and op.address == address and op.cycle >= after:
            return op
    raise AssertionError(f"no read of 0x{address:x} after {after}")


# ------------------------------------------------------------------------------
# smoke: a few ordinary shots
# ------------------------------------------------------------------------------
def case_smoke(build, name, seed):
    scn = Scenario(name, build, 40000, seed)
    table = gain_table(seed)
    register_checks(scn)
    if build == "small":
        values = profile(build, {regs.GAIN_STEP: 0})
        start = setup(scn, values, table, True, regs.TABLE_ENTRIES)
    else:
        values = profile(build, {regs.GAIN_STEP: 1})
        start = setup(scn, values, table, False, regs.TABLE_ENTRIES)
    gate = scn.figures.gate
    cycle = start
    for index in range(5):
        surface = float(scn.rng.uniform(30, gate - 60))
        scn.trigger(cycle, Wave(surface=surface, nir=0.0 if index == 2 else 800.0, nir_shift=0.4))
        cycle += 1000 + int(scn.rng.integers(0, 200))

    def checks(result):
        require_one_record_per_trigger(result)
        require_surfaces(result)
        require(result.shots[2].flags & FLAG["SURF_NIR"] == 0, "green surface on shot 2")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# pulses_in_air: 500 kHz with two to three shots in air
# ------------------------------------------------------------------------------
def case_pulses_in_air(build, name, seed):
    large = build == "large"
    scn = Scenario(name, build, 40000, seed)
    delay = 7200 if large else 6200
    # Tracking on with TRACK_STEP 0: the tracker returns each record's own
    # delay, so GATE_DELAY places every gate and each binding waits for the
    # tracker result of the shot before
    values = profile(build, {regs.GATE_DELAY: delay, regs.TRACK_CTRL: 6 << 8 | 1,
                             regs.TRACK_STEP: 0})
    start = setup(scn, values, gain_table(seed))
    gate = scn.figures.gate
    waves = [
        Wave(kind="empty"),
        Wave(kind="noise"),
        Wave(kind="full"),
        Wave(kind="clipped", surface=gate * 0.4),
        Wave(surface=gate * 0.55),
        Wave(surface=gate * 0.3, nir=0.0),
        Wave(surface=gate * 0.7, invalid=[(scn.figures.nir - 1, 40)]),
        Wave(surface=gate * 0.2, invalid=[(0, -3)]),
        Wave(surface=gate * 0.8, sigma=2.5),
    ]
    count = 12 if large else 14
    for index in range(count):
        wave = waves[index % len(waves)]
        if wave.kind == "ordinary":
            wave = Wave(**{**wave.__dict__, "surface": wave.surface + scn.rng.uniform(-20, 20)})
        scn.trigger(start + 768 * index, wave)

    def checks(result):
        require_one_record_per_trigger(result)
        require_surfaces(result)
        in_air = max(sum(1 for other in result.shots if other.trigger <= shot.trigger <= other.last)
                     for shot in result.shots)
        require(in_air >= 3, f"{in_air} shots in air")
        by_kind = {}
        for shot in result.shots:
            by_kind.setdefault(shot.wave.kind, []).append(shot)
        for shot in by_kind["empty"] + by_kind["full"]:
            require(shot.flags & FLAG["NO_SURFACE"], f"seq {shot.seq}: no surface expected")
        for shot in by_kind["clipped"]:
            require(shot.flags & FLAG["SURF_CLIPPED"], f"seq {shot.seq}: clipped surface")
        require(all(s.placed_delay == delay for s in result.shots), "placed with GATE_DELAY")
        invalid = [s for s in result.shots if s.wave.invalid]
        require(all(s.flags & FLAG["SAMPLE_INVALID"] for s in invalid), "invalid flags")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# overflow: the output queue fills during a stall
# ------------------------------------------------------------------------------
def case_overflow(build, name, seed):
    large = build == "large"
    spacing = 700 if large else 400
    dropped = 2 if large else 18
    scn, values, start = start_case(build, name, seed, 40000)
    total = 16 + dropped + 3
    spaced_triggers(scn, start, spacing, total)
    slots = [shot.slot for shot in run(scn).shots]
    # The last dropped record sees a transfer in cycle T - 1, with 16 held
    scn.stall(slots[0] - 5, slots[15 + dropped] - 2)

    def checks(result):
        counted = counters(result)
        require(counted["DROPPED"] == dropped, "dropped count")
        fates = [shot.fate for shot in result.shots]
        require(all(f.startswith("dropped") for f in fates[16:16 + dropped]), "dropped shots")
        after = result.shots[16 + dropped]
        require(after.lost == dropped and after.flags & FLAG["LOST"], "LOST on the next record")
        require(unpack_record(after.record)["LOST"] == min(dropped, 15), "LOST field")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# overrun: triggers faster than the shot queue drains
# ------------------------------------------------------------------------------
def queue_full(result, cycle, depth):
    held = [s for s in result.shots if s.trigger < cycle and s.last is not None and s.last >= cycle]
    return len(held) >= depth


def case_overrun(build, name, seed):
    large = build == "large"
    spacing = 200 if large else 120
    count = 16 if large else 12
    scn, values, start = start_case(build, name, seed, 60000)
    gate = scn.figures.gate
    spaced_triggers(scn, start, spacing, count)
    first = run(scn)
    # Overruns placed 7 and 8 cycles before a slot while the queue is full
    depth = scn.figures.queue
    edge_overruns = []
    leads = [7, 8]
    for shot in first.shots:
        if not leads:
            break
        cycle = shot.slot - leads[0]
        clash = any(abs(cycle - other) < 8 for other in scn.trigger_cycles)
        if not clash and queue_full(first, cycle, depth):
            scn.trigger(cycle, t0=False)
            edge_overruns.append((cycle, shot.seq, leads.pop(0)))
    last = max(s.slot for s in first.shots)
    scn.trigger(last + 300, Wave(surface=gate / 2))

    def checks(result):
        counted = counters(result)
        require(counted["OVERRUNS"] >= 3, "overruns")
        require(counted["DEFERRED"] >= 3, "deferred gates")
        require(counted["RECORDS"] == counted["TRIGGERS"], "a record per accepted trigger")
        require(sum(shot.lost for shot in result.shots) == counted["OVERRUNS"], "every loss reported")
        require(len(edge_overruns) == 2, f"edge overruns {edge_overruns}")
        over = {cycle for _, cycle in result.overruns}
        for cycle, seq, lead in edge_overruns:
            require(cycle in over, f"overrun at {cycle}")
            # Counted toward the first record with T >= c + 8
            taker = next(s for s in result.shots if s.record is not None and s.slot >= cycle + 8)
            require(taker.seq > seq if lead == 7 else taker.seq == seq, "overrun lead")
        require(result.shots[-1].lost == 0 and result.shots[-1].deferral == 0, "last shot clean")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# missing_t0: no crossing, crossing rules and searches ended by a trigger
# ------------------------------------------------------------------------------
def case_missing_t0(build, name, seed):
    large = build == "large"
    scn, values, start = start_case(build, name, seed, 60000,
                                    {regs.T0_WINDOW: 2 | 6 << 16, regs.T0_NOMINAL: 13})
    spacing = 900 if large else 600
    h = values[regs.T0_THRESHOLD]

    def wave():
        return random_surface(scn)

    cycle = start
    expect_missing = []

    # No pulse, a pulse below threshold, a level already high before the window
    scn.trigger(cycle, wave(), t0=False)
    expect_missing.append(True)
    cycle += spacing
    scn.trigger(cycle, wave(), t0_peak=h - 300)
    expect_missing.append(True)
    cycle += spacing
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 1) + 3, [h + 500] * 30)
    expect_missing.append(True)
    cycle += spacing
    # Crossing at the first window sample, the sample before in the cycle before
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 1), [0, 0, 0, 10, 2600, 3000, 2000, 900, 0])
    expect_missing.append(False)
    cycle += spacing
    # Exactly at threshold: fraction 0
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 4), [h - 1, h, h + 900, 1000, 0])
    expect_missing.append(False)
    cycle += spacing
    # t0_valid low in the cycle of the rising edge
    scn.trigger(cycle, wave(), t0_delay=3, t0_shift=3.0)
    scn.case.t0_valid[cycle + 3] = False
    expect_missing.append(False)
    cycle += spacing
    # Crossing at the last sample of the window, then one just after it
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 7) + 2, [700, 3100, 3300, 1500, 0])
    expect_missing.append(False)
    cycle += spacing
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 8), [3100, 3300, 1500, 0])
    expect_missing.append(True)
    cycle += spacing

    # Long window: searches ended by the next trigger
    long_window = 1000 if large else 700
    delay = 4000 if large else 2400
    scn.next_op = max(scn.next_op, cycle - 400)
    scn.write(regs.T0_WINDOW, 1 | long_window << 16)
    scn.write(regs.GATE_DELAY, delay)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    scn.read(regs.STATUS)
    cycle = max(cycle, scn.next_op + 20)
    # Ended by the next trigger with no crossing
    scn.trigger(cycle, wave(), t0=False)
    expect_missing.append(True)
    cycle += spacing
    # Crossing in the cycle of the next trigger: still found
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + spacing) + 1, [200, 2500, 3500, 0])
    expect_missing.append(False)
    cycle += spacing
    # No crossing up to the next trigger, whose pulse crosses in the first
    # cycle of its own window: the earlier search is ended as missing
    scn.trigger(cycle, wave(), t0=False)
    expect_missing.append(True)
    cycle += spacing
    scn.trigger(cycle, wave(), t0=False)
    scn.t0_values(4 * (cycle + 1) - 1, [0, 2900, 3400, 2500, 600, 0])
    expect_missing.append(False)
    cycle += spacing
    scn.trigger(cycle, wave())
    expect_missing.append(False)

    def checks(result):
        missing = [shot.t0_missing for shot in result.shots]
        require(missing == expect_missing, f"missing T0 {missing}")
        require(all(bool(shot.flags & FLAG["T0_MISSING"]) == shot.t0_missing
                     for shot in result.shots), "T0_MISSING flags")
        require(result.shots[4].t0_fraction == 0, "fraction 0 at threshold")
        ended = result.shots[8]
        require(ended.decision == result.shots[9].trigger, "search ended by the next trigger")
        found = result.shots[9]
        require(found.decision == result.shots[10].trigger and not found.t0_missing,
                "crossing in the cycle of the next trigger")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# early_trigger: triggers before the previous gate closes
# ------------------------------------------------------------------------------
def exact_t0(scn, cycle, wave, lane=2):
    """Trigger with its T0 crossing at sample lane of cycle + 3."""
    scn.trigger(cycle, wave, t0=False)
    values = [0, 0, 0, 0]
    values[lane:] = [3000] * (4 - lane)
    scn.t0_values(4 * (cycle + 3), values + [3200, 2000, 500, 0])


def case_early_trigger(build, name, seed):
    large = build == "large"
    delay = 800 if large else 600
    scn, values, start = start_case(build, name, seed, 60000, {regs.GATE_DELAY: delay})
    gate = scn.figures.gate
    # G = 4 (c + 3) + 2 + D, so the gate's first cycle is c + 3 + (2 + D) // 4
    lead = 3 + (2 + delay) // 4

    def wave(bin_=None):
        return Wave(surface=bin_) if bin_ is not None else random_surface(scn)

    exact_t0(scn, start, wave())
    exact_t0(scn, start + (300 if large else 150), wave(gate * 0.25))
    last = run(scn).shots[-1].last
    # Spacing rule exactly met, then missed by one cycle
    exact_t0(scn, last + 128 - lead, wave())
    last = run(scn).shots[-1].last
    exact_t0(scn, last + 127 - lead, wave())
    last = run(scn).shots[-1].last
    # Two triggers inside one gate
    exact_t0(scn, last - 300, wave(gate * 0.1))
    exact_t0(scn, last - 100, wave(gate * 0.05))
    last = run(scn).shots[-1].last
    exact_t0(scn, last + 400, wave())

    def checks(result):
        deferrals = [shot.deferral for shot in result.shots]
        require(deferrals[0] == 0 and deferrals[1] > 0, f"deferrals {deferrals}")
        require(deferrals[2] == 0 and deferrals[3] == 1, f"spacing edge {deferrals}")
        require(deferrals[4] > 0 and deferrals[5] > 0 and deferrals[6] == 0, f"deferrals {deferrals}")
        for shot in result.shots:
            require(bool(shot.flags & FLAG["DEFERRED"]) == (shot.deferral > 0), "DEFERRED flag")
            require(shot.placed_delay == delay + 4 * shot.deferral, "placed delay")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# edge_start: surfaces at the first and last bins
# ------------------------------------------------------------------------------
def case_edge_start(build, name, seed):
    scn, values, start = start_case(build, name, seed, 60000)
    gate = scn.figures.gate
    waves = [
        Wave(surface=-1.0),
        Wave(surface=0.5, nir=0.0),
        # A return peaking past the gate rises to the last bin only over an
        # undershoot, because the filter sees zeros beyond the gate
        Wave(surface=gate + 1.0, green=800.0, extra=[(gate - 5.0, -250.0, -250.0, 2.0)]),
        Wave(surface=gate + 1.0, green=800.0, nir=0.0, extra=[(gate - 5.0, -250.0, 0.0, 2.0)]),
        Wave(surface=gate / 2),
        Wave(kind="clipped", surface=1.5),
        Wave(surface=gate - 30.0),
    ]
    for index, wave in enumerate(waves):
        scn.trigger(start + 1000 * index, wave)

    def checks(result):
        shots = result.shots
        for index in (0, 1, 2, 3, 5):
            require(shots[index].flags & FLAG["SURF_EDGE"], f"seq {index}: SURF_EDGE")
        require(reported(shots[0]).start == 0 and shots[0].flags & FLAG["SURF_NIR"], "NIR at bin 0")
        require(reported(shots[1]).start == 0 and not shots[1].flags & FLAG["SURF_NIR"],
                "green at bin 0")
        require(reported(shots[2]).peak == gate - 1 and reported(shots[2]).fraction == 0,
                "peak at the last bin")
        require(reported(shots[3]).peak == gate - 1, "green peak at the last bin")
        require(shots[5].flags & FLAG["SURF_CLIPPED"], "clipped at the start")
        for index in (4, 6):
            require(not shots[index].flags & FLAG["SURF_EDGE"], f"seq {index}: no edge")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# surf_edge: surface fits that read filter support outside the gate
# ------------------------------------------------------------------------------
def surface_at_edge(surface, gate, lane):
    """SURF_EDGE of section 5.4 from the lane's threshold crossing and peak."""
    last_clear = gate - 21 if lane == "green" else gate - 14
    return surface.start == 0 or surface.peak < 12 or surface.peak > last_clear


def case_surf_edge(build, name, seed):
    scn, values, start = start_case(build, name, seed, 60000)
    gate = scn.figures.gate
    # (reported lane, peak bin m, SURF_EDGE). A return at m + 0.5 filters to
    # its largest y in bin m, on both sides of each limit of the rule.
    plan = [
        ("nir", 11, True),
        ("nir", 12, False),
        ("green", 11, True),
        ("green", 12, False),
        ("nir", gate - 14, False),
        ("nir", gate - 13, True),
        ("nir", gate - 3, True),
        ("green", gate - 21, False),
        ("green", gate - 20, True),
        # The green lane alone would be at the edge here
        ("nir", gate - 18, False),
    ]
    for index, (lane, peak, _) in enumerate(plan):
        wave = Wave(surface=peak + 0.5, nir=800.0 if lane == "nir" else 0.0)
        scn.trigger(start + 1000 * index, wave)

    def checks(result):
        shots = result.shots
        for _, (lane, peak, edge), shot, where in planned_shots(result, plan):
            surface = shot.lanes[lane]
            require(reported(shot) is surface, f"{where}: reported lane is not {lane}")
            require(bool(shot.flags & FLAG["SURF_NIR"]) == (lane == "nir"), f"{where}: SURF_NIR")
            require(surface.start > 0, f"{where}: crossing at bin 0")
            require(surface.peak == peak, f"{where}: m {surface.peak}, placed at {peak}")
            require(surface_at_edge(surface, gate, lane) == edge, f"{where}: rule at m {peak}")
            require(bool(shot.flags & FLAG["SURF_EDGE"]) == edge,
                    f"{where}: SURF_EDGE {bool(shot.flags & FLAG['SURF_EDGE'])} at m {peak}")
        mixed = shots[len(plan) - 1].lanes["green"]
        require(mixed.found and surface_at_edge(mixed, gate, "green"), "green lane at the edge")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# green_tail: GREEN_TAIL settings committed shot by shot
# ------------------------------------------------------------------------------
def case_green_tail(build, name, seed):
    scn, values, start = start_case(build, name, seed, 60000)
    gate = scn.figures.gate
    # (weight, distance, surface bin). Green returns over backscatter, so the
    # tail level is not 0. Distances below 4 put the tail bin in the peak's
    # own beat or the next, and the last three shots sit on the edge rule
    # m + d > S - 13 and on the tail bin leaving the gate.
    plan = [
        (80, 8, 400.3),
        (0, 8, 400.3),
        (255, 1, 401.6),
        (128, 0, 402.2),
        (200, 3, 403.8),
        (44, 14, 404.4),
        (30, 31, 405.5),
        (80, 31, gate - 44 + 0.5),
        (80, 31, gate - 43 + 0.5),
        (255, 31, gate - 31 + 0.5),
    ]
    period = 1500
    for index, (weight, distance, surface) in enumerate(plan):
        at = start + period * (index + 1)
        scn.write(regs.GREEN_TAIL, weight | distance << 16, at=at - 300, resp=regs.OKAY)
        scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT, resp=regs.OKAY)
        scn.read(regs.GREEN_TAIL)
        wave = Wave(surface=surface, nir=0.0, volume=150.0, decay=30.0)
        scn.trigger(at, wave)

    def checks(result):
        shots = result.shots
        for index, (weight, distance, surface), shot, where in planned_shots(result, plan):
            green = shot.lanes["green"]
            require(not shot.flags & FLAG["SURF_NIR"], f"{where}: NIR reported")
            require(shot.active[regs.GREEN_TAIL] == weight | distance << 16,
                    f"{where}: GREEN_TAIL not in use")
            if index >= len(plan) - 3:
                require(green.peak == int(surface), f"{where}: m {green.peak}")
            edge = green.peak < 12 or green.peak > gate - 14 or green.peak + distance > gate - 13
            require(bool(shot.flags & FLAG["SURF_EDGE"]) == edge,
                    f"{where}: SURF_EDGE {bool(shot.flags & FLAG['SURF_EDGE'])} at m {green.peak}")
        require(shots[0].lanes["green"].fraction != shots[1].lanes["green"].fraction,
                "weight 0 gives the fraction of weight 80")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# start_edge: a green start at the gate's edge under a reported NIR surface
# ------------------------------------------------------------------------------
def case_start_edge(build, name, seed):
    scn, values, start = start_case(build, name, seed, 60000)
    # (green surface bin, NIR bins after it, START_EDGE). The NIR return far
    # behind the green one decides more than 16 bins later, so the start comes
    # from the green surface while the NIR surface is reported.
    plan = [
        (5.5, 70.0, True),
        (-1.0, 70.0, True),
        (11.5, 60.0, True),
        (12.5, 60.0, False),
        (40.5, 70.0, False),
        # NIR close behind: the start comes from NIR, whose surface is inner
        (5.5, 10.0, False),
    ]
    for index, (surface, shift, _) in enumerate(plan):
        wave = Wave(surface=surface, nir_shift=shift, bottom=120.0, bottom_amp=300.0)
        scn.trigger(start + 1000 * index, wave)

    def checks(result):
        for index, (_, _, flagged), shot, where in planned_shots(result, plan):
            green = shot.lanes["green"]
            require(shot.flags & FLAG["SURF_NIR"], f"{where}: NIR not reported")
            require(not shot.flags & FLAG["SURF_EDGE"], f"{where}: NIR surface at the edge")
            require(green.found, f"{where}: no green surface")
            start_lane = "nir" if index == len(plan) - 1 else "green"
            require(shot.bottom.start_lane == start_lane,
                    f"{where}: start lane {shot.bottom.start_lane}")
            require(bool(shot.flags & FLAG["START_EDGE"]) == flagged,
                    f"{where}: START_EDGE {bool(shot.flags & FLAG['START_EDGE'])}")
            require(green.edge == (index < 3 or index == 5), f"{where}: green edge {green.edge}")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# reset_mid: reset with records in the queue and shots in flight
# ------------------------------------------------------------------------------
def case_reset_mid(build, name, seed):
    large = build == "large"
    scn = Scenario(name, build, 60000, seed)
    delay = 7200 if large else 6200
    values = profile(build, {regs.GATE_DELAY: delay})
    step_entries = entries_for(values, build)
    # Bank 1 with one pair of tables, then bank 0 with another: bank 0 is
    # active before the reset and keeps its contents through it
    scn.load_gain(gain_table(seed), step_entries)
    scn.load_decay(surface_decay(values, gain_table(seed), build, margin=0.5),
                   decay_entries_for(values, build))
    scn.write(regs.CTRL, regs.CTRL_COMMIT)
    scn.skip(40)
    scn.read(regs.STATUS)
    start = setup(scn, values, gain_table(seed + 1, 3000, 9000))
    spaced_triggers(scn, start, 768, 6)
    shots = run(scn).shots
    # Records 0 to 2 are held in the queue, shot 3 is between gate end and slot
    reset_at = shots[3].last + 60
    length = 5
    scn.stall(shots[0].slot - 3, reset_at + 2)
    scn.reset(reset_at, length)
    first = reset_at + length + 2
    # A trigger level already high when the reset ends, and an access in the
    # first working cycle
    scn.trigger(first - 3, width=10, t0=False)
    scn.next_op = first
    scn.write(regs.GATE_DELAY, delay, resp=regs.OKAY)
    scn.read(regs.STATUS)
    scn.read(regs.SEQ_NEXT)
    scn.read(regs.GATE_DELAY)
    scn.read(regs.COUNTER_BASE)
    scn.read(regs.CTRL)
    scn.settings(values)
    scn.write(regs.CTRL, regs.CTRL_COMMIT)
    scn.skip(40)
    scn.read(regs.STATUS)
    scn.write(regs.CTRL, regs.CTRL_ENABLE)
    resume = scn.next_op + 40
    spaced_triggers(scn, resume, 768, 5)

    def checks(result):
        before = [s for s in result.shots if s.trigger < reset_at]
        after = [s for s in result.shots if s.trigger > reset_at]
        require(all(s.fate.startswith("in queue at reset") for s in before[:3]), "queue lost")
        require(any(s.fate.startswith("lost by reset") and s.last < reset_at for s in before),
                "a shot between gate end and slot")
        require(len(after) == 5 and after[0].seq == 0, "sequence numbers restart")
        require(all(s.gen == 1 for s in after), "generation restarts")
        status = read_value(result, regs.STATUS, first)
        require(status.expect & 0xFFFF == regs.STATUS_IDLE, "STATUS after reset")
        require(read_value(result, regs.SEQ_NEXT, first).expect == 0, "first-cycle trigger ignored")
        require(sum(1 for _, _, s in result.records if s.trigger > reset_at) == 5,
                "records after the reset")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# commit_refused: settings refused between COMMIT and step 1
# ------------------------------------------------------------------------------
def case_commit_refused(build, name, seed):
    large = build == "large"
    spacing = 1000 if large else 800
    scn, values, start = start_case(build, name, seed, 60000)
    gate = scn.figures.gate

    def wave():
        return Wave(surface=float(scn.rng.uniform(40, gate - 100)))

    for index in range(2):
        scn.trigger(start + spacing * index, wave())
    # Set A, COMMIT, then B's GATE_DELAY before the next trigger
    scn.next_op = start + spacing + 60
    scn.write(regs.GATE_DELAY, 1600, resp=regs.OKAY)
    scn.write(regs.T0_NOMINAL, 20, resp=regs.OKAY)
    scn.write(regs.SURF_WINDOW, 12, resp=regs.OKAY)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT, resp=regs.OKAY)
    scn.read(regs.STATUS)
    scn.write(regs.GATE_DELAY, 2000, resp=regs.SLVERR)
    scn.write(regs.FILT_SHIFT, 0, resp=regs.SLVERR)
    scn.write(regs.GAIN_TABLE + 8, 0x12345678, resp=regs.SLVERR)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT, resp=regs.OKAY)
    scn.read(regs.STATUS)
    scn.write(regs.STATUS, regs.STATUS_ERR, resp=regs.OKAY)
    scn.read(regs.STATUS)
    scn.write(regs.CTRL, 0, resp=regs.OKAY)
    scn.read(regs.CTRL)
    scn.write(regs.CTRL, regs.CTRL_ENABLE, resp=regs.OKAY)
    scn.read(regs.GATE_DELAY)
    scn.read(regs.FILT_SHIFT)
    pending_end = scn.next_op
    trigger_a = start + 2 * spacing
    require(pending_end + 10 < trigger_a, "pending window before the next trigger")
    scn.trigger(trigger_a, wave())
    # Between step 1 and step 2
    scn.next_op = trigger_a + 20
    scn.read(regs.STATUS)
    scn.write(regs.GAIN_TABLE, 0x10001000, resp=regs.SLVERR)
    scn.trigger(start + 3 * spacing, wave())
    # After step 2: B, and a new gain table in the other bank
    scn.next_op = start + 3 * spacing + 100
    scn.read(regs.STATUS)
    scn.write(regs.GATE_DELAY, 2000, resp=regs.OKAY)
    scn.load_gain(gain_table(seed + 5, 5000, 7000), entries_for(values, build))
    scn.read(regs.STATUS)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT, resp=regs.OKAY)
    table_commit = scn.next_op
    index = 4
    while start + spacing * index < table_commit + 40:
        scn.trigger(start + spacing * index, wave())
        index += 1
    scn.trigger(start + spacing * index, wave())
    scn.trigger(start + spacing * (index + 1), wave())
    # Settings alone: the table stays in its bank
    scn.next_op = start + spacing * (index + 1) + 200
    scn.write(regs.GATE_DELAY, 1000, resp=regs.OKAY)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT, resp=regs.OKAY)
    scn.trigger(start + spacing * (index + 2) + 100, wave())
    scn.trigger(start + spacing * (index + 3) + 100, wave())
    scn.skip(3000)
    scn.read(regs.STATUS)
    b_shot = index

    def checks(result):
        shots = result.shots
        delays = [shot.bound_delay for shot in shots]
        require(delays[:2] == [1200, 1200] and delays[2] == 1600, f"delays {delays}")
        require(shots[2].marked and shots[2].gen == shots[1].gen + 1, "set A at step 1")
        require(delays[b_shot] == 2000 and shots[b_shot].marked, "set B")
        require(delays[-1] == 1000 and delays[-2] == 1000, "settings-only commit")
        status = read_value(result, regs.STATUS, table_commit + 2000)
        require(status.expect & regs.STATUS_GAIN_BANK == 0, "table swapped back to bank 0")
        require(not status.expect & regs.STATUS_GAIN_PENDING, "no pending table")
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# deferred_n1: deferral by the binding rule and by spacing, N = 1
# ------------------------------------------------------------------------------
def case_deferred_n1(build, name, seed):
    scn, values, start = start_case(build, name, seed, 80000,
                                    {regs.GATE_DELAY: 94, regs.DELAY_MIN: 40})
    gate = scn.figures.gate
    spacing = 1200 if build == "large" else 800

    def wave(bin_):
        return Wave(surface=bin_)

    # The binding rule exactly met, then missed by one cycle
    exact_t0(scn, start, wave(300.0))
    scn.next_op = start + 200
    scn.write(regs.GATE_DELAY, 93)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    exact_t0(scn, start + spacing, wave(299.0))
    # Deferred by spacing: the surface sits in the deferred gate
    exact_t0(scn, start + 2 * spacing, wave(120.0))
    exact_t0(scn, start + 2 * spacing + 60, wave(250.0))
    # Delay below DELAY_MIN, lane 0 crossing
    scn.next_op = start + 3 * spacing
    scn.write(regs.GATE_DELAY, 20)
    scn.write(regs.DELAY_MIN, 60)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    exact_t0(scn, start + 4 * spacing, wave(200.0), lane=0)
    # Placed delay held at 65535 and the range clamped
    scn.next_op = start + 5 * spacing
    scn.write(regs.GATE_DELAY, 65535)
    scn.write(regs.DELAY_MAX, 65535)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    far = start + 6 * spacing
    exact_t0(scn, far, wave(gate / 2))
    exact_t0(scn, far + 100, wave(100.0))

    def checks(result):
        shots = result.shots
        deferrals = [shot.deferral for shot in shots]
        require(deferrals[0] == 0 and deferrals[1] == 1, f"binding edge {deferrals}")
        require(deferrals[3] > 0 and deferrals[4] > 0, f"deferrals {deferrals}")
        require(shots[4].bound_delay == 60, "clamped to DELAY_MIN")
        require(shots[6].placed_delay == 0xFFFF and shots[6].deferral > 0, "held placed delay")
        fields = unpack_record(shots[6].record)
        require(fields["SURF_RANGE"] == (1 << 24) - 1, "range clamped")
        for shot in shots[:6]:
            require(shot.flags & FLAG["FINAL"] and not shot.flags & FLAG["NO_SURFACE"],
                    f"seq {shot.seq} surface")
        require_surfaces(result)
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# seq_output: triggers while disabled, skew, counter clear
# ------------------------------------------------------------------------------
def case_seq_output(build, name, seed):
    large = build == "large"
    scn, values, start = start_case(build, name, seed, 60000)
    spacing = 1000 if large else 700
    # Time of day wraps between the fourth and fifth shots
    scn.case.tod_base = (1 << 64) - (start + 4 * spacing + spacing // 2)
    skew_channel = 3 if large else 1

    def wave():
        return random_surface(scn)

    cycle = start
    scn.trigger(cycle, wave())
    cycle += spacing
    scn.trigger(cycle, wave())
    cycle += spacing
    # Disable taking effect in the cycle of a trigger
    scn.next_op = cycle - 1
    scn.write(regs.CTRL, 0)
    scn.trigger(cycle, wave())
    # A commit while disabled with a shot in flight completes once it drains
    scn.write(regs.LANE_OFFSET, 100 | 60 << 16)
    scn.write(regs.CTRL, regs.CTRL_COMMIT)
    commit_at = scn.next_op - 4
    cycle += spacing
    scn.trigger(cycle, wave())
    scn.next_op = cycle + 100
    scn.read(regs.SEQ_NEXT)
    scn.read(regs.COUNTER_BASE)
    scn.read(regs.STATUS)
    cycle += spacing
    # Enable taking effect in the cycle of a trigger
    scn.next_op = cycle - 1
    scn.write(regs.CTRL, regs.CTRL_ENABLE)
    scn.trigger(cycle, wave())
    cycle += spacing
    scn.trigger(cycle, wave(), late=(skew_channel,))
    cycle += spacing
    scn.trigger(cycle, wave(), missing=(skew_channel,))
    cycle += spacing
    # A level held high is one trigger
    scn.trigger(cycle, wave(), width=300)
    scn.next_op = cycle + 600
    scn.read(regs.SEQ_NEXT)
    scn.read(regs.COUNTER_BASE + 4 * regs.COUNTERS.index("SKEW"))
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_CLEAR)
    scn.read(regs.COUNTER_BASE)
    scn.read(regs.COUNTER_BASE + 4 * regs.COUNTERS.index("SKEW"))
    # Skew on a disabled channel is not flagged
    mask = ((1 << scn.figures.channels) - 1) & ~(1 << skew_channel)
    scn.write(regs.CH_ENABLE, mask)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    cycle += spacing
    scn.trigger(cycle, wave(), missing=(skew_channel,))
    cycle += spacing
    scn.trigger(cycle, wave())

    def checks(result):
        shots = result.shots
        require([s.seq for s in shots] == list(range(len(shots))), "sequence numbers")
        require(len(shots) == 8, f"{len(shots)} counted triggers")
        require(read_value(result, regs.SEQ_NEXT).expect == 2, "SEQ_NEXT while disabled")
        require(shots[3].flags & FLAG["TRIG_SKEW"] and shots[4].flags & FLAG["TRIG_SKEW"], "skew")
        require(not shots[6].flags & FLAG["TRIG_SKEW"], "no skew on a disabled channel")
        idle = [c for c in result.events["idle_commit"] if c > commit_at]
        require(idle and idle[0] > shots[1].slot, "commit completed after the drain")
        require(shots[2].gen == shots[1].gen + 1 and not shots[2].marked, "new generation")
        tods = [unpack_record(s.record)["TOD"] for s in shots]
        require(tods[0] > tods[-1], "time of day wraps")
        require_surfaces(result)
    return complete(scn, checks, one_record_per_trigger=True)


# ------------------------------------------------------------------------------
# Accumulation checks (sections 5.1 to 5.4)
# ------------------------------------------------------------------------------
class OwnGates:
    """Gate samples, clip marks and noise of each shot, recomputed from the
    stimulus alone (sections 2.1 and 4.4)."""

    def __init__(self, case):
        figures = FIGURES[case.build]
        valid = case.adc_valid.astype(bool)
        samples = np.where(valid[:, :, None], case.adc.astype(np.int64), 0)
        self.samples = samples.transpose(1, 0, 2).reshape(figures.channels, -1)
        self.valid = np.repeat(valid.T, 4, axis=1)
        self.gate = figures.gate

    def of(self, shot):
        first = shot.first
        window = self.samples[:, first - 64:first]
        baseline = (window.sum(axis=1) + 32) // 64
        noise = np.abs(np.diff(window, axis=1)).sum(axis=1) // 4
        raw = self.samples[:, first:first + self.gate]
        valid = self.valid[:, first:first + self.gate]
        return np.where(valid, raw - baseline[:, None], 0), (raw == 4095) & valid, noise


def root_half_up(count):
    """R(n) = round(32768 / sqrt(n)) half up, R(0) = 0, from the largest odd
    m = 2r - 1 with m * m * n <= 2^32."""
    if count == 0:
        return 0
    odd = math.isqrt((1 << 32) // count)
    if odd % 2 == 0:
        odd -= 1
    return (odd + 1) // 2


def require_accumulation(scn, result):
    """Every record of a sequence against the shots' own gates: single-shot
    records stream their own samples, the N-shot record the sum of the shots
    that were not deferred, with their count, noise, clip marks and mean T0
    fraction, and a range from the sequence's bound delay."""
    figures = scn.figures
    gates = OwnGates(scn.case)
    shots = result.shots
    for index, shot in enumerate(shots):
        if shot.record is None:
            continue
        fields = unpack_record(shot.record)
        flags = fields["FLAGS"]
        where = f"seq {shot.seq} k={shot.k}/{shot.shots}"
        final = shot.k == shot.shots - 1
        require(bool(flags & FLAG["FINAL"]) == final and fields["K"] == shot.k, f"{where}: K, FINAL")
        require(not flags & FLAG["SATURATED"], f"{where}: SATURATED")
        if final and shot.shots > 1:
            sequence = shots[index - shot.shots + 1:index + 1]
            require([s.k for s in sequence] == list(range(shot.shots)), f"{where}: sequence")
            contributing = [s for s in sequence if s.deferral == 0]
            total = np.zeros((figures.channels, figures.gate), dtype=np.int64)
            clip = np.zeros((figures.channels, figures.gate), dtype=bool)
            noise = np.zeros(figures.channels, dtype=np.int64)
            for other in contributing:
                own, own_clip, own_noise = gates.of(other)
                total += own
                clip |= own_clip
                noise += own_noise
            count = len(contributing)
            fraction = sum(s.t0_fraction for s in contributing) // count if count else 0
            delay = sequence[0].bound_delay
        else:
            total, clip, noise = gates.of(shot)
            count, fraction, delay = 1, shot.t0_fraction, shot.placed_delay
        streamed = shot.streamed
        require(np.array_equal(streamed.samples, total), f"{where}: streamed samples")
        require(np.array_equal(streamed.clip, clip), f"{where}: clip marks")
        require(np.array_equal(streamed.noise, noise), f"{where}: noise sums")
        require(fields["COUNT"] == count, f"{where}: COUNT {fields['COUNT']}, expected {count}")

        settings = shot.active
        weights, shift, enable = settings.weights, settings.combine_shift, settings.ch_enable
        green = sum(weights[c] * int(noise[c]) for c in figures.green if enable[c])
        nir = weights[figures.nir] * int(noise[figures.nir]) if enable[figures.nir] else 0
        lane = [min(dsp.LIMIT_20, total_noise * root_half_up(count) >> (15 + shift))
                for total_noise in (green, nir)]
        require(shot.lanes["lane_noise"] == lane, f"{where}: lane noise")

        surface = reported(shot)
        if surface.found:
            expected = min(max(256 * delay + surface.position + fraction, 0), dsp.LIMIT_24)
            require(fields["SURF_RANGE"] == expected, f"{where}: SURF_RANGE")
        else:
            require(flags & FLAG["NO_SURFACE"] and fields["SURF_RANGE"] == 0, f"{where}: no surface")


def aim_surfaces(scn, targets):
    """targets: {trigger cycle: range in samples from the outgoing pulse}. The
    return of each shot is drawn at bin range - placed delay - T0 fraction /
    256, so the shots of a sequence see one target through their own T0
    phases. Returns the placement run."""
    placement = run(scn)
    by_trigger = {shot.trigger: shot for shot in placement.shots}
    for cycle, target in targets.items():
        shot = by_trigger[cycle]
        surface = target - shot.placed_delay - shot.t0_fraction / 256.0
        scn.waves[cycle] = dataclasses.replace(scn.waves[cycle], surface=surface)
    return placement


def aimed_triggers(scn, cycle, count, period, target, targets, **wave):
    """count triggers from cycle on, period apart with up to 40 cycles of
    jitter, each of a Wave(**wave) aimed at target. Returns the cycle after
    the last period."""
    for _ in range(count):
        at = cycle + int(scn.rng.integers(0, 40))
        scn.trigger(at, Wave(**wave))
        targets[at] = target
        cycle += period
    return cycle


def range_error(record, target):
    return unpack_record(record)["SURF_RANGE"] / 256.0 - target


def sequences_of(result):
    """Lists of shots, one per sequence, in trigger order."""
    groups = []
    for shot in result.shots:
        if shot.k == 0 or not groups:
            groups.append([])
        groups[-1].append(shot)
    return groups


# ------------------------------------------------------------------------------
# accum_n4: sequences of four shots with random T0 phases
# ------------------------------------------------------------------------------
def case_accum_n4(build, name, seed):
    large = build == "large"
    scn, values, start = start_case(build, name, seed, 60000, {regs.SHOTS: 4})
    gate = scn.figures.gate
    delay = values[regs.GATE_DELAY]
    period = 768 if large else 500
    targets = {}
    cycle = start
    for sequence in range(4):
        target = delay + float(scn.rng.uniform(60, gate - 80))
        nir = 0.0 if sequence == 2 else 250.0
        cycle = aimed_triggers(scn, cycle, 4, period, target, targets, green=200.0, nir=nir)
    aim_surfaces(scn, targets)

    def checks(result):
        require_one_record_per_trigger(result)
        require_accumulation(scn, result)
        require([s.k for s in result.shots] == [0, 1, 2, 3] * 4, "k pattern")
        spread = 0
        for sequence in sequences_of(result):
            last = sequence[-1]
            fields = unpack_record(last.record)
            for shot in sequence:
                require(reported(shot).found, f"seq {shot.seq}: surface")
                error = range_error(shot.record, targets[shot.trigger])
                limit = 0.5 if shot is last else 1.0
                require(abs(error) < limit, f"seq {shot.seq}: range off by {error:.2f}")
            require(fields["SURF_AMP"] < dsp.AMP_LIMIT, f"seq {last.seq}: amplitude held")
            mean = sum(s.t0_fraction for s in sequence) // 4
            spread += abs(mean - last.t0_fraction) >= 48
        require(spread >= 2, "mean fraction far from the last shot's own in two sequences")
        require(not result.shots[11].flags & FLAG["SURF_NIR"], "green surface in sequence 2")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# accum_max: full sequences at the build's largest N with a weak surface
# ------------------------------------------------------------------------------
WEAK = {
    # build: green and NIR amplitude, span of the drawn gate bins or None
    "small": (14.0, 11.0, None),
    "large": (5.0, 5.0, 128),
}


def case_accum_max(build, name, seed):
    large = build == "large"
    figures = FIGURES[build]
    most = figures.max_shots
    scn, values, start = start_case(build, name, seed, 60000 + 1600 * most, {regs.SHOTS: most})
    gate = figures.gate
    delay = values[regs.GATE_DELAY]
    period = 768 if large else 500
    green, nir, half_span = WEAK[build]
    targets = {}
    cycle = start
    for sequence in range(2):
        if sequence == 1:
            # SHOTS above the build's maximum is taken as the maximum
            scn.next_op = cycle - period + 200
            scn.write(regs.SHOTS, 127)
            scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
        bin_ = float(scn.rng.uniform(160, gate - 200))
        target = delay + bin_
        span = None
        if half_span is not None:
            low = int(bin_) - half_span
            span = (low, low + 2 * half_span)
        cycle = aimed_triggers(scn, cycle, most, period, target, targets, green=green, nir=nir,
                               span=span)
    aim_surfaces(scn, targets)

    def checks(result):
        require_one_record_per_trigger(result)
        require_accumulation(scn, result)
        shots = result.shots
        require([s.k for s in shots] == list(range(most)) * 2, "k pattern")
        require(shots[most].copy[regs.SHOTS] == 127 and shots[most].shots == most, "N clamped")
        require(shots[most].gen == shots[0].gen + 1, "second sequence in a new generation")
        for sequence in sequences_of(result):
            last = sequence[-1]
            require(reported(last).found, f"seq {last.seq}: the sum finds the surface")
            error = range_error(last.record, targets[last.trigger])
            require(abs(error) < 0.5, f"seq {last.seq}: range off by {error:.2f}")
            missed = [s.seq for s in sequence[:-1] if s.flags & FLAG["NO_SURFACE"]]
            require(len(missed) == most - 1, f"single shots missing the surface: {len(missed)}")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# accum_deferred: deferred shots inside a sequence, last and first
# ------------------------------------------------------------------------------
def case_accum_deferred(build, name, seed):
    large = build == "large"
    figures = FIGURES[build]
    scn, values, start = start_case(build, name, seed, 80000, {regs.SHOTS: 4})
    gate = figures.gate
    delay = values[regs.GATE_DELAY]
    period = 900 if large else 560
    early = 500 if large else 300
    # Deferred shots of sequences A to E, by k
    plan = [(1,), (0,), (3,), (0, 1, 2, 3), ()]
    targets = {}
    deferred_triggers = []
    previous = None
    was_deferred = False
    for deferred in plan:
        bin_ = float(scn.rng.uniform(gate * 0.55, gate - 80))
        for k in range(4):
            if previous is None:
                at = start
            elif k in deferred:
                at = previous + early
            elif was_deferred:
                at = max(previous + period, next_free_cycle(scn))
            else:
                at = previous + period + int(scn.rng.integers(0, 20))
            wave = Wave(green=200.0, nir=250.0)
            if k in deferred and len(deferred) == 1:
                # A noisy baseline and a clip in the sequence's surface
                # window: neither may reach the N-shot record
                wave = Wave(green=200.0, nir=250.0, baseline_noise=25.0,
                            clips=[(figures.nir, int(round(bin_)) + 2)])
                deferred_triggers.append(at)
            scn.trigger(at, wave)
            targets[at] = delay + bin_
            previous = at
            was_deferred = k in deferred
    aim_surfaces(scn, targets)

    def checks(result):
        require_one_record_per_trigger(result)
        require_accumulation(scn, result)
        groups = sequences_of(result)
        require(len(groups) == len(plan), "sequences")
        for group, deferred in zip(groups, plan):
            got = tuple(s.k for s in group if s.deferral)
            require(got == deferred, f"deferred shots {got}, planned {deferred}")
            last = group[-1]
            fields = unpack_record(last.record)
            require(fields["COUNT"] == 4 - len(deferred), "COUNT")
            if len(deferred) == 4:
                require(last.flags & FLAG["NO_SURFACE"], "no surface without contributions")
                continue
            require(reported(last).found, f"seq {last.seq}: surface")
            require(not last.flags & FLAG["SURF_CLIPPED"], f"seq {last.seq}: clip of a deferred shot")
            error = range_error(last.record, targets[last.trigger])
            require(abs(error) < 0.5, f"seq {last.seq}: range off by {error:.2f}")
        last_deferred = groups[plan.index((3,))][-1]
        require(last_deferred.placed_delay != last_deferred.bound_delay
                and last_deferred.flags & FLAG["DEFERRED"], "deferred last shot")
        for at in deferred_triggers:
            # A deferred single-shot record is ranged from its placed delay
            shot = next(s for s in result.shots if s.trigger == at)
            error = range_error(shot.record, targets[at])
            require(shot.k == 3 or abs(error) < 1.0, f"seq {shot.seq}: own range off by {error:.2f}")
    return complete(scn, checks)


def next_free_cycle(scn, margin=40):
    """A trigger cycle whose gate needs no deferral after the last shot."""
    shots = run(scn).shots
    last = shots[-1]
    reference = next(s for s in reversed(shots) if s.deferral == 0)
    lead = reference.first // 4 - reference.trigger
    return last.last + 128 - lead + margin


# ------------------------------------------------------------------------------
# accum_disable: ENABLE cleared in mid-sequence
# ------------------------------------------------------------------------------
def case_accum_disable(build, name, seed):
    scn, values, start = start_case(build, name, seed, 60000, {regs.SHOTS: 4})
    gate = scn.figures.gate
    delay = values[regs.GATE_DELAY]
    period = 560
    targets = {}
    cycle = start
    # Counted shots per part; after parts 0 and 2 ENABLE is cleared and set
    parts = [2, 4, 3, 4]
    for part, count in enumerate(parts):
        target = delay + float(scn.rng.uniform(60, gate - 80))
        for k in range(count):
            scn.trigger(cycle, Wave(green=200.0, nir=250.0))
            targets[cycle] = target
            cycle += period
        if part == 0:
            # Cleared with the last shot's gate still to come, a trigger
            # while disabled, then set again
            scn.next_op = cycle - period + 150
            scn.write(regs.CTRL, 0)
            scn.trigger(cycle, Wave(green=200.0, nir=250.0))
            scn.next_op = cycle + 100
            scn.write(regs.CTRL, regs.CTRL_ENABLE)
            cycle += period
        elif part == 2:
            # Cleared and set again with no trigger between
            scn.next_op = cycle - period // 2
            scn.write(regs.CTRL, 0)
            scn.write(regs.CTRL, regs.CTRL_ENABLE)
    aim_surfaces(scn, targets)

    def checks(result):
        require_one_record_per_trigger(result)
        require_accumulation(scn, result)
        shots = result.shots
        require(len(shots) == sum(parts), "the trigger while disabled is not counted")
        require([s.k for s in shots] == [0, 1, 0, 1, 2, 3, 0, 1, 2, 0, 1, 2, 3], "k pattern")
        finals = [s.seq for s in shots if s.flags & FLAG["FINAL"]]
        require(finals == [shots[5].seq, shots[12].seq], f"FINAL records {finals}")
        for shot in (shots[5], shots[12]):
            require(unpack_record(shot.record)["COUNT"] == 4, "COUNT of a restarted sequence")
            error = range_error(shot.record, targets[shot.trigger])
            require(abs(error) < 0.5, f"seq {shot.seq}: range off by {error:.2f}")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# Bottom, range, nav and tracker checks (sections 5.5 to 5.7, 7)
# ------------------------------------------------------------------------------
SAMPLE_MM = 299792458000.0 / (2 * 1.536e9)
WATER_PATH_LIMIT = (1 << 18) - 1


def bottom_profile(build, changes=None):
    """Profile with a finer decay table, for returns with a bottom."""
    values = profile(build, {regs.DECAY_STEP: 2})
    values.update(changes or {})
    return values


def smooth_gain(seed):
    return gain_table(seed, ripple=0, jitter=0)


def start_bottom_case(build, name, seed, cycles, changes=None):
    """Scenario on the bottom profile with its changes and a smooth gain
    table, before setup. Returns the scenario, its gate, its settings and the
    table."""
    scn = Scenario(name, build, cycles, seed)
    return scn, scn.figures.gate, bottom_profile(build, changes), smooth_gain(seed)


def water_depth_mm(water_path, sine, group_index):
    """Float64 depth of a fixed-point water path (section 5.6)."""
    n = group_index / (1 << 22)
    path = water_path / 256 * SAMPLE_MM / n
    sin_water = abs(sine) / 32768 / n
    return path * math.sqrt(1.0 - sin_water ** 2), math.copysign(path * sin_water, sine)


def require_bottom(shot, depth, tolerance=1.0, lane=None):
    """A bottom at depth bins below the surface, with its depth and offset."""
    fields = unpack_record(shot.record)
    flags = fields["FLAGS"]
    where = f"seq {shot.seq}"
    require(not flags & FLAG["NO_BOTTOM"], f"{where}: no bottom")
    require(not flags & FLAG["SHALLOW"], f"{where}: SHALLOW")
    found = fields["WATER_PATH"] / 256.0
    if depth * 256 >= WATER_PATH_LIMIT:
        require(fields["WATER_PATH"] == WATER_PATH_LIMIT, f"{where}: water path held")
    else:
        require(abs(found - depth) < tolerance, f"{where}: water path {found:.2f}, depth {depth}")
    if lane is not None:
        require(shot.bottom.start_lane == lane, f"{where}: start lane {shot.bottom.start_lane}")
    depth_mm, horiz_mm = water_depth_mm(fields["WATER_PATH"], shot.nav.sine,
                                        shot.active[regs.GROUP_INDEX])
    horiz = fields["HORIZ_MM"] - (1 << 16) if fields["HORIZ_MM"] & 0x8000 else fields["HORIZ_MM"]
    depth_mm = min(depth_mm, 65535.0)
    horiz_mm = max(-32767.0, min(32767.0, horiz_mm))
    require(abs(fields["DEPTH_MM"] - depth_mm) <= 2.0, f"{where}: depth {fields['DEPTH_MM']} mm")
    require(abs(horiz - horiz_mm) <= 2.0, f"{where}: offset {horiz} mm")


def stale_flags(result):
    return [shot.seq for _, _, shot in result.records if shot.flags & FLAG["NAV_STALE"]]


def counter_read(result, name):
    return read_value(result, regs.COUNTER_BASE + 4 * regs.COUNTERS.index(name),
                      max(slot for slot, _, _ in result.records)).expect


# ------------------------------------------------------------------------------
# bottom_basic: clear bottoms at several depths (DR-9)
# ------------------------------------------------------------------------------
def case_bottom_basic(build, name, seed):
    large = build == "large"
    scn, gate, values, table = start_bottom_case(build, name, seed, 60000)
    # Green surface with clear water, and an NIR surface over a green surface
    # too weak for the green lane, whose first crossing is then the bottom
    green_water = Wave(nir=0.0, volume=40.0, decay=30.0)
    weak_green = Wave(green=6.0, nir=800.0, volume=4.0, decay=30.0)
    # The water path is Q10.8, so 1,300 bins is held at 2^18 - 1
    depths = [40.0, 75.0, 150.0, 320.0, 600.0, 1000.0, 1300.0] if large else [40.0, 75.0, 150.0,
                                                                               320.0, 700.0]
    # Under the weak green surface the start amplitude is small, so the
    # table is matched to the green surface's water alone
    decay = surface_decay(values, table, build, waves=[green_water],
                          positions=[60.0, 0.25 * gate])
    start = setup(scn, values, table, decay=decay)
    plan = []
    cycle = start
    for family, water, amplitude in (("green", green_water, 130.0), ("nir", weak_green, 170.0)):
        for depth in depths:
            surface = float(scn.rng.uniform(50, min(0.3 * gate, gate - depth - 60)))
            wave = dataclasses.replace(water, surface=surface, bottom=depth, bottom_amp=amplitude)
            scn.trigger(cycle, wave)
            plan.append((cycle, family, depth))
            cycle += 1000

    def checks(result):
        require_one_record_per_trigger(result)
        shots = result.shots
        by_trigger = {shot.trigger: shot for shot in shots}
        merged_bottom = 0
        for at, family, depth in plan:
            shot = by_trigger[at]
            require_bottom(shot, depth, lane=family)
            green = shot.lanes["green"]
            if family == "nir" and green.found and green.start > shot.wave.surface + depth - 12:
                merged_bottom += 1
        # DR-9: the green lane's surface is the bottom, yet the NIR start finds it
        require(merged_bottom >= 2, f"green surface at the bottom in {merged_bottom} shots")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# shallow: merged bottoms and turbid water (DR-14, DR-1)
# ------------------------------------------------------------------------------
def case_shallow(build, name, seed):
    scn, gate, values, table = start_bottom_case(build, name, seed, 90000)
    turbid = Wave(nir=800.0, volume=250.0, decay=40.0)
    positions = [60.0, 0.3 * gate]
    described = surface_decay(values, table, build, waves=[turbid], positions=positions)
    start = setup(scn, values, table, decay=described)
    decay_entries = decay_entries_for(values, build)

    def surface():
        return float(scn.rng.uniform(50, 0.35 * gate))

    # Table that describes the water: the backscatter leaves no residual, a
    # resolved bottom is found, a bottom inside the blanking is SHALLOW
    resolved = [dataclasses.replace(turbid, bottom=depth, bottom_amp=160.0)
                for depth in (70.0, 110.0, 200.0)]
    merged = [dataclasses.replace(turbid, bottom=depth, bottom_amp=320.0)
              for depth in (11.0, 15.0)]
    cycle = start
    phase_one = []
    for wave in resolved + merged:
        scn.trigger(cycle, dataclasses.replace(wave, surface=surface()))
        phase_one.append(cycle)
        cycle += 1000
    # A table of the surface tail alone leaves the backscatter as residual
    scn.next_op = cycle
    before_swap = scn.read(regs.STATUS)
    tail_only = surface_decay(values, table, build, waves=[Wave(nir=800.0)], positions=positions)
    scn.load_decay(tail_only, decay_entries)
    scn.read(regs.STATUS)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    cycle = scn.next_op + 100
    phase_two = []
    for wave in resolved[:2]:
        scn.trigger(cycle, dataclasses.replace(wave, surface=surface()))
        phase_two.append(cycle)
        cycle += 1000
    # A settings-only commit keeps the decay bank
    scn.next_op = cycle
    after_swap = scn.read(regs.STATUS)
    scn.write(regs.BOT_CONF_MIN, 2)
    scn.write(regs.CTRL, regs.CTRL_ENABLE | regs.CTRL_COMMIT)
    cycle = scn.next_op + 100
    scn.trigger(cycle, dataclasses.replace(resolved[1], surface=surface()))
    phase_two.append(cycle)
    scn.next_op = cycle + 1500
    after_settings = scn.read(regs.STATUS)

    def checks(result):
        require_one_record_per_trigger(result)
        by_trigger = {shot.trigger: shot for shot in result.shots}
        for at, wave in zip(phase_one, resolved + merged):
            shot = by_trigger[at]
            if wave in resolved:
                require_bottom(shot, wave.bottom)
                require(shot.bottom.merged <= 3, f"seq {shot.seq}: merged {shot.bottom.merged}")
            else:
                require(shot.flags & FLAG["SHALLOW"], f"seq {shot.seq}: SHALLOW")
                require(shot.bottom.merged > 3, f"seq {shot.seq}: merged {shot.bottom.merged}")
        for at in phase_two:
            shot = by_trigger[at]
            require(shot.flags & FLAG["SHALLOW"], f"seq {shot.seq}: backscatter left SHALLOW")
            require(shot.bottom.merged > 8, f"seq {shot.seq}: merged {shot.bottom.merged}")
        status = [op.expect for op in (before_swap, after_swap, after_settings)]
        banks = [word & regs.STATUS_DECAY_BANK for word in status]
        require(banks[1] != banks[0] and banks[2] == banks[1], f"decay banks {banks}")
        require(not any(word & regs.STATUS_DECAY_PENDING for word in status), "decay pending")
        last = by_trigger[phase_two[-1]]
        require(last.marked and last.active[regs.BOT_CONF_MIN] == 2, "settings-only commit")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# bot_edge: bottoms whose fit reads filter support outside the gate
# ------------------------------------------------------------------------------
# The fit reads y(m - 1) to y(m + 1), filtered from input bins m - 12 to m + 13
EDGE_FIRST_CLEAR = 12
EDGE_LAST_CLEAR_FROM_END = 14


def case_bot_edge(build, name, seed):
    # A short blanking lets a bottom under a surface at the gate's start open
    # a candidate before bin 11
    scn, gate, values, table = start_bottom_case(build, name, seed, 60000, {regs.BOT_BLANK: 3})
    water = Wave(volume=30.0, decay=30.0, bottom_amp=300.0)
    late_surface = gate - 150.0
    positions = [0.3, 0.8, 60.0, 0.3 * gate, late_surface - 0.5]
    decay = surface_decay(values, table, build, waves=[water], positions=positions)
    start = setup(scn, values, table, decay=decay)

    # (surface, bottom depth, end the bottom is at or None): an input peak at
    # gate - 0.5 + u filters to a peak at bin gate - 1 + u
    plan = [
        (0.5, 7.0, "start"),
        (0.8, 9.5, "start"),
        (0.3, 8.5, "start"),
        (0.5, 20.0, None),
        (late_surface, gate - 0.5 - 4.0 - late_surface, "end"),
        (late_surface, gate - 0.5 - 0.5 - late_surface, "end"),
        (late_surface, gate - 0.5 + 1.5 - late_surface, "end"),
        (late_surface, gate - 0.5 - 9.0 - late_surface, "end"),
        (late_surface, gate - 0.5 - 30.0 - late_surface, None),
        (0.3 * gate, 80.0, None),
    ]
    cycle = start
    shots_at = []
    for surface, depth, end in plan:
        scn.trigger(cycle, dataclasses.replace(water, surface=surface, bottom=depth))
        shots_at.append(cycle)
        cycle += 1000

    def checks(result):
        require_one_record_per_trigger(result)
        by_trigger = {shot.trigger: shot for shot in result.shots}
        ends = {"start": 0, "end": 0}
        for at, (surface, depth, end) in zip(shots_at, plan):
            shot = by_trigger[at]
            where = f"seq {shot.seq}"
            found = shot.bottom
            require(found.found and not shot.flags & FLAG["NO_BOTTOM"], f"{where}: no bottom")
            require(not shot.flags & FLAG["SHALLOW"], f"{where}: SHALLOW")
            if end is None:
                require(not shot.flags & FLAG["BOT_EDGE"], f"{where}: BOT_EDGE at m {found.peak}")
                require(EDGE_FIRST_CLEAR <= found.peak <= gate - EDGE_LAST_CLEAR_FROM_END,
                        f"{where}: m {found.peak}")
                require_bottom(shot, depth)
                continue
            require(shot.flags & FLAG["BOT_EDGE"], f"{where}: no BOT_EDGE at m {found.peak}")
            if end == "start":
                require(found.peak < EDGE_FIRST_CLEAR, f"{where}: m {found.peak}")
                require(shot.flags & FLAG["SURF_EDGE"], f"{where}: surface not at the edge")
                require(abs(found.water_path / 256.0 - depth) < 3.0,
                        f"{where}: water path {found.water_path / 256.0:.2f}, depth {depth}")
            else:
                require(found.peak > gate - EDGE_LAST_CLEAR_FROM_END, f"{where}: m {found.peak}")
                require(not shot.flags & FLAG["SURF_EDGE"], f"{where}: SURF_EDGE")
            ends[end] += 1
        require(ends == {"start": 3, "end": 4}, f"BOT_EDGE shots {ends}")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# nav_in_air: beam sines with three shots in air (DR-2)
# ------------------------------------------------------------------------------
def case_nav_in_air(build, name, seed):
    large = build == "large"
    delay = 7200 if large else 6200
    scn, gate, values, table = start_bottom_case(build, name, seed, 40000, {regs.GATE_DELAY: delay})
    water = Wave(volume=30.0, decay=30.0, bottom_amp=160.0)
    decay = surface_decay(values, table, build, waves=[water], positions=[60.0, 0.3 * gate])
    count = 12
    missing, late, last_moment = 4, 7, 9
    scn.nav = NavPlan(nav_seed(scn), phase=float(scn.rng.uniform(0, 2 * math.pi)),
                      missing=(missing,),
                      offered={late: lambda shot, cycle: shot.last + 2,
                               last_moment: lambda shot, cycle: shot.last + 1})
    start = setup(scn, values, table, decay=decay)
    depths = {}
    for index in range(count):
        depth = float(scn.rng.uniform(40, 0.5 * gate))
        wave = dataclasses.replace(water, surface=float(scn.rng.uniform(50, 0.35 * gate)),
                                   bottom=depth)
        scn.trigger(start + 768 * index, wave)
        depths[index] = depth

    def checks(result):
        require_one_record_per_trigger(result)
        shots = result.shots
        plan = scn.nav
        in_air = max(sum(1 for other in shots if other.trigger <= shot.trigger <= other.last)
                     for shot in shots)
        require(in_air >= 3, f"{in_air} shots in air")
        require(stale_flags(result) == [missing, late], f"NAV_STALE on {stale_flags(result)}")
        require(counter_read(result, "NAV_STALE") == 2, "CNT_NAV_STALE")
        sines = [plan.sine_of(index) for index in range(count)]
        require(len(set(sines)) == count, "a different sine on every shot")
        for index, shot in enumerate(shots):
            require_bottom(shot, depths[index])
            if index in (missing, late):
                require(shot.nav.sine == sines[index - 1], f"seq {index}: latest sine")
            else:
                require(shot.nav.sine == sines[index], f"seq {index}: own sine")
        # The late beat reaches the FIFO after its shot's match and is dropped
        # by the next shot's
        require([b & 0xFFFF for b in shots[late + 1].nav.dropped] == [late], "late beat dropped")
        beats = {data & 0xFFFF: taken for _, data, taken in result.nav}
        require(beats[late] == shots[late].last + 2, "late beat one cycle after E + 1")
        require(beats[last_moment] == shots[last_moment].last + 1, "beat taken in E + 1")
        # DR-2: beats of later shots are taken before a gate opens
        ahead = [shot.seq for shot in shots[:-2]
                 if beats.get(shot.seq + 1, 1 << 40) < shot.first // 4]
        require(len(ahead) >= 4, f"later beats ahead of the gate: {ahead}")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# nav_disable: uncounted triggers and the FIFO flush (DR-10)
# ------------------------------------------------------------------------------
def case_nav_disable(build, name, seed):
    scn, gate, values, table = start_bottom_case(build, name, seed, 40000)
    water = Wave(volume=30.0, decay=30.0, bottom_amp=160.0)
    decay = surface_decay(values, table, build, waves=[water], positions=[60.0, 0.3 * gate])
    bogus = [-30000, 29000]
    window = {}

    def ran_ahead(result):
        # A nav computer that counts triggers itself: tags 3 and 4 for the
        # triggers while disabled, one taken with shot 2 in flight, one while idle
        shot = result.shots[2]
        idle = shot.slot + 1
        enabled = window["enable"]
        return [(shot.trigger + 240, nav_word(3, bogus[0], 0x0BAD0003)),
                ((idle + enabled) // 2, nav_word(4, bogus[1], 0x0BAD0004))]

    scn.nav = NavPlan(nav_seed(scn), extra=ran_ahead)
    start = setup(scn, values, table, decay=decay)

    def wave():
        return dataclasses.replace(water, surface=float(scn.rng.uniform(50, 0.35 * gate)),
                                   bottom=float(scn.rng.uniform(60, 0.5 * gate)))

    cycle = start
    for _ in range(3):
        scn.trigger(cycle, wave())
        cycle += 1000
    scn.next_op = cycle - 1000 + 20
    scn.write(regs.CTRL, 0)
    disabled_triggers = [cycle - 1000 + 150, cycle + 600]
    for at in disabled_triggers:
        scn.trigger(at, wave())
    scn.next_op = cycle + 900
    scn.read(regs.SEQ_NEXT)
    scn.read(regs.STATUS)
    scn.write(regs.CTRL, regs.CTRL_ENABLE)
    window["enable"] = scn.next_op - 4 + 1
    cycle = scn.next_op + 100
    for _ in range(2):
        scn.trigger(cycle, wave())
        cycle += 1000

    def checks(result):
        require_one_record_per_trigger(result)
        shots = result.shots
        require([shot.seq for shot in shots] == list(range(5)), "triggers while disabled")
        require(read_value(result, regs.SEQ_NEXT).expect == 3, "SEQ_NEXT while disabled")
        require(counter_read(result, "TRIGGERS") == 5, "CNT_TRIGGERS")
        require(not stale_flags(result), f"NAV_STALE on {stale_flags(result)}")
        plan = scn.nav
        for index, shot in enumerate(shots):
            require(shot.nav.sine == plan.sine_of(index), f"seq {index}: own sine")
            require(shot.nav.sine not in bogus, f"seq {index}: a ran-ahead beat")
            require_bottom(shot, shot.wave.bottom)
        flushes = result.events["nav_flush"]
        taken = {data >> 32: cycle for _, data, cycle in result.nav if data >> 32 in
                 (0x0BAD0003, 0x0BAD0004)}
        require(len(taken) == 2, "ran-ahead beats taken")
        require(taken[0x0BAD0003] < shots[2].last and
                any(shots[2].slot < edge < taken[0x0BAD0004] for edge in flushes),
                "one ran-ahead beat waits for the flush, one is taken while idle")
    return complete(scn, checks)


# ------------------------------------------------------------------------------
# tracker: a surface step followed by the gate tracker (DR-4)
# ------------------------------------------------------------------------------
TRACK_TARGET_BIN = 300
TRACK_STEP_SAMPLES = 100
TRACK_JUMP = 420


def tracker_expected(shot, previous_final):
    """Bound delay of a k = 0 shot from the FINAL record before it: that
    record's own delay (section 5.4) plus its limited surface error."""
    active = previous_final.active
    single = previous_final.shots == 1
    delay = previous_final.placed_delay if single else previous_final.bound_delay
    target = active[regs.TRACK_TARGET]
    step = active[regs.TRACK_STEP]
    error = max(-step, min(step, (reported(previous_final).position - target) // 256))
    value = max(0, min(0xFFFF, delay + error))
    return max(shot.copy.delay_min, min(shot.copy.delay_max, value))


def case_tracker(build, name, seed, shots_per_record):
    large = build == "large"
    scn = Scenario(name, build, 60000 + 4000 * shots_per_record, seed)
    delay = 7200 if large else 6200
    values = profile(build, {
        regs.SHOTS: shots_per_record,
        regs.GATE_DELAY: delay,
        regs.TRACK_CTRL: 2 << 8 | 1,
        regs.TRACK_TARGET: TRACK_TARGET_BIN * 256,
        regs.TRACK_STEP: TRACK_STEP_SAMPLES,
    })
    start = setup(scn, values, gain_table(seed))
    span = 96 if shots_per_record > 1 else None
    # Records: two on target, seven after the step, two without a surface,
    # then two placed from GATE_DELAY again
    plan = ["on"] * 2 + ["step"] * 7 + ["miss"] * 2 + ["step"] * 2
    on_target = delay + TRACK_TARGET_BIN + 0.3
    cycle = start
    for kind in plan:
        for k in range(shots_per_record):
            at = cycle + int(scn.rng.integers(0, 20))
            if kind == "miss":
                wave = Wave(kind="empty") if span is None else Wave(kind="noise", span=(0, 64))
            else:
                target = on_target + (TRACK_JUMP if kind == "step" else 0)
                wave = Wave(range=target, span_half=span)
            scn.trigger(at, wave)
            cycle += 768

    def checks(result):
        require_one_record_per_trigger(result)
        shots = result.shots
        finals = [shot for shot in shots if shot.k == shot.shots - 1]
        require(len(finals) == len(plan), "records")
        in_air = max(sum(1 for other in shots if other.trigger <= shot.trigger <= other.last)
                     for shot in shots)
        require(in_air >= 3, f"{in_air} shots in air")
        step = TRACK_STEP_SAMPLES
        delays = []
        for index, (kind, final) in enumerate(zip(plan, finals)):
            first = shots[index * shots_per_record]
            sequence = shots[index * shots_per_record:(index + 1) * shots_per_record]
            require(all(s.bound_delay == first.bound_delay for s in sequence), "one delay a sequence")
            delays.append(first.bound_delay)
            require(bool(reported(final).found) == (kind != "miss"), f"seq {final.seq}: surface")
            if index == 0:
                continue
            previous = finals[index - 1]
            require(first.binding >= previous.last + 100, f"seq {first.seq}: bound before the update")
            if plan[index - 1] == "miss" and (index < 2 or plan[index - 2] == "miss"):
                # Second miss in a row: the value is dropped
                require(first.delay_source == "GATE_DELAY" and first.bound_delay == delay,
                        f"seq {first.seq}: GATE_DELAY after TRACK_HOLD misses")
            elif plan[index - 1] == "miss":
                require(first.delay_source == "tracker" and first.bound_delay == delays[-2],
                        f"seq {first.seq}: value held after one miss")
            else:
                require(first.delay_source == "tracker", f"seq {first.seq}: tracker source")
                require(first.bound_delay == tracker_expected(first, previous),
                        f"seq {first.seq}: delay {first.bound_delay}")
        # Limited steps, no overshoot: after the step the delay rises by at
        # most TRACK_STEP a record and settles on the new surface
        rises = [delays[index] - delays[index - 1] for index in range(3, 10)]
        require(all(0 <= rise <= step for rise in rises), f"rises {rises}")
        require(rises[0] == step and rises[-1] <= 1, f"rises {rises}")
        settled = delay + TRACK_JUMP
        require(all(d <= settled + 1 for d in delays), f"overshoot {delays}")
        for final in finals[7:9]:
            bin_ = reported(final).position / 256.0
            require(abs(bin_ - TRACK_TARGET_BIN) < 2.0, f"seq {final.seq}: surface at {bin_:.2f}")
    return complete(scn, checks)


def case_tracker_n1(build, name, seed):
    return case_tracker(build, name, seed, 1)


def case_tracker_n4(build, name, seed):
    return case_tracker(build, name, seed, 4)


CASE_TABLE = {
    "smoke": case_smoke,
    "pulses_in_air": case_pulses_in_air,
    "overflow": case_overflow,
    "overrun": case_overrun,
    "missing_t0": case_missing_t0,
    "early_trigger": case_early_trigger,
    "edge_start": case_edge_start,
    "reset_mid": case_reset_mid,
    "commit_refused": case_commit_refused,
    "deferred_n1": case_deferred_n1,
    "seq_output": case_seq_output,
    "accum_n4": case_accum_n4,
    "accum_n16": case_accum_max,
    "accum_n64": case_accum_max,
    "accum_deferred": case_accum_deferred,
    "accum_disable": case_accum_disable,
    "nav_in_air": case_nav_in_air,
    "nav_disable": case_nav_disable,
    "bottom_basic": case_bottom_basic,
    "shallow": case_shallow,
    "tracker_n1": case_tracker_n1,
    "tracker_n4": case_tracker_n4,
    "bot_edge": case_bot_edge,
    "surf_edge": case_surf_edge,
    "start_edge": case_start_edge,
    "green_tail": case_green_tail,
}

# Cases made for one build only
CASE_BUILDS = {
    "accum_n16": ("small",),
    "accum_n64": ("large",),
    "accum_disable": ("small",),
}


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def all_cases():
    names = []
    for stem in CASE_TABLE:
        for build in CASE_BUILDS.get(stem, BUILDS):
            names.append((f"{stem}_{build}", stem, build))
    return names


def main():
    parser = generators.case_parser(__doc__.splitlines()[0], str(CASES))
    args = parser.parse_args()
    cases = generators.chosen_rows(parser, args, all_cases())
    if cases is None:
        return 0

    out = Path(args.out)
    for name, stem, build in cases:
        started = time.time()
        scn, result = CASE_TABLE[stem](build, name, generators.seed_of(name))
        built = time.time()
        size = generators.rewrite_case(scn.case, result, out / name)
        timed = time.time()
        Model(scn.case).run()
        model_time = time.time() - timed
        print(f"{name:28s} {scn.case.cycles:7d} cycles {len(result.records):4d} records"
              f" {size / 1e6:6.2f} MB  model {model_time:5.2f} s  build {built - started:5.1f} s"
              f"  {counters(result)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
