#!/usr/bin/env python3
# ==============================================================================
# eq_units.py : unit netlists cut from a flat netlist for eqcheck
# ==============================================================================
"""Cuts each unit instance out of a flat netlist as a module of its own.

The units were kept with the ports of their text by gatesyn, which names their
cells INSTANCE.PATH in the flat netlist. The hierarchical netlist of the same
synthesis gives the port bit behind every pin at a unit border and the source
of each unit input at the top. Nets are compared through buffers and
inverters, with the inverters counted, and a pin of the unit reads an input
port where its net is in this sense the net of the port's source. Cells that
the layout added are taken into the unit where they lie between its cells, or
between such a net and its cells, except buffers on the way from a source,
which are passed over so that the clock and reset trees are in no unit.
Inputs whose source is a constant or the net of another input of the unit
are listed as ties, which the proof gives both designs.
"""

import argparse
import gzip
import re
import sys
from collections import defaultdict
from pathlib import Path

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d*'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_?]+|\d+|\S")
COMMENT = re.compile(r"/\*.*?\*/|//[^\n]*|\(\*.*?\*\)", re.DOTALL)
FUNCTION_NAME = re.compile(r"[A-Za-z_][A-Za-z0-9_]*")


class CutError(Exception):
    pass


# ------------------------------------------------------------------------------
# Liberty pins
# ------------------------------------------------------------------------------
class Library:
    """Pin directions and functions of the cells, and their kinds."""

    def __init__(self, paths):
        self.directions = defaultdict(dict)
        self.buffers = set()
        self.inverters = set()
        self.ties = {}                  # cell -> 1'b0 or 1'b1
        self.logic = set()              # one output, a function of the inputs alone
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
            if len(outputs) != 1:
                continue
            function = functions[cell].get(outputs[0], "")
            bare = function.replace("(", "").replace(")", "")
            if not inputs and bare in ("0", "1"):
                self.ties[cell] = f"1'b{bare}"
            elif len(inputs) == 1 and bare == inputs[0]:
                self.buffers.add(cell)
            elif len(inputs) == 1 and bare == "!" + inputs[0]:
                self.inverters.add(cell)
            if function and set(FUNCTION_NAME.findall(function)) <= set(inputs):
                self.logic.add(cell)

    def get(self, cell, default=None):
        return self.directions.get(cell, default)

    def output(self, cell, pin):
        return self.directions.get(cell, {}).get(pin) == "output"

    def symmetric(self, cell, first, second):
        """True where swapping the two input pins changes no output of the cell."""
        inputs = sorted(pin for pin, way in self.directions.get(cell, {}).items()
                        if way == "input")
        outputs = [pin for pin, way in self.directions.get(cell, {}).items()
                   if way == "output"]
        if first not in inputs or second not in inputs or cell not in self.logic or \
                len(inputs) > 12:
            return False
        for pin in outputs:
            text = self.functions[cell].get(pin, "")
            if re.search(r"[^A-Za-z0-9_!*+^()\s]", text):
                return False
            code = compile(text.replace("!", "~").replace("*", "&").replace("+", "|"),
                           "<function>", "eval")
            for row in range(1 << len(inputs)):
                values = {name: (row >> place) & 1 for place, name in enumerate(inputs)}
                swapped = dict(values, **{first: values[second], second: values[first]})
                if (eval(code, {}, values) & 1) != (eval(code, {}, swapped) & 1):
                    return False
        return True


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


class UnitPorts:
    """Ports of a unit module and the pins behind them in the hierarchical netlist."""

    def __init__(self, module, readers, drivers):
        self.module = module
        self.readers = readers      # (path, pin, index) -> (input port bit, inversions)
        self.drivers = drivers      # output port bit -> candidates, nearest first

    def bits(self, direction):
        return [bit for port in self.module.ports if self.module.direction[port] == direction
                for bit in self.module.bits(port)]


