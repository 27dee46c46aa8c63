#!/usr/bin/env python3
# ==============================================================================
# bottom_accuracy.py : bottom detection and range error against truth
# ==============================================================================
"""Bottom detection, false bottoms and bottom range error of record files
against the truth of their cases.

    python3 dv/model/bottom_accuracy.py RECORDS TRUTH [RECORDS TRUTH ...]

RECORDS holds one record a line, ``CYCLE RECORD`` (as the testbench writes
with +record_dump=PATH, or expect.txt), with ``#`` comment lines, and TRUTH is
the truth.txt of the same case. Several cases are measured as one set. The
exit status is 0 on PASS, 1 on FAIL and 2 when an input cannot be read.

The bottom range of a record is SURF_RANGE + WATER_PATH, in samples from the
outgoing pulse, the frame of the truth and of the surface accuracy. It is
exact when the bottom search started from the reported surface's lane, which
section 5.5 does whenever the NIR lane reports the surface and decides no
more than 16 bins after the green lane. The counting rules are those of the
verification plan, section 4.
"""

import math
import sys
from dataclasses import dataclass

import records
from records import (COUNT_BITS, FLAGS_BITS, SURF_RANGE_BITS, WATER_PATH_BITS, InputError,
                     Source, error_figures, field, moments, printer)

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
# Requirements, corner cases: water under 1.5 m carries SHALLOW, and a record
# without a bottom never does
SHALLOW_TARGET = 1.0
SHALLOW_DEPTH = 1.5

# Water depth of a truth line from its water path: 2 x 1.34 x 1.536 GS/s over
# the speed of light, at the group index of the waveforms
SAMPLES_PER_METRE = 2.0 * 1.34 * 1.536e9 / 299_792_458.0
# Depth bands of the SHALLOW rate, metres
SHALLOW_BANDS = ((0.0, 0.15), (0.15, 0.35), (0.35, 0.75), (0.75, SHALLOW_DEPTH))
# Water-path bands of the SHALLOW rate of merged water, samples, and its
# bands of bottom SNR, dB
PATH_BAND = 0.25
SNR_BAND = 2.0

# A reported bottom within this many samples of the truth detects it
DETECT_WINDOW = 3.0

BOT_AMP_BITS = (197, 16)
BOT_WIDTH_BITS = (213, 6)
CONF_BITS = (219, 5)
SCALE = 256.0

FLAG_NAMES = records.FLAG_NAMES
FLAG = {name: 1 << bit for bit, name in enumerate(FLAG_NAMES)}
WATERS = ("CLEAR", "COASTAL", "TURBID", "VOLUME", "MERGED", "LONG", "STRONG")
TOKENS = {"SURF_CLIPPED", "NO_BOTTOM", "SHALLOW", "GATE_END", "BEYOND_GATE", "SUM", "WEAK",
          "NIR_OFF", "NIR_EMPTY", "GREEN_CLIPPED", *WATERS}
# Truth flags of bottoms that the record must flag, so that none enters the RMS
FLAGGED = {"SHALLOW"}
# Truth flags whose records are also shown as a group
GROUPS = ("CLEAR", "COASTAL", "TURBID", "SURF_CLIPPED", "GREEN_CLIPPED", "SHALLOW",
          "GATE_END")


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
flag_text = records.flag_text


@dataclass
class Record(records.Record):
    water_path: float
    amplitude: int
    width: int
    conf: int
    value: int

    @property
    def has_bottom(self):
        return not self.flags & FLAG["NO_BOTTOM"]

    @property
    def flagged(self):
        return bool(self.flags & (FLAG["BOT_EDGE"] | FLAG["SHALLOW"]))

    @property
    def bottom_range(self):
        return self.surf_range + self.water_path

    def bottom_text(self):
        return (f"range {self.bottom_range:.4f} (water path {self.water_path:.4f}),"
                f" amp {self.amplitude}, width {self.width}, conf {self.conf}")


def record(line, seq, value):
    return Record(line, seq, field(value, FLAGS_BITS), field(value, COUNT_BITS),
                  field(value, SURF_RANGE_BITS) / SCALE, field(value, WATER_PATH_BITS) / SCALE,
                  field(value, BOT_AMP_BITS), field(value, BOT_WIDTH_BITS),
                  field(value, CONF_BITS), value)


def read_records(path):
    return records.read_records(path, "CYCLE RECORD", record)


