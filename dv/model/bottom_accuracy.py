#!/usr/bin/env python3
# ==============================================================================
# bottom_accuracy.py : bottom detection and range error against truth
# ==============================================================================
"""Bottom detection, false bottoms and bottom range error of a record file
against the truth of its case.

    python3 dv/model/bottom_accuracy.py RECORDS dv/tests/cases/bottom_accuracy_large/truth.txt

RECORDS holds one record a line, ``CYCLE RECORD`` (as the testbench writes
with +record_dump=PATH, or expect.txt), with ``#`` comment lines. The exit
status is 0 on PASS, 1 on FAIL and 2 when an input cannot be read.

The bottom range of a record is SURF_RANGE + WATER_PATH, in samples from the
outgoing pulse, the frame of the truth and of the surface accuracy. It is
exact when the bottom search started from the reported surface's lane, which
section 5.5 does whenever the NIR lane reports the surface and decides no
more than 16 bins after the green lane.
"""

import argparse
import math
import sys
from dataclasses import dataclass
from pathlib import Path

# ------------------------------------------------------------------------------
# Targets and readings
# ------------------------------------------------------------------------------
# Requirements, use case 2: detection of at least 95% with at most 1% false
# bottoms, and at most 0.25 sample RMS at a peak SNR of 20 dB or more
DETECT_TARGET = 0.95
FALSE_TARGET = 0.01
TARGET_RMS = 0.25
MIN_SNR_DB = 20.0
# Requirements, use case 4: a bottom too weak for single shots is detected in
# at least 90% of the N-shot records
WEAK_TARGET = 0.90
# Requirements, corner cases: water under 1.5 m carries SHALLOW
SHALLOW_TARGET = 1.0

# A reported bottom within this many samples of the truth detects it. One
# further away is a false bottom, and its truth is missed.
DETECT_WINDOW = 3.0

RECORD_DIGITS = 64
SEQ_BITS = (0, 32)
FLAGS_BITS = (96, 16)
COUNT_BITS = (126, 7)
SURF_RANGE_BITS = (133, 24)
WATER_PATH_BITS = (179, 18)
BOT_AMP_BITS = (197, 16)
BOT_WIDTH_BITS = (213, 6)
CONF_BITS = (219, 5)
SCALE = 256.0

FLAG_NAMES = [
    "NO_SURFACE", "SURF_NIR", "SURF_CLIPPED", "SURF_EDGE", "NO_BOTTOM",
    "BOT_EDGE", "SHALLOW", "T0_MISSING", "DEFERRED", "TRIG_SKEW",
    "SAMPLE_INVALID", "NAV_STALE", "SATURATED", "LOST", "FINAL",
]
FLAG = {name: 1 << bit for bit, name in enumerate(FLAG_NAMES)}
TOKENS = {"SURF_CLIPPED", "NO_BOTTOM", "SHALLOW", "GATE_END", "BEYOND_GATE", "SUM", "WEAK"}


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
    water_path: float
    amplitude: int
    width: int
    conf: int

    @property
    def has_bottom(self):
        return not self.flags & FLAG["NO_BOTTOM"]

    @property
    def bottom_range(self):
        return self.surf_range + self.water_path

    def bottom_text(self):
        return (f"range {self.bottom_range:.4f} (water path {self.water_path:.4f}),"
                f" amp {self.amplitude}, width {self.width}, conf {self.conf}")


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
            raise InputError(f"{where}: expected 'CYCLE RECORD' with {RECORD_DIGITS} hex digits")
        try:
            value = int(words[1], 16)
        except ValueError:
            raise InputError(f"{where}: record is not hex") from None
        seq = field(value, SEQ_BITS)
        if seq in records:
            raise InputError(f"{where}: SEQ {seq} again (first on line {records[seq].line})")
        records[seq] = Record(number, seq, field(value, FLAGS_BITS), field(value, COUNT_BITS),
                              field(value, SURF_RANGE_BITS) / SCALE,
                              field(value, WATER_PATH_BITS) / SCALE,
                              field(value, BOT_AMP_BITS), field(value, BOT_WIDTH_BITS),
                              field(value, CONF_BITS))
    if not records:
        raise InputError(f"{path}: no record")
    return records


