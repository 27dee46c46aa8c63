#!/usr/bin/env python3
# ==============================================================================
# pnr_check.py : sign-off check of one laypnr layout
# ==============================================================================
"""Reads the layout's reports and fails on any open, DRC, negative slack or
hold slack below the margin."""

import argparse
import json
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(r"^slack (\S+) (setup|hold) (\S+)$")
ROUTED_LINE = re.compile(r"^nets routed (\d+) of (\d+)$")
ELAPSED_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                          r"Peak memory: (\d+)KB\.")
DRC_KEY = "detailedroute__route__drc_errors"
CELL_KEY = "finish__design__instance__count__stdcell"
MACRO_KEY = "finish__design__instance__count__macros"
AREA_KEY = "finish__design__instance__area"
STDCELL_AREA_KEY = "finish__design__instance__area__stdcell"


class Check:
    def __init__(self):
        self.failures = []

    def fail(self, message):
        self.failures.append(message)
        print(f"  FAIL  {message}")


def read_json(path, check):
    if not path.is_file():
        check.fail(f"{path} is missing")
        return {}
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        check.fail(f"{path} is not readable: {error}")
        return {}


def read_signoff(path, corners, hold_margin, check):
    if not path.is_file():
        check.fail(f"{path} is missing")
        return
    slacks = {}
    routed = None
    for line in path.read_text().splitlines():
        match = SLACK_LINE.match(line)
        if match:
            slacks[(match.group(1), match.group(2))] = match.group(3)
            continue
        match = ROUTED_LINE.match(line)
        if match:
            routed = (int(match.group(1)), int(match.group(2)))
        elif line.startswith("unrouted "):
            print(f"        {line}")

    if routed is None:
        check.fail(f"{path} has no line of routed nets")
    else:
        print(f"  nets routed             {routed[0]} of {routed[1]}")
        if routed[1] == 0:
            check.fail("no signal net was counted")
        elif routed[0] != routed[1]:
            check.fail(f"{routed[1] - routed[0]} nets are not routed")

    for corner in corners:
        for kind in ("setup", "hold"):
            text = slacks.get((corner, kind))
            if text is None:
                check.fail(f"no {kind} slack of corner {corner}")
                continue
            try:
                value = float(text)
            except ValueError:
                check.fail(f"{kind} slack of corner {corner} is '{text}'")
                continue
            print(f"  {kind:5} slack {corner:3}       {value:8.1f} ps")
            if value < 0:
                check.fail(f"negative {kind} slack at corner {corner}: {value} ps")
            elif kind == "hold" and value < hold_margin:
                check.fail(f"hold slack at corner {corner} is {value} ps, below the "
                           f"margin of {hold_margin} ps")


def read_drc(route_json, drc_report, check):
    metrics = read_json(route_json, check)
    if DRC_KEY not in metrics:
        if metrics:
            check.fail(f"{route_json} has no {DRC_KEY}")
        return
    count = metrics[DRC_KEY]
    print(f"  router DRC violations   {count}")
    if count != 0:
        check.fail(f"{count} router DRC violations")
    if drc_report.is_file():
        listed = sum(1 for line in drc_report.read_text().splitlines()
                     if line.startswith("violation type"))
        if listed != count:
            check.fail(f"{drc_report} lists {listed} violations, the router counted {count}")


def read_size(report_json, check):
    metrics = read_json(report_json, check)
    if not metrics:
        return
    # Cells count taps and ties but no fill; the area is that of cells and macros.
    for key, label in ((CELL_KEY, "cells"), (MACRO_KEY, "macros"), (AREA_KEY, "area um2"),
                       (STDCELL_AREA_KEY, "standard-cell area um2")):
        if key not in metrics:
            check.fail(f"{report_json} has no {key}")
        else:
            print(f"  {label:23} {metrics[key]}")


def read_run(log_dir, check):
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        check.fail(f"no step log in {log_dir}")
        return
    seconds = 0.0
    peak_kb = 0
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED_LINE.match(line)
            if match:
                hours, minutes, rest, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
                peak_kb = max(peak_kb, int(memory))
    if seconds == 0:
        check.fail(f"no step time in the logs of {log_dir}")
        return
    print(f"  run time                {seconds / 60:.1f} min over {len(logs)} steps")
    print(f"  peak memory             {peak_kb / 1024 / 1024:.1f} GiB (largest step)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", type=Path, required=True, help="the flow's log folder")
    parser.add_argument("--reports", type=Path, required=True, help="the flow's report folder")
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--name", default="layout")
    parser.add_argument("--hold-margin", type=float, required=True,
                        help="hold slack in ps that every corner must keep")
    args = parser.parse_args()

    check = Check()
    print(f"Sign-off of {args.name}")
    read_signoff(args.reports / "6_signoff.rpt", args.corners, args.hold_margin, check)
    read_drc(args.logs / "5_2_route.json", args.reports / "5_route_drc.rpt", check)
    read_size(args.logs / "6_report.json", check)
    read_run(args.logs, check)

    if check.failures:
        print(f"{args.name}: FAILED, {len(check.failures)} findings")
        return 1
    print(f"{args.name}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
