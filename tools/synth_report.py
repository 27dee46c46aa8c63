#!/usr/bin/env python3
# ==============================================================================
# synth_report.py : slack, area and macros by unit from gatesyn
# ==============================================================================

import argparse
import collections
import re
import sys
from pathlib import Path

WORST_PATHS_PER_UNIT = 3
TOP_GROUP = "(top)"
PORT_GROUP = "(output ports)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def data_lines(text):
    """Lines without the version stamp and blank lines."""
    return [line for line in text.splitlines()
            if line.strip() and not line.startswith("# generated-by:")]


def unit_of(name):
    parts = re.split(r"[./]", name.lstrip("\\"), maxsplit=1)
    return parts[0] if len(parts) == 2 else None


# ------------------------------------------------------------------------------
# Results
# ------------------------------------------------------------------------------
def parse_results(text):
    figures = {}
    for line in data_lines(text):
        match = re.fullmatch(r"(cells|registers|area|worst slack|total negative slack)\s+(\S+)",
                             line.strip())
        if match:
            figures[match.group(1)] = match.group(2)
    for key in ("cells", "area", "worst slack", "total negative slack"):
        if key not in figures:
            raise ReportError(f"results: no '{key}' line")
    return figures


# ------------------------------------------------------------------------------
# Endpoints
# ------------------------------------------------------------------------------
ENDPOINT = re.compile(r"Endpoint (\S+?),? slack (-?[0-9.]+)(?:, from (\S+))?")


def parse_endpoints(text):
    endpoints = []
    for line in data_lines(text):
        match = ENDPOINT.fullmatch(line.strip())
        if not match:
            raise ReportError(f"endpoints: unparsed line: {line}")
        endpoints.append((float(match.group(2)), match.group(1), match.group(3) or "-"))
    if not endpoints:
        raise ReportError("endpoints: no timed endpoint")
    return endpoints


def group_endpoints(endpoints):
    groups = collections.defaultdict(list)
    for slack, endpoint, startpoint in endpoints:
        unit = unit_of(endpoint)
        if unit is None:
            unit = PORT_GROUP
        groups[unit].append((slack, endpoint, startpoint))
    for paths in groups.values():
        paths.sort()
    return groups


# ------------------------------------------------------------------------------
# Cell areas
# ------------------------------------------------------------------------------
SECTION = re.compile(r"=== (.+) ===")
CELL_ROW = re.compile(r"(\d+)\s+([0-9.]+)\s+(\S+)")


def parse_cell_areas(text):
    """Area of one cell of each type, from the whole-design section."""
    sections = collections.OrderedDict()
    current = None
    for line in text.splitlines():
        match = SECTION.fullmatch(line.strip())
        if match:
            current = match.group(1)
            sections[current] = []
        elif current is not None:
            sections[current].append(line)
    if "design hierarchy" in sections:
        rows = sections["design hierarchy"]
    elif len(sections) == 1:
        rows = next(iter(sections.values()))
    else:
        raise ReportError("cells: no 'design hierarchy' section")

    areas = {}
    for line in rows:
        match = CELL_ROW.fullmatch(line.strip())
        if match and match.group(3) != "cells":
            count = int(match.group(1))
            areas[match.group(3)] = float(match.group(2)) / count
    if not areas:
        raise ReportError("cells: no cell rows in the whole-design section")
    return areas


# ------------------------------------------------------------------------------
# Netlist
# ------------------------------------------------------------------------------
INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(",
                      re.MULTILINE)
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign"}


def parse_netlist(text):
    instances = [(cell, name) for cell, name in INSTANCE.findall(text)
                 if cell not in KEYWORDS]
    if not instances:
        raise ReportError("netlist: no cell instance")
    return instances


# ------------------------------------------------------------------------------
# Layout macro list
# ------------------------------------------------------------------------------
def configured_macros(config_text):
    macros = set(re.findall(r"/(fake\w+)\.lef\b", config_text))
    if not macros:
        raise ReportError("config: ADDITIONAL_LEFS names no macro")
    return macros


# ------------------------------------------------------------------------------
# Log
# ------------------------------------------------------------------------------
def parse_log(text):
    """The layout estimate, after checking that every constraint was applied."""
    refused = [line.strip() for line in text.splitlines() if re.search(r"\[SDC-\d+\]", line)]
    if refused:
        raise ReportError("constraints not applied as written:\n  " + "\n  ".join(refused))
    match = re.search(r"\[FLOW-040\] (.*)", text)
    if not match:
        raise ReportError("log: no FLOW-040 summary")
    return match.group(1)