@dataclass
class Truth:
    seq: int
    surf_range: float
    lane: str
    bot_range: float
    snr: float
    tokens: set

    @property
    def kind(self):
        """Target group of the line."""
        if self.bot_range is None:
            return "none"
        if "SHALLOW" in self.tokens:
            return "shallow"
        if "BEYOND_GATE" in self.tokens:
            return "beyond"
        if "WEAK" in self.tokens:
            return "weak"
        return "bottom"

    @property
    def counted(self):
        """Counted for detection. Use case 4 sets no SNR for its weak bottoms."""
        if self.bot_range is None:
            return False
        return self.kind == "weak" or self.snr >= MIN_SNR_DB

    @property
    def measured(self):
        """Counted for the range error."""
        return self.bot_range is not None and self.snr >= MIN_SNR_DB

    def text(self):
        bottom = ("no bottom" if self.bot_range is None
                  else f"bottom {self.bot_range:.4f} at {self.snr:.2f} dB")
        tokens = "|".join(sorted(self.tokens)) or "-"
        return f"truth {bottom}, surface {self.surf_range:.4f}, flags {tokens}"


def number(text, where, name):
    try:
        value = float(text)
    except ValueError:
        raise InputError(f"{where}: {name} is not a number") from None
    if not math.isfinite(value):
        raise InputError(f"{where}: {name} is not finite")
    return value


def read_truth(path):
    truth = {}
    for line, words in content(path):
        where = f"{path}:{line}"
        if len(words) != 7:
            raise InputError(f"{where}: expected SEQ SURF_RANGE SURF_SNR_DB LANE BOT_RANGE"
                             f" BOT_SNR_DB FLAGS")
        if not words[0].isdigit():
            raise InputError(f"{where}: SEQ is not a number")
        seq = int(words[0])
        surf_range = number(words[1], where, "SURF_RANGE")
        number(words[2], where, "SURF_SNR_DB")
        if words[3] not in ("nir", "green"):
            raise InputError(f"{where}: LANE must be nir or green")
        tokens = set() if words[6] == "-" else set(words[6].split("|"))
        unknown = tokens - TOKENS
        if unknown:
            raise InputError(f"{where}: unknown flag {sorted(unknown)}")
        if (words[4] == "-") != (words[5] == "-") or (words[4] == "-") != ("NO_BOTTOM" in tokens):
            raise InputError(f"{where}: BOT_RANGE, BOT_SNR_DB and NO_BOTTOM disagree")
        bot_range = snr = None
        if words[4] != "-":
            bot_range = number(words[4], where, "BOT_RANGE")
            snr = number(words[5], where, "BOT_SNR_DB")
        if seq in truth:
            raise InputError(f"{where}: SEQ {seq} again")
        truth[seq] = Truth(seq, surf_range, words[3], bot_range, snr, tokens)
    if not truth:
        raise InputError(f"{path}: no shot")
    return truth


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
def percent(part, whole):
    return f"{part}/{whole} ({100.0 * part / whole:.1f}%)" if whole else "0/0"


def moments(values):
    mean = sum(values) / len(values)
    return mean, math.sqrt(sum(v * v for v in values) / len(values))


@dataclass
class Outcome:
    truth: Truth
    record: Record
    detected: bool = False
    false: bool = False
    error: float = None
    note: str = ""


def judge(truth, record):
    """Detection and false bottom of one record against its truth line."""
    outcome = Outcome(truth, record)
    if truth.bot_range is None:
        if record.has_bottom:
            outcome.false = True
            outcome.note = f"bottom reported, {record.bottom_text()}"
        elif record.flags & FLAG["SHALLOW"]:
            outcome.false = True
            outcome.note = "SHALLOW without a bottom in the water"
        return outcome
    if not record.has_bottom:
        outcome.note = "no bottom"
        return outcome
    outcome.error = record.bottom_range - truth.bot_range
    if abs(outcome.error) <= DETECT_WINDOW:
        outcome.detected = True
        return outcome
    outcome.note = f"bottom off the truth, error {outcome.error:+.4f}, {record.bottom_text()}"
    # Water under 1.5 m flagged SHALLOW: the flag marks the bottom as merged
    # into the surface return, so its position is not taken as a bottom.
    merged = truth.kind == "shallow" and record.flags & FLAG["SHALLOW"]
    outcome.false = not merged
    return outcome