def port_map(modules, module_name, library):
    """Input port bit behind each pin, through the unit's buffers and inverters
    with their count, and the drivers
    of each output port bit: the cell pin, then those behind it through buffers,
    a constant or ("port", input bit). The layout may remove a buffer of the
    synthesis, so that a pin then reads the net in front of it."""
    module = modules.get(module_name)
    if module is None:
        raise CutError(f"module {module_name} is not in the hierarchical netlist")
    nets = Nets()
    binding = {bit: f"port:{bit}" for port in module.ports for bit in module.bits(port)}
    leaves = []
    flatten(modules, module, "", binding, nets, leaves)

    def is_input(bit):
        return module.direction[bit.split("[")[0]] == "input"

    root_port = defaultdict(list)
    for port in module.ports:
        for bit in module.bits(port):
            root_port[nets.find(f"port:{bit}")].append(bit)
    driven = {}
    for path, kind, pins in leaves:
        for pin, bits in pins:
            if library.output(kind, pin):
                for index, bit in enumerate(reversed(bits)):
                    driven[nets.find(bit)] = (path, kind, pin, index, pins)

    def feed(kind, pins):
        return nets.find(next(bits[0] for pin, bits in pins
                              if not library.output(kind, pin) and bits))

    def input_behind(root):
        parity = 0
        for _ in range(1024):
            inputs = [bit for bit in root_port.get(root, []) if is_input(bit)]
            if inputs:
                return inputs[0], parity
            source = driven.get(root)
            if source is None or (source[1] not in library.buffers and
                                  source[1] not in library.inverters):
                return None
            parity ^= source[1] in library.inverters
            root = feed(source[1], source[4])
        return None

    readers = {}
    for path, kind, pins in leaves:
        for pin, bits in pins:
            if library.output(kind, pin):
                continue
            for index, bit in enumerate(reversed(bits)):
                behind = input_behind(nets.find(bit))
                if behind:
                    readers[(path, pin, index)] = behind

    drivers = {}
    for bit in [bit for port in module.ports if module.direction[port] == "output"
                for bit in module.bits(port)]:
        root = nets.find(f"port:{bit}")
        candidates = []
        parity = 0
        for _ in range(1024):
            if is_constant(root):
                candidates.append(("const", invert((root, 0), parity)[0]))
                break
            inputs = [other for other in root_port.get(root, []) if is_input(other)]
            if inputs:
                candidates.append(("port", inputs[0], parity))
                break
            source = driven.get(root)
            if source is None:
                break
            path, kind, pin, index, pins = source
            candidates.append(("cell", path, pin, index, parity))
            if kind not in library.buffers and kind not in library.inverters:
                break
            parity ^= kind in library.inverters
            root = feed(kind, pins)
        if not candidates:
            raise CutError(f"{module_name}: output {bit} has no driver")
        drivers[bit] = candidates
    return UnitPorts(module, readers, drivers)


# ------------------------------------------------------------------------------
# Flat netlist
# ------------------------------------------------------------------------------
class FlatDesign:
    """Cells, drivers and joined nets of the flat netlist, and whose each cell is.

    A cell belongs to a unit by its name, to the top level where the
    hierarchical netlist has it there, and to the layout otherwise. Cells that
    no library describes and that connect to nothing (taps, fill, decap) are
    left out."""

    def __init__(self, module, library, units, top_cells=()):
        self.module = module
        self.library = library
        self.units = set(units)
        self.top_cells = set(top_cells)
        self.nets = Nets()
        for left, right in module.assigns:
            for target, source in zip(left, right):
                self.nets.join(target, source)
        self.cells = {}
        self.driver_of = {}
        self.physical = 0
        for kind, name, pins in module.cells:
            if kind not in library.directions:
                if any(bits for _, bits in pins):
                    raise CutError(f"cell {name} is a {kind}, which no library describes")
                self.physical += 1
                continue
            self.cells[name] = (kind, pins)
            for pin, bits in pins:
                if library.output(kind, pin):
                    for index, bit in enumerate(reversed(bits)):
                        self.driver_of[self.nets.find(bit)] = (name, pin, index)
        self.canons = {}
        self.twins = {}

    def unit_of(self, name):
        """The unit whose instance name and a dot begin name. An instance of a
        generate loop holds dots itself (g_beam[3].u_hist)."""
        position = name.find(".")
        while position > 0:
            if name[:position] in self.units:
                return name[:position]
            position = name.find(".", position + 1)
        return None

    def origin(self, name):
        if self.unit_of(name):
            return "unit"
        return "top" if name in self.top_cells else "layout"

    def inputs_of(self, kind, pins):
        return [(pin, bits) for pin, bits in pins if not self.library.output(kind, pin) and bits]

    def feed(self, kind, pins):
        return self.nets.find(self.inputs_of(kind, pins)[0][1][0])

    def canon(self, bit):
        """The net behind bit through buffers, or the constant of a tie.

        A cell that the layout added and that repeats a cell of the synthesis,
        with the same function of the same nets, stands for that cell's net."""
        bit = self.nets.find(bit)
        walked = []
        seen = set()
        while True:
            if is_constant(bit):
                break
            if bit in self.canons:
                bit = self.canons[bit]
                break
            if bit in seen:
                raise CutError(f"net {bit} is in a loop of buffers")
            seen.add(bit)
            source = self.driver_of.get(bit)
            if source is None:
                break
            kind, pins = self.cells[source[0]]
            if kind in self.library.ties:
                walked.append(bit)
                bit = self.library.ties[kind]
                break
            if kind in self.library.buffers:
                walked.append(bit)
                bit = self.feed(kind, pins)
                continue
            twin = self.twin(source)
            if twin is None:
                break
            walked.append(bit)
            bit = twin
        for net in walked:
            self.canons[net] = bit
        return bit

    def signature(self, kind, pins):
        return tuple(sorted((pin, self.canon(bits[0])) for pin, bits in self.inputs_of(kind, pins)))

    def twin(self, source):
        """The output net of the synthesized cell that a layout cell repeats, or None."""
        name, pin, _ = source
        kind, pins = self.cells[name]
        library = self.library
        if self.origin(name) != "layout" or kind not in library.logic or \
                kind in library.inverters:
            return None
        function = library.functions[kind][pin]
        if function not in self.twins:
            self.twins[function] = None
            table = {}
            for other, (other_kind, other_pins) in self.cells.items():
                if self.origin(other) == "layout" or other_kind not in library.logic:
                    continue
                for other_pin, bits in other_pins:
                    if library.output(other_kind, other_pin) and bits and \
                            library.functions[other_kind].get(other_pin) == function:
                        table.setdefault(self.signature(other_kind, other_pins),
                                         self.nets.find(bits[0]))
            self.twins[function] = table
        table = self.twins[function]
        return None if table is None else table.get(self.signature(kind, pins))

    def trace(self, bit):
        """(net, inversions) behind bit through buffers and inverters."""
        parity = 0
        bit = self.canon(bit)
        seen = set()
        while not is_constant(bit) and bit not in seen:
            seen.add(bit)
            source = self.driver_of.get(bit)
            if source is None:
                break
            kind, pins = self.cells[source[0]]
            if kind not in self.library.inverters:
                break
            parity ^= 1
            bit = self.canon(self.feed(kind, pins))
        if is_constant(bit) and parity:
            return ("1'b1" if bit == "1'b0" else "1'b0"), 0
        return bit, parity

    def chain(self, bit):
        """[(net, inversions)] from bit back through buffers and inverters."""
        bit = self.nets.find(bit)
        walked = [(bit, 0)]
        seen = {bit}
        while True:
            source = self.driver_of.get(bit)
            if source is None:
                return walked
            kind, pins = self.cells[source[0]]
            if kind not in self.library.buffers and kind not in self.library.inverters:
                return walked
            parity = walked[-1][1] ^ (kind in self.library.inverters)
            bit = self.feed(kind, pins)
            if bit in seen:
                return walked
            seen.add(bit)
            walked.append((bit, parity))


