#!/usr/bin/env python3
# ==============================================================================
# eq_units.py : unit netlists cut from a flat netlist for eqcheck
# ==============================================================================
"""Cuts each unit instance out of a flat netlist as a module of its own.

The units were kept with the ports of their text by gatesyn, which names their
cells INSTANCE.PATH in the flat netlist. The hierarchical netlist of the same
synthesis gives the port bit behind every pin at a unit border. Buffers,
inverters and ties that the layout added outside every unit are taken into the
unit where they lie between two of its cells, and dropped where they lie
between a port and the unit. Any other logic between units stops the cut.
"""

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+|\S")
COMMENT = re.compile(r"/\*.*?\*/|//[^\n]*|\(\*.*?\*\)", re.DOTALL)


class CutError(Exception):
    pass


# ------------------------------------------------------------------------------
# Liberty pins
# ------------------------------------------------------------------------------
class Library:
    """Pin directions of the cells, and which cells are plain buffers."""

    def __init__(self, paths):
        self.directions = defaultdict(dict)
        self.buffers = set()
        group = re.compile(r"^\s*(cell|pg_pin|pin|bus)\s*\(\s*\"?([^\")]+)\"?\s*\)\s*\{")
        attribute = re.compile(r"^\s*(direction|function)\s*:\s*\"?([^\";]+)\"?")
        functions = defaultdict(dict)
        for path in paths:
            opener = gzip.open if str(path).endswith(".gz") else open
            cell = None
            pin = None
            with opener(path, "rt", errors="replace") as text:
                for line in text:
                    match = group.match(line)
                    if match:
                        kind, name = match.groups()
                        if kind == "cell":
                            cell = name.strip()
                            pin = None
                        else:
                            pin = None if kind == "pg_pin" else name.strip().split("[")[0]
                        continue
                    match = attribute.match(line)
                    if match and cell and pin:
                        key, value = match.groups()
                        if key == "direction":
                            self.directions[cell].setdefault(pin, value.strip())
                        else:
                            functions[cell].setdefault(pin, value.replace(" ", ""))
        self.functions = functions
        for cell, pins in self.directions.items():
            inputs = [pin for pin, way in pins.items() if way == "input"]
            outputs = [pin for pin, way in pins.items() if way == "output"]
            if len(inputs) == 1 and len(outputs) == 1 and \
                    functions[cell].get(outputs[0], "").strip("()") == inputs[0]:
                self.buffers.add(cell)

    def get(self, cell, default=None):
        return self.directions.get(cell, default)


def read_directions(paths):
    return Library(paths)


# ------------------------------------------------------------------------------
# Structural Verilog
# ------------------------------------------------------------------------------
class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []                 # names in order
        self.direction = {}             # name -> input or output
        self.ranges = {}                # name -> (msb, lsb) or None
        self.cells = []                 # (type, name, [(pin, [bits])])
        self.assigns = []               # (left bits, right bits)

    def bits(self, name):
        bounds = self.ranges.get(name)
        if bounds is None:
            return [name]
        msb, lsb = bounds
        step = -1 if msb >= lsb else 1
        return [f"{name}[{index}]" for index in range(msb, lsb + step, step)]


def tokens(path):
    text = Path(path).read_text(errors="replace")
    text = COMMENT.sub(" ", text)
    for match in TOKEN.finditer(text):
        word = match.group(0)
        yield word[1:] if word.startswith("\\") else word