def check_kind(truth, record):
    """An N-shot truth line needs the FINAL record of a sum, a single one a single shot."""
    if "SUM" in truth.tokens:
        if not record.flags & FLAG["FINAL"] or record.count < 2:
            return f"SEQ {truth.seq}: a sum is expected, COUNT {record.count}"
    elif record.count != 1:
        return f"SEQ {truth.seq}: a single shot is expected, COUNT {record.count}"
    return None


def evaluate(records, truth, out):
    unknown = sorted(set(records) - set(truth))
    if unknown:
        raise InputError(f"records with SEQ {unknown[:8]} have no truth line")
    missing = sorted(set(truth) - set(records))
    if missing:
        raise InputError(f"truth lines with SEQ {missing[:8]} have no record")
    kinds = [problem for problem in (check_kind(truth[s], records[s]) for s in sorted(truth))
             if problem]
    if kinds:
        raise InputError("; ".join(kinds[:4]))

    outcomes = [judge(truth[seq], records[seq]) for seq in sorted(truth)]
    reasons = []

    def show(label, text):
        print(f"  {label:<16} {text}", file=out)

    sums = sum(1 for o in outcomes if "SUM" in o.truth.tokens)
    show("records", f"{len(outcomes)} ({sums} N-shot sums)")

    # Detection
    for kind, target, label, source in (
            ("bottom", DETECT_TARGET, "detection", "use case 2"),
            ("weak", WEAK_TARGET, "weak detection", "use case 4")):
        group = [o for o in outcomes if o.truth.kind == kind and o.truth.counted]
        left_out = sum(1 for o in outcomes if o.truth.kind == kind and not o.truth.counted)
        if not group:
            continue
        found = sum(o.detected for o in group)
        rate = found / len(group)
        scope = ("of N-shot sums, every SNR" if kind == "weak"
                 else f"of bottoms at >= {MIN_SNR_DB:g} dB")
        aside = "" if kind == "weak" else f"; {left_out} below {MIN_SNR_DB:g} dB not counted"
        show(label, f"{percent(found, len(group))} {scope}, target >= {100 * target:g}%"
             f" ({source}){aside}")
        if rate < target:
            reasons.append(f"{label} {100 * rate:.1f}% below {100 * target:g}%")
    weak_single = [o for o in outcomes if "SUM" not in o.truth.tokens and o.truth.kind == "bottom"
                   and not o.truth.counted]
    if weak_single:
        found = sum(o.detected for o in weak_single)
        show("below 20 dB", f"single shots {percent(found, len(weak_single))} detected"
             f" (not counted)")

    # False bottoms
    falses = [o for o in outcomes if o.false]
    rate = len(falses) / len(outcomes)
    show("false bottoms", f"{percent(len(falses), len(outcomes))} of records,"
         f" target <= {100 * FALSE_TARGET:g}% (use case 2)")
    if rate > FALSE_TARGET:
        reasons.append(f"false bottoms {100 * rate:.1f}% above {100 * FALSE_TARGET:g}%")

    # Shallow water
    shallow = [o for o in outcomes if o.truth.kind == "shallow" and o.truth.counted]
    if shallow:
        flagged = [o for o in shallow if o.record.flags & FLAG["SHALLOW"]]
        show("SHALLOW", f"{percent(len(flagged), len(shallow))} of bottoms under 1.5 m"
             f" at >= {MIN_SNR_DB:g} dB, target {100 * SHALLOW_TARGET:g}%")
        if len(flagged) < SHALLOW_TARGET * len(shallow):
            reasons.append(f"{len(shallow) - len(flagged)} shallow records without SHALLOW")
    resolved = [o for o in outcomes if o.truth.kind in ("bottom", "weak")]
    if shallow and resolved:
        marked = sum(bool(o.record.flags & FLAG["SHALLOW"]) for o in resolved)
        show("SHALLOW deeper", f"{percent(marked, len(resolved))} of bottoms at 1.6 m or more"
             f" (not a target)")

    # Gate end
    edge = [o for o in outcomes if "GATE_END" in o.truth.tokens]
    if edge:
        flagged = sum(bool(o.record.flags & FLAG["BOT_EDGE"]) for o in edge)
        beyond = [o for o in edge if o.truth.kind == "beyond"]
        show("gate end", f"{len(edge)} bottoms straddle the gate's end, {len(beyond)} peak past"
             f" the last fitted bin; {flagged} records carry BOT_EDGE,"
             f" {sum(o.record.has_bottom for o in beyond)} of those past it report a bottom")

    # Range error
    measured = [o for o in outcomes if o.detected and o.truth.measured
                and o.truth.kind in ("bottom", "weak")
                and "GATE_END" not in o.truth.tokens]
    if measured:
        errors = [o.error for o in measured]
        mean, rms = moments(errors)
        worst = max(measured, key=lambda o: abs(o.error))
        show("measured", f"{len(measured)} detected bottoms at >= {MIN_SNR_DB:g} dB"
             f" (gate-end bottoms apart)")
        show("mean", f"{mean:+.4f} samples")
        show("std", f"{math.sqrt(max(0.0, rms * rms - mean * mean)):.4f} samples")
        show("RMS", f"{rms:.4f} samples, target <= {TARGET_RMS} (use case 2)")
        show("worst", f"{worst.error:+.4f} samples (SEQ {worst.truth.seq})")
        for label, test in (("single", lambda o: "SUM" not in o.truth.tokens),
                            ("sums", lambda o: "SUM" in o.truth.tokens),
                            ("clipped", lambda o: "SURF_CLIPPED" in o.truth.tokens)):
            part = [o.error for o in measured if test(o)]
            if part and len(part) != len(measured):
                part_mean, part_rms = moments(part)
                show(label, f"{len(part)} bottoms, mean {part_mean:+.4f}, RMS {part_rms:.4f}")
        if rms > TARGET_RMS:
            reasons.append(f"RMS {rms:.4f} above {TARGET_RMS}")
    elif any(o.truth.kind in ("bottom", "weak") and o.truth.measured for o in outcomes):
        reasons.append("no counted bottom was detected, so no error can be measured")
    faint = [o.error for o in outcomes if o.detected and o.truth.kind == "weak"
             and not o.truth.measured]
    if faint:
        faint_mean, faint_rms = moments(faint)
        show("weak error", f"{len(faint)} sums below {MIN_SNR_DB:g} dB, mean {faint_mean:+.4f},"
             f" RMS {faint_rms:.4f} samples (not a target)")
    edge_measured = [o.error for o in outcomes if o.detected and "GATE_END" in o.truth.tokens
                     and not o.record.flags & FLAG["BOT_EDGE"]]
    if edge_measured:
        edge_mean, edge_rms = moments(edge_measured)
        show("gate-end error", f"{len(edge_measured)} fitted bottoms, mean {edge_mean:+.4f},"
             f" RMS {edge_rms:.4f} samples (not a target)")

    # Every miss and false bottom
    misses = [o for o in outcomes if o.truth.bot_range is not None and not o.detected
              and o.truth.kind in ("bottom", "weak")]
    show("misses", f"{len(misses)} ({sum(o.truth.counted for o in misses)} counted)")
    for o in misses:
        note = "" if o.truth.counted else f" (not counted, below {MIN_SNR_DB:g} dB)"
        print(f"  MISS SEQ {o.truth.seq}: {o.truth.text()}: {o.note},"
              f" flags {flag_text(o.record.flags)}{note}", file=out)
    for o in falses:
        print(f"  FALSE SEQ {o.truth.seq}: {o.truth.text()}: {o.note},"
              f" flags {flag_text(o.record.flags)}", file=out)
    for o in shallow:
        if not o.record.flags & FLAG["SHALLOW"]:
            print(f"  NOT SHALLOW SEQ {o.truth.seq}: {o.truth.text()},"
                  f" flags {flag_text(o.record.flags)}", file=out)
    return reasons


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("records", help="record file (CYCLE RECORD per line)")
    parser.add_argument("truth", help="truth.txt of the case")
    args = parser.parse_args()

    print(f"bottom accuracy: records {args.records}, truth {args.truth}")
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
