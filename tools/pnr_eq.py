#!/usr/bin/env python3
# ==============================================================================
# pnr_eq.py : unit-by-unit eqcheck of a flat netlist
# ==============================================================================
"""Proves each unit instance of a flat netlist equal to its RTL module.

Each unit is cut from the netlist by eq_units.py, with its reset port (the
synchronized reset) as a primary input, and proved alone by eqcheck against
the reference that gatesyn ref writes of its module. The reset synchronizer is
one of the units. The top level of the hierarchical netlist is proved with
the units as boxes, and the connections of the flat netlist are compared
with it. The flat netlist may be synthesized or routed. Where the layout
removed the logic of a unit output that nothing reads, the output is left out
of that unit's proof under a wrapper that both designs share, and inputs that
the netlist gives one value (a constant, or the net of another input) are
tied to it there. Only exit 0 of eqcheck passes. The last line is
``N passed, N failed``.
"""

import argparse
import json
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

import eq_units
import eqcheck_job

VERDICT_WORD = "Verdict:"


def last_message(log):
    if not log.is_file():
        return "no log"
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.strip()]
    for line in reversed(lines):
        if VERDICT_WORD in line:
            return line.split(VERDICT_WORD, 1)[1].strip()
    return lines[-1].strip() if lines else "empty log"


def reference(folder, module, args, boxes=(), parameters=()):
    """Writes folder/in/ref.v of module with the parameters given. Boxes that
    are given parameters get a name for each set of values, which the boxes
    file lists."""
    command = ["gatesyn", "ref", "--top", module]
    for name, value in parameters:
        command += ["-G", f"{name}={value}"]
    for library in args.lib:
        command += ["--lib", str(library)]
    for box in list(args.blackbox) + list(boxes):
        command += ["--blackbox", box]
    if boxes:
        command += ["--boxes-by-parameters"]
    command += ["--findings", str(folder / "in" / "findings.txt"),
                "-o", str(folder / "in" / "ref.v"), "-f", str(args.file_list)]
    with open(folder / "ref.log", "w") as log:
        return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode


def instance_type(text, instance):
    """The module or box of which instance is an instance in a netlist text."""
    found = re.findall(rf"^\s*(\S+)\s+\\?{re.escape(instance)}\s*\(", text, re.MULTILINE)
    return found[0] if len(found) == 1 else None


def name_boxes(folder, units):
    """Gives each unit instance of the top in folder/in/net.v the box name of
    the reference. The reference names a box by its module, or by a name for
    the set of parameter values that the RTL gives the instance, which must be
    the set that the unit was proved with. Returns a problem or None."""
    net_path = folder / "in" / "net.v"
    reference_text = (folder / "in" / "ref.v").read_text()
    boxes = eq_units.box_parameters((folder / "in" / "ref.v.boxes").read_text())
    text = net_path.read_text()
    for unit in units:
        box = instance_type(reference_text, unit.instance)
        if box is None:
            return f"{unit.instance} is not an instance of the reference"
        module, values = boxes.get(box, (box, {}))
        wanted = {name: eq_units.parameter_value(value) for name, value in unit.parameters}
        if module != unit.module:
            return f"{unit.instance} is a {module} in the reference, not a {unit.module}"
        if values != wanted:
            given = ", ".join(f"{name}={value}" for name, value in values.items()) or "none"
            return (f"the RTL gives {unit.instance} the parameters {given}, "
                    f"and the unit {unit.label()} was proved with others")
        kind = instance_type(text, unit.instance)
        if kind != unit.netlist_module:
            return f"{unit.instance} is not an instance of {unit.netlist_module} in {net_path}"
        if box != kind:
            text = re.sub(rf"^(\s*){re.escape(kind)}(\s+\\?{re.escape(unit.instance)}\s*\()",
                          lambda match: match.group(1) + box + match.group(2), text,
                          flags=re.MULTILINE)
    net_path.write_text(text)
    return None


