#!/usr/bin/env python3
# ==============================================================================
# depth_accuracy.py : record depth and offset against float64 geometry
# ==============================================================================
"""Depth and horizontal offset of a record file against float64 NumPy.

    python3 dv/model/depth_accuracy.py RECORDS build/cases/depth_large/truth.txt

RECORDS has the format of expect.txt (``DUE RECORD`` per line), as written by
the testbench with +record_dump=PATH. Each record with a bottom is checked
against the depth and offset that float64 computes from the record's own
WATER_PATH in two ways: with the codes sent at the ports (BEAM_SINE of the
nav beat and GROUP_INDEX), which measures the arithmetic alone, and with the
exact beam angle and group index of truth.txt, before their quantization. The
limit applies to both, and only the second may be a listed known issue. The
error against the true depth of the waveform is
printed for information and is not checked. A miss of the limit whose name
(--known NAME) is listed in dv/tests/known_issues.txt is reported as known
and does not fail. The exit status is 0 on PASS, 1 on FAIL, 2 when an input
cannot be read and 3 on a known miss.
"""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from records import FLAG_NAMES, FLAGS_BITS, WATER_PATH_BITS, InputError, content, field
from records import read_records as read_dump

# Requirements, use case 3: within 2 mm of float64
LIMIT_MM = 2.0

ROOT = Path(__file__).resolve().parents[2]
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"

SAMPLE_RATE = 1.536e9
LIGHT_SPEED_MM = 299_792_458.0e3
# Two-way range in air per sample, mm
SAMPLE_MM = LIGHT_SPEED_MM / (2.0 * SAMPLE_RATE)
PATH_SCALE = 256.0

DEPTH_BITS = (224, 16)
HORIZ_BITS = (240, 16)
NO_BOTTOM = 1 << FLAG_NAMES.index("NO_BOTTOM")
SHALLOW = 1 << FLAG_NAMES.index("SHALLOW")


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


@dataclass
class Record:
    seq: int
    flags: int
    water_path: int
    depth: int
    horiz: int


@dataclass
class Truth:
    depth: float
    angle: float
    group_index: float
    sine_code: int
    index_code: int


def read_records(path):
    """Records of a dump in SEQ order, with the dump checks of the other
    accuracy scripts."""
    def make(line, seq, value):
        return Record(seq, field(value, FLAGS_BITS), field(value, WATER_PATH_BITS),
                      field(value, DEPTH_BITS), signed16(field(value, HORIZ_BITS)))
    return list(read_dump(path, "CYCLE RECORD", make).values())


def read_truth(path):
    truth = {}
    for number, words in content(path):
        try:
            truth[int(words[0])] = Truth(float(words[1]), float(words[2]), float(words[3]),
                                         int(words[4]), int(words[5]))
        except (ValueError, IndexError):
            raise InputError(f"{path}:{number}: expected SEQ DEPTH_M ANGLE_DEG GROUP_INDEX"
                             " BEAM_SINE GROUP_INDEX_CODE") from None
    return truth


# ------------------------------------------------------------------------------
# Check
# ------------------------------------------------------------------------------
def expected(water_path, sine, group_index):
    """Float64 depth and signed offset, mm, of a water path in Q10.8 samples."""
    water_path = np.asarray(water_path, dtype=np.float64)
    water_sine = np.abs(sine) / group_index
    path_mm = water_path / PATH_SCALE * SAMPLE_MM / group_index
    depth = path_mm * np.sqrt(1.0 - water_sine ** 2)
    horiz = np.sign(sine) * path_mm * water_sine
    return depth, horiz