def output_net(design, instance, candidates):
    """What drives a unit output in the flat netlist: ("net", net, inversions),
    ("port", input bit, inversions) or ("const", value).

    The value is taken from the cell behind the unit's buffers and inverters,
    because the layout may rebuild such a chain across the border, even with
    an inverter of another unit in it. Of the chain's nets that the layout
    kept, the nearest that still carries the value is given."""
    last = candidates[-1]
    if last[0] != "cell":
        return last
    nets = []
    for _, path, pin, index, parity in candidates:
        cell = design.cells.get(f"{instance}.{path}")
        bits = dict(cell[1]).get(pin, []) if cell else []
        if index < len(bits):
            nets.append((design.nets.find(bits[len(bits) - 1 - index]), parity))
        elif (path, pin, index, parity) == last[1:]:
            raise CutError(f"no driver of this output of {instance} is left in the netlist")
    value = invert(design.trace(nets[-1][0]), nets[-1][1])
    for net, parity in nets:
        if invert(design.trace(net), parity) == value:
            return "net", net, parity
    return "net", nets[-1][0], nets[-1][1]


# ------------------------------------------------------------------------------
# Top level
# ------------------------------------------------------------------------------
class TopLevel:
    """Where each net of the top module of the hierarchical netlist lies in the
    flat netlist: the net of an input port, of a unit output or of a cell of
    the top level, passed through the buffers that the layout removed."""

    def __init__(self, hierarchy, top, design, units):
        module = hierarchy.get(top)
        if module is None:
            raise CutError(f"module {top} is not in the hierarchical netlist")
        self.module = module
        self.design = design
        self.units = units
        self.nets = Nets()
        for left, right in module.assigns:
            for target, source in zip(left, right):
                self.nets.join(target, source)
        self.source = {}
        self.readers = None         # (instance, input port bit) -> flat pins
        self.pins = {}              # instance -> {port bit: top-level bit}
        self.cells = {}             # top-level cell -> (type, pins)
        library = design.library
        for port in module.ports:
            if module.direction[port] == "input":
                for bit in module.bits(port):
                    self.source[self.nets.find(bit)] = ("port", bit)
        for kind, name, pins in module.cells:
            if name in units:
                unit_module = units[name].module
                connected = {}
                for pin, bits in pins:
                    port_bits = unit_module.bits(pin)
                    if len(port_bits) != len(bits):
                        raise CutError(f"{name}.{pin}: {len(bits)} bits for {len(port_bits)}")
                    for port_bit, bit in zip(port_bits, bits):
                        connected[port_bit] = bit
                        if unit_module.direction[pin] == "output":
                            self.source[self.nets.find(bit)] = ("unit", name, port_bit)
                self.pins[name] = connected
            elif kind in hierarchy:
                raise CutError(f"{name} of {top} is a {kind}, which is not a unit")
            else:
                self.cells[name] = (kind, pins)
                for pin, bits in pins:
                    if library.output(kind, pin):
                        for index, bit in enumerate(reversed(bits)):
                            self.source[self.nets.find(bit)] = ("cell", name, pin, index)

    def flat(self, bit, depth=0):
        """(net, inversions) in the flat netlist for a top-level bit, traced
        through buffers and inverters in both netlists. Buffers and inverters
        of the top level are followed in the hierarchical netlist alone,
        because the layout may merge, reorder or rebuild them."""
        design = self.design
        library = design.library
        parity = 0
        root = self.nets.find(bit)
        for _ in range(1024):
            if is_constant(root):
                return design.trace(root) if not parity else \
                    (("1'b1" if root == "1'b0" else "1'b0"), 0)
            source = self.source.get(root)
            if source is None:
                raise CutError(f"{bit} of the top level has no driver")
            if source[0] != "cell":
                break
            kind, pins = self.cells[source[1]]
            if kind not in library.buffers and kind not in library.inverters:
                break
            parity ^= kind in library.inverters
            root = self.nets.find(next(bits[0] for pin, bits in pins
                                       if not library.output(kind, pin) and bits))
        else:
            raise CutError(f"{bit} of the top level is in a loop")
        if source[0] == "port":
            net = design.nets.find(source[1])
        elif source[0] == "unit":
            _, instance, port_bit = source
            try:
                driver = output_net(design, instance, self.units[instance].drivers[port_bit])
            except CutError:
                # The layout removed or rebuilt its logic: it is what its
                # readers read, or nothing reads it and no pin can take it.
                value = self.removed_output(instance, port_bit)
                return invert(value or (removed(instance, port_bit), 0), parity)
            if driver[0] == "const":
                return invert((driver[1], 0), parity)
            parity ^= driver[2]
            if driver[0] == "port":
                if depth > 64:
                    raise CutError(f"{bit} of the top level is in a loop")
                return invert(self.flat(self.pins[instance][driver[1]], depth + 1), parity)
            net = driver[1]
        else:
            _, name, pin, index = source
            kind, _ = self.cells[name]
            flat_cell = design.cells.get(name)
            if flat_cell is None:
                raise CutError(f"top-level cell {name} ({kind}) is gone")
            if library.functions[flat_cell[0]].get(pin) != library.functions[kind].get(pin):
                raise CutError(f"top-level cell {name} is {flat_cell[0]}, not like {kind}")
            bits = dict(flat_cell[1]).get(pin, [])
            if index >= len(bits):
                raise CutError(f"top-level cell {name} has nothing on {pin}")
            net = bits[len(bits) - 1 - index]
        return invert(design.trace(net), parity)

    def removed_output(self, instance, port_bit):
        """(net, inversions) that every reader of a unit output reads in the
        flat netlist where the layout removed or rebuilt the cell behind it, or
        None where nothing reads it."""
        design = self.design
        if self.readers is None:
            self.readers = defaultdict(list)
            for other, ports in self.units.items():
                for (path, pin, index), (bit, parity) in ports.readers.items():
                    self.readers[(other, bit)].append((f"{other}.{path}", pin, index, parity))
        root = self.nets.find(self.pins[instance][port_bit])
        read = set()
        for port in self.module.ports:
            if self.module.direction[port] == "output":
                read |= {design.trace(bit) for bit in self.module.bits(port)
                         if self.nets.find(bit) == root}
        for name, (kind, pins) in self.cells.items():
            for pin, bits in pins:
                if not design.library.output(kind, pin) and \
                        any(self.nets.find(bit) == root for bit in bits):
                    raise CutError(f"the layout removed the logic of output {port_bit} of "
                                   f"{instance}, which top-level cell {name} reads")
        for other, connected in self.pins.items():
            for bit, top_bit in connected.items():
                if self.nets.find(top_bit) != root or \
                        self.units[other].module.direction[bit.split("[")[0]] != "input":
                    continue
                for name, pin, index, parity in self.readers[(other, bit)]:
                    cell = design.cells.get(name)
                    bits = dict(cell[1]).get(pin, []) if cell else []
                    if index < len(bits):
                        read.add(invert(design.trace(bits[len(bits) - 1 - index]), parity))
        if not read:
            return None
        if len(read) == 1:
            return next(iter(read))
        raise CutError(f"the layout removed the logic of output {port_bit} of {instance}, "
                       f"whose readers read {len(read)} different nets")

    def expected(self, instance):
        """(net, inversions) behind each input port bit of a unit."""
        ports = self.units[instance]
        connected = self.pins.get(instance)
        if connected is None:
            raise CutError(f"{instance} is not an instance of the top level")
        return {bit: self.flat(connected[bit]) for bit in ports.bits("input")}

    def check(self, cuts):
        """Compares what each top-level cell input and output port reads in the
        flat netlist with the hierarchical netlist, through buffers and
        inverters, and the nets that each cut took for its inputs. Buffers and
        inverters of the top level are checked through what reads them.
        Returns (connections compared, problems)."""
        design = self.design
        library = design.library
        problems = []
        compared = 0

        def compare(what, top_bit, flat_bit):
            try:
                want = self.flat(top_bit)
            except CutError as error:
                problems.append(f"{what}: {error}")
                return
            actual = design.trace(flat_bit)
            if actual == want:
                return
            if actual[0] == want[0]:
                problems.append(f"{what} reads the complement of {want[0]}")
            else:
                problems.append(f"{what} reads {actual[0]}, not {want[0]}")

        for name, (kind, pins) in self.cells.items():
            if kind in library.buffers or kind in library.inverters:
                continue
            flat_cell = design.cells.get(name)
            if flat_cell is None:
                problems.append(f"top-level cell {name} ({kind}) is gone")
                continue
            flat_pins = dict(flat_cell[1])
            for pin, bits in pins:
                if library.output(kind, pin):
                    if library.functions[flat_cell[0]].get(pin) != \
                            library.functions[kind].get(pin):
                        problems.append(f"top-level cell {name} is {flat_cell[0]}, not like {kind}")
                    continue
                flat_bits = flat_pins.get(pin, [])
                for index, bit in enumerate(reversed(bits)):
                    compared += 1
                    if index >= len(flat_bits):
                        problems.append(f"{name}.{pin} is not connected")
                        continue
                    compare(f"{name}.{pin}", bit, flat_bits[len(flat_bits) - 1 - index])
        for port in self.module.ports:
            if self.module.direction[port] == "output":
                for bit in self.module.bits(port):
                    compared += 1
                    compare(f"output {bit}", bit, bit)
        for instance, unit_cut in cuts.items():
            try:
                expected = self.expected(instance)
            except CutError as error:
                problems.append(f"{instance}: {error}")
                continue
            for port_bit, nets in unit_cut.roots.items():
                compared += 1
                if nets != {expected[port_bit]}:
                    problems.append(f"{instance}.{port_bit} reads {sorted(nets)}, "
                                    f"not {expected[port_bit]}")
            problems += swaps(library, unit_cut.moved)
        return compared, problems


