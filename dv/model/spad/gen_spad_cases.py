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
from spad_model import (BUILDS, REG_BEAM_MASK, REG_BIN_SHIFT, REG_BUILD, REG_COUNTERS,  # noqa: E402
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
    rng = np.random.default_rng(seed)
    case = Case("spad", seed, 0x1000_0000, "raw mode, N = 2, 64 bins, three beams, "
                "a few hundred events, ready held high")
    bring_up(case)
    case.read(REG_ID)
    gates = [100, 0, 40]
    configure(case, shots=2, num_bins=64, beam_mask=0x7, gate_start=gates)
    case.ready(100)
    returns = [Return(gates[b] + 30 + 3 * b, 4.0, 40.0, 0.6, gates[b] + 80.0)
               for b in range(3)]
    for _ in range(2):
        codes = shot_codes(rng, returns + [None] * 13, dead_codes=2, first_photon=False)
        send_shot(case, codes, gap=40)
    case.end(20000)
    read_counters(case)
    return case


COMMITTED = {
    "smoke": case_smoke,
}

GENERATED = {}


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
    parser.add_argument("--out", required=True, help="folder that receives the case folders")
    parser.add_argument("--set", choices=["committed", "generated"], default="generated")
    parser.add_argument("--only", nargs="*", help="write only these cases (names without spad_)")
    parser.add_argument("--check", action="store_true",
                        help="compare the committed cases in --out with the generator")
    args = parser.parse_args()
    if args.check:
        return 0 if check_committed(args.out) else 1
    cases = COMMITTED if args.set == "committed" else GENERATED
    Path(args.out).mkdir(parents=True, exist_ok=True)
    write_set(cases, args.out, args.only)
    return 0


if __name__ == "__main__":
    sys.exit(main())