# ------------------------------------------------------------------------------
# Report
# ------------------------------------------------------------------------------
def build_report(folder, top, config_path):
    estimate = parse_log(read(folder / "synth.log"))
    results = parse_results(read(folder / "results.txt"))
    endpoints = parse_endpoints(read(folder / "endpoints.txt"))
    areas = parse_cell_areas(read(folder / "cells.txt"))
    instances = parse_netlist(read(folder / f"{top}.v"))
    memories = data_lines(read(folder / "memories.txt"))
    layout_macros = configured_macros(read(config_path))

    lines = []
    lines.append(f"Synthesis of {top}, slow corner")
    lines.append(f"  worst setup slack     {float(results['worst slack']):10.1f} ps")
    lines.append(f"  total negative slack  {float(results['total negative slack']):10.1f} ps")
    lines.append(f"  cells                 {int(results['cells']):10d}")
    lines.append(f"  area                  {float(results['area']):10.1f} um2")
    lines.append(f"  layout estimate       {estimate}")
    lines.append("")

    lines.append("Worst setup paths by unit")
    lines.append(f"  {'unit':<16} {'endpoints':>9} {'slack ps':>10}  worst endpoints")
    groups = group_endpoints(endpoints)
    for unit in sorted(groups, key=lambda name: groups[name][0][0]):
        paths = groups[unit]
        lines.append(f"  {unit:<16} {len(paths):>9} {paths[0][0]:>10.1f}")
        for slack, endpoint, startpoint in paths[:WORST_PATHS_PER_UNIT]:
            lines.append(f"      {slack:10.1f}  {endpoint}  from {startpoint}")
    lines.append("")

    unit_cells = collections.Counter()
    unit_area = collections.defaultdict(float)
    macros = []
    for cell, name in instances:
        if cell not in areas:
            raise ReportError(f"netlist: cell type {cell} has no area in cells.txt")
        unit = unit_of(name) or TOP_GROUP
        unit_cells[unit] += 1
        unit_area[unit] += areas[cell]
        if cell.startswith("fake"):
            macros.append((name.lstrip("\\"), cell))

    total_cells = sum(unit_cells.values())
    total_area = sum(unit_area.values())
    if total_cells != int(results["cells"]):
        raise ReportError(f"netlist holds {total_cells} cells, results say {results['cells']}")
    lines.append("Cells and area by unit")
    lines.append(f"  {'unit':<16} {'cells':>9} {'area um2':>10} {'share':>7}")
    for unit in sorted(unit_area, key=lambda name: -unit_area[name]):
        share = 100.0 * unit_area[unit] / total_area if total_area else 0.0
        lines.append(f"  {unit:<16} {unit_cells[unit]:>9} {unit_area[unit]:>10.1f} {share:>6.1f}%")
    lines.append(f"  {'total':<16} {total_cells:>9} {total_area:>10.1f}")
    lines.append("")

    lines.append(f"Macros ({len(macros)})")
    for name, cell in sorted(macros):
        lines.append(f"  {cell:<20} {name}")
    lines.append("")

    lines.append(f"Memories in flops ({len(memories)})")
    for memory in memories:
        lines.append(f"  {memory}")

    unlisted = sorted({cell for _, cell in macros} - layout_macros)
    if unlisted:
        raise ReportError(f"macros missing from the layout settings: {' '.join(unlisted)}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Summarize a synthesis run by unit.")
    parser.add_argument("folder", type=Path, help="folder of the synthesis reports")
    parser.add_argument("--top", default="slr_top")
    parser.add_argument("--config", type=Path, default=Path("syn/config.mk"),
                        help="layout settings whose ADDITIONAL_LEFS list the macros")
    arguments = parser.parse_args()
    try:
        report = build_report(arguments.folder, arguments.top, arguments.config)
    except ReportError as error:
        print(f"synthesis report: {error}", file=sys.stderr)
        return 1
    (arguments.folder / "summary.txt").write_text(report)
    sys.stdout.write(report)
    return 0


if __name__ == "__main__":
    sys.exit(main())