def swaps(library, moved):
    """Problems with the pins of a unit that read another input than in the
    synthesized netlist. The layout may swap pins of like role, so each such
    cell must read the same inputs as before on pins that the function of the
    cell does not tell apart."""
    problems = []
    by_cell = defaultdict(list)
    for name, kind, pin, wanted, read in moved:
        by_cell[(name, kind)].append((pin, wanted, read))
    for (name, kind), pins in by_cell.items():
        wanted = sorted(entry[1] for entry in pins)
        read = sorted(entry[2] for entry in pins)
        alike = all(library.symmetric(kind, first[0], second[0])
                    for first in pins for second in pins if first[1] != second[1])
        if wanted != read or not alike:
            problems += [f"{name}.{pin} reads input {got}, not {want}"
                         for pin, want, got in pins]
    return problems


def removed(instance, port_bit):
    return f"<{instance}.{port_bit}, removed by the layout>"


def invert(traced, parity):
    net, inversions = traced
    if not parity:
        return traced
    if is_constant(net):
        return ("1'b1" if net == "1'b0" else "1'b0"), 0
    return net, inversions ^ 1


# ------------------------------------------------------------------------------
# Cut
# ------------------------------------------------------------------------------
class Cut:
    def __init__(self, text, cells, added, kinds, roots, moved, inversions, dead, rebuilt,
                 ties=None):
        self.text = text
        self.cells = cells
        self.added = added
        self.kinds = kinds          # buffers, inverters and other cells taken in
        self.roots = roots          # input port bit -> flat nets taken for it
        self.moved = moved          # (cell, type, pin, input in synthesis, input read)
        self.inversions = inversions
        self.dead = dead            # outputs whose logic the layout removed
        self.rebuilt = rebuilt      # the same, read as their readers read them
        self.ties = ties or {}      # input bit -> (input bit, inversion) or (constant, 0)

    def summary(self):
        buffers, inverters, others = self.kinds
        text = (f"{self.cells} cells, {self.added} taken in from the layout ({buffers} buffers, "
                f"{inverters} inverters, {others} other), {self.inversions} inversions written "
                f"in, {len(self.moved)} pins on another input")
        if self.rebuilt:
            text += (f", {len(self.rebuilt)} outputs taken from their readers "
                     f"({compact(self.rebuilt)})")
        if self.dead:
            text += f", {len(self.dead)} unread outputs left out ({compact(self.dead)})"
        if self.ties:
            text += f", {len(self.ties)} inputs tied to their source ({tie_text(self.ties)})"
        return text


