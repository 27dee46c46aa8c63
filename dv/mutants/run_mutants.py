#!/usr/bin/env python3
# ==============================================================================
# run_mutants.py : run each drawn mutant against its catching test
# ==============================================================================

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# The waveform processor's table and the SPAD histogrammer's, each with its
# own waivers, and the faults reported from outside the draws, which have
# no waiver list
TABLES = (
    (ROOT / "dv" / "mutants" / "mutants.tsv", ROOT / "dv" / "mutants" / "waivers.txt"),
    (ROOT / "dv" / "mutants" / "spad_mutants.tsv", ROOT / "dv" / "mutants" / "spad_waivers.txt"),
    (ROOT / "dv" / "mutants" / "reported.tsv", None),
)
WAIVER_LIMIT = 2
WORK = ROOT / "build" / "mutants"
PROOF_BUILDS = ("large", "small")
SPAD_PROOF_BUILDS = ("spad", "spad_reduced")
PROOF_TIMEOUT = 600.0
COPIED = ("Makefile", "rtl", "dv", "tools")
# Committed cases, and the sets and vectors written into build/cases by the
# test targets, which make mutants runs first
SHARED = ("dv/tests/cases", "build/cases")


def read_table(units):
    rows = []
    for path, _ in TABLES:
        if not path.is_file():
            raise SystemExit(f"error: mutant table {path.relative_to(ROOT)} is missing")
        with open(path) as table:
            lines = [line for line in table if not line.startswith("#")]
        rows += list(csv.DictReader(lines, delimiter="\t"))
    return [row for row in rows if not units or row["unit"] in units]


def read_waivers():
    """{id: (proof job, reason)}. A waiver stands only on its equivalence proof."""
    waivers = {}
    for _, path in TABLES:
        if path is None:
            continue
        if not path.is_file():
            raise SystemExit(f"error: waiver list {path.relative_to(ROOT)} is missing")
        waivers.update(read_waiver_file(path))
    return waivers


def read_waiver_file(path):
    waivers = {}
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3 or not words[1].endswith(".eqy"):
            raise SystemExit(f"error: waiver '{line}' needs an id, an eqy job and a reason")
        name, job, reason = words
        if not (ROOT / job).is_file():
            raise SystemExit(f"error: waiver {name}: proof job {job} is missing")
        waivers[name] = (job, reason.strip())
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
        (work / name).parent.mkdir(parents=True, exist_ok=True)
        (work / name).symlink_to(ROOT / name)
    return work


def apply(row, work, path=None):
    """Returns None when the fault is in place, else why it is not."""
    path = path or work / row["file"]
    if not path.is_file():
        return "file gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1] != row["old"]:
        # A line that only moved is found by its text. Where the text occurs
        # more than once, as a reset branch does, the occurrence nearest the
        # drawn line is taken, the earlier one on a tie.
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if not matches:
            return "line gone"
        number = min(matches, key=lambda match: (abs(match - number), match))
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


# ------------------------------------------------------------------------------
# Equivalence proofs of waived mutants
# ------------------------------------------------------------------------------
def build_sources(build):
    sources = []
    for line in (ROOT / "rtl" / f"slr_{build}.f").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            sources.append(str(ROOT / line))
    return sources


def boxed_modules(job_text):
    return set(re.findall(r"--blackboxed-module\s+(\S+)", job_text))


def module_names(path):
    return set(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE))


