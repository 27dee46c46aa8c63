#!/usr/bin/env python3
# ==============================================================================
# accuracy_report.py : accuracy targets of the accuracy cases and sets
# ==============================================================================
"""Measures every accuracy target from the record dumps of the last run.

    python3 dv/model/accuracy_report.py [--sim build/sim] [--cases build/cases]
    python3 dv/model/accuracy_report.py --model [--cases build/cases]

A measurement takes the records that the testbench dumped for its cases
(+record_dump=SIM/CASE.records) and their truth files. With --model it takes
the reference model's expected records of each case folder (expect.txt)
instead, so its figures are the model's and not the design's. The committed cases
are measured one by one, and the generated sets of gen_sets.py case by case
together. Each target is named MEASUREMENT_TARGET (for example
set_bottom_large_false). A missed target fails unless its name is listed in
known_issues.txt. The last line is ``N passed, N failed``.
"""

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import accuracy
import bottom_accuracy
import gen_accuracy
import gen_bottom
import gen_sets

ROOT = Path(__file__).resolve().parents[2]
COMMITTED = ROOT / "dv" / "tests" / "cases"
KNOWN_ISSUES = ROOT / "dv" / "tests" / "known_issues.txt"

SURFACE_CASES = ["accuracy_large", "accuracy_small", "dr7_symmetric_large",
                 "dr7_symmetric_small", "accuracy_green_large", "accuracy_green_small",
                 "accuracy_wide_clear_large", "accuracy_wide_clear_small",
                 "accuracy_wide_turbid_large", "accuracy_wide_turbid_small"]
BOTTOM_CASES = ["bottom_accuracy_large", "bottom_accuracy_small", "bottom_weak_n64_large",
                "bottom_weak_n16_small", "bottom_clipped_large", "bottom_clipped_small",
                "bottom_shallow_large", "bottom_shallow_small", "bottom_gate_end_large",
                "bottom_gate_end_small", "bottom_backscatter_large", "bottom_backscatter_small",
                "bottom_clipped_ref_large", "bottom_clipped_ref_small", "bottom_merged_large",
                "bottom_merged_small", "bottom_merged_near_large", "bottom_merged_near_small",
                "bottom_empty_long_large", "bottom_empty_long_small",
                "bottom_empty_strong_large", "bottom_empty_strong_small",
                "bottom_decay_above_one_large", "bottom_decay_above_one_small",
                "bottom_merged_green_large", "bottom_merged_green_small",
                "bottom_merged_green_near_large", "bottom_merged_green_near_small",
                "bottom_empty_long_green_large", "bottom_empty_long_green_small",
                "bottom_empty_strong_green_large", "bottom_empty_strong_green_small"]
# Sets and cases whose SHALLOW rate is also given per band of water path and
# of bottom SNR
PATH_SETS = ["set_bottom_shallow_large", "set_bottom_shallow_small", "set_bottom_merged_large",
             "set_bottom_merged_small", "set_bottom_merged_far_large",
             "set_bottom_merged_far_small", "set_bottom_merged_near_large",
             "set_bottom_merged_near_small", "set_bottom_merged_green_far_large",
             "set_bottom_merged_green_far_small", "set_bottom_merged_green_near_large",
             "set_bottom_merged_green_near_small", "bottom_merged_green_large",
             "bottom_merged_green_small", "bottom_merged_green_near_large",
             "bottom_merged_green_near_small"]


@dataclass
class Measurement:
    name: str
    kind: str               # "surface" or "bottom"
    cases: list             # (case, seed, folder)


def measurements(case_dir):
    found = []
    for case in SURFACE_CASES:
        seed = gen_accuracy.PLANS[case].seed
        found.append(Measurement(case, "surface", [(case, seed, COMMITTED / case)]))
    for case in BOTTOM_CASES:
        seed = gen_bottom.PLANS[case].seed
        found.append(Measurement(case, "bottom", [(case, seed, COMMITTED / case)]))
    sets = {}
    for job in gen_sets.JOBS:
        sets.setdefault(job.set, []).append((job.name, job.plan.seed, case_dir / job.name))
    for name, cases in sets.items():
        kind = "surface" if name.startswith("set_surface") else "bottom"
        found.append(Measurement(name, kind, cases))
    return found


def read_known(path):
    known = {}
    for line in path.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            known[words[0]] = " ".join(words[1:])
    return known


def records_path(case, folder, sim_dir, model):
    return folder / "expect.txt" if model else sim_dir / f"{case}.records"


def measure(measurement, sim_dir, model=False):
    """Prints the figures and returns (target, reason) pairs, reason None when met."""
    module = accuracy if measurement.kind == "surface" else bottom_accuracy
    try:
        sources = [module.load(case, seed, records_path(case, folder, sim_dir, model),
                               folder / "truth.txt")
                   for case, seed, folder in measurement.cases]
        if measurement.kind == "surface":
            # The seeded sets are drawn band by band, so each band is a target
            results = module.evaluate(sources, sys.stdout, bands=len(measurement.cases) > 1)
        else:
            results = module.evaluate(sources, sys.stdout,
                                      paths=measurement.name in PATH_SETS)
    except module.InputError as error:
        print(f"  error: {error}")
        return [(f"{measurement.name}_input", f"input not usable: {error}")]
    return [(f"{measurement.name}_{target}", reason) for target, reason in results.items()]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", type=Path, default=ROOT / "build" / "sim",
                        help="folder of the record dumps")
    parser.add_argument("--cases", type=Path, default=ROOT / "build" / "cases",
                        help="folder of the generated sets")
    parser.add_argument("--filter", default="", help="measure only names containing this")
    parser.add_argument("--known-issues", type=Path, default=KNOWN_ISSUES)
    parser.add_argument("--model", action="store_true",
                        help="measure the reference model's expected records (expect.txt of"
                             " each case) in place of the record dumps")
    parser.add_argument("--tests", action="store_true",
                        help="print a test-name pattern of the measured cases and stop")
    parser.add_argument("--clean", action="store_true",
                        help="remove the record dumps of the measured cases and stop")
    args = parser.parse_args()

    selected = [m for m in measurements(args.cases) if args.filter in m.name]
    if not selected:
        print(f"error: no measurement name contains {args.filter!r}", file=sys.stderr)
        return 1
    cases = [case for m in selected for case, _, _ in m.cases]
    if args.tests:
        print("^(" + "|".join(cases) + ")$")
        return 0
    if args.clean:
        for case in cases:
            (args.sim / f"{case}.records").unlink(missing_ok=True)
        return 0

    known = read_known(args.known_issues)
    if args.model:
        print("model's figures: expected records of the reference model (expect.txt),"
              " not the design's record dumps")
    outcomes = []
    for measurement in selected:
        count = len(measurement.cases)
        print(f"=== {measurement.name} ({measurement.kind}, {count} case{'s' if count > 1 else ''})",
              flush=True)
        outcomes += measure(measurement, args.sim, args.model)

    print("=== targets" + (" (model's figures)" if args.model else ""))
    passed = failed = listed = 0
    for target, reason in outcomes:
        if reason is None:
            passed += 1
            word = "PASS"
        elif target in known:
            listed += 1
            word = "KNOWN"
        else:
            failed += 1
            word = "FAIL"
        print(f"{word:<5} {target}" + (f": {reason}" if reason else ""))
        if reason is None and target in known:
            print(f"known issue passes now: {target} ({known[target]})")
    print(f"known issues: {listed} (listed)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