def tie_text(ties):
    """Tied inputs as runs: those given a constant, then those given another
    input of the same source, grouped by that input."""
    parts = []
    for value in ("1'b0", "1'b1"):
        bits = [bit for bit, (source, _) in ties.items() if source == value]
        if bits:
            parts.append(f"{compact(bits)} = {value}")
    by_source = defaultdict(list)
    for bit, (source, inversion) in ties.items():
        if not is_constant(source):
            by_source[(source, inversion)].append(bit)
    for (source, inversion), bits in by_source.items():
        parts.append(f"{compact(bits)} = {'~' if inversion else ''}{source}")
    return "; ".join(parts)


def input_ties(bits, expected):
    """Inputs that the flat netlist gives one value: an input whose source is a
    constant is tied to it, and an input whose source is the net of an earlier
    input, through inverters, is tied to that input with the inversions
    between. Returns {input bit: (input bit or constant, inversion)}."""
    ties = {}
    first = {}
    for bit in bits:
        net, parity = expected[bit]
        if is_constant(net):
            ties[bit] = (net, 0)
        elif net in first:
            source, source_parity = first[net]
            ties[bit] = (source, parity ^ source_parity)
        else:
            first[net] = (bit, parity)
    return ties


def compact(bits):
    """Port bits written as runs, such as a[7:4], b."""
    runs = []
    for bit in bits:
        name, _, index = bit.partition("[")
        number = int(index[:-1]) if index else None
        if runs and runs[-1][0] == name and number is not None and \
                runs[-1][2] is not None and number == runs[-1][2] - 1:
            runs[-1][2] = number
        else:
            runs.append([name, number, number])
    return ", ".join(name if first is None else f"{name}[{first}]" if first == last
                     else f"{name}[{first}:{last}]" for name, first, last in runs)


