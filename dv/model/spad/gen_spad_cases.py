#!/usr/bin/env python3
# ==============================================================================
# gen_spad_cases.py : SPAD histogrammer cases from fixed seeds
# ==============================================================================
"""Write the SPAD cases: the small committed set (--set committed, into
dv/tests/cases) or the large set written at test time (--set generated, into
build/cases). Each case folder is named spad_<name>. With --check the
committed cases are written into a scratch folder and compared with the ones
in the tree.
"""

import argparse
import filecmp
import sys
import tempfile
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from spad_casefile import Case  # noqa: E402
from spad_model import (REG_BEAM_MASK, REG_BIN_SHIFT, REG_BUILD, REG_COUNTERS,  # noqa: E402
                        REG_CTRL, REG_DEAD_BINS, REG_GATE_START, REG_ID, REG_MODE,
                        REG_NUM_BINS, REG_RELEASE, REG_SEQ_NEXT, REG_SHOTS, REG_STATUS,
                        RESP_OKAY, RESP_SLVERR, COUNTER_NAMES)
from spad_stream import Return, bus_cycles, shot_codes  # noqa: E402

CTRL_ENABLE = 1
CTRL_COMMIT = 2
CTRL_CLEAR = 4

# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------


def counter(name):
    return REG_COUNTERS + 4 * COUNTER_NAMES.index(name)


def bring_up(case, reset_cycles=4):
    """Reset and wait for the clear of both banks."""
    case.reset(reset_cycles)
    case.idle(case.build.clear_cycles + 200)


def configure(case, enable=True, commit=True, **settings):
    """Write the given settings and commit them (with ENABLE as given)."""
    registers = {"shots": REG_SHOTS, "num_bins": REG_NUM_BINS, "bin_shift": REG_BIN_SHIFT,
                 "mode": REG_MODE, "dead_bins": REG_DEAD_BINS, "beam_mask": REG_BEAM_MASK}
    for name, value in settings.items():
        if name == "gate_start":
            for beam, gate in enumerate(value):
                case.write(REG_GATE_START + 4 * beam, gate, expect=RESP_OKAY)
        else:
            case.write(registers[name], value, expect=RESP_OKAY)
    if commit:
        case.write(REG_CTRL, CTRL_COMMIT | (CTRL_ENABLE if enable else 0), expect=RESP_OKAY)
    elif enable is not None:
        case.write(REG_CTRL, CTRL_ENABLE if enable else 0, expect=RESP_OKAY)


def new_case(build, seed, tod_base, description, **meta):
    """Case brought up out of reset."""
    case = Case(build, seed, tod_base, description, **meta)
    bring_up(case)
    return case


def seeded_case(build, seed, tod_base, description, **meta):
    """Case brought up out of reset, and the generator of its seed."""
    return new_case(build, seed, tod_base, description, **meta), np.random.default_rng(seed)


def closed(case, cycles=20000):
    """Histograms drained, then the counters read."""
    case.end(cycles)
    read_counters(case)
    return case


def send_shot(case, codes, length=None, gap=0, end=True, start=True):
    """One shot of the given codes over length cycles, then gap idle cycles."""
    if length is None:
        length = max(len(c) for c in codes) + 2
    for s, e, valid, values in bus_cycles(codes, length, case.build.beams):
        case.bus(s and start, e and end, valid, values)
    case.idle(gap)


def read_counters(case, names=COUNTER_NAMES):
    case.idle(32)
    for name in names:
        case.read(counter(name))


def returns_for(beams, rng, active, centre, sigma, signal, background, span):
    result = []
    for beam in range(beams):
        if beam in active:
            result.append(Return(centre + rng.uniform(-4, 4), sigma, signal, background, span))
        else:
            result.append(None)
    return result


# ------------------------------------------------------------------------------
# Committed cases
# ------------------------------------------------------------------------------


def case_smoke(out):
    seed = 1
    case, rng = seeded_case("spad", seed, 0x1000_0000, "raw mode, N = 2, 64 bins, three beams, "
                            "a few hundred events, ready held high")
    case.read(REG_ID)
    gates = [100, 0, 40]
    configure(case, shots=2, num_bins=64, beam_mask=0x7, gate_start=gates)
    case.ready(100)
    returns = [Return(gates[b] + 30 + 3 * b, 4.0, 40.0, 0.6, gates[b] + 80.0)
               for b in range(3)]
    for _ in range(2):
        codes = shot_codes(rng, returns + [None] * 13, dead_codes=2, first_photon=False)
        send_shot(case, codes, gap=40)
    return closed(case)


def stream_shots(case, rng, returns, shots, dead_codes=0.0, first_photon=False, gap=20,
                 limit=None, length=None, end_last=True):
    """Shots of seeded photon streams, one Return (or None) per beam."""
    beams = case.build.beams
    returns = list(returns) + [None] * (beams - len(returns))
    for index in range(shots):
        codes = shot_codes(rng, returns, dead_codes, first_photon, limit=limit)
        last = index == shots - 1
        send_shot(case, codes, length, gap=gap, end=end_last or not last)


