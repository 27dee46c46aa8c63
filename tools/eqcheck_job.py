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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--folder", type=Path, required=True,
                        help="working folder of the check; inputs lie in its folder in/")
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--lib", action="append", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600, help="budget in seconds")
    args = parser.parse_args()

    inputs = args.folder / "in"
    for name in ("ref.v", "ref.v.boxes", "net.v", "stages"):
        if not (inputs / name).exists():
            print(f"eqcheck_job.py: {inputs / name} is missing", file=sys.stderr)
            return 1

    # Synthesis merges and copies registers, so they cannot be paired one to
    # one. Mode replace frees them, and the stages of the synthesis guide the
    # search.
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(args.lib)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{args.clock}']",
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    (args.folder / "job.yaml").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