class Parser:
    def __init__(self, path):
        self.stream = tokens(path)
        self.ahead = next(self.stream, None)

    def take(self, expected=None):
        word = self.ahead
        if word is None:
            raise CutError("netlist ends early")
        if expected is not None and word != expected:
            raise CutError(f"expected '{expected}', found '{word}'")
        self.ahead = next(self.stream, None)
        return word

    def range(self):
        self.take("[")
        msb = int(self.take())
        self.take(":")
        lsb = int(self.take())
        self.take("]")
        return msb, lsb

    def modules(self):
        while self.ahead is not None:
            if self.take() == "module":
                yield self.module()

    def module(self):
        module = Module(self.take())
        while self.ahead != ";":
            word = self.take()
            if word not in "(),":
                module.ports.append(word)
        self.take(";")
        while True:
            word = self.take()
            if word == "endmodule":
                return module
            if word in ("input", "output", "inout", "wire"):
                bounds = self.range() if self.ahead == "[" else None
                while True:
                    name = self.take()
                    module.ranges[name] = bounds
                    if word != "wire":
                        module.direction[name] = word
                    if self.take() == ";":
                        break
            elif word == "assign":
                left = self.expression(module)
                self.take("=")
                right = self.expression(module)
                self.take(";")
                module.assigns.append((left, right))
            else:
                module.cells.append(self.instance(module, word))

    def instance(self, module, kind):
        if self.ahead == "#":
            self.take("#")
            depth = 0
            while True:
                word = self.take()
                depth += word == "("
                depth -= word == ")"
                if depth == 0:
                    break
        name = self.take()
        self.take("(")
        pins = []
        while self.ahead != ")":
            self.take(".")
            pin = self.take()
            self.take("(")
            bits = self.expression(module) if self.ahead != ")" else []
            self.take(")")
            pins.append((pin, bits))
            if self.ahead == ",":
                self.take(",")
        self.take(")")
        self.take(";")
        return kind, name, pins

    def expression(self, module):
        """Bits of an expression, most significant first."""
        word = self.take()
        if word == "{":
            bits = []
            while True:
                bits += self.expression(module)
                if self.take() == "}":
                    return bits
        if "'" in word:
            width, value = word.split("'")
            base = {"b": 2, "h": 16, "o": 8, "d": 10}[value[0].lower().lstrip("s")]
            digits = value[1:].replace("_", "")
            if re.search(r"[xXzZ?]", digits):
                raise CutError(f"unknown value {word} in the netlist")
            number = int(digits, base)
            count = int(width) if width else 32
            return [f"1'b{(number >> index) & 1}" for index in range(count - 1, -1, -1)]
        if self.ahead == "[":
            self.take("[")
            high = int(self.take())
            if self.ahead == ":":
                self.take(":")
                low = int(self.take())
                self.take("]")
                step = -1 if high >= low else 1
                return [f"{word}[{index}]" for index in range(high, low + step, step)]
            self.take("]")
            return [f"{word}[{high}]"]
        return module.bits(word)


def read_netlist(path):
    return {module.name: module for module in Parser(path).modules()}


# ------------------------------------------------------------------------------
# Nets
# ------------------------------------------------------------------------------
class Nets:
    """Union of net bits that assigns join."""

    def __init__(self):
        self.parent = {}

    def find(self, bit):
        root = bit
        while self.parent.get(root, root) != root:
            root = self.parent[root]
        while self.parent.get(bit, bit) != root:
            self.parent[bit], bit = root, self.parent[bit]
        return root

    def join(self, first, second):
        first, second = self.find(first), self.find(second)
        if first == second:
            return
        # A constant stands for the whole set.
        if second.startswith("1'b"):
            first, second = second, first
        self.parent[second] = first


def is_constant(bit):
    return bit.startswith("1'b")


# ------------------------------------------------------------------------------
# Port map of a unit from the hierarchical netlist
# ------------------------------------------------------------------------------
def flatten(modules, module, prefix, binding, nets, leaves):
    """Leaf cells of a module as (path, type, [(pin, [net])]), nets shared through ports."""
    def net(bit):
        if is_constant(bit):
            return bit
        return binding.get(bit, prefix + bit)

    for left, right in module.assigns:
        for target, source in zip(left, right):
            nets.join(net(target), net(source))
    for kind, name, pins in module.cells:
        if kind in modules:
            inner = modules[kind]
            inner_binding = {}
            for pin, bits in pins:
                inner_bits = inner.bits(pin)
                if len(inner_bits) != len(bits):
                    raise CutError(f"{prefix}{name}.{pin}: {len(bits)} bits for {len(inner_bits)}")
                for inner_bit, bit in zip(inner_bits, bits):
                    inner_binding[inner_bit] = net(bit)
            flatten(modules, inner, f"{prefix}{name}.", inner_binding, nets, leaves)
        else:
            leaves.append((prefix + name, kind, [(pin, [net(bit) for bit in bits])
                                                 for pin, bits in pins]))


