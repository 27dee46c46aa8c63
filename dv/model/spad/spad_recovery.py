#!/usr/bin/env python3
# ==============================================================================
# spad_recovery.py : pile-up recovery of the fixed-point correction
# ==============================================================================
"""Pile-up recovery measured on the model's fixed-point correction.

For every condition (correction mode, bin width, dead time in codes, signal
photons per shot and N) K seeded histograms of one beam are simulated with
the photon generator of spad_stream (Gaussian return, uniform background
from code 0, so part of it falls before the gate, and the detector's dead
time or first-photon detection applied in codes). K is the smallest number
with K x rate x N >= PHOTONS_TARGET signal photons. The target asks for at
least 10,000. The run uses 40,000, because the correction adds its own spread
to the 1% Poisson spread of 10,000 photons, and a 3% limit would then sit at
about two standard deviations, where some of the conditions fail by chance. Each histogram is binned as the
block bins it (guard bins and pre-gate count included) and corrected by
spad_coates.correct_beam, bit-exact with the specification.

Figures, from the corrected values c_j = N lambda_j of every output bin j
(bins of equal width, the return at bin centre R = (centre - GATE_START) /
width):

* background: the mean of c_j over the background window, output bins 0 to
  BACKGROUND_BINS - 1, all well before the return;
* signal photons per shot: the sum of (c_j - background) over the signal
  window, the bins within SIGNAL_SIGMAS sigma of R, divided by N and averaged
  over the K histograms;
* centroid: the sum of (j + 0.5)(c_j - background) over the signal window
  divided by the sum of (c_j - background), pooled over the K histograms.

With --case, the same figures are taken from the beats of generated cases
(spad_recovery_rtl_*, meta.txt keys truth_rate and truth_return_bin), which
the top-level test compares bit-exact with the block's output, so they are
the block's own figures once that test passes.

The signal error of float64 Coates on the same raw histograms is printed
beside the fixed-point one (bins with A <= h read 0 in it), to tell the
estimator's own bias from the arithmetic's.

The target: the signal within 3% of the generator's rate and the centroid
within 0.1 bin of R. Saturated bins read as 0 in the sums, and the number of
saturated or no-information bins in the signal windows (where the raw count
is not 0) is printed as "lost". The same figures are taken from the raw
counts, and at 1 to 3 photons per shot the raw histograms must miss the
target (rate or centroid), which shows what the correction recovers. The
last line gives the conditions passed and failed.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from check_spad_cases import packets  # noqa: E402
from spad_coates import (CORR_SATURATED, COUNT_MAX, MODE_DEAD, MODE_FIRST,  # noqa: E402
                         coates_float, correct_beam, guard_bins)
from spad_dump import field  # noqa: E402

# ------------------------------------------------------------------------------
# Conditions
# ------------------------------------------------------------------------------
SEED = 91
KNOWN_ISSUES = Path(__file__).resolve().parents[3] / "dv" / "tests" / "known_issues.txt"
PHOTONS_TARGET = 40_000
PHOTONS_MINIMUM = 10_000
RATE_TOLERANCE = 0.03
CENTROID_TOLERANCE = 0.1
NUM_BINS = 64
RETURN_BIN = 24.3
SIGMA_BINS = 1.5
SIGNAL_SIGMAS = 6.0
BACKGROUND_BINS = 12
BACKGROUND_PER_BIN = 0.002
PREGATE_BINS = 150
RATES = [0.1, 0.3, 1.0, 3.0]
SHOT_COUNTS = [100, 1000]
WIDTHS = [1, 2, 4, 8]
DEAD_CODES = [8, 24]
MODES = [MODE_DEAD, MODE_FIRST]


# ------------------------------------------------------------------------------
# Photon streams, vectorized over shots
# ------------------------------------------------------------------------------
def detections(rng, shots, rate, centre, sigma, background, span, dead_codes, first_photon):
    """Detected codes of every shot, as (shot index, code) arrays."""
    signal = rng.poisson(rate, shots)
    noise = rng.poisson(background * span, shots)
    total = signal + noise
    width = max(int(total.max()), 1)
    times = np.full((shots, width), np.inf)
    rows = np.repeat(np.arange(shots), total)
    starts = np.cumsum(total) - total
    columns = np.arange(rows.size) - np.repeat(starts, total)
    is_signal = columns < np.repeat(signal, total)
    values = np.where(is_signal, rng.normal(centre, sigma, rows.size),
                      rng.uniform(0.0, span, rows.size))
    times[rows, columns] = values
    times[(times < 0.0) | (times > 0xFFFF)] = np.inf
    times.sort(axis=1)
    alive_from = np.full(shots, -np.inf)
    taken = np.zeros(shots, dtype=bool)
    shot_list = []
    code_list = []
    for column in range(width):
        t = times[:, column]
        hit = np.isfinite(t) & (t >= alive_from)
        if first_photon:
            hit &= ~taken
        taken |= hit
        alive_from = np.where(hit, t + dead_codes, alive_from)
        shot_list.append(np.nonzero(hit)[0])
        code_list.append(np.floor(t[hit]).astype(np.int64))
    return np.concatenate(shot_list), np.concatenate(code_list)


def histograms(shot_index, codes, count, shots, gate, shift, guard, stored):
    """Stored counts (count x stored) and pre-gate counts of count histograms."""
    k = ((codes - gate) >> shift) + guard
    hist = shot_index // shots
    stored_hit = (k >= 0) & (k < stored)
    flat = np.bincount(hist[stored_hit] * stored + k[stored_hit], minlength=count * stored)
    counts = np.minimum(flat.reshape(count, stored), COUNT_MAX)
    pregate = np.minimum(np.bincount(hist[k < 0], minlength=count), COUNT_MAX)
    return counts, pregate


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
def figures(values, shots, window):
    """Signal photons per shot and the centroid of (count x bins) values."""
    background = values[:, :BACKGROUND_BINS].mean(axis=1, keepdims=True)
    net = values[:, window] - background
    signal = net.sum(axis=1) / shots
    centres = np.arange(values.shape[1])[window] + 0.5
    centroid = (net * centres).sum() / net.sum()
    return signal.mean(), centroid


def run_condition(rng, mode, width, dead_codes, rate, shots):
    shift = width.bit_length() - 1
    dead_bins = max(1, dead_codes // width)
    guard = guard_bins(mode, dead_bins)
    stored = NUM_BINS + guard
    count = int(np.ceil(PHOTONS_TARGET / (rate * shots)))
    gate = PREGATE_BINS * width
    centre = gate + RETURN_BIN * width
    span = gate + (NUM_BINS + 8) * width
    shot_index, codes = detections(rng, count * shots, rate, centre, SIGMA_BINS * width,
                                   BACKGROUND_PER_BIN / width, span, dead_codes,
                                   mode == MODE_FIRST)
    counts, pregate = histograms(shot_index, codes, count, shots, gate, shift, guard, stored)
    low = int(np.floor(RETURN_BIN - SIGNAL_SIGMAS * SIGMA_BINS))
    high = int(np.ceil(RETURN_BIN + SIGNAL_SIGMAS * SIGMA_BINS))
    window = slice(low, high)
    corrected = np.zeros((count, NUM_BINS))
    exact = np.zeros((count, NUM_BINS))
    lost = 0
    for index in range(count):
        words, _ = correct_beam(counts[index], mode, dead_bins, shots, int(pregate[index]))
        words = np.array(words, dtype=np.int64)
        in_window = words[window]
        lost += int(np.count_nonzero(in_window == CORR_SATURATED))
        lost += int(np.count_nonzero(in_window == 0) - np.count_nonzero(
            counts[index][guard:][window] == 0))
        words[words == CORR_SATURATED] = 0
        corrected[index] = words / 65536.0
        _, estimate = coates_float(counts[index], mode, dead_bins, shots, int(pregate[index]))
        exact[index] = np.nan_to_num(estimate)
    signal, centroid = figures(corrected, shots, window)
    float_signal, _ = figures(exact, shots, window)
    raw_signal, raw_centroid = figures(counts[:, guard:].astype(np.float64), shots, window)
    return {"count": count, "signal": signal, "centroid": centroid, "raw_signal": raw_signal,
            "float_signal": float_signal,
            "raw_centroid": raw_centroid, "lost": lost, "dead_bins": dead_bins,
            "pregate": float(pregate.mean()) / shots}


def case_figures(folder):
    """Recovery figures of a case's expected beats and raw words."""
    folder = Path(folder)
    meta = dict(line.split(" ", 1) for line in (folder / "meta.txt").read_text().splitlines())
    rate = float(meta["truth_rate"])
    return_bin = float(meta["truth_return_bin"])
    beats = []
    for line in (folder / "expected.txt").read_text().splitlines():
        data, last = line.split()
        beats.append((int(data, 16), int(last)))
    raw = [int(line.split()[2], 16) for line in (folder / "raw.txt").read_text().splitlines()]
    corrected = []
    raw_counts = []
    position = 0
    for _, header, body, _ in packets(beats):
        mode = field(header, 12, 2)
        guard = guard_bins(mode, field(header, 24, 8))
        shots = field(header, 48, 11)
        values = np.array([field(beat, 32 * r, 32) for beat in body for r in range(8)],
                          dtype=np.float64)
        values[values == CORR_SATURATED] = 0
        corrected.append(values / 65536.0)
        words = raw[position:position + (values.size + guard) // 4]
        position += len(words)
        counts = [w >> (16 * lane) & 0xFFFF for w in words for lane in range(4)]
        raw_counts.append(np.array(counts[guard:], dtype=np.float64))
    low = int(np.floor(return_bin - SIGNAL_SIGMAS * SIGMA_BINS))
    high = int(np.ceil(return_bin + SIGNAL_SIGMAS * SIGMA_BINS))
    window = slice(low, high)
    signal, centroid = figures(np.array(corrected), shots, window)
    raw_signal, raw_centroid = figures(np.array(raw_counts), shots, window)
    photons = rate * shots * len(corrected)
    error = signal / rate - 1.0
    problems = []
    if photons < PHOTONS_MINIMUM:
        problems.append("too few photons")
    if abs(error) > RATE_TOLERANCE:
        problems.append("rate")
    if abs(centroid - return_bin) > CENTROID_TOLERANCE:
        problems.append("centroid")
    result = "pass" if not problems else "FAIL " + ", ".join(problems)
    print(f"{folder.name:<28} {len(corrected):>4} histograms {photons:>8.0f} photons  "
          f"signal {signal:.4f} ({100 * error:+.2f}%)  centroid {centroid - return_bin:+.3f}  "
          f"raw {100 * (raw_signal / rate - 1.0):+.2f}% {raw_centroid - return_bin:+.3f}  "
          f"{result}")
    return not problems


def condition_name(mode, width, dead_codes, rate, shots):
    """Name of a condition in the known-issues list."""
    return f"spad_recovery_{mode}_w{width}_dt{dead_codes}_r{rate:g}_n{shots}"


def read_known(path):
    names = set()
    if not path.is_file():
        raise SystemExit(f"error: {path} is missing")
    for line in path.read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            names.add(words[0])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--case", nargs="*", default=[],
                        help="also take the figures of these case folders")
    parser.add_argument("--quick", action="store_true",
                        help="one shot count, one dead time (a partial run, not the target)")
    parser.add_argument("--known", type=Path, default=KNOWN_ISSUES,
                        help="known-issues list; a listed condition's miss is not a failure")
    args = parser.parse_args()
    known_names = read_known(args.known)
    rng = np.random.default_rng(args.seed)
    passed = failed = known = 0
    shot_counts = SHOT_COUNTS[:1] if args.quick else SHOT_COUNTS
    dead_list = DEAD_CODES[:1] if args.quick else DEAD_CODES
    print(f"{'mode':<6}{'width':>6}{'dead':>6}{'d':>5}{'rate':>6}{'N':>6}{'K':>6}"
          f"{'pre':>6}{'signal':>9}{'error':>8}{'float64':>9}{'centroid':>10}{'raw error':>11}"
          f"{'raw cent.':>11}{'lost':>6}  result")
    for mode in MODES:
        for width in WIDTHS:
            for dead_codes in dead_list:
                for rate in RATES:
                    for shots in shot_counts:
                        f = run_condition(rng, mode, width, dead_codes, rate, shots)
                        error = f["signal"] / rate - 1.0
                        centroid_error = f["centroid"] - RETURN_BIN
                        raw_error = f["raw_signal"] / rate - 1.0
                        raw_centroid_error = f["raw_centroid"] - RETURN_BIN
                        problems = []
                        if abs(error) > RATE_TOLERANCE:
                            problems.append("rate")
                        if abs(centroid_error) > CENTROID_TOLERANCE:
                            problems.append("centroid")
                        if rate >= 1.0 and abs(raw_error) <= RATE_TOLERANCE and \
                                abs(raw_centroid_error) <= CENTROID_TOLERANCE:
                            problems.append("raw meets the target")
                        name = "dead" if mode == MODE_DEAD else "first"
                        condition = condition_name(name, width, dead_codes, rate, shots)
                        listed = condition in known_names
                        if not problems:
                            result = "pass"
                            passed += 1
                        elif listed:
                            result = f"KNOWN {', '.join(problems)} ({condition})"
                            known += 1
                        else:
                            result = f"FAIL {', '.join(problems)} ({condition})"
                            failed += 1
                        print(f"{name:<6}{width:>6}{dead_codes:>6}{f['dead_bins']:>5}"
                              f"{rate:>6.1f}{shots:>6}{f['count']:>6}{f['pregate']:>6.2f}"
                              f"{f['signal']:>9.4f}{100 * error:>7.2f}%"
                              f"{100 * (f['float_signal'] / rate - 1.0):>8.2f}%"
                              f"{centroid_error:>+10.3f}{100 * raw_error:>10.2f}%"
                              f"{raw_centroid_error:>+11.3f}{f['lost']:>6}  {result}",
                              flush=True)
    for folder in args.case:
        if case_figures(folder):
            passed += 1
        else:
            failed += 1
    if args.quick:
        print("partial run (--quick): not the recovery target")
    print(f"known issues: {known} (listed)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or args.quick else 0


if __name__ == "__main__":
    sys.exit(main())
