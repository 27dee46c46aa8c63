#!/usr/bin/env python3
# ==============================================================================
# accuracy.py : surface range error of records against truth
# ==============================================================================
"""Surface range error of a record file against the truth of its case.

    python3 dv/model/accuracy.py RECORDS dv/tests/cases/accuracy_large/truth.txt

RECORDS has the format of expect.txt (``DUE RECORD`` per line), as written by
the testbench with +record_dump=PATH. The exit status is 0 on PASS, 1 on FAIL
and 2 when an input cannot be read.
"""

import argparse
import math
import sys
from dataclasses import dataclass
from pathlib import Path

# Requirements, use case 2: at most 0.25 sample RMS at a peak SNR of 20 dB or more
TARGET_RMS = 0.25
MIN_SNR_DB = 20.0
# A shot whose error exceeds this is printed as a miss
MISS_ERROR = 1.0

RECORD_DIGITS = 64
SEQ_BITS = (0, 32)
FLAGS_BITS = (96, 16)
COUNT_BITS = (126, 7)
SURF_RANGE_BITS = (133, 24)
RANGE_SCALE = 256.0

FLAG_NAMES = [
    "NO_SURFACE", "SURF_NIR", "SURF_CLIPPED", "SURF_EDGE", "NO_BOTTOM",
    "BOT_EDGE", "SHALLOW", "T0_MISSING", "DEFERRED", "TRIG_SKEW",
    "SAMPLE_INVALID", "NAV_STALE", "SATURATED", "LOST", "FINAL",
]
NO_SURFACE = 1 << FLAG_NAMES.index("NO_SURFACE")


class InputError(Exception):
    pass


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
def field(value, bits):
    low, width = bits
    return value >> low & ((1 << width) - 1)


def flag_text(flags):
    names = [name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1]
    return "|".join(names) if names else "none"


@dataclass
class Record:
    line: int
    seq: int
    flags: int
    count: int
    surf_range: float


def content(path):
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise InputError(f"{path}: {error.strerror}") from None
    for number, line in enumerate(text.splitlines(), start=1):
        line = line.strip()
        if line and not line.startswith("#"):
            yield number, line.split()


def read_records(path):
    records = {}
    for number, words in content(path):
        where = f"{path}:{number}"
        if len(words) != 2 or not words[0].isdigit() or len(words[1]) != RECORD_DIGITS:
            raise InputError(f"{where}: expected 'DUE RECORD' with {RECORD_DIGITS} hex digits")
        try:
            value = int(words[1], 16)
        except ValueError:
            raise InputError(f"{where}: record is not hex") from None
        seq = field(value, SEQ_BITS)
        if seq in records:
            raise InputError(f"{where}: SEQ {seq} again (first on line {records[seq].line})")
        records[seq] = Record(number, seq, field(value, FLAGS_BITS), field(value, COUNT_BITS),
                              field(value, SURF_RANGE_BITS) / RANGE_SCALE)
    if not records:
        raise InputError(f"{path}: no record")
    return records


@dataclass
class Truth:
    seq: int
    surf_range: float
    snr: float
    lane: str
    flags: str


def read_truth(path):
    truth = {}
    for number, words in content(path):
        where = f"{path}:{number}"
        if len(words) != 7:
            raise InputError(f"{where}: expected SEQ SURF_RANGE SURF_SNR_DB LANE BOT_RANGE"
                             f" BOT_SNR_DB FLAGS")
        try:
            seq = int(words[0])
            surf_range = float(words[1])
            snr = float(words[2])
        except ValueError:
            raise InputError(f"{where}: SEQ, SURF_RANGE or SURF_SNR_DB is not a number") from None
        if not (math.isfinite(surf_range) and not math.isnan(snr)):
            raise InputError(f"{where}: SURF_RANGE or SURF_SNR_DB is not finite")
        if words[3] not in ("nir", "green"):
            raise InputError(f"{where}: LANE must be nir or green")
        if seq in truth:
            raise InputError(f"{where}: SEQ {seq} again")
        truth[seq] = Truth(seq, surf_range, snr, words[3], words[6])
    if not truth:
        raise InputError(f"{path}: no shot")
    return truth


# ------------------------------------------------------------------------------
# Figure
# ------------------------------------------------------------------------------
def plural(count):
    return "" if count == 1 else "s"


def moments(values):
    mean = sum(values) / len(values)
    return mean, math.sqrt(sum(v * v for v in values) / len(values))