def word_codes(beams, per_beam):
    """Codes of each beam given as lists, padded to every beam."""
    return [list(per_beam.get(b, [])) for b in range(beams)]


def case_back_to_back(out):
    seed = 2
    case, rng = seeded_case("spad", seed, 0x2000,
                            "four back-to-back histograms, N = 4, each opened in the cycle of the "
                            "previous one's closing shot end, dead-time mode")
    gates = [200, 180, 220]
    configure(case, shots=4, num_bins=64, beam_mask=0x7, mode=1, dead_bins=3,
              gate_start=gates)
    returns = [Return(g + 25, 3.0, 6.0, 0.05, g + 90.0) for g in gates]
    beams = case.build.beams
    full = list(returns) + [None] * (beams - 3)
    hists = 4
    for hist in range(hists):
        for shot in range(4):
            codes = shot_codes(rng, full, 3.0, False)
            cycles = bus_cycles(codes, max(len(c) for c in codes) + 2, beams)
            closing = shot == 3 and hist < hists - 1
            for i, (s, e, valid, values) in enumerate(cycles):
                if i == len(cycles) - 1 and closing:
                    break
                if i == 0 and shot == 0 and hist > 0:
                    e = 1
                case.bus(s, e, valid, values)
            if not closing:
                case.idle(70)
    return closed(case)


