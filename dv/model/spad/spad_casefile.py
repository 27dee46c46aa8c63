# ==============================================================================
# spad_casefile.py : SPAD case folder writer and reader
# ==============================================================================
"""Writer and reader of the SPAD case folders (meta.txt, stim.txt,
expected.txt and, where the raw words are certain, raw.txt).

A case is built as a list of commands, run through the model, which fills
in what the testbench checks: the response of each write, the data, mask
and response of each read and the beat count of each drain. Numbers in
stim.txt are hex except the counts of reset, idle, ready, drain, latency and
end, which are decimal. Events of a bus line are driven in the cycle in which
tod_time is tod_base plus the number of bus and idle cycles before it.

    case = Case("spad", seed=1, tod_base=0x1000, description="...")
    case.add("bus", 1, 0, 0x7, [0x120, 0x40, 0x33] + [0] * 13)
    case.finish(Path("build/cases/spad_x"))
"""

from pathlib import Path

from spad_model import BUILDS, Model

GENERATOR = "dv/model/spad/gen_spad_cases.py"


class Case:
    def __init__(self, build, seed, tod_base, description, **meta):
        self.build = BUILDS[build]
        self.seed = seed
        self.tod_base = tod_base
        self.description = description
        self.meta = meta
        self.commands = []
        self.model = Model(self.build, tod_base)
        self.lines = []

    # --------------------------------------------------------------------------
    # Commands, run through the model as they are added
    # --------------------------------------------------------------------------
    def reset(self, cycles):
        self.model.reset(cycles)
        self.lines.append(f"reset {cycles}")

    def idle(self, cycles):
        if cycles <= 0:
            return
        self.model.idle(cycles)
        if self.lines and isinstance(self.lines[-1], str) and self.lines[-1].startswith("idle "):
            cycles += int(self.lines[-1].split()[1])
            self.lines.pop()
        self.lines.append(f"idle {cycles}")

    def bus(self, start, end, valid, codes):
        beams = self.build.beams
        codes = list(codes) + [0] * (beams - len(codes))
        codes = [c if valid >> b & 1 else 0 for b, c in enumerate(codes)]
        if not (start or end or valid):
            self.idle(1)
            return
        self.model.bus(start, end, valid, codes)
        digits = (beams + 3) // 4
        self.lines.append(f"bus {int(start)} {int(end)} {valid:0{digits}x} "
                          + " ".join(f"{c:04x}" for c in codes))

    def write(self, address, data, expect=None, strobe=0xF):
        response = self.model.write(address, data, strobe)
        if expect is not None and response != expect:
            raise AssertionError(f"write {address:03x} {data:08x}: model answers "
                                 f"{response}, the case expects {expect}")
        suffix = f" {strobe:x}" if strobe != 0xF else ""
        self.lines.append(f"write {address:03x} {data:08x} {response}{suffix}")
        return response

    def read(self, address, mask=0xFFFF_FFFF, expect=None):
        data, certain, response = self.model.read(address)
        mask &= certain
        if mask == 0:
            raise AssertionError(f"read {address:03x} at cycle {self.model.time}: "
                                 "no bit of it is certain")
        if expect is not None and (data & mask) != (expect & mask):
            raise AssertionError(f"read {address:03x}: model gives {data:08x}, "
                                 f"the case expects {expect:08x}")
        self.lines.append(f"read {address:03x} {data:08x} {mask:08x} {response}")
        return data

    def ready(self, percent):
        self.model.set_ready(percent)
        self.lines.append(f"ready {percent}")

    def drain(self, limit):
        count = self.model.drain()
        self.lines.append(f"drain {count} {limit}")

    def latency(self, limit):
        self.model.latency()
        self.lines.append(f"latency {limit}")

    def end(self, limit):
        """Wait for every beat so far; only the last one stays an end command."""
        self.model.end()
        self.lines.append(("end", self.model.expected_beats(), limit))

    def comment(self, text):
        self.lines.append(f"# {text}")

    # --------------------------------------------------------------------------
    # Output
    # --------------------------------------------------------------------------
    def finish(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        beats = self.model.beats
        meta = {"generator": GENERATOR, "build": self.build.name, "seed": self.seed,
                "beams": self.build.beams, "tod_base": f"{self.tod_base:x}",
                "histograms": sum(1 for h in self.model.histograms
                                  if h.handover is not None and not h.lost),
                "beats": len(beats)}
        lost = []
        position = 0
        for hist in self.model.histograms:
            if hist.handover is None:
                continue
            if hist.lost and hist.raw:
                lost.append(f"{position}:{len(hist.raw)}")
            position += len(hist.raw)
        if lost and self.model.raw_certain:
            meta["raw_lost"] = ",".join(lost)
        meta.update(self.meta)
        meta["description"] = self.description
        with open(folder / "meta.txt", "w") as handle:
            for key, value in meta.items():
                handle.write(f"{key} {value}\n")
        # An end command waits for every beat of expected.txt, so an earlier
        # wait for the beats so far is written as a drain.
        ends = [i for i, line in enumerate(self.lines) if isinstance(line, tuple)]
        lines = []
        for index, line in enumerate(self.lines):
            if isinstance(line, tuple):
                _, count, limit = line
                if index == ends[-1]:
                    if count != len(beats):
                        raise AssertionError(f"{len(beats) - count} beats after the last end")
                    line = f"end {limit}"
                else:
                    line = f"drain {count} {limit}"
            lines.append(line)
        if not ends:
            raise AssertionError("a case must finish with an end command")
        with open(folder / "stim.txt", "w") as handle:
            handle.write(f"# Generated by {GENERATOR} (seed {self.seed}), do not edit\n")
            handle.write("\n".join(lines) + "\n")
        with open(folder / "expected.txt", "w") as handle:
            for data, last in beats:
                handle.write(f"{data:064x} {last}\n")
        raw_path = folder / "raw.txt"
        if self.model.raw_certain:
            with open(raw_path, "w") as handle:
                for beam, word, value in self.model.raw_words:
                    handle.write(f"{beam} {word} {value:016x}\n")
        elif raw_path.exists():
            raw_path.unlink()
        return len(beats)


# ------------------------------------------------------------------------------
# Reader
# ------------------------------------------------------------------------------
def read_meta(folder):
    meta = {}
    for line in Path(folder, "meta.txt").read_text().splitlines():
        if line.strip():
            key, _, value = line.partition(" ")
            meta[key] = value.strip()
    return meta


def read_beats(folder):
    beats = []
    for line in Path(folder, "expected.txt").read_text().splitlines():
        data, last = line.split()
        beats.append((int(data, 16), int(last)))
    return beats


def read_stim(folder):
    """Commands of stim.txt as lists of words, comments removed."""
    commands = []
    for line in Path(folder, "stim.txt").read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            commands.append(line.split())
    return commands


def rerun(folder):
    """Run a case's stim.txt through the model and return its beats."""
    meta = read_meta(folder)
    model = Model(BUILDS[meta["build"]], int(meta["tod_base"], 16))
    for words in read_stim(folder):
        name, args = words[0], words[1:]
        if name == "reset":
            model.reset(int(args[0]))
        elif name == "idle":
            model.idle(int(args[0]))
        elif name == "bus":
            model.bus(int(args[0]), int(args[1]), int(args[2], 16),
                      [int(c, 16) for c in args[3:]])
        elif name == "write":
            strobe = int(args[3], 16) if len(args) > 3 else 0xF
            model.write(int(args[0], 16), int(args[1], 16), strobe)
        elif name == "read":
            model.read(int(args[0], 16))
        elif name == "ready":
            model.set_ready(int(args[0]))
        elif name == "drain":
            model.drain()
        elif name == "latency":
            model.latency()
        elif name == "end":
            model.end()
        else:
            raise ValueError(f"unknown command {name}")
    return model.beats
