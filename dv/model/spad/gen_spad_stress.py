#!/usr/bin/env python3
# ==============================================================================
# gen_spad_stress.py : random framing and back-pressure stress cases
# ==============================================================================
"""Write random framing stress cases of the SPAD histogrammer from fixed seeds.

Each case mixes shot starts and ends with the three framing errors, events in
and out of shots, settings commits, ENABLE toggles and an output held back and
released, and takes its expected beats from the model. A seed whose outcome
the model cannot settle (ModelUncertain) gives no case and is named.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from spad_casefile import Case  # noqa: E402
from spad_model import ModelUncertain, REG_CTRL, REG_SEQ_NEXT, REG_STATUS, RESP_OKAY  # noqa: E402
import gen_spad_cases as g  # noqa: E402


def make(seed, build):
    rng = np.random.default_rng(seed)
    case = Case(build, seed, 0x7000 + seed, f"random framing stress, seed {seed}")
    g.bring_up(case)
    beams = case.build.beams
    bins_max = case.build.bins_max
    anomaly = rng.integers(0, 15)

    def cfg():
        mode = int(rng.integers(0, 3))
        dead = int(rng.integers(1, 9))
        guard = (dead + 3) // 4 * 4 if mode == 1 else 0
        top = min(bins_max - guard, 256)
        num_bins = 8 * int(rng.integers(max(1, case.build.bins_min // 8), top // 8 + 1))
        mask = int(rng.integers(1, 1 << beams))
        g.configure(case, shots=int(rng.integers(1, min(4, case.build.shots_max) + 1)),
                    num_bins=num_bins, bin_shift=int(rng.integers(0, 4)), mode=mode,
                    dead_bins=dead, beam_mask=mask,
                    gate_start=[int(rng.integers(0, 50)) for _ in range(beams)])

    cfg()
    case.ready(0)
    shot_open = False
    for step in range(int(rng.integers(150, 400))):
        if step % 60 == 59 and not shot_open:
            # let the readout run dry, then hold it back again
            case.ready(100)
            case.idle(6000)
            case.ready(0)
        r = rng.integers(0, 100)
        if r < 3:
            # enable toggle or new settings, with the bus quiet around it
            case.idle(5)
            if rng.integers(0, 2):
                cfg()
            else:
                case.write(REG_CTRL, int(rng.integers(0, 2)), expect=RESP_OKAY)
            case.idle(5)
            continue
        if r < 5:
            case.idle(int(rng.integers(20, 200)))
            continue
        start = end = 0
        if not shot_open:
            if rng.integers(0, 4) == 0:
                start, shot_open = 1, True
            elif rng.integers(0, 100) < anomaly:
                end = 1
        else:
            x = rng.integers(0, 100)
            if x < 20:
                end, shot_open = 1, False
                if rng.integers(0, 4) == 0:
                    start, shot_open = 1, True
            elif x < 20 + anomaly // 2:
                start = 1
        valid = 0
        codes = [0] * beams
        for b in range(beams):
            if rng.integers(0, 100) < (60 if shot_open or end else 5):
                valid |= 1 << b
                codes[b] = int(rng.integers(0, 400))
        case.bus(start, end, valid, codes)
        if rng.integers(0, 3) == 0:
            case.idle(int(rng.integers(1, 6)))
    if shot_open:
        case.bus(0, 1, 0, [])
    case.idle(50)
    case.ready(100)
    case.write(REG_CTRL, 0, expect=RESP_OKAY)
    case.idle(50)
    case.read(REG_SEQ_NEXT)
    case.read(REG_STATUS, mask=0x78)
    case.end(200000)
    g.read_counters(case)
    return case


# Seeds 9, 12, 15 and 18 of 1 to 24 place a shot start inside the model's
# uncertainty about a readout's end, so they are left out
SEEDS = (1, 2, 3, 4, 5, 6, 7, 8, 10, 11, 13, 14, 16, 17, 19, 20, 21, 22, 23, 24)


def names():
    return [f"spad_stress_{seed:02d}" for seed in SEEDS]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True, help="folder that receives the cases")
    parser.add_argument("--list", action="store_true", help="print the case names and write nothing")
    args = parser.parse_args()
    if args.list:
        print(" ".join(names()))
        return 0
    skipped = []
    for seed in SEEDS:
        build = "spad_reduced" if seed % 3 == 0 else "spad"
        try:
            case = make(seed, build)
        except ModelUncertain as error:
            skipped.append(f"seed {seed}: {error}")
            continue
        case.finish(args.out / f"spad_stress_{seed:02d}")
    for line in skipped:
        print(f"skipped {line}")
    # Every listed seed must give a case, so that the test list never names a
    # missing folder
    return 1 if skipped else 0


if __name__ == "__main__":
    sys.exit(main())
