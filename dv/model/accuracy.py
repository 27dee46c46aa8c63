#!/usr/bin/env python3
# ==============================================================================
# accuracy.py : surface range error of records against truth
# ==============================================================================
"""Surface range error of record files against the truth of their cases.

    python3 dv/model/accuracy.py RECORDS TRUTH [RECORDS TRUTH ...]

RECORDS has the format of expect.txt (``DUE RECORD`` per line), as written by
the testbench with +record_dump=PATH, and TRUTH is the truth.txt of the same
case. Several cases are measured as one set. The exit status is 0 on PASS, 1
on FAIL and 2 when an input cannot be read.
"""

import argparse
import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

# Requirements, use case 2: at most 0.25 sample RMS at a peak SNR of 20 dB or more
TARGET_RMS = 0.25
MIN_SNR_DB = 20.0
# A shot whose error exceeds this is printed as a miss
MISS_ERROR = 1.0
# Peak SNR bands of the printed figures, dB; the last is open
SNR_BANDS = (20.0, 23.0, 26.0, 30.0, 35.0, 40.0)
# Truth flags whose records are also shown as a group
GROUPS = ("CLEAR", "COASTAL", "TURBID", "NIR_OFF", "NIR_EMPTY", "SURF_CLIPPED", "GREEN_CLIPPED")

RECORD_DIGITS = 64
SEQ_BITS = (0, 32)
FLAGS_BITS = (96, 16)
COUNT_BITS = (126, 7)
SURF_RANGE_BITS = (133, 24)
RANGE_SCALE = 256.0

FLAG_NAMES = [
    "NO_SURFACE", "SURF_NIR", "SURF_CLIPPED", "SURF_EDGE", "NO_BOTTOM",
    "BOT_EDGE", "SHALLOW", "T0_MISSING", "DEFERRED", "TRIG_SKEW",
    "SAMPLE_INVALID", "NAV_STALE", "SATURATED", "LOST", "FINAL", "START_EDGE",
]
NO_SURFACE = 1 << FLAG_NAMES.index("NO_SURFACE")
SURF_NIR = 1 << FLAG_NAMES.index("SURF_NIR")


class InputError(Exception):
    pass


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
def field_of(value, bits):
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
    value: int

    @property
    def lane(self):
        return "nir" if self.flags & SURF_NIR else "green"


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
        seq = field_of(value, SEQ_BITS)
        if seq in records:
            raise InputError(f"{where}: SEQ {seq} again (first on line {records[seq].line})")
        records[seq] = Record(number, seq, field_of(value, FLAGS_BITS),
                              field_of(value, COUNT_BITS),
                              field_of(value, SURF_RANGE_BITS) / RANGE_SCALE, value)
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

    @property
    def tokens(self):
        return set() if self.flags == "-" else set(self.flags.split("|"))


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


@dataclass
class Source:
    """Records and truth of one case."""
    case: str
    seed: str
    records: dict
    truth: dict = field(default_factory=dict)


def load(case, seed, records_path, truth_path):
    return Source(case, seed, read_records(records_path), read_truth(truth_path))


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
def plural(count):
    return "" if count == 1 else "s"


def moments(values):
    mean = sum(values) / len(values)
    return mean, math.sqrt(sum(v * v for v in values) / len(values))


def band_of(snr):
    for low, high in zip(SNR_BANDS, SNR_BANDS[1:]):
        if low <= snr < high:
            return f"{low:g}-{high:g} dB"
    return f">= {SNR_BANDS[-1]:g} dB"


@dataclass
class Shot:
    source: Source
    truth: Truth
    record: Record
    error: float

    @property
    def band(self):
        return band_of(self.truth.snr)


def where(source, item, record):
    text = (f"{source.case} seed {source.seed} SEQ {item.seq}: truth range"
            f" {item.surf_range:.4f} samples, SNR {item.snr:.2f} dB, lane {item.lane},"
            f" truth flags {item.flags}")
    if record is not None:
        text += f", record {record.value:064x}"
    return text