def live_wrapper(module, inner, dead, name=None, ties=None):
    """A module with the ports of module, named name or as module, around an
    instance of inner, in which the outputs named in dead read 0 and the inputs
    named in ties take the value of their source (input_ties). Both designs of
    a proof get it."""
    ties = ties or {}
    lines = [f"module {name or module.name}({', '.join(module.ports)});"]
    for port in module.ports:
        bounds = module.ranges.get(port)
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  {module.direction[port]}{width} {port};")
    cut_ports = {bit.split("[")[0] for bit in list(dead) + list(ties)}
    for port in module.ports:
        if port in cut_ports:
            bounds = module.ranges.get(port)
            width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
            lines.append(f"  wire{width} unit_{port};")
    connections = [f"    .{port}({'unit_' + port if port in cut_ports else port})"
                   for port in module.ports]
    lines.append(f"  {inner} unit (\n" + ",\n".join(connections) + "\n  );")
    for port in module.ports:
        if port not in cut_ports:
            continue
        for bit in module.bits(port):
            if module.direction[port] == "input":
                source, inversion = ties.get(bit, (bit, 0))
                lines.append(f"  assign unit_{bit} = {'~' if inversion else ''}{source};")
            else:
                source = "1'b0" if bit in dead else "unit_" + bit
                lines.append(f"  assign {bit} = {source};")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def cut(design, instance, ports, expected, top=None, module_name=None):
    """The unit as a module of its own, named module_name or as its module in the
    hierarchical netlist. expected gives the net behind each input port bit
    (TopLevel.expected), and top what the readers read of outputs whose driver
    the layout removed or rebuilt."""
    prefix = instance + "."
    module = ports.module
    library = design.library
    nets = design.nets
    driver_of = design.driver_of

    unit = [name for name in design.cells if design.unit_of(name) == instance]
    if not unit:
        raise CutError(f"no cell of {instance} in the netlist")
    inverter = min(library.inverters,
                   key=lambda cell: (not cell.startswith("INV"), len(cell), cell))
    inverter_in = next(pin for pin, way in library.get(inverter).items() if way == "input")
    inverter_out = next(pin for pin, way in library.get(inverter).items() if way == "output")

    at_net = defaultdict(list)
    for bit in ports.bits("input"):
        at_net[expected[bit]].append(bit)

    renamed = {}
    taken = {}
    order = []
    body = []
    roots = defaultdict(set)

    # Pins that read another input than in the synthesized netlist, also
    # through the cells taken in on their way: (cell, type, pin, input in
    # synthesis, input read)
    moved = []
    copy_of = {}
    links = []
    copy_next = {}
    copy_read = {}

    def port_of(read):
        read = inverted_from.get(read, read)
        return read if read in expected else None

    def local(bit, copy=None):
        key = (nets.find(bit), copy)
        if key not in renamed:
            renamed[key] = f"n{len(renamed)}"
        return renamed[key]

    # Where the layout removed an inverter of the unit and the pin now reads
    # the other sense of a net, an inverter of the library stands in for it.
    inversions = {}
    inverted_from = {}

    def inverted(read):
        if is_constant(read):
            return "1'b1" if read == "1'b0" else "1'b0"
        if read not in inversions:
            output = f"i{len(inversions)}"
            inversions[read] = output
            inverted_from[output] = read
            body.append(f"  {inverter} \\{instance}_inverted.{output} (\n"
                        f"    .{inverter_in}({read}),\n    .{inverter_out}({output})\n  );")
        return inversions[read]

    def pick(here, want):
        return want[0] if want is not None and want[0] in here else here[0]

    def resolve(bit, want, where):
        """What a pin of the unit reads in place of bit: an input port bit, a
        constant or a net of the cut. want is the input port bit that the pin
        reads in the synthesized netlist, with the inverters between. A pin
        reads a port where its net, through buffers and inverters, is the
        port's own."""
        bit = nets.find(bit)
        traced = design.trace(bit)
        if want is not None and invert(expected[want[0]], want[1]) == traced:
            roots[want[0]].add(expected[want[0]])
            return inverted(want[0]) if want[1] else want[0]
        if is_constant(traced[0]):
            return traced[0]
        source = driver_of.get(bit)
        if source is not None and design.unit_of(source[0]) == instance:
            return local(bit)
        inside = [(net, parity) for net, parity in design.chain(bit)
                  if net in driver_of and design.unit_of(driver_of[net][0]) == instance]
        own = [net for net, parity in inside if not parity]
        internal = want is None and bool(inside)
        if not internal and traced in at_net:
            port_bit = pick(at_net[traced], want)
            roots[port_bit].add(traced)
            return port_bit
        if source is None:
            raise CutError(f"{where} reads {bit}, which nothing in {instance} drives")
        name = source[0]

        # A cell that the layout added is taken in once for each input that
        # its readers want, so that inputs with one source stay apart.
        if design.origin(name) == "layout":
            if (name, want) not in taken:
                taken[(name, want)] = len(order)
                order.append((name, want))
            read = local(bit, want)
            copy_of[read] = (name, want)
            return read

        # A buffer or inverter of another unit or of the top level between
        # two cells of this unit: read the unit's own net behind it.
        if internal:
            return local(own[0]) if own else inverted(local(inside[0][0]))
        if invert(traced, 1) in at_net:
            port_bit = pick(at_net[invert(traced, 1)], want)
            roots[port_bit].add(invert(traced, 1))
            return inverted(port_bit)
        raise CutError(f"{where} reads {bit}, driven by {name} ({design.cells[name][0]}) "
                       f"outside {instance}")

    # Cells of the unit keep their names inside it, so that macros and
    # registers pair by name with the reference.
    def write_cell(name, shown, kind, pins, want_of, copy=None, key=None):
        connections = []
        for pin, bits in pins:
            if not bits:
                connections.append(f"    .{pin}()")
                continue
            if library.output(kind, pin):
                expression = [local(bit, copy) for bit in bits]
            else:
                expression = []
                for index, bit in zip(range(len(bits) - 1, -1, -1), bits):
                    want = want_of(pin, index)
                    read = resolve(bit, want, f"{name}.{pin}")
                    if want is not None:
                        port = port_of(read)
                        if key is None and port is not None and port != want[0]:
                            moved.append((name, kind, pin, want[0], port))
                        elif key is None and read in copy_of:
                            links.append(((name, kind, pin, want[0]), copy_of[read]))
                        elif port is not None and port != want[0]:
                            copy_read[key] = port
                        elif read in copy_of:
                            copy_next[key] = copy_of[read]
                    expression.append(read)
            text = expression[0] if len(expression) == 1 else "{" + ", ".join(expression) + "}"
            connections.append(f"    .{pin}({text})")
        body.append(f"  {kind} \\{shown} (\n" + ",\n".join(connections) + "\n  );")

    for name in unit:
        kind, pins = design.cells[name]
        relative = name[len(prefix):]
        write_cell(name, relative, kind, pins,
                   lambda pin, index, relative=relative: ports.readers.get((relative, pin, index)))
    # Outputs
    dead = []
    rebuilt = []
    for bit in ports.bits("output"):
        try:
            driver = output_net(design, instance, ports.drivers[bit])
        except CutError:
            # The layout removed or rebuilt the cell that drives it. The unit
            # must then give what its readers read instead. Where nothing
            # reads it, it is left out of the proof on both sides.
            value = top.removed_output(instance, bit) if top else None
            if value is None:
                dead.append(bit)
                body.append(f"  assign {bit} = 1'b0;")
            elif is_constant(value[0]):
                rebuilt.append(bit)
                body.append(f"  assign {bit} = {value[0]};")
            else:
                rebuilt.append(bit)
                read = resolve(value[0], None, f"output {bit}")
                body.append(f"  assign {bit} = {inverted(read) if value[1] else read};")
            continue
        if driver[0] == "const":
            body.append(f"  assign {bit} = {driver[1]};")
            continue
        read = driver[1] if driver[0] == "port" else resolve(driver[1], None, f"output {bit}")
        body.append(f"  assign {bit} = {inverted(read) if driver[2] else read};")

    # Cells of the layout taken in, also for the outputs
    copies = defaultdict(int)
    position = 0
    while position < len(order):
        name, want = order[position]
        position += 1
        kind, pins = design.cells[name]
        feed = None
        if want is not None and kind in library.buffers:
            feed = want
        elif want is not None and kind in library.inverters:
            feed = (want[0], want[1] ^ 1)
        shown = f"{instance}_added.{name}"
        if copies[name]:
            shown += f"_copy{copies[name]}"
        copies[name] += 1
        write_cell(name, shown, kind, pins, lambda *_, feed=feed: feed, copy=want,
                   key=(name, want))
    for (name, kind, pin, wanted), key in links:
        seen = set()
        while key in copy_next and key not in seen:
            seen.add(key)
            key = copy_next[key]
        if key in copy_read:
            moved.append((name, kind, pin, wanted, copy_read[key]))

    lines = [f"module {module_name or module.name}({', '.join(module.ports)});"]
    for port in module.ports:
        bounds = module.ranges.get(port)
        width = f" [{bounds[0]}:{bounds[1]}]" if bounds else ""
        lines.append(f"  {module.direction[port]}{width} {port};")
    for wire in list(renamed.values()) + list(inversions.values()):
        lines.append(f"  wire {wire};")
    lines += body
    lines.append("endmodule")
    kinds = (sum(1 for name, _ in order if design.cells[name][0] in library.buffers),
             sum(1 for name, _ in order if design.cells[name][0] in library.inverters))
    kinds += (len(order) - kinds[0] - kinds[1],)
    return Cut("\n".join(lines) + "\n", len(unit), len(order), kinds, dict(roots), moved,
               len(inversions), dead, rebuilt, input_ties(ports.bits("input"), expected))


