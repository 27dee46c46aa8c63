#!/usr/bin/env python3
# ==============================================================================
# run_mutants.py : run each drawn mutant against its catching test
# ==============================================================================

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.txt"
WAIVER_LIMIT = 2
WORK = ROOT / "build" / "mutants"
COPIED = ("Makefile", "rtl", "dv", "tools")
SHARED = ("dv/tests/cases",)


def read_table(units):
    with open(TABLE) as table:
        lines = [line for line in table if not line.startswith("#")]
    rows = list(csv.DictReader(lines, delimiter="\t"))
    return [row for row in rows if not units or row["unit"] in units]


def read_waivers():
    waivers = {}
    for line in WAIVERS.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"error: waiver {name} has no reason")
        waivers[name] = reason.strip()
    if len(waivers) > WAIVER_LIMIT:
        raise SystemExit(f"error: {len(waivers)} waivers, at most {WAIVER_LIMIT} allowed")
    return waivers


def make_copy(row):
    work = WORK / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, symlinks=True,
                            ignore=shutil.ignore_patterns("cases", "__pycache__"))
        else:
            shutil.copy2(source, work / name)
    for name in SHARED:
        (work / name).symlink_to(ROOT / name)
    return work


def apply(row, work):
    """Returns None when the fault is in place, else why it is not."""
    path = work / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        # A line that only moved is found by its text, when it is unique
        matches = [index for index, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            return "line gone"
        number = matches[0] + 1
    lines[number - 1] = row["new"]
    path.write_text("\n".join(lines))
    return None


def run(row, timeout):
    work = make_copy(row)
    problem = apply(row, work)
    if problem:
        return row, "not run", problem
    command = [sys.executable, "dv/scripts/run_tests.py", "--filter", f"^{row['test']}$",
               "--no-known-issues", "--first-seed", "-j", "1", "--timeout", str(timeout)]
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (work / "run.log").write_text(output)
    if "compile failed" in output or "compile timed out" in output:
        return row, "build error", "does not build"
    if "timed out" in output:
        return row, "survived", "wall-clock time-out, not a kill"
    if "no test selected" in output:
        return row, "not run", f"test {row['test']} not in the test list"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", "test passed"


def main():
    parser = argparse.ArgumentParser(description="Run drawn mutants against their tests.")
    parser.add_argument("units", nargs="*", help="units to run, all if none")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0)
    arguments = parser.parse_args()

    rows = read_table(set(arguments.units))
    waivers = read_waivers()
    if not rows:
        print("error: no mutants selected", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    killed = 0
    others = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run, row, arguments.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, reason = future.result()
            print(f"{row['id']}  {row['unit']:<8} {verdict:<12} {row['test']:<28} "
                  f"{row['file']}:{row['line']}  {reason}", flush=True)
            if verdict == "survived" and row["id"] in waivers:
                print(f"{row['id']}  waived: {waivers[row['id']]}", flush=True)
                killed += 1
            elif verdict == "killed":
                killed += 1
            else:
                others += 1

    print(f"{killed} passed, {others} failed")
    return 0 if others == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