def prove(folder, instance, module, label, args, start, dead=None):
    """Runs eqcheck on folder/in/net.v against folder/in/ref.v, both with the
    top module. Where the cut left outputs out or tied inputs to their source
    (dead, a wrapper module text), the reference is renamed like the cut and
    both designs are read under the wrapper."""
    wrapper = None
    if dead:
        reference_path = folder / "in" / "ref.v"
        text, count = re.subn(rf"^module {re.escape(module)}\(", f"module {module}__unit(",
                              reference_path.read_text(), count=1, flags=re.MULTILINE)
        if count != 1:
            return instance, label, None, 0.0, f"module {module} is not in {reference_path}"
        reference_path.write_text(text)
        wrapper = "live.v"
        (folder / "in" / wrapper).write_text(dead)
    problem = eqcheck_job.write_job(folder, module, args.clock, args.lib, args.threads,
                                    args.wall, hints=False, plain_controls=True,
                                    wrapper=wrapper)
    if problem:
        return instance, label, None, 0.0, problem
    with open(folder / "run.log", "w") as log:
        code = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=folder,
                              stdout=log, stderr=subprocess.STDOUT).returncode
    seconds = time.monotonic() - start
    print(f"{instance}: eqcheck exit {code} after {seconds:.0f} s", flush=True)
    return instance, label, code, seconds, last_message(folder / "run.log")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", type=Path, required=True, help="flat netlist")
    parser.add_argument("--hier", type=Path, required=True,
                        help="hierarchical netlist of the synthesis behind it")
    parser.add_argument("--file-list", type=Path, required=True, help="RTL file list")
    parser.add_argument("--top", required=True)
    parser.add_argument("--clock", required=True)
    parser.add_argument("--lib", type=Path, action="append", required=True)
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--unit", action="append", required=True,
                        metavar="INSTANCE=MODULE[#NAME=VALUE,..]",
                        help="a unit instance and its RTL module, with the parameters of its "
                             "reference where the module takes any")
    parser.add_argument("--folder", type=Path, required=True, help="working folder, emptied")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=3600, help="budget of each unit in seconds")
    args = parser.parse_args()
    try:
        units = [eq_units.parse_unit(text) for text in args.unit]
    except eq_units.CutError as error:
        parser.error(str(error))

    # eqcheck refuses paths through symbolic links and inputs in its working
    # folder, so each unit runs in a real folder with its inputs in in/.
    root = args.folder.resolve()
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)

    results = []
    try:
        library = eq_units.read_directions(args.lib)
        hierarchy = eq_units.read_netlist(args.hier)
        flat = eq_units.read_netlist(args.netlist).get(args.top)
        if flat is None:
            raise eq_units.CutError(f"{args.netlist} has no module {args.top}")
        eq_units.unit_modules(hierarchy, args.top, units)
        design = eq_units.FlatDesign(flat, library, [unit.instance for unit in units],
                                     eq_units.top_cells(hierarchy, args.top))
        unit_ports = {unit.instance: eq_units.port_map(hierarchy, unit.netlist_module, library)
                      for unit in units}
        top = eq_units.TopLevel(hierarchy, args.top, design, unit_ports)
    except eq_units.CutError as error:
        print(f"cannot read the netlists: {error}")
        print(f"0 passed, {len(units) + 2} failed")
        return 1
    print(f"{design.physical} cells without logic left out (taps, fill, decap)", flush=True)

    # A unit with parameters is cut from the module that synthesis wrote for
    # its instance, renamed as its RTL module, and proved against the
    # reference of that module with the unit's parameter values.
    cuts = {}
    for unit in units:
        instance, module, label = unit.instance, unit.module, unit.label()
        folder = root / instance
        (folder / "in").mkdir(parents=True)
        start = time.monotonic()
        try:
            cuts[instance] = eq_units.cut(design, instance, unit_ports[instance],
                                          top.expected(instance), top, module_name=module)
        except eq_units.CutError as error:
            results.append((instance, label, None, 0.0, f"not cut: {error}"))
            print(f"{instance}: not cut: {error}", flush=True)
            continue
        unit_cut = cuts[instance]
        if module != unit.netlist_module:
            print(f"{instance}: {unit.netlist_module} of the netlist, proved as {label}",
                  flush=True)
        print(f"{instance}: {unit_cut.summary()}", flush=True)
        text = unit_cut.text
        wrapper = None
        if unit_cut.dead or unit_cut.ties:
            text = text.replace(f"module {module}(", f"module {module}__unit(", 1)
            wrapper = eq_units.live_wrapper(unit_ports[instance].module, f"{module}__unit",
                                            unit_cut.dead, name=module, ties=unit_cut.ties)
        (folder / "in" / "net.v").write_text(text)
        if reference(folder, module, args, parameters=unit.parameters) != 0:
            result = (instance, label, None, 0.0, f"no reference, see {folder}/ref.log")
        else:
            result = prove(folder, instance, module, label, args, start, dead=wrapper)
        if unit_cut.dead:
            result = result[:4] + (f"{result[4]}; unread outputs whose logic the layout "
                                   f"removed, left out: {eq_units.compact(unit_cut.dead)}",)
        if unit_cut.ties:
            result = result[:4] + (f"{result[4]}; inputs given the value of their source "
                                   f"in the netlist, in both designs: "
                                   f"{eq_units.tie_text(unit_cut.ties)}",)
        results.append(result)

    # The top level of the hierarchical netlist, with the units as boxes that
    # are compared at their pins, against the RTL top with the same boxes.
    # Each box takes the name that the reference gives its instance, so that
    # a unit with parameters is boxed as the same set of values on both sides.
    folder = root / "top"
    (folder / "in").mkdir(parents=True)
    start = time.monotonic()
    match = re.search(rf"^module {re.escape(args.top)}\(.*?^endmodule", args.hier.read_text(),
                      re.MULTILINE | re.DOTALL)
    if match is None:
        results.append(("top", args.top, None, 0.0, f"no module {args.top} in {args.hier}"))
    else:
        (folder / "in" / "net.v").write_text(match.group(0) + "\n")
        boxes = list(dict.fromkeys(unit.module for unit in units))
        problem = None
        if reference(folder, args.top, args, boxes=boxes) != 0:
            problem = f"no reference, see {folder}/ref.log"
        else:
            problem = name_boxes(folder, units)
        if problem:
            results.append(("top", args.top, None, 0.0, problem))
        else:
            results.append(prove(folder, "top", args.top, args.top, args, start))

    # The units are proved alone, so what connects them is compared with the
    # hierarchical netlist: every top-level cell input and output port must
    # read the net that its source there drives, and every unit input the
    # net that the cut took for it.
    if len(cuts) == len(units):
        bits, problems = top.check(cuts)
        for problem in problems[:20]:
            print(f"  {problem}")
        moved = sum(len(unit_cut.moved) for unit_cut in cuts.values())
        message = f"{bits} connections compared, {len(problems)} wrong"
        if moved:
            message += f", {moved} unit pins read another input, as swaps of like pins"
        results.append(("connections", args.top, 0 if bits and not problems else 1, 0.0,
                        message))
    else:
        results.append(("connections", args.top, None, 0.0, "not compared, a unit was not cut"))

    print()
    width = max([12] + [len(result[0]) for result in results])
    module_width = max([14] + [len(result[1]) for result in results])
    print(f"{'Instance':<{width}} {'Module':<{module_width}} {'Exit':>4} {'Seconds':>8}  Result")
    for instance, module, code, seconds, message in results:
        shown = "-" if code is None else str(code)
        print(f"{instance:<{width}} {module:<{module_width}} {shown:>4} {seconds:8.0f}  {message}")
    (root / "summary.json").write_text(json.dumps(
        [{"instance": instance, "module": module, "exit": code, "seconds": round(seconds, 1),
          "message": message} for instance, module, code, seconds, message in results],
        indent=1) + "\n")
    passed = sum(1 for result in results if result[2] == 0)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