# ------------------------------------------------------------------------------
# Units and their parameters
# ------------------------------------------------------------------------------
class Unit:
    """A unit instance, its RTL module with the parameters of its reference,
    and the module that synthesis wrote for it (found by unit_modules)."""

    def __init__(self, instance, module, parameters):
        self.instance = instance
        self.module = module
        self.parameters = parameters    # [(name, value)] in the order given
        self.netlist_module = module

    def label(self):
        if not self.parameters:
            return self.module
        return self.module + "#" + ",".join(f"{name}={value}" for name, value in self.parameters)


def parse_unit(text):
    """INSTANCE=MODULE, or INSTANCE=MODULE#NAME=VALUE[,NAME=VALUE..] for a unit
    whose RTL module takes parameters."""
    instance, equals, rest = text.partition("=")
    module, _, listed = rest.partition("#")
    if not equals or not instance or not module:
        raise CutError(f"unit {text!r} is not INSTANCE=MODULE[#NAME=VALUE,..]")
    parameters = []
    for item in listed.split(",") if listed else []:
        name, equals, value = item.partition("=")
        if not equals or not FUNCTION_NAME.fullmatch(name) or not value:
            raise CutError(f"unit {text!r}: parameter {item!r} is not NAME=VALUE")
        if name in dict(parameters):
            raise CutError(f"unit {text!r} gives {name} twice")
        parameters.append((name, value))
    return Unit(instance, module, parameters)


