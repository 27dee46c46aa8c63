#!/usr/bin/env python3
# ==============================================================================
# coverage_report.py : line, branch and cover-point report of the RTL
# ==============================================================================

import argparse
import re
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
MERGED_DATA = ROOT / "build" / "cov" / "merged.dat"
WAIVERS = ROOT / "dv" / "tests" / "coverage_waivers.txt"
COVER_POINTS = ROOT / "dv" / "tests" / "cover_points.txt"

# Coverage targets of the requirements, in percent
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
# The SPAD histogrammer's files, which meet the targets on their own as well
SPAD_FILE = re.compile(r"^rtl/slr_(spad_[^/]+|ram_1r1w)\.sv$")
CHECKER_FILE = re.compile(r"^rtl/chk/[^/]+\.sv$")
LOGIC_KEYWORD = re.compile(r"^\s*always(_ff|_comb|_latch)?\b", re.MULTILINE)

# A record of the data file: C '<key>' <count>, with fields of the key opened
# by \x01 and name and value parted by \x02
RECORD = re.compile(r"^C '((?:\x01[^\x01\x02]+\x02[^\x01\x02]*)+)' (\d+)$")
FIELD = re.compile(r"\x01([^\x01\x02]+)\x02([^\x01\x02]*)")
SPAN_PART = re.compile(r"^(\d+)(?:-(\d+))?$")

# Point comments that mark one arm of a decision
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

MINIMUM_REASON_WORDS = 3


class InputError(Exception):
    pass


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


# ------------------------------------------------------------------------------
# Coverage data
# ------------------------------------------------------------------------------
@dataclass
class Point:
    file: str
    line: int
    column: int
    kind: str
    comment: str
    module: str
    lines: tuple
    count: int = 0

    @property
    def is_branch(self):
        return self.kind == "branch" or (self.kind == "line" and self.comment in BRANCH_ARMS)


# A point belongs to its own line and to the lines of its statements (S)
def parse_span(text, line):
    lines = [line]
    if not text:
        return tuple(lines)
    for part in text.split(","):
        match = SPAN_PART.match(part)
        if not match:
            raise ValueError(f"line span '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            raise ValueError(f"line span '{text}'")
        lines.extend(range(first, last + 1))
    return tuple(sorted(set(lines)))


def read_points(path):
    """Points of a merged data file, summed over instances and parameter sets."""
    if not path.is_file():
        raise InputError(f"coverage data {shown(path)} is missing")
    points = {}
    records = 0
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        match = RECORD.match(text)
        if not match:
            raise InputError(f"{path.name}:{number}: unparsed record")
        fields = dict(FIELD.findall(match.group(1)))
        try:
            kind = fields["t"]
            line = int(fields["l"])
            key = (fields["f"], line, int(fields.get("n", "0")), kind, fields.get("o", ""))
            lines = parse_span(fields.get("S", ""), line)
        except (KeyError, ValueError) as error:
            raise InputError(f"{path.name}:{number}: unparsed record ({error})") from None
        # The page names the module, with a suffix for each parameter set
        module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
        point = points.setdefault(key, Point(key[0], line, key[2], kind, key[4], module, lines))
        point.count += int(match.group(2))
        records += 1
    if not records:
        raise InputError(f"coverage data {shown(path)} holds no record")
    return list(points.values())


# ------------------------------------------------------------------------------
# Waivers
# ------------------------------------------------------------------------------
@dataclass
class Waiver:
    where: str
    file: str
    first: int
    last: int
    reason: str
    lines: set = field(default_factory=set)
    branches: int = 0
    reached: int = 0

    @property
    def span(self):
        return str(self.first) if self.first == self.last else f"{self.first}-{self.last}"

    def holds(self, file, line):
        return file == self.file and self.first <= line <= self.last


def content_lines(path):
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.split("#", 1)[0].strip()
        if text:
            yield number, text


def read_waivers(path, errors):
    if not path.is_file():
        errors.append(f"waiver file {shown(path)} is missing")
        return []
    waivers = []
    for number, text in content_lines(path):
        where = f"{path.name}:{number}"
        words = text.split(None, 2)
        if len(words) < 3 or len(words[2].split()) < MINIMUM_REASON_WORDS:
            errors.append(f"{where}: expected file, line or range, and a written reason")
            continue
        file, span, reason = words
        match = SPAN_PART.match(span)
        if not RTL_FILE.match(file) or not (ROOT / file).is_file():
            errors.append(f"{where}: {file} is not an RTL file of rtl/")
            continue
        if not match:
            errors.append(f"{where}: '{span}' is not a line or a range")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        length = len((ROOT / file).read_text().splitlines())
        if not 1 <= first <= last <= length:
            errors.append(f"{where}: lines {span} are not within {file} ({length} lines)")
            continue
        waivers.append(Waiver(where, file, first, last, reason))
    return waivers


def waiver_of(waivers, file, line):
    for waiver in waivers:
        if waiver.holds(file, line):
            return waiver
    return None


# ------------------------------------------------------------------------------
# Cover points
# ------------------------------------------------------------------------------
def read_cover_points(path, errors):
    if not path.is_file():
        errors.append(f"cover point list {shown(path)} is missing")
        return {}
    listed = {}
    for number, text in content_lines(path):
        words = text.split(None, 1)
        where = f"{path.name}:{number}"
        if len(words) < 2 or not re.fullmatch(r"\w+\.\w+", words[0]):
            errors.append(f"{where}: expected CHECKER.LABEL and the requirement or "
                          "finding it covers")
            continue
        if words[0] in listed:
            errors.append(f"{where}: {words[0]} is listed twice")
            continue
        listed[words[0]] = words[1]
    if not listed and not errors:
        errors.append(f"{shown(path)} lists no cover point")
    return listed


# ------------------------------------------------------------------------------
# Tallies
# ------------------------------------------------------------------------------
@dataclass
class Tally:
    total: int = 0
    hit: int = 0
    waived: int = 0

    def add(self, other):
        self.total += other.total
        self.hit += other.hit
        self.waived += other.waived

    @property
    def percent(self):
        return 100.0 * self.hit / self.total if self.total else None


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in groups)