@dataclass
class Truth:
    seq: int
    surf_range: float
    lane: str
    bot_range: float
    snr: float
    tokens: set

    @property
    def in_gate(self):
        return self.bot_range is not None and "BEYOND_GATE" not in self.tokens

    @property
    def sum(self):
        return "SUM" in self.tokens

    @property
    def water_path(self):
        return None if self.bot_range is None else self.bot_range - self.surf_range

    @property
    def depth(self):
        """Water depth in metres, None without a bottom."""
        path = self.water_path
        return None if path is None else path / SAMPLES_PER_METRE

    @property
    def weak(self):
        return "WEAK" in self.tokens

    @property
    def counted(self):
        """Enters the detection rate: a bottom inside the gate at 20 dB or more,
        or the bottom of a weak sum, for which use case 4 sets no SNR."""
        return self.in_gate and (self.weak or self.snr >= MIN_SNR_DB)

    def fits(self, record):
        """The record's flag describes this bottom."""
        if self.bot_range is None:
            return False
        shallow = record.flags & FLAG["SHALLOW"] and "SHALLOW" in self.tokens
        edge = record.flags & FLAG["BOT_EDGE"] and "GATE_END" in self.tokens
        return bool(shallow or edge)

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


def truth_line(where, words):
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
    return Truth(seq, surf_range, words[3], bot_range, snr, tokens)


def read_truth(path):
    return records.read_truth(path, truth_line)


def load(case, seed, records_path, truth_path):
    return Source(case, seed, read_records(records_path), read_truth(truth_path))


# ------------------------------------------------------------------------------
# Judgement of one record
# ------------------------------------------------------------------------------
def percent(part, whole):
    return f"{part}/{whole} ({100.0 * part / whole:.1f}%)" if whole else "0/0"


@dataclass
class Outcome:
    source: Source
    truth: Truth
    record: Record
    detected: bool = False
    by_flag: bool = False
    false: bool = False
    wrong_flag: bool = False
    error: float = None
    note: str = ""

    @property
    def measured(self):
        """Enters the range error: an unflagged bottom that detects the truth
        at a peak SNR of 20 dB or more."""
        return (self.detected and not self.by_flag and not self.record.flagged
                and self.truth.snr >= MIN_SNR_DB)

    def line(self, word):
        return (f"  {word} {self.source.case} seed {self.source.seed} SEQ {self.truth.seq}:"
                f" {self.truth.text()}: {self.note}, flags {flag_text(self.record.flags)},"
                f" record {self.record.value:064x}")


def judge(source, truth, record):
    """Detection, flags and false bottom of one record (verification plan, section 4)."""
    outcome = Outcome(source, truth, record)
    if record.has_bottom:
        if truth.bot_range is not None:
            outcome.error = record.bottom_range - truth.bot_range
        if outcome.error is not None and abs(outcome.error) <= DETECT_WINDOW:
            outcome.detected = True
            return outcome
        off = ("no bottom in the water" if outcome.error is None
               else f"error {outcome.error:+.4f}")
        outcome.note = f"bottom reported, {off}, {record.bottom_text()}"
    else:
        outcome.note = "no bottom reported"
    if truth.fits(record):
        outcome.detected = outcome.by_flag = True
    elif record.flagged:
        outcome.wrong_flag = True
    elif record.has_bottom:
        outcome.false = True
    return outcome


def path_found(outcome):
    """The record's WATER_PATH lies within DETECT_WINDOW of the truth."""
    if not outcome.record.has_bottom or outcome.truth.water_path is None:
        return False
    return abs(outcome.record.water_path - outcome.truth.water_path) <= DETECT_WINDOW


def check_kind(source, truth, record):
    """An N-shot truth line needs the FINAL record of a sum, a single one a single shot."""
    if truth.sum:
        if not record.flags & FLAG["FINAL"] or record.count < 2:
            return f"{source.case} SEQ {truth.seq}: a sum is expected, COUNT {record.count}"
    elif record.count != 1:
        return f"{source.case} SEQ {truth.seq}: a single shot is expected, COUNT {record.count}"
    return None


# ------------------------------------------------------------------------------
# Figures of a set
# ------------------------------------------------------------------------------
def metre_text(path):
    return f"{path:.2f} samples ({path / SAMPLES_PER_METRE:.3f} m)"


def full_from(group, marked_of, key):
    """The smallest key (water path or SNR) from which every record of group
    (each with a bottom) carries SHALLOW, and the largest key of a record
    without it, None when every record or no record carries it."""
    ordered = sorted(group, key=key)
    missing = [o for o in ordered if not marked_of(o)]
    if not missing:
        return key(ordered[0]), None
    last = key(missing[-1])
    after = [key(o) for o in ordered if key(o) > last]
    return (after[0] if after else None), last


