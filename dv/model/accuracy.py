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

Single-shot records and N-shot records (truth flag SUM) are measured apart.
With bands, every peak SNR band of each kind is a target of its own.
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
# Peak SNR bands of the figures, dB; the last is open. Single shots reach full
# scale near 63 dB, and N-shot sums lie 10 log10(N) dB above their shots.
SNR_BANDS = (20.0, 23.0, 28.0, 34.0, 40.0, 47.0, 54.0, 64.0, 72.0)
# Truth flags whose records are also shown as a group
GROUPS = ("CLEAR", "COASTAL", "TURBID", "NIR_OFF", "NIR_EMPTY", "SURF_CLIPPED", "GREEN_CLIPPED")
# Record kinds: target name prefix and printed label
KINDS = (("", "single-shot"), ("sum_", "N-shot"))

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


def band_target(snr):
    for low, high in zip(SNR_BANDS, SNR_BANDS[1:]):
        if low <= snr < high:
            return f"rms_{low:g}_{high:g}"
    return f"rms_{SNR_BANDS[-1]:g}_up"


@dataclass
class Shot:
    source: Source
    truth: Truth
    record: Record
    error: float

    @property
    def band(self):
        return band_of(self.truth.snr)

    @property
    def kind(self):
        return "sum_" if "SUM" in self.truth.tokens else ""


def where(source, item, record):
    text = (f"{source.case} seed {source.seed} SEQ {item.seq}: truth range"
            f" {item.surf_range:.4f} samples, SNR {item.snr:.2f} dB, lane {item.lane},"
            f" truth flags {item.flags}")
    if record is not None:
        text += f", record {record.value:064x}"
    return text


def evaluate(sources, out, bands=False):
    """Prints the figures of the cases as one set and returns each target
    with the reason it is missed, None when it is met. The targets are rms
    over the single-shot records, sum_rms over the N-shot records and, with
    bands, one per band and kind (rms_20_23, sum_rms_64_72)."""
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
            summed = "SUM" in item.tokens
            if counts and (record.count > 1) != summed:
                needed = "an N-shot" if summed else "a single-shot"
                wrong_count.append(f"{source.case} SEQ {item.seq}: COUNT {record.count},"
                                   f" {needed} record is needed")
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
    targets = {}

    def judge(name, part):
        _, part_rms = moments([s.error for s in part])
        targets[name] = (f"RMS {part_rms:.4f} above the target over {len(part)} records"
                         if part_rms > TARGET_RMS else None)

    kinds = [(prefix, label) for prefix, label in KINDS
             if any(s.kind == prefix for s in shots)] or [KINDS[0]]
    for prefix, label in kinds:
        part = [s for s in shots if s.kind == prefix]
        if not part:
            targets[f"{prefix}rms"] = "no counted shot has a surface, so no error can be measured"
            continue
        if len(kinds) > 1:
            show("kind", f"{label} records")
        show("measured", f"{len(part)} counted {label} records with a surface")
        error_figures(show, part)
        judge(f"{prefix}rms", part)
        for low in SNR_BANDS:
            band = [s for s in part if s.band == band_of(low)]
            if band:
                figures(f"band {band_of(low)}", band)
                if bands:
                    judge(prefix + band_target(low), band)
        for group in GROUPS:
            group_part = [s for s in part if group in s.truth.tokens]
            if group_part and len(group_part) != len(part):
                figures(group.lower(), group_part)
    reasons = []
    show("target", f"RMS <= {TARGET_RMS} samples at peak SNR >= {MIN_SNR_DB:g} dB"
         f" (requirements, use case 2), over the set" + (" and in every band" if bands else ""))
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
                       f" of the wrong shot count")
    # A lost surface, a wrong lane or a wrong count fails the set as a whole
    if reasons:
        first = f"{kinds[0][0]}rms"
        targets[first] = "; ".join(([targets[first]] if targets.get(first) else []) + reasons)
    return targets


def main():
    return records.main(__doc__.splitlines()[0], "accuracy", "DUE RECORD", load,
                        lambda sources: [f"{name}: {reason}" for name, reason
                                         in evaluate(sources, sys.stdout).items() if reason])


if __name__ == "__main__":
    sys.exit(main())