def prove(row, job, build):
    """Runs the waiver's eqy job on the unit and its mutated copy for one build.

    Returns (passed, detail). Whatever stops the proof from running fails it.
    """
    work = WORK / "eqy" / f"{row['id']}_{build}"
    if work.exists():
        shutil.rmtree(work)
    (work / "gate").mkdir(parents=True)
    try:
        sources = build_sources(build)
    except OSError as error:
        return False, f"file list: {error.strerror}"
    original = str(ROOT / row["file"])
    if original not in sources:
        return False, f"{row['file']} is not in rtl/slr_{build}.f"
    mutated = work / "gate" / Path(row["file"]).name
    shutil.copy2(original, mutated)
    problem = apply(row, work, mutated)
    if problem:
        return False, problem
    job_text = (ROOT / job).read_text()
    shared = boxed_modules(job_text) & module_names(mutated)
    if shared:
        return False, f"boxed module {' '.join(sorted(shared))} is in the mutated file"
    (work / "gold.f").write_text("\n".join(sources) + "\n")
    (work / "gate.f").write_text("\n".join(str(mutated) if s == original else s
                                           for s in sources) + "\n")
    (work / "proof.eqy").write_text(job_text)
    command = ["eqy", "-f", "-j", "1", "-d", "proof", "proof.eqy"]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                timeout=PROOF_TIMEOUT, env=dict(os.environ, TMPDIR="/tmp"))
    except FileNotFoundError:
        return False, "eqy is not installed"
    except subprocess.TimeoutExpired:
        return False, f"timed out after {PROOF_TIMEOUT:.0f} s"
    output = result.stdout + result.stderr
    (work / "eqy.log").write_text(output)
    if result.returncode == 0 and "DONE (PASS" in output:
        partitions = output.count("Successfully proved equivalence of partition")
        return True, f"equivalent, {partitions} partitions"
    summary = [line for line in output.splitlines() if "DONE" in line or "rror" in line]
    return False, (summary[-1].split("]", 1)[-1].strip() if summary
                   else f"eqy exited {result.returncode}")


def prove_all(row, job):
    builds = SPAD_PROOF_BUILDS if row["unit"].startswith("spad_") else PROOF_BUILDS
    outcomes = [(build, *prove(row, job, build)) for build in builds]
    passed = all(ok for _, ok, _ in outcomes)
    detail = "; ".join(f"{build} {text}" for build, _, text in outcomes)
    return row, job, passed, detail


def main():
    parser = argparse.ArgumentParser(description="Run drawn mutants against their tests.")
    parser.add_argument("units", nargs="*", help="units to run, all if none")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=float, default=900.0)
    arguments = parser.parse_args()

    rows = read_table(set(arguments.units))
    waivers = read_waivers()
    # A unit named on the command line without rows would be skipped silently
    unknown = sorted(set(arguments.units) - {row["unit"] for row in rows})
    if unknown:
        print(f"error: no mutant rows for {' '.join(unknown)}", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1
    if not rows:
        print("error: no mutants selected", file=sys.stderr)
        print("0 passed, 1 failed")
        return 1

    killed = 0
    others = 0
    all_ids = {row["id"] for row in read_table(set())}
    for name in sorted(set(waivers) - all_ids):
        print(f"{name}  waiver names no row of the table", flush=True)
        others += 1

    # Every waiver's proof runs, whatever its mutant's test does, because the
    # waiver claims the mutant equivalent
    verdicts = {}
    proofs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = [pool.submit(run, row, arguments.timeout) for row in rows]
        futures += [pool.submit(prove_all, row, waivers[row["id"]][0])
                    for row in rows if row["id"] in waivers]
        for future in concurrent.futures.as_completed(futures):
            outcome = future.result()
            if len(outcome) == 4:
                row, job, passed, detail = outcome
                proofs[row["id"]] = passed
                print(f"{row['id']}  {row['unit']:<8} {'proved' if passed else 'not proved':<12} "
                      f"{job}  {detail}", flush=True)
                continue
            row, verdict, reason = outcome
            verdicts[row["id"]] = verdict
            print(f"{row['id']}  {row['unit']:<8} {verdict:<12} {row['test']:<28} "
                  f"{row['file']}:{row['line']}  {reason}", flush=True)

    for row in rows:
        name = row["id"]
        verdict = verdicts[name]
        if name in waivers and not proofs[name]:
            print(f"{name}  waiver fails: its equivalence proof did not pass", flush=True)
            others += 1
        elif verdict == "killed":
            killed += 1
        elif verdict == "survived" and name in waivers:
            print(f"{name}  waived, proved equivalent by {waivers[name][0]}: "
                  f"{waivers[name][1]}", flush=True)
            killed += 1
        else:
            others += 1

    print(f"{killed} passed, {others} failed")
    return 0 if others == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