def case_same_bin(out):
    case = new_case("spad", 3, 0x3000, "consecutive events on one bin and on one word, "
                    "raw mode, N = 2")
    configure(case, shots=2, num_bins=64, beam_mask=0xF, gate_start=[0, 16, 0, 4])
    beams = case.build.beams
    for shot in range(2):
        cycles = 120
        for i in range(cycles):
            codes = [0] * beams
            codes[0] = 5                       # one bin, every cycle
            codes[1] = 16 + 8 + i % 4          # one word, lanes in turn
            codes[2] = 40 + (i // 2) % 2       # two bins of one word in pairs
            codes[3] = 4 + (0 if i % 3 else 63) # bin 0 and the last bin
            case.bus(int(i == 0), int(i == cycles - 1), 0xF, codes)
        case.idle(30)
    return closed(case)


def case_latency(out):
    seed = 4
    case, rng = seeded_case("spad", seed, 0x4000,
                            "last histogram of a run with no further shot start, header within 64 "
                            "cycles of the closing shot end")
    configure(case, shots=8, num_bins=128, beam_mask=0x3, gate_start=[300, 300])
    returns = [Return(340.0, 4.0, 2.0, 0.05, 500.0)] * 2
    last_histogram(case, rng, returns, 8, dead_codes=5.0, gap=30)
    case.end(20000)
    configure(case, shots=3, num_bins=64, beam_mask=0x1, mode=2, gate_start=[280])
    last_histogram(case, rng, returns[:1], 3, first_photon=True, gap=0)
    return closed(case)


def last_histogram(case, rng, returns, shots, **options):
    """Shots whose closing end comes alone, with no further shot start, and
    the header within 64 cycles of it."""
    stream_shots(case, rng, returns, shots, end_last=False, **options)
    case.bus(0, 1, 0, [])
    case.latency(64)


def case_word0(out):
    case = new_case("spad", 5, 0x5000, "events on word 0 in the last cycles of a histogram, "
                    "its shot end and a back-to-back shot start, dead-time mode")
    configure(case, shots=2, num_bins=64, beam_mask=0x3, mode=1, dead_bins=4,
              gate_start=[100, 100])
    beams = case.build.beams

    def cycle(start, end, lane):
        codes = [0] * beams
        codes[0] = 96 + lane % 8               # guard word and output word 0
        codes[1] = 100 + lane % 4              # output bins 0 to 3
        case.bus(start, end, 0x3, codes)

    hists = 3
    for hist in range(hists):
        for shot in range(2):
            first = hist == 0 and shot == 0
            for i in range(4):
                cycle(int(i == 0 and first), 0, i)
            case.idle(150)
            for i in range(8):
                cycle(0, int(i == 7), i + shot)
            if shot == 0:
                cycle(1, 0, 5)
            elif hist < hists - 1:
                # The next histogram starts in the cycle after the closing end.
                cycle(1, 0, 3)
    case.idle(10)
    return closed(case)


def case_pregate(out, build="spad", seed=6, shots=32):
    case, rng = seeded_case(build, seed, 0x6000,
                            "pre-gate background in first-photon and dead-time modes, seeded "
                            "photon streams")
    beams = min(4, case.build.beams)
    bins = min(128, case.build.bins_max)
    shots = min(shots, case.build.shots_max)
    gates = [400 + 10 * b for b in range(beams)]
    returns = [Return(g + 40.0, 3.0, 0.8, 0.004, g + bins + 20.0) for g in gates]
    configure(case, shots=shots, num_bins=bins, beam_mask=(1 << beams) - 1, mode=2,
              gate_start=gates)
    stream_shots(case, rng, returns, shots, first_photon=True, gap=4)
    case.drain(20000)
    dead_codes = 6
    configure(case, shots=shots, num_bins=bins - 8, beam_mask=(1 << beams) - 1, mode=1,
              dead_bins=dead_codes, gate_start=gates)
    stream_shots(case, rng, returns, shots, dead_codes=dead_codes, gap=4)
    return closed(case)


def case_bin_width(out, build="spad", seed=7, shots=8):
    case, rng = seeded_case(build, seed, 0x7000, "bin widths of 1 to 8 codes with a dead time of 8 "
                            "codes in the generator, dead-time mode")
    beams = min(2, case.build.beams)
    bins = min(64, case.build.bins_max)
    shots = min(shots, case.build.shots_max)
    dead_codes = 8
    for shift in range(4):
        width = 1 << shift
        gates = [1000, 1100][:beams]
        returns = [Return(g + 20.0 * width, 2.0 * width, 1.0, 0.01 / width,
                          g + (bins + 4) * width) for g in gates]
        configure(case, shots=shots, num_bins=bins, bin_shift=shift, mode=1,
                  dead_bins=dead_codes >> shift, beam_mask=(1 << beams) - 1, gate_start=gates)
        stream_shots(case, rng, returns, shots, dead_codes=dead_codes, gap=4)
        case.drain(20000)
    return closed(case)


def case_armed_limits(out, build="spad", seed=8):
    case = new_case(build, seed, 0x8000, "A = 0, A < 0 and h = A in first-photon and dead-time "
                    "modes")
    beams = case.build.beams
    used = min(4, beams)
    shots = min(4, case.build.shots_max)
    configure(case, shots=shots, num_bins=64, beam_mask=(1 << used) - 1, mode=2,
              gate_start=[100] * used)
    for shot in range(shots):
        per_beam = {0: [50],                    # every shot fires before the gate: A = 0
                    1: [100],                   # every shot fires in bin 0: h = A
                    2: [90, 105] if shot % 2 else [130],
                    3: [20, 105, 110]}          # afterpulses: A < 0
        send_shot(case, word_codes(beams, {b: c for b, c in per_beam.items() if b < used}),
                  gap=10)
    case.drain(20000)
    configure(case, shots=2, num_bins=min(64, case.build.bins_max - 8),
              beam_mask=(1 << used) - 1, mode=1, dead_bins=2, gate_start=[100] * used)
    for shot in range(2):
        per_beam = {0: [101, 102, 103],         # W > N just after: A < 0
                    1: [100, 100],              # h = A at bin 0 of the second event
                    2: [98, 99],                # guard counts only
                    3: []}
        send_shot(case, word_codes(beams, {b: c for b, c in per_beam.items() if b < used}),
                  gap=10)
    return closed(case)


def case_short(out, build="spad", seed=9):
    case, rng = seeded_case(build, seed, 0x9000, "ENABLE cleared mid-histogram between shots and "
                            "during a shot: short histograms with their true shot counts")
    beams = min(3, case.build.beams)
    shots = min(16, case.build.shots_max)
    configure(case, shots=shots, num_bins=min(64, case.build.bins_max - 8),
              beam_mask=(1 << beams) - 1, mode=1, dead_bins=2, gate_start=[50] * beams)
    returns = [Return(70.0, 2.0, 1.5, 0.02, 130.0)] * beams
    first = max(1, shots // 3)
    stream_shots(case, rng, returns, first, dead_codes=2.0, gap=10)
    case.write(REG_CTRL, 0, expect=RESP_OKAY)
    case.idle(30)
    case.read(REG_STATUS, mask=0x10)
    case.drain(20000)
    # Disabled: events are ignored
    send_shot(case, word_codes(case.build.beams, {0: [60, 61]}), gap=10, start=False,
              end=False)
    case.write(REG_CTRL, 1, expect=RESP_OKAY)
    second = max(1, shots // 2)
    stream_shots(case, rng, returns, second - 1, dead_codes=2.0, gap=10)
    codes = shot_codes(rng, list(returns) + [None] * (case.build.beams - beams), 2.0, False)
    cycles = bus_cycles(codes, max(len(c) for c in codes) + 20, case.build.beams)
    for i, (s, e, valid, values) in enumerate(cycles):
        if i == 2:
            case.write(REG_CTRL, 0, expect=RESP_OKAY)
        case.bus(s, e, valid, values)
    case.idle(20)
    case.end(20000)
    case.write(REG_CTRL, 1, expect=RESP_OKAY)
    if shots > 1:
        stream_shots(case, rng, returns, 1, dead_codes=2.0, gap=10)
        case.write(REG_CTRL, 0, expect=RESP_OKAY)
    return closed(case)


def case_framing(out, build="spad", seed=10):
    case = new_case(build, seed, 0xA000, "each framing error: events with no shot open, a shot "
                    "start while a shot is open, a shot end with no shot open")
    beams = case.build.beams
    used = min(2, beams)
    configure(case, shots=3, num_bins=64, beam_mask=(1 << used) - 1, gate_start=[0] * used)
    codes = [0] * beams
    codes[:used] = [10, 20][:used]
    both = (1 << used) - 1
    case.bus(0, 0, both, codes)               # events with no shot: one error
    case.bus(0, 1, 0, [])                     # end with no shot: one error
    case.bus(0, 1, both, codes)               # both in one cycle: two errors
    case.idle(5)
    case.bus(1, 0, both, codes)               # shot 0
    case.bus(0, 0, both, [c + 1 for c in codes])
    case.bus(1, 0, both, [c + 2 for c in codes])  # start while open: shot 0 ends before it
    case.bus(0, 0, 1, [c + 3 for c in codes])
    case.bus(0, 1, both, [c + 4 for c in codes])  # shot 1 ends with events
    case.bus(0, 0, both, [c + 5 for c in codes])  # stray events
    case.bus(1, 1, both, [c + 6 for c in codes])  # start and end with no shot open
    case.bus(1, 1, both, [c + 7 for c in codes])  # end applied first, then the next start
    case.idle(10)
    case.bus(0, 1, 0, [])                     # closes the next histogram's first shot
    case.idle(20)
    case.read(REG_COUNTERS + 8)
    case.write(REG_CTRL, 0, expect=RESP_OKAY)
    return closed(case)


def case_drops(out, build="spad", seed=11):
    case, rng = seeded_case(build, seed, 0xB000,
                            "drops while a closed histogram waits for a readout held back by ready "
                            "0, then DROPPED in the next header")
    beams = case.build.beams
    bins = min(64, case.build.bins_max)
    configure(case, shots=2, num_bins=bins, beam_mask=(1 << beams) - 1,
              gate_start=[10] * beams)
    returns = [Return(30.0, 2.0, 1.0, 0.05, 80.0)] * beams
    case.ready(0)
    stream_shots(case, rng, returns, 2, dead_codes=3.0, gap=10)
    case.idle(100)
    stream_shots(case, rng, returns, 2, dead_codes=3.0, gap=10)
    case.idle(100)
    stream_shots(case, rng, returns, 5, dead_codes=3.0, gap=10)
    case.idle(40)
    case.read(REG_STATUS, mask=0x7F)
    case.read(REG_SEQ_NEXT)
    case.read(counter("dropped_shots"))
    case.read(counter("events_dropped"))
    case.ready(100)
    case.drain(50000)
    stream_shots(case, rng, returns, 2, dead_codes=3.0, gap=10)
    return closed(case, 50000)


def case_settings_midway(out):
    seed = 12
    case, rng = seeded_case("spad", seed, 0xC000, "settings rewritten and committed mid-histogram "
                            "change nothing before the next histogram")
    configure(case, shots=4, num_bins=64, beam_mask=0x3, gate_start=[200, 210])
    returns = [Return(230.0, 3.0, 2.0, 0.03, 300.0)] * 2
    stream_shots(case, rng, returns, 2, dead_codes=4.0, gap=10)
    configure(case, commit=False, enable=None, shots=2, num_bins=72, bin_shift=1, mode=1,
              dead_bins=3, beam_mask=0x6, gate_start=[150, 160, 170])
    case.idle(20)
    case.read(REG_STATUS, mask=0x1)
    stream_shots(case, rng, returns, 1, dead_codes=4.0, gap=10)
    case.write(REG_CTRL, CTRL_COMMIT | CTRL_ENABLE, expect=RESP_OKAY)
    case.idle(20)
    case.read(REG_STATUS, mask=0x1)
    configure(case, commit=False, enable=None, num_bins=80)
    stream_shots(case, rng, returns, 1, dead_codes=4.0, gap=10)
    case.idle(20)
    case.read(REG_STATUS, mask=0x1)
    stream_shots(case, rng, [None] + list(returns) + [Return(230.0, 3.0, 2.0, 0.03, 300.0)],
                 2, dead_codes=4.0, gap=10)
    case.idle(20)
    case.read(REG_STATUS, mask=0x1)
    return closed(case)


def case_reset(out, build="spad", seed=13):
    case, rng = seeded_case(build, seed, 0xD000,
                            "reset in mid-histogram and in mid-readout, then a register access and "
                            "an event in the first cycle after it; drops while the banks are "
                            "cleared")
    beams = case.build.beams
    bins = min(64, case.build.bins_max)
    shots = min(4, case.build.shots_max)
    mask = (1 << beams) - 1
    returns = [Return(30.0, 2.0, 1.0, 0.05, 80.0)] * beams
    configure(case, shots=shots, num_bins=bins, beam_mask=mask, gate_start=[10] * beams)
    stream_shots(case, rng, returns, shots, dead_codes=3.0, gap=10)
    case.drain(50000)
    stream_shots(case, rng, returns, shots - 1, dead_codes=3.0, gap=10)
    case.comment("reset in mid-histogram")
    case.reset(3)
    case.read(REG_ID)
    case.bus(1, 0, mask, [20] * beams)
    case.idle(case.build.clear_cycles + 200)
    configure(case, shots=shots, num_bins=bins, beam_mask=mask, gate_start=[10] * beams)
    case.ready(0)
    stream_shots(case, rng, returns, shots, dead_codes=3.0, gap=10)
    case.idle(100)
    stream_shots(case, rng, returns, 1, dead_codes=3.0, gap=10)
    case.idle(50)
    case.comment("reset in mid-readout, output held back")
    case.reset(5)
    case.bus(1, 0, mask, [20] * beams)
    case.read(REG_ID)
    case.ready(100)
    if case.build.clear_cycles >= 200:
        case.read(REG_STATUS, mask=0x4, expect=0x4)
        configure(case, shots=shots, num_bins=bins, beam_mask=mask, gate_start=[10] * beams)
        case.comment("shots dropped while the banks are cleared")
        stream_shots(case, rng, returns, 3, dead_codes=3.0, gap=2)
        case.idle(case.build.clear_cycles + 200)
        case.read(counter("dropped_shots"))
    else:
        case.idle(case.build.clear_cycles + 200)
        configure(case, shots=shots, num_bins=bins, beam_mask=mask, gate_start=[10] * beams)
    stream_shots(case, rng, returns, shots, dead_codes=3.0, gap=10)
    return closed(case, 50000)


def case_registers(out, build="spad", seed=14):
    case = Case(build, seed, 0xE000, "register map: identification, defaults, SLVERR, "
                "WSTRB, commit refusals, COMMIT_ERR, counters and CLEAR_COUNTERS")
    b = case.build
    case.reset(4)
    case.read(REG_ID)
    case.read(REG_STATUS, mask=0x7F)
    case.idle(b.clear_cycles + 200)
    for address in [REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_SEQ_NEXT, REG_RELEASE,
                    REG_SHOTS, REG_NUM_BINS, REG_BIN_SHIFT, REG_MODE, REG_DEAD_BINS,
                    REG_BEAM_MASK]:
        case.read(address)
    for beam in range(b.beams):
        case.read(REG_GATE_START + 4 * beam)
    for name in COUNTER_NAMES:
        case.read(counter(name))
    case.comment("unmapped and read-only addresses")
    unmapped = [0x018, 0x0FC, 0x118, 0x13C, REG_GATE_START + 4 * b.beams, 0x228, 0x300, 0xFFC]
    for address in unmapped:
        case.read(address, expect=0)
        case.write(address, 0xFFFF_FFFF, expect=RESP_SLVERR)
    for address in [REG_ID, REG_BUILD, REG_SEQ_NEXT, REG_RELEASE, counter("shots"),
                    counter("histograms")]:
        case.write(address, 0x1234_5678, expect=RESP_SLVERR)
        case.read(address)
    case.read(0x003)
    case.comment("unused bits and byte strobes")
    case.write(REG_SHOTS, 0xFFFF_FFFF, expect=RESP_OKAY)
    case.read(REG_SHOTS, expect=0x7FF)
    case.write(REG_GATE_START, 0x0000_ABCD, expect=RESP_OKAY, strobe=0x1)
    case.read(REG_GATE_START, expect=0xCD)
    case.write(REG_GATE_START, 0x1234_5678, expect=RESP_OKAY, strobe=0x2)
    case.read(REG_GATE_START, expect=0x56CD)
    case.write(REG_BEAM_MASK, 0xFFFF_FFFF, expect=RESP_OKAY, strobe=0xC)
    case.read(REG_BEAM_MASK)
    case.write(REG_MODE, 0xFF, expect=RESP_OKAY)
    case.read(REG_MODE, expect=3)
    case.comment("commit refusals")
    good = dict(shots=2, num_bins=min(64, b.bins_max - 8), bin_shift=1, mode=1, dead_bins=5,
                beam_mask=(1 << b.beams) - 1, gate_start=[0] * b.beams)
    refusals = [dict(shots=0), dict(shots=b.shots_max + 1), dict(num_bins=b.bins_min - 8),
                dict(num_bins=b.bins_min + 4), dict(num_bins=b.bins_max + 8), dict(mode=3),
                dict(mode=1, dead_bins=0), dict(mode=1, num_bins=b.bins_max, dead_bins=1),
                dict(beam_mask=0)]
    configure(case, enable=False, **good)
    case.read(REG_STATUS, mask=0x3, expect=0x1)
    for refusal in refusals:
        settings = dict(good)
        settings.update(refusal)
        configure(case, enable=False, commit=False, **settings)
        case.write(REG_CTRL, CTRL_COMMIT, expect=RESP_SLVERR)
        case.read(REG_STATUS, mask=0x3, expect=0x3)
        case.write(REG_STATUS, 0x2, expect=RESP_OKAY)
        case.read(REG_STATUS, mask=0x3, expect=0x1)
    case.comment("commit accepted in raw mode with DEAD_BINS 0, after a refusal")
    configure(case, enable=False, commit=False, **dict(good, mode=0, dead_bins=0))
    case.write(REG_CTRL, CTRL_COMMIT, expect=RESP_OKAY)
    case.write(REG_SHOTS, 0, expect=RESP_OKAY)
    case.write(REG_CTRL, CTRL_COMMIT | CTRL_ENABLE, expect=RESP_SLVERR)
    case.read(REG_STATUS, mask=0x3, expect=0x3)
    case.write(REG_CTRL, CTRL_ENABLE, expect=RESP_OKAY)
    case.read(REG_CTRL, expect=1)
    case.comment("traffic with the staged settings, then counters")
    beams = b.beams
    codes = [3 + beam for beam in range(beams)]
    mask = (1 << beams) - 1
    case.bus(0, 0, mask, codes)
    for shot in range(4):
        case.bus(1, 0, mask, codes)
        case.bus(0, 0, mask, [c + 200 for c in codes])
        case.bus(0, 1, mask, [c + 7 for c in codes])
        case.idle(3)
    case.end(20000)
    case.read(REG_STATUS, mask=0x7D)
    case.read(REG_SEQ_NEXT)
    read_counters(case)
    case.write(REG_CTRL, CTRL_CLEAR | CTRL_ENABLE, expect=RESP_OKAY)
    case.read(REG_CTRL, expect=1)
    read_counters(case)
    case.read(REG_SEQ_NEXT)
    return case


def case_backpressure(out, build="spad", seed=15):
    case, rng = seeded_case(build, seed, 0xF000, "random back-pressure on the histogram stream "
                            "during readouts, corrected in first-photon mode")
    beams = min(4, case.build.beams)
    shots = min(8, case.build.shots_max)
    configure(case, shots=shots, num_bins=64, beam_mask=(1 << beams) - 1, mode=2,
              gate_start=[30] * beams)
    returns = [Return(60.0, 3.0, 0.5, 0.005, 100.0)] * beams
    for percent in [30, 70, 5]:
        case.ready(percent)
        stream_shots(case, rng, returns, shots, first_photon=True, gap=6)
        case.drain(200000)
    case.ready(100)
    return closed(case)


def case_smoke_reduced(out):
    seed = 21
    case, rng = seeded_case("spad_reduced", seed, 0x21000,
                            "reduced build: raw mode, N = 2, 64 bins, both beams, ready held high")
    case.read(REG_ID)
    case.read(REG_BUILD)
    gates = [60, 20]
    configure(case, shots=2, num_bins=64, beam_mask=0x3, gate_start=gates)
    returns = [Return(g + 30.0, 3.0, 20.0, 0.4, g + 80.0) for g in gates]
    stream_shots(case, rng, returns, 2, dead_codes=2.0, gap=40)
    return closed(case)


def full_rate(build, seed, tod_base, description, hists, shots, mode, dead_bins, bin_shift,
              num_bins, dead_codes, period=768, no_drop=True):
    """Every beam busy in every cycle, one shot every period cycles, and with
    no_drop no shot dropped."""
    case = new_case(build, seed, tod_base, description)
    rng = np.random.default_rng(seed)
    beams = case.build.beams
    gates = [int(rng.integers(200, 600)) for _ in range(beams)]
    width = 1 << bin_shift
    returns = [Return(g + width * rng.uniform(0.2, 0.8) * num_bins, 2.0 * width,
                      rng.uniform(0.5, 3.0), 0.3, 40000.0) for g in gates]
    configure(case, shots=shots, num_bins=num_bins, bin_shift=bin_shift, mode=mode,
              dead_bins=dead_bins, beam_mask=(1 << beams) - 1, gate_start=gates)
    for shot in range(hists * shots):
        codes = shot_codes(rng, returns, dead_codes, False, limit=period)
        if min(len(c) for c in codes) < period:
            raise RuntimeError("photon stream too thin for a full-rate shot")
        for s, e, valid, values in bus_cycles(codes, period, beams):
            case.bus(s, e, valid, values)
    closed(case, 50000)
    if no_drop:
        case.read(counter("dropped_shots"), expect=0)
    return case


def saturation(build, seed, tod_base, description, beams_used, modes):
    case = new_case(build, seed, tod_base, description)
    beams = case.build.beams
    mask = (1 << beams_used) - 1
    events = 75_000
    for mode, dead in modes:
        bins = 64 if mode == 0 else min(64, case.build.bins_max - 8)
        configure(case, shots=1, num_bins=bins, mode=mode, dead_bins=dead, beam_mask=mask,
                  gate_start=[1000] * beams_used)
        for i in range(events):
            codes = [0] * beams
            codes[0] = 1000 + 9                          # one bin to 65,535
            if beams_used > 1:
                codes[1] = 10 if i % 8 else 1000 + 63     # pre-gate count to 65,535
            case.bus(int(i == 0), int(i == events - 1), mask, codes)
        case.idle(20)
        case.end(50000)
    read_counters(case)
    return case


def case_recovery_sets(out):
    seed = 51
    case, rng = seeded_case("spad", seed, 0x51000,
                            "seeded photon streams at 0.1 to 3 photons per shot, both correction "
                            "modes, bin widths of 1 to 8 codes, pre-gate background")
    beams = case.build.beams
    for mode in (MODE_FIRST_PHOTON, MODE_DEAD_TIME):
        for shift in range(4):
            width = 1 << shift
            dead_codes = 8
            gates = [int(rng.integers(300, 500)) for _ in range(beams)]
            signal = [0.1, 0.3, 1.0, 3.0] * 4
            returns = [Return(g + 40.0 * width, 2.0 * width, signal[b], 0.002 / width,
                              g + 250.0 * width) for b, g in enumerate(gates)]
            configure(case, shots=100, num_bins=256, bin_shift=shift, mode=mode,
                      dead_bins=dead_codes >> shift if mode == MODE_DEAD_TIME else 1,
                      beam_mask=(1 << beams) - 1, gate_start=gates)
            stream_shots(case, rng, returns, 100, dead_codes=dead_codes,
                         first_photon=mode == MODE_FIRST_PHOTON, gap=2)
            case.drain(50000)
    return closed(case, 50000)


def recovery_case(seed, mode, width, dead_codes, rate, shots, description):
    """Enough histograms of one recovery condition on all beams for the target."""
    case, rng = seeded_case("spad", seed, seed << 12, description, truth_rate=rate,
                            truth_return_bin=RECOVERY_RETURN_BIN)
    beams = case.build.beams
    count = int(np.ceil(RECOVERY_PHOTONS / (rate * shots * beams)))
    gate = 150 * width
    returns = [Return(gate + RECOVERY_RETURN_BIN * width, 1.5 * width, rate, 0.002 / width,
                      gate + 72.0 * width)] * beams
    dead_bins = dead_codes // width if mode == MODE_DEAD_TIME else 1
    configure(case, shots=shots, num_bins=64, bin_shift=width.bit_length() - 1, mode=mode,
              dead_bins=dead_bins, beam_mask=(1 << beams) - 1, gate_start=[gate] * beams)
    for _ in range(count):
        stream_shots(case, rng, returns, shots, dead_codes=dead_codes,
                     first_photon=mode == MODE_FIRST_PHOTON, gap=1)
        case.drain(50000)
    case.end(50000)
    return case


RECOVERY_RETURN_BIN = 24.3
RECOVERY_PHOTONS = 40_000

MODE_DEAD_TIME = 1
MODE_FIRST_PHOTON = 2

def case_stray_mask(out, build="spad", seed=27):
    case = new_case(build, seed, 0x1B000, "events outside any shot on enabled and disabled beams, "
                    "counted with the default mask before the first histogram and with the "
                    "active BEAM_MASK after it")
    beams = case.build.beams
    every = (1 << beams) - 1
    codes = [3 * beam + 5 for beam in range(beams)]
    configure(case, shots=1, num_bins=64, beam_mask=0b101 & every, gate_start=[0] * beams)
    case.bus(0, 0, every, codes)              # stray, no histogram yet: all beams
    case.idle(120)
    case.read(REG_COUNTERS + 0x14)
    send_shot(case, [[20], [21], [22]][:beams] + [[]] * max(0, beams - 3), gap=20)
    case.bus(0, 0, every, codes)              # stray, mask active: beams 0 and 2
    case.bus(0, 0, 0b110 & every, codes)      # stray on beams 1 and 2
    case.idle(120)
    case.read(REG_COUNTERS + 0x14)
    case.write(REG_CTRL, 0, expect=RESP_OKAY)
    return closed(case)


COMMITTED = {
    "smoke": case_smoke,
    "stray_mask": case_stray_mask,
    "back_to_back": case_back_to_back,
    "same_bin": case_same_bin,
    "latency": case_latency,
    "word0": case_word0,
    "pregate": case_pregate,
    "bin_width": case_bin_width,
    "armed_limits": case_armed_limits,
    "short": case_short,
    "framing": case_framing,
    "drops": case_drops,
    "settings_midway": case_settings_midway,
    "reset": case_reset,
    "registers": case_registers,
    "backpressure": case_backpressure,
    "smoke_reduced": case_smoke_reduced,
    "framing_reduced": lambda out: case_framing(out, "spad_reduced", 22),
    "drops_reduced": lambda out: case_drops(out, "spad_reduced", 23),
    "short_reduced": lambda out: case_short(out, "spad_reduced", 24),
    "armed_limits_reduced": lambda out: case_armed_limits(out, "spad_reduced", 25),
    "reset_reduced": lambda out: case_reset(out, "spad_reduced", 26),
    "registers_reduced": lambda out: case_registers(out, "spad_reduced", 27),
}

GENERATED = {
    "full_rate_raw": lambda out: full_rate(
        "spad", 31, 0x31000, "every beam busy every cycle, 16 beams x 1,024 bins, N = 8, one"
        " shot per 768 cycles, raw mode, no drop",
        hists=3, shots=8, mode=0, dead_bins=1, bin_shift=1, num_bins=1024, dead_codes=3.0),
    "full_rate_dead": lambda out: full_rate(
        "spad", 32, 0x32000, "every beam busy every cycle, 16 beams x 1,016 bins and 8 guard"
        " bins, N = 8, one shot per 768 cycles, dead-time mode, no drop",
        hists=2, shots=8, mode=1, dead_bins=5, bin_shift=0, num_bins=1016, dead_codes=5.0),
    "full_rate_reduced": lambda out: full_rate(
        "spad_reduced", 33, 0x33000, "reduced build: both beams busy every cycle, N = 4,"
        " dead-time mode",
        hists=3, shots=4, mode=1, dead_bins=3, bin_shift=0, num_bins=56, dead_codes=3.0,
        period=200, no_drop=False),
    "saturation": lambda out: saturation(
        "spad", 41, 0x41000, "a count and a pre-gate count reaching 65,535, dead-time mode",
        2, [(1, 2)]),
    "saturation_reduced": lambda out: saturation(
        "spad_reduced", 42, 0x42000, "reduced build: a count and a pre-gate count reaching"
        " 65,535, raw and dead-time modes", 2, [(0, 1), (1, 2)]),
    "recovery_sets": case_recovery_sets,
    "pregate_large": lambda out: case_pregate(out, "spad", 61, shots=512),
    "bin_width_large": lambda out: case_bin_width(out, "spad", 62, shots=128),
    "recovery_rtl_first": lambda out: recovery_case(
        63, MODE_FIRST_PHOTON, 2, 8, 1.0, 100, "recovery at 1 photon per shot, N = 100, "
        "first-photon mode, bins of 2 codes, 8-code dead time, all beams"),
    "recovery_rtl_dead": lambda out: recovery_case(
        64, MODE_DEAD_TIME, 4, 8, 0.3, 100, "recovery at 0.3 photons per shot, N = 100, "
        "dead-time mode, bins of 4 codes, 8-code dead time, all beams"),
}


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------


def write_set(cases, out, only=None):
    written = 0
    for name, function in cases.items():
        if only and name not in only:
            continue
        folder = Path(out) / f"spad_{name}"
        case = function(folder)
        beats = case.finish(folder)
        print(f"spad_{name:<28} {beats:>7} beats  {len(case.lines):>8} commands")
        written += 1
    return written


def check_committed(tree):
    with tempfile.TemporaryDirectory() as scratch:
        write_set(COMMITTED, scratch)
        failed = 0
        for name in COMMITTED:
            folder = f"spad_{name}"
            compare = filecmp.dircmp(Path(scratch) / folder, Path(tree) / folder)
            if compare.diff_files or compare.left_only or compare.right_only:
                print(f"{folder}: differs from the generator "
                      f"({compare.diff_files + compare.left_only + compare.right_only})")
                failed += 1
        print(f"{len(COMMITTED) - failed} passed, {failed} failed")
        return failed == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", help="folder that receives the case folders")
    parser.add_argument("--set", choices=["committed", "generated"], default="generated")
    parser.add_argument("--only", nargs="*", help="write only these cases (names without spad_)")
    parser.add_argument("--list", action="store_true",
                        help="print the folder names of the set and write nothing")
    parser.add_argument("--check", action="store_true",
                        help="compare the committed cases in --out with the generator")
    args = parser.parse_args()
    cases = COMMITTED if args.set == "committed" else GENERATED
    if args.list:
        print(" ".join(f"spad_{name}" for name in cases))
        return 0
    if not args.out:
        parser.error("--out is required")
    if args.check:
        return 0 if check_committed(args.out) else 1
    Path(args.out).mkdir(parents=True, exist_ok=True)
    write_set(cases, args.out, args.only)
    return 0


if __name__ == "__main__":
    sys.exit(main())