def percent_text(tally):
    return "-" if tally.percent is None else f"{tally.percent:5.1f}"


def check_line(name, tally, target, problems):
    if problems:
        return False, f"FAIL  {name}: " + "; ".join(problems)
    if tally.percent is None:
        return False, f"FAIL  {name}: nothing measured"
    passed = tally.percent >= target
    relation = ">=" if passed else "<"
    return passed, (f"{'PASS' if passed else 'FAIL'}  {name}: {tally.percent:.1f}% "
                    f"({tally.hit} of {tally.total}) {relation} target {target:.0f}%")


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------
def parse_arguments():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover-point coverage of rtl/*.sv from a data file "
                    "merged by verilator_coverage --write.")
    parser.add_argument("data", type=Path, nargs="?", default=MERGED_DATA,
                        help=f"merged coverage data (default {MERGED_DATA.relative_to(ROOT)})")
    parser.add_argument("--waivers", type=Path, default=WAIVERS)
    parser.add_argument("--cover-points", type=Path, default=COVER_POINTS)
    return parser.parse_args()


def main():
    arguments = parse_arguments()

    data_problems = []
    try:
        points = read_points(arguments.data.resolve())
    except (InputError, OSError) as error:
        data_problems.append(str(error))
        points = []

    waiver_errors = []
    waivers = read_waivers(arguments.waivers.resolve(), waiver_errors)
    cover_errors = []
    listed = read_cover_points(arguments.cover_points.resolve(), cover_errors)

    # Lines and branches per file
    line_counts = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(list)
    for point in points:
        if not RTL_FILE.match(point.file) or point.kind not in ("line", "branch"):
            continue
        for line in point.lines:
            line_counts[point.file][line] = max(line_counts[point.file][line], point.count)
        if point.is_branch:
            branches[point.file].append(point)

    line_tallies = {}
    branch_tallies = {}
    missed_lines = defaultdict(set)
    missed_branches = defaultdict(list)
    # A waiver takes out only the unreached lines and branches of its range.
    # Reached ones still count, and a waiver with none unreached is stale.
    for file in sorted(set(line_counts) | set(branches)):
        lines = Tally()
        for line, count in line_counts[file].items():
            waiver = waiver_of(waivers, file, line)
            if waiver and not count:
                lines.waived += 1
                waiver.lines.add(line)
                continue
            if waiver:
                waiver.reached += 1
            lines.total += 1
            if count:
                lines.hit += 1
            else:
                missed_lines[file].add(line)
        arms = Tally()
        for point in branches[file]:
            waiver = waiver_of(waivers, file, point.line)
            if waiver and not point.count:
                arms.waived += 1
                waiver.branches += 1
                continue
            if waiver:
                waiver.reached += 1
            arms.total += 1
            if point.count:
                arms.hit += 1
            else:
                missed_branches[file].append(point)
        line_tallies[file] = lines
        branch_tallies[file] = arms

    for waiver in waivers:
        if points and not waiver.lines and not waiver.branches:
            state = "was reached" if waiver.reached else "holds no coverage point"
            waiver_errors.append(f"{waiver.where}: {waiver.file} {waiver.span} {state}, "
                                 "so the waiver is stale")

    # Data of another tree
    for file in sorted(line_tallies):
        if not (ROOT / file).is_file():
            data_problems.append(f"the data names {file}, which is not in the tree")

    # RTL files with logic that no passing run elaborated
    unmeasured = []
    quiet = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        file = path.relative_to(ROOT).as_posix()
        if file in line_tallies or not points:
            continue
        if LOGIC_KEYWORD.search(path.read_text(errors="replace")):
            unmeasured.append(file)
        else:
            quiet.append(file)

    print("Line and branch coverage of rtl/*.sv")
    print(f"Data: {shown(arguments.data.resolve())}")
    print("A line is hit when a line or branch point on it was hit. A branch is one arm")
    print("of an if, a case or a ?: operator.")
    print()
    header = (f"{'File':<32} {'Lines':>6} {'Hit':>6} {'Waived':>6} {'%':>6}   "
              f"{'Branches':>8} {'Hit':>6} {'Waived':>6} {'%':>6}")
    print(header)
    print("-" * len(header))
    line_total = Tally()
    branch_total = Tally()
    for file in sorted(line_tallies):
        lines = line_tallies[file]
        arms = branch_tallies[file]
        line_total.add(lines)
        branch_total.add(arms)
        print(f"{file:<32} {lines.total:>6} {lines.hit:>6} {lines.waived:>6} "
              f"{percent_text(lines):>6}   {arms.total:>8} {arms.hit:>6} {arms.waived:>6} "
              f"{percent_text(arms):>6}")
    for file in unmeasured:
        print(f"{file:<32} {'not measured: no passing run elaborates its logic':>60}")
    print("-" * len(header))
    print(f"{'Total':<32} {line_total.total:>6} {line_total.hit:>6} {line_total.waived:>6} "
          f"{percent_text(line_total):>6}   {branch_total.total:>8} {branch_total.hit:>6} "
          f"{branch_total.waived:>6} {percent_text(branch_total):>6}")
    spad_lines = Tally()
    spad_branches = Tally()
    for file in line_tallies:
        if SPAD_FILE.match(file):
            spad_lines.add(line_tallies[file])
            spad_branches.add(branch_tallies[file])
    print(f"{'SPAD histogrammer':<32} {spad_lines.total:>6} {spad_lines.hit:>6} "
          f"{spad_lines.waived:>6} {percent_text(spad_lines):>6}   {spad_branches.total:>8} "
          f"{spad_branches.hit:>6} {spad_branches.waived:>6} {percent_text(spad_branches):>6}")
    if quiet:
        print()
        print("Files without procedural logic, so without coverage points:")
        for file in quiet:
            print(f"  {file}")

    if missed_lines or missed_branches:
        print()
        print("Uncovered lines and branches (not waived):")
        for file in sorted(set(missed_lines) | set(missed_branches)):
            print(f"  {file}")
            if missed_lines[file]:
                print(f"    {'lines':<16} {ranges(missed_lines[file])}")
            arms = defaultdict(set)
            for point in missed_branches[file]:
                arms[point.comment].add(point.line)
            for comment in sorted(arms):
                print(f"    {comment + ' arms':<16} {ranges(arms[comment])}")

    if waivers:
        print()
        print("Waivers:")
        for waiver in waivers:
            print(f"  {waiver.file} {waiver.span}: excluded lines {len(waiver.lines)}, "
                  f"branches {waiver.branches}; reached points still counted "
                  f"{waiver.reached}")
            print(f"    {waiver.reason}")
    if waiver_errors:
        print()
        print("Waiver errors:")
        for error in waiver_errors:
            print(f"  {error}")

    # Cover points of the bound checkers
    covers = defaultdict(int)
    for point in points:
        if point.kind == "user" and CHECKER_FILE.match(point.file):
            covers[f"{point.module}.{point.comment}"] += point.count
    print()
    print("Cover points of the bound checkers (rtl/chk):")
    for name in sorted(set(covers) | set(listed)):
        if name not in covers:
            state = "ABSENT"
            count = ""
        else:
            state = "HIT" if covers[name] else "MISSED"
            count = str(covers[name])
        note = f"  [{listed[name]}]" if name in listed else "  (not in the list)"
        print(f"  {state:<7} {count:>8}  {name}{note}")
    for error in cover_errors:
        print(f"  error: {error}")

    # Checks
    shared = data_problems + [f"{len(waiver_errors)} waiver errors"] * bool(waiver_errors)
    if unmeasured:
        shared.append(f"{len(unmeasured)} RTL files not measured")
    print()
    passed = 0
    failed = 0
    spad_shared = list(shared)
    if not spad_lines.total:
        spad_shared.append("no SPAD histogrammer file measured")
    for name, tally, target, problems in (
            ("lines", line_total, LINE_TARGET, shared),
            ("branches", branch_total, BRANCH_TARGET, shared),
            ("SPAD histogrammer lines", spad_lines, LINE_TARGET, spad_shared),
            ("SPAD histogrammer branches", spad_branches, BRANCH_TARGET, spad_shared)):
        ok, text = check_line(name, tally, target, problems)
        print(text)
        passed += ok
        failed += not ok

    missing = [name for name in listed if not covers.get(name)]
    cover_problems = data_problems + cover_errors
    if cover_problems:
        print("FAIL  cover points: " + "; ".join(cover_problems))
        failed += 1
    elif missing:
        print(f"FAIL  cover points: {len(missing)} of {len(listed)} listed never hit "
              f"({', '.join(missing)})")
        failed += 1
    else:
        print(f"PASS  cover points: all {len(listed)} listed were hit")
        passed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