def evaluate(records, truth, out):
    unknown = sorted(set(records) - set(truth))
    if unknown:
        raise InputError(f"records with SEQ {unknown[:8]} have no truth line")

    counted = [t for t in truth.values() if t.snr >= MIN_SNR_DB]
    excluded = len(truth) - len(counted)
    errors = []
    misses = []
    wrong_count = []
    for item in sorted(truth.values(), key=lambda t: t.seq):
        counts = item.snr >= MIN_SNR_DB
        note = "" if counts else f" (excluded, SNR below {MIN_SNR_DB:g} dB)"
        where = (f"SEQ {item.seq}: truth range {item.surf_range:.4f} samples,"
                 f" SNR {item.snr:.2f} dB, lane {item.lane}, truth flags {item.flags}")
        record = records.get(item.seq)
        if record is None:
            misses.append((counts, f"MISS {where}: no record{note}"))
            continue
        if record.count != 1 and counts:
            wrong_count.append(f"SEQ {item.seq}: COUNT {record.count}, a single-shot record"
                               f" is needed")
        if record.flags & NO_SURFACE:
            misses.append((counts, f"MISS {where}: no surface, flags {flag_text(record.flags)}"
                           f"{note}"))
            continue
        error = record.surf_range - item.surf_range
        if abs(error) > MISS_ERROR:
            misses.append((counts, f"MISS {where}: range {record.surf_range:.4f},"
                           f" error {error:+.4f} samples, flags {flag_text(record.flags)}{note}"))
        if counts:
            errors.append((error, item.seq, "SURF_CLIPPED" in item.flags.split("|")))

    print(f"  shots        {len(truth)} in truth, {len(records)} records", file=out)
    print(f"  counted      {len(counted)} with truth SNR >= {MIN_SNR_DB:g} dB,"
          f" {excluded} excluded below it", file=out)
    print(f"  measured     {len(errors)} counted shots with a surface", file=out)
    reasons = []
    if errors:
        values = [e for e, _, _ in errors]
        mean, rms = moments(values)
        spread = math.sqrt(max(0.0, rms * rms - mean * mean))
        worst, worst_seq, _ = max(errors, key=lambda item: abs(item[0]))
        print(f"  mean         {mean:+.4f} samples", file=out)
        print(f"  std          {spread:.4f} samples", file=out)
        print(f"  RMS          {rms:.4f} samples", file=out)
        print(f"  worst        {worst:+.4f} samples (SEQ {worst_seq})", file=out)
        for label, clipped in (("clipped", True), ("unclipped", False)):
            part = [e for e, _, c in errors if c == clipped]
            if part:
                part_mean, part_rms = moments(part)
                print(f"  {label:<12} {len(part)} shots, mean {part_mean:+.4f},"
                      f" RMS {part_rms:.4f} samples", file=out)
        if rms > TARGET_RMS:
            reasons.append(f"RMS {rms:.4f} above the target")
    else:
        reasons.append("no counted shot has a surface, so no error can be measured")
    print(f"  target       RMS <= {TARGET_RMS} samples at peak SNR >= {MIN_SNR_DB:g} dB"
          f" (requirements, use case 2)", file=out)
    print(f"  misses       {len(misses)} ({sum(c for c, _ in misses)} counted)", file=out)
    for _, text in misses:
        print(f"  {text}", file=out)
    for text in wrong_count:
        print(f"  {text}", file=out)

    # A counted shot without a surface has no error to enter the RMS, so it
    # fails the run instead of being left out of the figure.
    lost = sum(1 for counts, text in misses if counts and ("no record" in text
                                                           or "no surface" in text))
    if lost:
        reasons.append(f"{lost} counted shot{plural(lost)} without a surface")
    if wrong_count:
        reasons.append(f"{len(wrong_count)} counted record{plural(len(wrong_count))}"
                       f" not single-shot")
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("records", help="record file (DUE RECORD per line)")
    parser.add_argument("truth", help="truth.txt of the case")
    args = parser.parse_args()

    print(f"accuracy: records {args.records}, truth {args.truth}")
    try:
        records = read_records(args.records)
        truth = read_truth(args.truth)
        reasons = evaluate(records, truth, sys.stdout)
    except InputError as error:
        print(f"  error: {error}")
        print("FAIL (input not usable)")
        return 2
    if reasons:
        print("FAIL: " + "; ".join(reasons))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