def evaluate(sources, out):
    """Prints the figures of the cases as one set and returns the reasons of a
    missed target, none when it is met."""
    for source in sources:
        unknown = sorted(set(source.records) - set(source.truth))
        if unknown:
            raise InputError(f"{source.case}: records with SEQ {unknown[:8]} have no truth line")

    shots = []
    misses = []
    wrong_count = []
    wrong_lane = 0
    total = 0
    excluded = 0
    for source in sources:
        for item in sorted(source.truth.values(), key=lambda t: t.seq):
            total += 1
            counts = item.snr >= MIN_SNR_DB
            excluded += not counts
            note = "" if counts else f" (excluded, SNR below {MIN_SNR_DB:g} dB)"
            record = source.records.get(item.seq)
            if record is None:
                misses.append((counts, True, f"MISS {where(source, item, None)}: no record{note}"))
                continue
            if record.count != 1 and counts:
                wrong_count.append(f"{source.case} SEQ {item.seq}: COUNT {record.count},"
                                   f" a single-shot record is needed")
            if record.flags & NO_SURFACE:
                misses.append((counts, True, f"MISS {where(source, item, record)}: no surface,"
                               f" flags {flag_text(record.flags)}{note}"))
                continue
            error = record.surf_range - item.surf_range
            problems = []
            if abs(error) > MISS_ERROR:
                problems.append(f"range {record.surf_range:.4f}, error {error:+.4f} samples")
            if record.lane != item.lane:
                problems.append(f"surface from the {record.lane} lane")
                wrong_lane += counts
            if problems:
                misses.append((counts, False, f"MISS {where(source, item, record)}:"
                               f" {', '.join(problems)}, flags {flag_text(record.flags)}{note}"))
            if counts:
                shots.append(Shot(source, item, record, error))

    def show(label, text):
        print(f"  {label:<16} {text}", file=out)

    def figures(label, part):
        part_mean, part_rms = moments([s.error for s in part])
        above = " (above the target)" if part_rms > TARGET_RMS else ""
        show(label, f"{len(part):4d} shots, mean {part_mean:+.4f}, RMS {part_rms:.4f}"
             f" samples{above}")

    show("cases", f"{len(sources)}, {total} shots in truth,"
         f" {sum(len(s.records) for s in sources)} records")
    show("counted", f"{total - excluded} with truth SNR >= {MIN_SNR_DB:g} dB,"
         f" {excluded} excluded below it")
    reasons = []
    if shots:
        errors = [s.error for s in shots]
        mean, rms = moments(errors)
        worst = max(shots, key=lambda s: abs(s.error))
        show("measured", f"{len(shots)} counted shots with a surface")
        show("mean", f"{mean:+.4f} samples")
        show("std", f"{math.sqrt(max(0.0, rms * rms - mean * mean)):.4f} samples")
        show("RMS", f"{rms:.4f} samples")
        show("worst", f"{worst.error:+.4f} samples ({worst.source.case} seed {worst.source.seed}"
             f" SEQ {worst.truth.seq})")
        if rms > TARGET_RMS:
            reasons.append(f"RMS {rms:.4f} above the target")
        for band in [band_of(low) for low in SNR_BANDS]:
            part = [s for s in shots if s.band == band]
            if part:
                figures(f"band {band}", part)
        for group in GROUPS:
            part = [s for s in shots if group in s.truth.tokens]
            if part and len(part) != len(shots):
                figures(group.lower(), part)
    else:
        reasons.append("no counted shot has a surface, so no error can be measured")
    show("target", f"RMS <= {TARGET_RMS} samples at peak SNR >= {MIN_SNR_DB:g} dB"
         f" (requirements, use case 2), over the set")
    show("misses", f"{len(misses)} ({sum(c for c, _, _ in misses)} counted)")
    for _, _, text in misses:
        print(f"  {text}", file=out)
    for text in wrong_count:
        print(f"  {text}", file=out)

    # A counted shot without a surface has no error to enter the RMS, so it
    # fails the set instead of being left out of the figure.
    lost = sum(1 for counts, no_surface, _ in misses if counts and no_surface)
    if lost:
        reasons.append(f"{lost} counted shot{plural(lost)} without a surface")
    if wrong_lane:
        reasons.append(f"{wrong_lane} counted shot{plural(wrong_lane)} reported from the"
                       f" other lane")
    if wrong_count:
        reasons.append(f"{len(wrong_count)} counted record{plural(len(wrong_count))}"
                       f" not single-shot")
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("files", nargs="+", metavar="RECORDS TRUTH",
                        help="record file (DUE RECORD per line) and truth.txt of its case")
    args = parser.parse_args()
    if len(args.files) % 2:
        parser.error("give a truth file after every record file")

    pairs = list(zip(args.files[0::2], args.files[1::2]))
    print("accuracy: " + ", ".join(f"records {r}, truth {t}" for r, t in pairs))
    try:
        sources = [load(Path(t).parent.name, "-", r, t) for r, t in pairs]
        reasons = evaluate(sources, sys.stdout)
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
