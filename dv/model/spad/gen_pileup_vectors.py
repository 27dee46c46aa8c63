#!/usr/bin/env python3
# ==============================================================================
# gen_pileup_vectors.py : vectors of the pile-up correction unit test
# ==============================================================================
"""Write the input items and expected output items of slr_spad_pileup.

items.txt holds one command a line, in hex unless noted:

    desc SHOTS CFG_SHOTS MODE DEAD NUM_BINS BIN_SHIFT BEAM_MASK SEQ P0 .. P15
                          read_desc from the next cycle on (SHOTS is the true
                          shot count, CFG_SHOTS the setting, P the pre-gate
                          counts of the beams)
    item KIND GUARD LAST BEAM COUNTS
                          one read_pileup_item for one cycle (KIND 0 header,
                          1 word, 2 trailer; COUNTS 16 hex digits, bin 4w+3
                          in the top 16 bits)
    idle N                N cycles (decimal) with no item
    wait                  wait until every item sent so far has come out

expected.txt holds one output item a line, in order:

    KIND LAST BEAM V0 V1 V2 V3 NO_INFO SATURATED NEGATIVE FULL R0 R1 R2 R3

with the four 32-bit values in hex (words only), the classes in decimal
(trailers only) and R, the float64 Coates value of each bin in UQ16.16
units, or -1 where the tolerance does not apply (raw mode, A <= h, or not a
word). totals.txt gives the saturated and full bins of the whole run, which
pileup_regs_counts must add up to. The header line of each file names the
number of beams.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from spad_coates import (COUNT_MAX, MODE_DEAD, MODE_FIRST, MODE_RAW, coates_float,  # noqa: E402
                         correct_beam, guard_bins, tolerance_errors)

BEAMS = 16
BINS_MAX = 1024
SHOTS_MAX = 1024
SEED = 71

# ------------------------------------------------------------------------------
# Raw histograms
# ------------------------------------------------------------------------------


def photon_counts(rng, mode, dead, shots, pregate, stored, rate):
    """Counts that follow the detector's arming, so most bins have A > h."""
    counts = np.zeros(stored, dtype=np.int64)
    guard = guard_bins(mode, dead)
    fired = pregate if mode == MODE_FIRST else 0
    for i in range(stored):
        if mode == MODE_DEAD:
            lower = counts[max(0, i - dead):i]
            armed = shots - int(lower[1:].sum()) - (int(lower[0]) if i >= dead else 0) // 2
            armed = max(armed, 0) if i >= guard else shots
        elif mode == MODE_FIRST:
            armed = max(shots - fired, 0)
        else:
            armed = shots
        counts[i] = min(rng.binomial(armed, min(rate[i], 1.0)), COUNT_MAX)
        fired += counts[i]
    return counts


def equal_armed(mode, dead, shots, pregate, stored):
    """Counts with h = A in every output bin that can have it."""
    counts = np.zeros(stored, dtype=np.int64)
    guard = guard_bins(mode, dead)
    if mode == MODE_FIRST:
        counts[0] = max(shots - pregate, 0)
        return counts
    if mode == MODE_DEAD:
        counts[guard] = shots
        step = dead + 1
        for i in range(guard + step, stored, step):
            counts[i] = shots
    return counts


def beam_counts(rng, kind, mode, dead, shots, pregate, stored):
    if kind == "zero":
        return np.zeros(stored, dtype=np.int64)
    if kind == "full":
        return np.full(stored, COUNT_MAX, dtype=np.int64)
    if kind == "uniform":
        return rng.integers(0, COUNT_MAX + 1, stored)
    if kind == "small":
        return rng.integers(0, 4, stored)
    if kind == "equal":
        return equal_armed(mode, dead, shots, pregate, stored)
    if kind == "spikes":
        counts = np.zeros(stored, dtype=np.int64)
        for i in rng.integers(0, stored, 6):
            counts[i] = rng.choice([1, shots, 2 * shots + 3, COUNT_MAX])
        return counts
    # Photon-like rates: a Gaussian return on a flat background
    centre = rng.uniform(0, stored)
    width = rng.uniform(1.0, 12.0)
    peak = rng.choice([0.02, 0.1, 0.4, 0.9])
    background = rng.choice([0.0, 0.0005, 0.005])
    index = np.arange(stored)
    rate = background + peak * np.exp(-0.5 * ((index - centre) / width) ** 2)
    return photon_counts(rng, mode, dead, shots, pregate, stored, rate)