def unit_modules(hierarchy, top, units):
    """Sets the netlist module of each unit to that of its instance in the
    hierarchical netlist. A unit without parameters must be an instance of its
    RTL module by name, and one with parameters of a variant that synthesis
    wrote of it (MODULE__hash, MODULE$N)."""
    module = hierarchy.get(top)
    if module is None:
        raise CutError(f"module {top} is not in the hierarchical netlist")
    kinds = {name: kind for kind, name, _ in module.cells}
    for unit in units:
        kind = kinds.get(unit.instance)
        if kind is None:
            raise CutError(f"{unit.instance} is not an instance of {top} in the "
                           f"hierarchical netlist")
        variant = kind.startswith(unit.module + "__") or kind.startswith(unit.module + "$")
        if kind != unit.module and not (unit.parameters and variant):
            raise CutError(f"{unit.instance} is a {kind} in the hierarchical netlist, "
                           f"not a {unit.module}")
        unit.netlist_module = kind


LITERAL = re.compile(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)")


def parameter_value(text):
    """A parameter value as a number where it is one, else as its text."""
    text = text.strip()
    match = LITERAL.fullmatch(text)
    if match:
        width, signed, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()])
        if signed and width and value >> (int(width) - 1):
            value -= 1 << int(width)
        return value
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return text


def box_parameters(boxes_text):
    """Parameters of each box that gatesyn ref wrote for a set of values, from
    the comments of its boxes file: {box: (module, {name: value})}."""
    boxes = {}
    for match in re.finditer(r"^// (\S+): (\S+) #\((.*)\)\s*$", boxes_text, re.MULTILINE):
        box, module, listed = match.groups()
        boxes[box] = (module, {name: parameter_value(value) for name, value in
                               re.findall(r"\.(\w+)\(([^()]*)\)", listed)})
    return boxes


# ------------------------------------------------------------------------------
# All units
# ------------------------------------------------------------------------------
def top_cells(hierarchy, top):
    module = hierarchy.get(top)
    return [] if module is None else [name for kind, name, _ in module.cells
                                      if kind not in hierarchy]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--flat", type=Path, required=True, help="flat netlist")
    parser.add_argument("--hier", type=Path, required=True,
                        help="hierarchical netlist of the same synthesis")
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", type=Path, action="append", required=True)
    parser.add_argument("--unit", action="append", required=True,
                        metavar="INSTANCE=MODULE[#NAME=VALUE,..]")
    parser.add_argument("--out", type=Path, required=True, help="folder of INSTANCE.v")
    args = parser.parse_args()

    try:
        units = [parse_unit(text) for text in args.unit]
        library = read_directions(args.lib)
        hierarchy = read_netlist(args.hier)
        flat_modules = read_netlist(args.flat)
        if args.top not in flat_modules:
            raise CutError(f"{args.flat} has no module {args.top}")
        unit_modules(hierarchy, args.top, units)
        design = FlatDesign(flat_modules[args.top], library, [unit.instance for unit in units],
                            top_cells(hierarchy, args.top))
        unit_ports = {unit.instance: port_map(hierarchy, unit.netlist_module, library)
                      for unit in units}
        top = TopLevel(hierarchy, args.top, design, unit_ports)
        args.out.mkdir(parents=True, exist_ok=True)
        cuts = {}
        for unit in units:
            instance = unit.instance
            cuts[instance] = cut(design, instance, unit_ports[instance], top.expected(instance),
                                 top, module_name=unit.module)
            (args.out / f"{instance}.v").write_text(cuts[instance].text)
            print(f"{instance}: {cuts[instance].summary()}")
        bits, problems = top.check(cuts)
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