def path_of(outcome):
    return outcome.truth.water_path


def snr_of(outcome):
    return outcome.truth.snr


def shallow_by_snr(show, shallow, carries):
    """SHALLOW rate per band of bottom SNR, and the SNR from which every
    record carries it."""
    start, last = full_from(shallow, carries, snr_of)
    if start is None:
        show("  all SHALLOW", f"from no SNR: the strongest record under 1.5 m, at"
             f" {last:.2f} dB, lacks SHALLOW")
    else:
        lacking = "" if last is None else f", the strongest without it at {last:.2f} dB"
        show("  all SHALLOW", f"from a bottom SNR of {start:.2f} dB on{lacking}")
    for low, part in bands(shallow, snr_of, SNR_BAND):
        show(f"  {low:g}-{low + SNR_BAND:g} dB", percent(sum(carries(o) for o in part), len(part)))

    # Both together, a line per band of water path
    show("  path and SNR", f"SHALLOW per {PATH_BAND:g} sample of water path and {SNR_BAND:g} dB"
         f" of bottom SNR (band start in dB: flagged/records)")
    for path, row in bands(shallow, path_of, PATH_BAND):
        cells = [f"{low:g}: {sum(carries(o) for o in part)}/{len(part)}"
                 for low, part in bands(row, snr_of, SNR_BAND)]
        show(f"  {path:.2f}-{path + PATH_BAND:.2f}", ", ".join(cells))


def bands(group, key, width):
    """(band start, records) of every band of key that holds records of group."""
    low = width * math.floor(min(key(o) for o in group) / width)
    top = max(key(o) for o in group)
    found = []
    while low <= top:
        part = [o for o in group if low <= key(o) < low + width]
        if part:
            found.append((low, part))
        low += width
    return found