def known_issue(name):
    """The reason listed for name in known_issues.txt, or None."""
    if not name:
        return None
    for line in KNOWN_ISSUES.read_text().splitlines():
        words = line.split(None, 1)
        if words and not line.startswith("#") and words[0] == name:
            return words[1] if len(words) > 1 else ""
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("records")
    parser.add_argument("truth")
    parser.add_argument("--known", help="known-issue name of a miss of the limit")
    args = parser.parse_args()

    try:
        records = read_records(args.records)
        truth = read_truth(args.truth)
    except InputError as error:
        print(f"error: {error}")
        return 2
    if not records:
        print(f"error: {args.records} holds no records")
        return 2
    missing = sorted(set(truth) - {r.seq for r in records})
    unknown = [r.seq for r in records if r.seq not in truth]
    if unknown:
        print(f"error: records {unknown[:8]} have no truth line")
        return 2

    measured = [r for r in records if not r.flags & NO_BOTTOM]
    if not measured:
        print("error: no record has a bottom")
        return 2
    seqs = np.array([r.seq for r in measured])
    geometry = [truth[r.seq] for r in measured]
    angle = np.array([g.angle for g in geometry])
    index = np.array([g.group_index for g in geometry])
    true_depth = np.array([g.depth for g in geometry]) * 1e3
    water_path = np.array([r.water_path for r in measured])
    depth = np.array([r.depth for r in measured], dtype=np.float64)
    horiz = np.array([r.horiz for r in measured], dtype=np.float64)

    sine_sent = np.array([g.sine_code for g in geometry]) / 32768.0
    index_sent = np.array([g.index_code for g in geometry]) / float(1 << 22)
    sent_depth, sent_horiz = expected(water_path, sine_sent, index_sent)
    sent_error = np.maximum(np.abs(depth - sent_depth), np.abs(horiz - sent_horiz))
    worst_sent = int(np.argmax(sent_error))

    float_depth, float_horiz = expected(water_path, np.sin(np.radians(angle)), index)
    depth_error = depth - float_depth
    horiz_error = horiz - float_horiz
    worst_depth = int(np.argmax(np.abs(depth_error)))
    worst_horiz = int(np.argmax(np.abs(horiz_error)))
    truth_error = depth - true_depth
    worst_truth = int(np.argmax(np.abs(truth_error)))

    def where(i):
        return (f"seq {seqs[i]}, {true_depth[i] / 1e3:.3f} m, {angle[i]:+.3f} deg,"
                f" n {index[i]:.6f}, water path {water_path[i]}")

    shallow = sum(1 for r in measured if r.flags & SHALLOW)
    print(f"{len(records)} records, {len(measured)} with a bottom ({shallow} SHALLOW),"
          f" {len(records) - len(measured)} without")
    if missing:
        print(f"records missing for seq {missing[:8]}")
    print(f"depth range {true_depth.min() / 1e3:.3f} to {true_depth.max() / 1e3:.3f} m,"
          f" incidence {np.abs(angle).min():.3f} to {np.abs(angle).max():.3f} deg,"
          f" group index {index.min():.6f} to {index.max():.6f}")
    print(f"arithmetic: worst error against float64 from the codes sent"
          f" {sent_error[worst_sent]:.3f} mm ({where(worst_sent)}), RMS depth"
          f" {np.sqrt(np.mean((depth - sent_depth) ** 2)):.3f} mm,"
          f" offset {np.sqrt(np.mean((horiz - sent_horiz) ** 2)):.3f} mm")
    print(f"worst depth error against float64 {depth_error[worst_depth]:+.3f} mm"
          f" ({where(worst_depth)})")
    print(f"worst offset error against float64 {horiz_error[worst_horiz]:+.3f} mm"
          f" ({where(worst_horiz)})")
    print(f"RMS error against float64: depth {np.sqrt(np.mean(depth_error ** 2)):.3f} mm,"
          f" offset {np.sqrt(np.mean(horiz_error ** 2)):.3f} mm")
    print(f"information: depth error against the waveform's true depth, worst"
          f" {truth_error[worst_truth]:+.1f} mm ({where(worst_truth)}), RMS"
          f" {np.sqrt(np.mean(truth_error ** 2)):.1f} mm, not checked")

    arithmetic_passed = sent_error[worst_sent] <= LIMIT_MM
    print(f"{'PASS' if arithmetic_passed else 'FAIL'}: arithmetic worst error"
          f" {sent_error[worst_sent]:.3f} mm against the {LIMIT_MM:g} mm limit")
    if not arithmetic_passed or missing:
        return 1

    worst = max(abs(depth_error[worst_depth]), abs(horiz_error[worst_horiz]))
    over = int(np.sum(np.abs(depth_error) > LIMIT_MM) + np.sum(np.abs(horiz_error) > LIMIT_MM))
    passed = worst <= LIMIT_MM
    reason = known_issue(args.known)
    verdict = "PASS" if passed else ("KNOWN" if reason is not None else "FAIL")
    print(f"{verdict}: worst error {worst:.3f} mm against the {LIMIT_MM:g} mm limit,"
          f" {over} fields over it")
    if passed and reason is not None:
        print(f"known issue passes now: {args.known}")
    elif verdict == "KNOWN":
        print(f"known issue {args.known}: {reason}")
    return {"PASS": 0, "FAIL": 1, "KNOWN": 3}[verdict]


if __name__ == "__main__":
    sys.exit(main())