def port_map(modules, module_name, directions):
    module = modules.get(module_name)
    if module is None:
        raise CutError(f"module {module_name} is not in the hierarchical netlist")
    nets = Nets()
    binding = {bit: f"port:{bit}" for port in module.ports for bit in module.bits(port)}
    leaves = []
    flatten(modules, module, "", binding, nets, leaves)

    # Pins by the net they share with a port bit
    readers = {}        # (cell, pin, index) -> port bit
    drivers = {}        # port bit -> (cell, pin, index), a constant or an input port bit
    root_port = {}
    for port in module.ports:
        for bit in module.bits(port):
            root_port.setdefault(nets.find(f"port:{bit}"), []).append(bit)
    for path, kind, pins in leaves:
        for pin, bits in pins:
            output = directions.get(kind, {}).get(pin) == "output"
            for index, bit in enumerate(reversed(bits)):
                root = nets.find(bit)
                for port_bit in root_port.get(root, []):
                    if module.direction[port_bit.split("[")[0]] == "input":
                        if not output:
                            readers[(path, pin, index)] = port_bit
                    elif output:
                        drivers[port_bit] = (path, pin, index)
    for root, port_bits in root_port.items():
        inputs = [bit for bit in port_bits if module.direction[bit.split("[")[0]] == "input"]
        for bit in port_bits:
            if module.direction[bit.split("[")[0]] != "output" or bit in drivers:
                continue
            if is_constant(root):
                drivers[bit] = root
            elif inputs:
                drivers[bit] = ("port", inputs[0])
            else:
                raise CutError(f"{module_name}: output {bit} has no driver")
    return module, readers, drivers


# ------------------------------------------------------------------------------
# Cut
# ------------------------------------------------------------------------------
class FlatDesign:
    """Cells, drivers and joined nets of the flat netlist."""

    def __init__(self, module, directions, stops):
        self.module = module
        self.directions = directions
        self.stops = tuple(stops)
        self.nets = Nets()
        for left, right in module.assigns:
            for target, source in zip(left, right):
                self.nets.join(target, source)
        self.cells = {}
        self.driver_of = {}
        for kind, name, pins in module.cells:
            self.cells[name] = (kind, pins)
            for pin, bits in pins:
                if directions.get(kind, {}).get(pin) == "output":
                    for bit in bits:
                        self.driver_of[self.nets.find(bit)] = (name, pin)

    def inputs_of(self, kind, pins):
        return [(pin, bits) for pin, bits in pins
                if self.directions.get(kind, {}).get(pin) != "output" and bits]

    def constant(self, net):
        """1'b0 or 1'b1 where the net is a constant or a tie cell drives it."""
        if is_constant(net):
            return net
        source = self.driver_of.get(net)
        if source is None:
            return None
        kind, pins = self.cells[source[0]]
        if self.inputs_of(kind, pins):
            return None
        value = self.directions.functions[kind].get(source[1], "").strip("()")
        return {"1": "1'b1", "0": "1'b0"}.get(value)

    def root(self, bit):
        """The net and cell behind bit through buffers outside the units.

        Inverters are not passed, so that no bit is taken with the wrong sense.
        """
        seen = set()
        bit = self.nets.find(bit)
        while True:
            if is_constant(bit) or bit in seen:
                return bit, None
            seen.add(bit)
            source = self.driver_of.get(bit)
            if source is None:
                return bit, None
            name, _ = source
            kind, pins = self.cells[name]
            if name.startswith(self.stops) or kind not in self.directions.buffers:
                return bit, name
            bit = self.nets.find(self.inputs_of(kind, pins)[0][1][0])