def evaluate(sources, out, paths=False):
    """Prints the figures of the cases as one set, with the SHALLOW rate per
    band of water path when paths is set. Returns a dictionary from each
    target that applies (detect, weak, false, rms, shallow, noshallow) to the
    reason it is missed, or None when it is met."""
    outcomes = []
    for source in sources:
        unknown = sorted(set(source.records) - set(source.truth))
        if unknown:
            raise InputError(f"{source.case}: records with SEQ {unknown[:8]} have no truth line")
        missing = sorted(set(source.truth) - set(source.records))
        if missing:
            raise InputError(f"{source.case}: truth lines with SEQ {missing[:8]} have no record")
        kinds = [problem for problem in (check_kind(source, source.truth[s], source.records[s])
                                         for s in sorted(source.truth)) if problem]
        if kinds:
            raise InputError("; ".join(kinds[:4]))
        outcomes += [judge(source, source.truth[seq], source.records[seq])
                     for seq in sorted(source.truth)]
    results = {}
    show = printer(out)

    sums = sum(o.truth.sum for o in outcomes)
    bottoms = sum(o.truth.bot_range is not None for o in outcomes)
    show("records", f"{len(outcomes)} in {len(sources)} case{'' if len(sources) == 1 else 's'}"
         f" ({sums} N-shot sums), {bottoms} with a bottom, {len(outcomes) - bottoms} without")

    # Detection
    for name, test, target, label, source in (
            ("detect", lambda t: not t.weak, DETECT_TARGET, "detection", "use case 2"),
            ("weak", lambda t: t.weak, WEAK_TARGET, "weak detection", "use case 4")):
        group = [o for o in outcomes if o.truth.counted and test(o.truth)]
        if not group:
            continue
        found = sum(o.detected for o in group)
        flagged = sum(o.by_flag for o in group)
        rate = found / len(group)
        scope = ("of N-shot sums, every SNR" if name == "weak"
                 else f"of bottoms in the gate at >= {MIN_SNR_DB:g} dB")
        show(label, f"{percent(found, len(group))} {scope} ({flagged} by their flag),"
             f" target >= {100 * target:g}% ({source})")
        results[name] = (None if rate >= target
                         else f"{label} {100 * rate:.1f}% below {100 * target:g}%")
        by_path = sum(o.by_flag or path_found(o) for o in group)
        show("  by water path", f"{percent(by_path, len(group))} with WATER_PATH within"
             f" {DETECT_WINDOW:g} samples of the truth or by their flag (not a target)")
        for token in GROUPS:
            part = [o for o in group if token in o.truth.tokens]
            if part and len(part) != len(group):
                show(f"  {token.lower()}", percent(sum(o.detected for o in part), len(part)))
    left_out = [o for o in outcomes if o.truth.bot_range is not None and not o.truth.counted
                and not o.truth.weak]
    singles = [o for o in left_out if o.truth.in_gate]
    if singles and not any(o.truth.weak for o in outcomes):
        found = sum(o.detected for o in singles)
        show(f"below {MIN_SNR_DB:g} dB", f"{percent(found, len(singles))} single-shot bottoms"
             f" detected (not counted)")
    beyond = [o for o in outcomes if o.truth.bot_range is not None and not o.truth.in_gate]
    if beyond:
        show("beyond the gate", f"{len(beyond)} bottoms past the last bin (not counted):"
             f" {sum(o.record.has_bottom for o in beyond)} report a bottom,"
             f" {sum(bool(o.record.flags & FLAG['BOT_EDGE']) for o in beyond)} carry BOT_EDGE")

    # False bottoms and wrong flags, over every record
    falses = [o for o in outcomes if o.false]
    rate = len(falses) / len(outcomes)
    show("false bottoms", f"{percent(len(falses), len(outcomes))} of records,"
         f" target <= {100 * FALSE_TARGET:g}% (use case 2)")
    results["false"] = (None if rate <= FALSE_TARGET
                        else f"false bottoms {100 * rate:.1f}% above {100 * FALSE_TARGET:g}%")
    wrong = [o for o in outcomes if o.wrong_flag]
    show("wrong flags", f"{percent(len(wrong), len(outcomes))} of records carry BOT_EDGE or"
         f" SHALLOW that fits no bottom and report no bottom near the truth (not a target)")

    # Shallow water
    def carries(o):
        return bool(o.record.flags & FLAG["SHALLOW"])

    def marked(group):
        return sum(carries(o) for o in group)

    shallow = [o for o in outcomes if "SHALLOW" in o.truth.tokens and o.truth.counted]
    if shallow:
        flagged = marked(shallow)
        show("SHALLOW", f"{percent(flagged, len(shallow))} of bottoms under 1.5 m"
             f" at >= {MIN_SNR_DB:g} dB, target {100 * SHALLOW_TARGET:g}% (corner cases)")
        results["shallow"] = (None if flagged >= SHALLOW_TARGET * len(shallow)
                              else f"SHALLOW on {percent(flagged, len(shallow))} of records"
                                   f" under 1.5 m, {len(shallow) - flagged} without it")
        for low, high in SHALLOW_BANDS:
            band = [o for o in shallow if low <= o.truth.depth < high]
            if band:
                show(f"  {low:g} to {high:g} m", percent(marked(band), len(band)))
        if paths:
            start, deepest = full_from(shallow, carries, path_of)
            if start is None:
                show("  all SHALLOW", f"from no water path: the deepest record under 1.5 m,"
                     f" at {metre_text(deepest)}, lacks SHALLOW")
            else:
                lacking = ("" if deepest is None
                           else f", the deepest without it at {metre_text(deepest)}")
                show("  all SHALLOW", f"from a water path of {metre_text(start)} on{lacking}")
            # Bands below the start of full flagging one by one, the rest together
            top = max(o.truth.water_path for o in shallow)
            band = 0
            while band * PATH_BAND <= top:
                low = band * PATH_BAND
                if start is not None and low >= start:
                    rest = [o for o in shallow if o.truth.water_path >= low]
                    show(f"  from {low:.2f}", f"{percent(marked(rest), len(rest))} up to"
                         f" {metre_text(top)}")
                    break
                part = [o for o in shallow if low <= o.truth.water_path < low + PATH_BAND]
                if part:
                    show(f"  {low:.2f}-{low + PATH_BAND:.2f}",
                         f"{percent(marked(part), len(part))} ({low / SAMPLES_PER_METRE:.3f}"
                         f" to {(low + PATH_BAND) / SAMPLES_PER_METRE:.3f} m)")
                band += 1
            shallow_by_snr(show, shallow, carries)
            reported = [o for o in shallow if o.record.has_bottom]
            show("  bottom", f"reported on {percent(len(reported), len(shallow))} of them,"
                 f" {sum(not carries(o) for o in reported)} of those without SHALLOW"
                 f" (not a target)")
    deeper = [o for o in outcomes if o.truth.bot_range is not None
              and "SHALLOW" not in o.truth.tokens]
    if deeper and (shallow or marked(deeper)):
        flagged = [o for o in deeper if carries(o)]
        reach = ("" if not flagged else ", the deepest at"
                 f" {metre_text(max(o.truth.water_path for o in flagged))}")
        show("SHALLOW, resolved", f"{percent(len(flagged), len(deeper))} of bottoms at"
             f" {SHALLOW_DEPTH:g} m or more{reach} (not a target)")
    empty = [o for o in outcomes if o.truth.bot_range is None]
    if empty:
        count = marked(empty)
        show("SHALLOW, none", f"{percent(count, len(empty))} of records without a bottom,"
             f" target 0 (corner cases)")
        results["noshallow"] = (None if count == 0
                                else f"SHALLOW on {count} of {len(empty)} records without"
                                     f" a bottom")
        waters = [w for w in WATERS if any(w in o.truth.tokens for o in empty)]
        if len(waters) > 1:
            for water in waters:
                part = [o for o in empty if water in o.truth.tokens]
                show(f"  {water.lower()}", percent(marked(part), len(part)))

    # Range error
    measured = [o for o in outcomes if o.measured]
    if measured:
        show("measured", f"{len(measured)} detected unflagged bottoms at >= {MIN_SNR_DB:g} dB")
        _, rms = error_figures(show, measured, f", target <= {TARGET_RMS} (use case 2)")
        for label, test in (("single", lambda o: not o.truth.sum),
                            ("sums", lambda o: o.truth.sum),
                            *((token.lower(), lambda o, t=token: t in o.truth.tokens)
                              for token in GROUPS)):
            part = [o.error for o in measured if test(o)]
            if part and len(part) != len(measured):
                part_mean, part_rms = moments(part)
                above = " (above the target)" if part_rms > TARGET_RMS else ""
                show(f"  {label}", f"{len(part)} bottoms, mean {part_mean:+.4f},"
                     f" RMS {part_rms:.4f}{above}")
        if len(sources) > 1:
            for source in sources:
                part = [o.error for o in measured if o.source is source]
                if part:
                    part_mean, part_rms = moments(part)
                    show(f"  {source.case}", f"{len(part)} bottoms, mean {part_mean:+.4f},"
                         f" RMS {part_rms:.4f}")
        results["rms"] = None if rms <= TARGET_RMS else f"RMS {rms:.4f} above {TARGET_RMS}"
    elif any(o.truth.counted and o.truth.snr >= MIN_SNR_DB and not o.truth.tokens & FLAGGED
             for o in outcomes):
        results["rms"] = "no counted bottom was detected, so no error can be measured"

    # Single-shot records of the weak sequences
    weak_singles = [o for o in outcomes if o.truth.bot_range is not None and not o.truth.sum
                    and any(p.truth.weak for p in outcomes if p.source is o.source)]
    if any(o.truth.weak for o in outcomes) and weak_singles:
        found = sum(o.detected for o in weak_singles)
        snrs = [o.truth.snr for o in weak_singles]
        show("weak singles", f"{percent(found, len(weak_singles))} single-shot records of the"
             f" same sequences detect the bottom ({min(snrs):.1f} to {max(snrs):.1f} dB)")
    faint = [o.error for o in outcomes if o.detected and not o.by_flag and o.truth.weak
             and not o.measured]
    if faint:
        faint_mean, faint_rms = moments(faint)
        show("weak error", f"{len(faint)} sums below {MIN_SNR_DB:g} dB, mean {faint_mean:+.4f},"
             f" RMS {faint_rms:.4f} samples (not a target)")

    # Every miss, false bottom and wrong flag
    misses = [o for o in outcomes if o.truth.counted and not o.detected]
    show("misses", f"{len(misses)} counted")
    for o in misses:
        print(o.line("MISS"), file=out)
    for o in falses:
        print(o.line("FALSE"), file=out)
    for o in wrong:
        print(o.line("WRONG FLAG"), file=out)
    for o in shallow:
        if not o.record.flags & FLAG["SHALLOW"]:
            print(o.line("NOT SHALLOW"), file=out)
    return results


def main():
    def reasons_of(sources):
        return [reason for reason in evaluate(sources, sys.stdout).values() if reason]
    return records.main(__doc__.splitlines()[0], "bottom accuracy", "CYCLE RECORD", load,
                        reasons_of)


if __name__ == "__main__":
    sys.exit(main())