# ------------------------------------------------------------------------------
# Histograms
# ------------------------------------------------------------------------------


def plan(rng):
    """Settings of every histogram of the run."""
    hists = []
    for dead in [1, 2, 3, 4, 5, 6, 7, 8, 63, 64, 65, 66, 127, 128, 254, 255]:
        hists.append(dict(mode=MODE_DEAD, dead=dead))
    for shots in [1, 2, 3, 100, 1000, SHOTS_MAX]:
        hists.append(dict(mode=MODE_FIRST, shots=shots))
        hists.append(dict(mode=MODE_DEAD, shots=shots))
        hists.append(dict(mode=MODE_RAW, shots=shots))
    for _ in range(24):
        hists.append(dict(mode=int(rng.choice([MODE_RAW, MODE_DEAD, MODE_FIRST]))))
    hists.append(dict(mode=MODE_DEAD, dead=255, bins=1024 - 256))
    hists.append(dict(mode=MODE_RAW, bins=1024, beams=2))
    hists.append(dict(mode=MODE_FIRST, bins=1024, beams=2, kinds=["photon", "equal"]))
    hists.append(dict(mode=MODE_DEAD, shots=SHOTS_MAX, kinds=["full", "uniform", "equal"]))
    hists.append(dict(mode=MODE_FIRST, shots=50, short=True))
    hists.append(dict(mode=MODE_DEAD, shots=7, short=True))
    for index, hist in enumerate(hists):
        mode = hist["mode"]
        dead = hist.get("dead", int(rng.integers(1, 256)) if mode == MODE_DEAD
                        else int(rng.integers(0, 256)))
        guard = guard_bins(mode, dead)
        bins = hist.get("bins")
        if bins is None:
            bins = 8 * int(rng.integers(8, min(128, (BINS_MAX - guard) // 8) + 1))
        bins = min(bins, (BINS_MAX - guard) // 8 * 8)
        shots = hist.get("shots", int(rng.choice([1, 4, 16, 64, 256, 1024,
                                                  int(rng.integers(1, SHOTS_MAX + 1))])))
        cfg_shots = shots
        if hist.get("short"):
            cfg_shots = min(SHOTS_MAX, shots + int(rng.integers(1, 100)))
        beams = hist.get("beams", int(rng.choice([1, 2, 3, 16, int(rng.integers(1, 17))])))
        mask = 0
        for beam in rng.choice(BEAMS, size=beams, replace=False):
            mask |= 1 << int(beam)
        hist.update(dead=dead, bins=bins, shots=shots, cfg_shots=cfg_shots, mask=mask,
                    shift=int(rng.integers(0, 8)), seq=int(rng.integers(0, 1 << 32)),
                    back_to_back=index % 3 == 0)
    return hists


def pregate_counts(rng, shots):
    choices = [0, 0, 1, shots // 2, shots, shots + 1, COUNT_MAX,
               int(rng.integers(0, COUNT_MAX + 1))]
    return [min(int(rng.choice(choices)), COUNT_MAX) for _ in range(BEAMS)]


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    items = [f"# beams {BEAMS}, generated by dv/model/spad/gen_pileup_vectors.py "
             f"(seed {args.seed})"]
    expected = [f"# beams {BEAMS}, generated by dv/model/spad/gen_pileup_vectors.py "
                f"(seed {args.seed})"]
    totals = {"saturated": 0, "full": 0}
    checked = 0
    kinds_all = ["photon", "photon", "photon", "zero", "full", "uniform", "small", "equal",
                 "spikes"]
    for hist in plan(rng):
        mode, dead, bins, shots = hist["mode"], hist["dead"], hist["bins"], hist["shots"]
        guard = guard_bins(mode, dead)
        stored = bins + guard
        pregate = pregate_counts(rng, shots)
        beams = [b for b in range(BEAMS) if hist["mask"] >> b & 1]
        items.append("wait")
        if not hist["back_to_back"]:
            items.append(f"idle {int(rng.integers(1, 6))}")
        items.append(f"desc {shots:x} {hist['cfg_shots']:x} {mode:x} {dead:x} {bins:x} "
                     f"{hist['shift']:x} {hist['mask']:x} {hist['seq']:x} "
                     + " ".join(f"{p:x}" for p in pregate))
        gap = 0 if hist["back_to_back"] else int(rng.integers(1, 4))
        items.append(f"idle {gap}" if gap else "idle 1")
        kinds = hist.get("kinds", kinds_all)
        for position, beam in enumerate(beams):
            kind = kinds[int(rng.integers(0, len(kinds)))]
            counts = beam_counts(rng, kind, mode, dead, shots, pregate[beam], stored)
            last = int(position == len(beams) - 1)
            values, classes = correct_beam(counts, mode, dead, shots, pregate[beam])
            errors = tolerance_errors(values, counts, mode, dead, shots, pregate[beam])
            if errors:
                raise AssertionError(f"fixed point misses float64: {errors[:3]}")
            armed, estimate = coates_float(counts, mode, dead, shots, pregate[beam])
            noise = int(rng.integers(0, 1 << 62))
            items.append(f"item 0 0 0 {beam:x} {noise:016x}")
            expected.append(f"0 0 {beam:x} 0 0 0 0 0 0 0 0 -1 -1 -1 -1")
            for word in range(stored // 4):
                value = 0
                for lane in range(4):
                    value |= int(counts[4 * word + lane]) << (16 * lane)
                is_guard = int(word < guard // 4)
                stall = rng.random()
                if stall < 0.05:
                    items.append(f"idle {int(rng.integers(1, 4))}")
                items.append(f"item 1 {is_guard} 0 {beam:x} {value:016x}")
                if is_guard:
                    continue
                j = 4 * word - guard
                refs = []
                for lane in range(4):
                    usable = mode != MODE_RAW and armed[j + lane] > counts[j + guard + lane]
                    refs.append(f"{estimate[j + lane] * 65536.0:.3f}" if usable else "-1")
                    checked += int(usable)
                expected.append(f"1 0 {beam:x} "
                                + " ".join(f"{values[j + lane]:x}" for lane in range(4))
                                + " 0 0 0 0 " + " ".join(refs))
            noise = int(rng.integers(0, 1 << 62))
            items.append(f"item 2 0 {last} {beam:x} {noise:016x}")
            expected.append(f"2 {last} {beam:x} 0 0 0 0 {classes['no_info']} "
                            f"{classes['saturated']} {classes['negative']} {classes['full']} "
                            "-1 -1 -1 -1")
            totals["saturated"] += classes["saturated"]
            totals["full"] += classes["full"]
            if not hist["back_to_back"] and rng.random() < 0.3:
                items.append(f"idle {int(rng.integers(1, 5))}")
    items.append("wait")
    (out / "items.txt").write_text("\n".join(items) + "\n")
    (out / "expected.txt").write_text("\n".join(expected) + "\n")
    (out / "totals.txt").write_text(f"saturated {totals['saturated']}\nfull {totals['full']}\n")
    print(f"{len(expected) - 1} output items, {checked} bins checked against float64, "
          f"{totals['saturated']} saturated and {totals['full']} full bins")
    return 0


if __name__ == "__main__":
    sys.exit(main())