def cut(design, instance, module, readers, drivers):
    prefix = instance + "."
    nets = design.nets
    cells = design.cells
    driver_of = design.driver_of
    directions = design.directions
    inputs_of = design.inputs_of
    root = design.root

    unit = [name for name in cells if name.startswith(prefix)]
    if not unit:
        raise CutError(f"no cell of {instance} in the netlist")

    # Port bits known at each outside root. The pins of one port bit must all
    # read one net, through buffers, that the unit does not drive.
    port_at_root = {}
    roots_of_port = defaultdict(set)
    for name in unit:
        kind, pins = cells[name]
        relative = name[len(prefix):]
        for pin, bits in inputs_of(kind, pins):
            for index, bit in enumerate(reversed(bits)):
                port_bit = readers.get((relative, pin, index))
                if port_bit:
                    start, cell = root(bit)
                    if cell is not None and cell.startswith(prefix):
                        raise CutError(f"{name}.{pin} of input {port_bit} reads a net of "
                                       f"{instance} itself")
                    roots_of_port[port_bit].add(start)
                    port_at_root.setdefault(start, port_bit)
    for port_bit, starts in roots_of_port.items():
        if len(starts) > 1:
            raise CutError(f"the pins of input {port_bit} of {instance} read "
                           f"{len(starts)} different nets")

    added = {}
    renamed = {}

    def local(bit):
        if is_constant(bit):
            return bit
        bit = nets.find(bit)
        if bit not in renamed:
            renamed[bit] = f"n{len(renamed)}"
        return renamed[bit]

    def source_for(bit, where):
        """The expression that a pin of the unit reads in place of bit."""
        bit = nets.find(bit)
        if is_constant(bit):
            return bit
        source = driver_of.get(bit)
        if source and source[0].startswith(prefix):
            return local(bit)
        start, cell = root(bit)
        if start in port_at_root:
            return port_at_root[start]
        if cell is None and not is_constant(start):
            raise CutError(f"{where} reads {bit}, which nothing in {instance} drives")
        if is_constant(start):
            return start
        if cell.startswith(prefix) or not inputs_of(*cells[cell]):
            # Buffers, inverters and ties between two cells of the unit
            walk = bit
            while True:
                walk = nets.find(walk)
                name = driver_of[walk][0]
                if name.startswith(prefix) or name in added:
                    break
                kind, pins = cells[name]
                added[name] = None
                feeds = inputs_of(kind, pins)
                if not feeds:
                    break
                walk = feeds[0][1][0]
            return local(bit)
        raise CutError(f"{where} reads {bit}, driven by {cell} ({cells[cell][0]}) outside "
                       f"{instance}")

    lines = []
    body = []

    # Cells of the unit keep their names inside it, so that macros and
    # registers pair by name with the reference.
    def write_cell(name, kind, pins, map_inputs):
        connections = []
        for pin, bits in pins:
            output = directions.get(kind, {}).get(pin) == "output"
            if output:
                expression = [local(bit) for bit in bits]
            else:
                expression = []
                for index, bit in zip(range(len(bits) - 1, -1, -1), bits):
                    port_bit = map_inputs(name, pin, index)
                    expression.append(port_bit or source_for(bit, f"{name}.{pin}"))
            text = expression[0] if len(expression) == 1 else "{" + ", ".join(expression) + "}"
            connections.append(f"    .{pin}({text})")
        shown = name[len(prefix):] if name.startswith(prefix) else f"{instance}_added.{name}"
        body.append(f"  {kind} \\{shown} (\n" + ",\n".join(connections) + "\n  );")

    for name in unit:
        kind, pins = cells[name]
        relative = name[len(prefix):]
        write_cell(name, kind, pins,
                   lambda _name, pin, index, relative=relative: readers.get((relative, pin, index)))
    done = set()
    while len(done) < len(added):
        for name in list(added):
            if name in done:
                continue
            done.add(name)
            kind, pins = cells[name]
            write_cell(name, kind, pins, lambda *_: None)

    # Outputs
    outputs = {}
    for port in module.ports:
        if module.direction[port] != "output":
            continue
        for bit in module.bits(port):
            source = drivers[bit]
            outputs[bit] = source
            if isinstance(source, str):
                body.append(f"  assign {bit} = {source};")
            elif source[0] == "port":
                body.append(f"  assign {bit} = {source[1]};")
            else:
                path, pin, index = source
                name = prefix + path
                if name not in cells:
                    raise CutError(f"output {bit} of {instance}: its driver {name} is gone")
                kind, pins = cells[name]
                bits = dict(pins).get(pin)
                if not bits:
                    raise CutError(f"output {bit} of {instance}: {name}.{pin} is not connected")
                outputs[bit] = nets.find(bits[len(bits) - 1 - index])
                body.append(f"  assign {bit} = {local(bits[len(bits) - 1 - index])};")

    lines.append(f"module {module.name}({', '.join(module.ports)});")
    for port in module.ports:
        bounds = module.ranges.get(port)
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  {module.direction[port]}{width} {port};")
    for name in renamed.values():
        lines.append(f"  wire {name};")
    lines += body
    lines.append("endmodule")
    roots = {port_bit: next(iter(starts)) for port_bit, starts in roots_of_port.items()}
    return Cut("\n".join(lines) + "\n", len(unit), len(added), roots, outputs)


class Cut:
    def __init__(self, text, cells, added, roots, outputs):
        self.text = text
        self.cells = cells
        self.added = added
        self.roots = roots          # input port bit -> net read outside the unit
        self.outputs = outputs      # output port bit -> net, constant or ("port", input bit)


