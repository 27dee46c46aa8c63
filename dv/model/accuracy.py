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

import math
import sys
from dataclasses import dataclass

import records
from records import (COUNT_BITS, FLAGS_BITS, RANGE_SCALE, SURF_RANGE_BITS, InputError, Source,
                     error_figures, field, moments, printer)

# Requirements, use case 2: at most 0.25 sample RMS at a peak SNR of 20 dB or more
TARGET_RMS = 0.25
MIN_SNR_DB = 20.0
# A shot whose error exceeds this is printed as a miss
MISS_ERROR = 1.0
# Peak SNR bands of the printed figures, dB; the last is open
SNR_BANDS = (20.0, 23.0, 26.0, 30.0, 35.0, 40.0)
# Truth flags whose records are also shown as a group
GROUPS = ("CLEAR", "COASTAL", "TURBID", "NIR_OFF", "NIR_EMPTY", "SURF_CLIPPED", "GREEN_CLIPPED")

FLAG_NAMES = records.FLAG_NAMES
NO_SURFACE = 1 << FLAG_NAMES.index("NO_SURFACE")
SURF_NIR = 1 << FLAG_NAMES.index("SURF_NIR")


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
flag_text = records.flag_text


@dataclass
class Record(records.Record):
    value: int

    @property
    def lane(self):
        return "nir" if self.flags & SURF_NIR else "green"


def record(line, seq, value):
    return Record(line, seq, field(value, FLAGS_BITS), field(value, COUNT_BITS),
                  field(value, SURF_RANGE_BITS) / RANGE_SCALE, value)


def read_records(path):
    return records.read_records(path, "DUE RECORD", record)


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


def truth_line(where, words):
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
    return Truth(seq, surf_range, snr, words[3], words[6])


def read_truth(path):
    return records.read_truth(path, truth_line)


def load(case, seed, records_path, truth_path):
    return Source(case, seed, read_records(records_path), read_truth(truth_path))


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
def plural(count):
    return "" if count == 1 else "s"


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

    show = printer(out)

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
        show("measured", f"{len(shots)} counted shots with a surface")
        _, rms = error_figures(show, shots)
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
    return records.main(__doc__.splitlines()[0], "accuracy", "DUE RECORD", load,
                        lambda sources: evaluate(sources, sys.stdout))


if __name__ == "__main__":
    sys.exit(main())
