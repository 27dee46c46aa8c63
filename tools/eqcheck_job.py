#!/usr/bin/env python3
# ==============================================================================
# eqcheck_job.py : eqcheck job of a netlist against its RTL
# ==============================================================================
"""Writes the eqcheck job that proves a netlist equal to the RTL reference."""

import argparse
import sys
from pathlib import Path


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def write_job(folder, top, clock, libraries, threads, wall, hints=True, plain_controls=False,
              wrapper=None):
    """Writes folder/job.yaml; the inputs lie in folder/in. A wrapper file, where
    given, is read with both designs and holds their top. Returns a problem or
    None."""
    inputs = folder / "in"
    needed = ["ref.v", "ref.v.boxes", "net.v"] + (["stages"] if hints else [])
    needed += [wrapper] if wrapper else []
    for name in needed:
        if not (inputs / name).exists():
            return f"{inputs / name} is missing"

    # Synthesis merges and copies registers, so they cannot be paired one to
    # one. Mode replace frees them, and the stages of the synthesis, where
    # given, guide the search.
    extra = f"'in/{wrapper}', " if wrapper else ""
    lines = [
        "input_paths:",
        f"  - ['in/ref.v', {extra}'in/ref.v.boxes']",
        f"  - ['in/net.v', {extra}'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: {quoted(libraries)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{clock}']",
    ]
    # A unit takes its clock and its clear from ports, and plain controls make
    # the checker hold both designs to that.
    if plain_controls:
        lines.append("controls: plain")
    if hints:
        lines.append("hints: ['in/stages']")
    lines += [
        f"threads: {threads}",
        f"budget_wall_s: {wall}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (folder / "job.yaml").write_text("\n".join(lines) + "\n")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--folder", type=Path, required=True,
                        help="working folder of the check; inputs lie in its folder in/")
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600, help="budget in seconds")
    parser.add_argument("--no-hints", action="store_true", help="no stages folder in in/")
    args = parser.parse_args()

    problem = write_job(args.folder, args.top, args.clock, args.lib, args.threads, args.wall,
                        hints=not args.no_hints)
    if problem:
        print(f"eqcheck_job.py: {problem}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