# ------------------------------------------------------------------------------
# Connections between the units
# ------------------------------------------------------------------------------
def check_top(hierarchy, top, design, cuts):
    """Compares what drives each unit input, top-level cell and output port in
    the flat netlist with the hierarchical netlist. Returns (bits, problems)."""
    module = hierarchy.get(top)
    if module is None:
        return 0, [f"module {top} is not in the hierarchical netlist"]
    nets = Nets()
    for left, right in module.assigns:
        for target, source in zip(left, right):
            nets.join(target, source)
    library = design.directions
    driver = {}
    readers = []                    # (what, expected top bit, actual flat net)
    for port in module.ports:
        if module.direction[port] == "input":
            for bit in module.bits(port):
                driver[nets.find(bit)] = ("port", bit)
    for kind, name, pins in module.cells:
        if name in cuts:
            unit_module = hierarchy[kind]
            for pin, bits in pins:
                for port_bit, bit in zip(unit_module.bits(pin), bits):
                    if unit_module.direction[pin] == "output":
                        driver[nets.find(bit)] = ("unit", name, port_bit)
                    elif port_bit in cuts[name].roots:
                        readers.append((f"{name}.{port_bit}", bit, cuts[name].roots[port_bit]))
            continue
        flat_cell = design.cells.get(name)
        for pin, bits in pins:
            for index, bit in enumerate(reversed(bits)):
                if library.get(kind, {}).get(pin) == "output":
                    driver[nets.find(bit)] = ("cell", name, pin, index)
                elif flat_cell is not None:
                    flat_bits = dict(flat_cell[1]).get(pin, [])
                    actual = design.root(flat_bits[len(flat_bits) - 1 - index])[0] \
                        if index < len(flat_bits) else None
                    readers.append((f"{name}.{pin}", bit, actual))
    for port in module.ports:
        if module.direction[port] == "output":
            for bit in module.bits(port):
                readers.append((f"output {bit}", bit, design.root(bit)[0]))

    problems = []

    def expected(bit, depth=0):
        bit = nets.find(bit)
        if is_constant(bit) or depth > 64:
            return bit
        source = driver.get(bit)
        if source is None:
            return None
        if source[0] == "port":
            return design.nets.find(source[1])
        if source[0] == "unit":
            _, instance, port_bit = source
            net = cuts[instance].outputs[port_bit]
            if isinstance(net, tuple):
                for what, top_bit, _ in readers:
                    if what == f"{instance}.{net[1]}":
                        return expected(top_bit, depth + 1)
                return None
            return net
        _, name, pin, index = source
        kind = next(cell[0] for cell in module.cells if cell[1] == name)
        if kind in library.buffers:
            feed = [bits for pin_name, bits in dict(
                next(cell[2] for cell in module.cells if cell[1] == name)).items()
                if library.get(kind, {}).get(pin_name) != "output"]
            return expected(feed[0][0], depth + 1)
        flat_cell = design.cells.get(name)
        if flat_cell is None:
            problems.append(f"top-level cell {name} is gone")
            return None
        if library.functions[flat_cell[0]].get(pin) != library.functions[kind].get(pin):
            problems.append(f"top-level cell {name} is {flat_cell[0]}, not like {kind}")
        flat_bits = dict(flat_cell[1]).get(pin, [])
        return design.nets.find(flat_bits[len(flat_bits) - 1 - index])

    for what, bit, actual in readers:
        want = expected(bit)
        if want is not None and is_constant(want) and actual is not None:
            actual = design.constant(actual) or actual
        if want is None or want != actual:
            problems.append(f"{what} reads {actual}, not {want}")
    return len(readers), problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--flat", type=Path, required=True, help="flat netlist")
    parser.add_argument("--hier", type=Path, required=True,
                        help="hierarchical netlist of the same synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", type=Path, action="append", required=True)
    parser.add_argument("--unit", action="append", required=True, metavar="INSTANCE=MODULE")
    parser.add_argument("--out", type=Path, required=True, help="folder of INSTANCE.v")
    args = parser.parse_args()

    try:
        directions = read_directions(args.lib)
        hierarchy = read_netlist(args.hier)
        flat_modules = read_netlist(args.flat)
        if args.top not in flat_modules:
            raise CutError(f"{args.flat} has no module {args.top}")
        units = [unit.split("=", 1) for unit in args.unit]
        design = FlatDesign(flat_modules[args.top], directions,
                            [instance + "." for instance, _ in units])
        args.out.mkdir(parents=True, exist_ok=True)
        cuts = {}
        for instance, module_name in units:
            module, readers, drivers = port_map(hierarchy, module_name, directions)
            cuts[instance] = cut(design, instance, module, readers, drivers)
            (args.out / f"{instance}.v").write_text(cuts[instance].text)
            print(f"{instance}: {cuts[instance].cells} cells, {cuts[instance].added} added "
                  "from outside")
        bits, problems = check_top(hierarchy, args.top, design, cuts)
        for problem in problems:
            print(f"  {problem}")
        print(f"connections: {bits} checked, {len(problems)} wrong")
        if problems:
            return 1
    except CutError as error:
        print(f"eq_units.py: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
