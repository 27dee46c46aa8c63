# ==============================================================================
# records.py : record dumps and truth files of the accuracy scripts
# ==============================================================================
"""Record dumps and truth files as the surface, bottom and depth accuracy
scripts read them, and the figures and command line that the surface and
bottom scripts share."""

import argparse
import math
from dataclasses import dataclass
from pathlib import Path

# ------------------------------------------------------------------------------
# Record layout
# ------------------------------------------------------------------------------
RECORD_DIGITS = 64
SEQ_BITS = (0, 32)
FLAGS_BITS = (96, 16)
COUNT_BITS = (126, 7)
SURF_RANGE_BITS = (133, 24)
WATER_PATH_BITS = (179, 18)
RANGE_SCALE = 256.0

TRUTH_COLUMNS = "SEQ SURF_RANGE SURF_SNR_DB LANE BOT_RANGE BOT_SNR_DB FLAGS"


class InputError(Exception):
    pass


# ------------------------------------------------------------------------------
# Inputs
# ------------------------------------------------------------------------------
def field(value, bits):
    low, width = bits
    return value >> low & ((1 << width) - 1)


FLAG_NAMES = [
    "NO_SURFACE", "SURF_NIR", "SURF_CLIPPED", "SURF_EDGE", "NO_BOTTOM",
    "BOT_EDGE", "SHALLOW", "T0_MISSING", "DEFERRED", "TRIG_SKEW",
    "SAMPLE_INVALID", "NAV_STALE", "SATURATED", "LOST", "FINAL", "START_EDGE",
]


def flag_text(flags):
    named = [name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1]
    return "|".join(named) if named else "none"


def content(path):
    """Line number and words of every line that is neither blank nor a comment."""
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise InputError(f"{path}: {error.strerror}") from None
    for number, line in enumerate(text.splitlines(), start=1):
        line = line.strip()
        if line and not line.startswith("#"):
            yield number, line.split()


@dataclass
class Record:
    """Fields of a record that every accuracy script reads."""
    line: int
    seq: int
    flags: int
    count: int
    surf_range: float


def read_records(path, layout, make):
    """Records of a dump by SEQ, each made by make(line, seq, value). layout
    names the line's two words in the error text."""
    records = {}
    for number, words in content(path):
        where = f"{path}:{number}"
        if len(words) != 2 or not words[0].isdigit() or len(words[1]) != RECORD_DIGITS:
            raise InputError(f"{where}: expected '{layout}' with {RECORD_DIGITS} hex digits")
        try:
            value = int(words[1], 16)
        except ValueError:
            raise InputError(f"{where}: record is not hex") from None
        seq = field(value, SEQ_BITS)
        if seq in records:
            raise InputError(f"{where}: SEQ {seq} again (first on line {records[seq].line})")
        records[seq] = make(number, seq, value)
    if not records:
        raise InputError(f"{path}: no record")
    return records


def read_truth(path, make):
    """Truth lines by SEQ, each made by make(where, words) from its seven words."""
    truth = {}
    for number, words in content(path):
        where = f"{path}:{number}"
        if len(words) != 7:
            raise InputError(f"{where}: expected {TRUTH_COLUMNS}")
        item = make(where, words)
        if item.seq in truth:
            raise InputError(f"{where}: SEQ {item.seq} again")
        truth[item.seq] = item
    if not truth:
        raise InputError(f"{path}: no shot")
    return truth


@dataclass
class Source:
    """Records and truth of one case."""
    case: str
    seed: str
    records: dict
    truth: dict


# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
def moments(values):
    mean = sum(values) / len(values)
    return mean, math.sqrt(sum(v * v for v in values) / len(values))


def printer(out):
    """A function that prints one labelled figure line to out."""
    def show(label, text):
        print(f"  {label:<16} {text}", file=out)
    return show


def error_figures(show, items, rms_note=""):
    """Mean, deviation, RMS and worst error of items that carry an error, their
    source and their truth. Returns the mean and the RMS."""
    mean, rms = moments([item.error for item in items])
    worst = max(items, key=lambda item: abs(item.error))
    show("mean", f"{mean:+.4f} samples")
    show("std", f"{math.sqrt(max(0.0, rms * rms - mean * mean)):.4f} samples")
    show("RMS", f"{rms:.4f} samples{rms_note}")
    show("worst", f"{worst.error:+.4f} samples ({worst.source.case} seed {worst.source.seed}"
         f" SEQ {worst.truth.seq})")
    return mean, rms


# ------------------------------------------------------------------------------
# Command line
# ------------------------------------------------------------------------------
def main(description, title, layout, load, reasons_of):
    """Measures the RECORDS TRUTH pairs of the command line as one set.
    reasons_of(sources) prints the figures and returns the reasons of missed
    targets. The exit status is 0 on PASS, 1 on FAIL and 2 when an input
    cannot be read."""
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("files", nargs="+", metavar="RECORDS TRUTH",
                        help=f"record file ({layout} per line) and truth.txt of its case")
    args = parser.parse_args()
    if len(args.files) % 2:
        parser.error("give a truth file after every record file")

    pairs = list(zip(args.files[0::2], args.files[1::2]))
    print(f"{title}: " + ", ".join(f"records {r}, truth {t}" for r, t in pairs))
    try:
        sources = [load(Path(t).parent.name, "-", r, t) for r, t in pairs]
        reasons = reasons_of(sources)
    except InputError as error:
        print(f"  error: {error}")
        print("FAIL (input not usable)")
        return 2
    if reasons:
        print("FAIL: " + "; ".join(reasons))
        return 1
    print("PASS")
    return 0
