# ==============================================================================
# spad_model.py : transaction-level model of the SPAD histogrammer
# ==============================================================================
"""Transaction-level model of slr_spad_top, written from the interface
specification (sections 2 to 7).

The model runs the commands of a case (see spad_casefile) and gives every
output beat in order, the raw words of every readout and the expected value
of every register read. It keeps time only where the specification makes an
outcome depend on it: the handover after the drain, the readout's bank and
the clear after reset. Each of these is known as an interval of cycles, and
a decision that falls inside an interval's margin raises ModelUncertain, so a
case that the model accepts has one outcome whatever the exact readout
duration. The time of a write or a read is taken as ACCESS_CYCLES.

    model = Model(BUILDS["spad"], tod_base=0x1000)
    model.run(commands)
    model.beats, model.raw_words
"""

from dataclasses import dataclass, field

import numpy as np

from spad_coates import MODE_DEAD, MODE_FIRST, MODE_RAW, COUNT_MAX, correct_beam, guard_bins

# ------------------------------------------------------------------------------
# Builds and constants
# ------------------------------------------------------------------------------


@dataclass(frozen=True)
class Build:
    name: str
    beams: int
    bins_max: int
    bins_min: int
    shots_max: int

    @property
    def clear_cycles(self):
        return self.bins_max // 4

    @property
    def build_word(self):
        return (self.beams | (self.bins_max.bit_length() - 1) << 8
                | (self.shots_max.bit_length() - 1) << 16)


BUILDS = {
    "spad": Build("spad", 16, 1024, 64, 1024),
    "spad_reduced": Build("spad_reduced", 2, 64, 8, 4),
}

DRAIN_CYCLES = 8
OUT_QUEUE_DEPTH = 16
ACCESS_CYCLES = 4
QUIET_CYCLES = 16
MARGIN = 96
COUNTER_MAX = 0xFFFF_FFFF

SPAD_ID = 0x534C_5348
RELEASE = 0x0001

KIND_HEADER = 1
KIND_TRAILER = 2
BEAT_FORMAT = 1

FLAG_SHORT = 0
FLAG_DROPS = 1
FLAG_NO_INFO = 2
FLAG_SATURATED = 3
FLAG_NEGATIVE = 4
FLAG_FULL = 5
FLAG_PREGATE_FULL = 6

# Register map
REG_ID = 0x000
REG_BUILD = 0x004
REG_CTRL = 0x008
REG_STATUS = 0x00C
REG_SEQ_NEXT = 0x010
REG_RELEASE = 0x014
REG_SHOTS = 0x100
REG_NUM_BINS = 0x104
REG_BIN_SHIFT = 0x108
REG_MODE = 0x10C
REG_DEAD_BINS = 0x110
REG_BEAM_MASK = 0x114
REG_GATE_START = 0x140
REG_COUNTERS = 0x200
COUNTER_NAMES = ["shots", "dropped_shots", "framing", "events_in", "events_out",
                 "events_no_shot", "events_dropped", "saturated_bins", "full_bins",
                 "histograms"]
FRAME_COUNTERS = set(COUNTER_NAMES[:7])

CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_CLEAR_COUNTERS = 1 << 2

STATUS_COMMIT_PENDING = 1 << 0
STATUS_COMMIT_ERR = 1 << 1
STATUS_CLEARING = 1 << 2
STATUS_SHOT_OPEN = 1 << 3
STATUS_HIST_OPEN = 1 << 4
STATUS_HIST_WAITING = 1 << 5
STATUS_READOUT_BUSY = 1 << 6

RESP_OKAY = 0
RESP_SLVERR = 2


class ModelUncertain(Exception):
    """The outcome of a command depends on timing that the model does not fix."""


class ModelError(Exception):
    """A command the model cannot run (bad argument or unsupported use)."""


# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------


@dataclass(frozen=True)
class Settings:
    shots: int
    num_bins: int
    bin_shift: int
    mode: int
    dead_bins: int
    beam_mask: int
    gate_start: tuple

    @property
    def guard(self):
        return guard_bins(self.mode, self.dead_bins)

    @property
    def stored_bins(self):
        return self.num_bins + self.guard

    def beams_enabled(self, beams):
        return [b for b in range(beams) if self.beam_mask >> b & 1]

    @staticmethod
    def defaults(build):
        return Settings(1, build.bins_max, 0, MODE_RAW, 1, (1 << build.beams) - 1,
                        (0,) * build.beams)


def settings_fields(build):
    """Register offset, field name and width of every committed setting."""
    fields = [(REG_SHOTS, "shots", 11), (REG_NUM_BINS, "num_bins", 11),
              (REG_BIN_SHIFT, "bin_shift", 3), (REG_MODE, "mode", 2),
              (REG_DEAD_BINS, "dead_bins", 8), (REG_BEAM_MASK, "beam_mask", build.beams)]
    return fields


def commit_allowed(build, settings):
    if not 1 <= settings.shots <= build.shots_max:
        return False
    if settings.num_bins % 8 or not build.bins_min <= settings.num_bins <= build.bins_max:
        return False
    if settings.mode not in (MODE_RAW, MODE_DEAD, MODE_FIRST):
        return False
    if settings.mode == MODE_DEAD and settings.dead_bins < 1:
        return False
    if settings.stored_bins > build.bins_max:
        return False
    return settings.beam_mask != 0


# ------------------------------------------------------------------------------
# Histograms
# ------------------------------------------------------------------------------


@dataclass
class Histogram:
    settings: Settings
    seq_first: int
    tod_first: int
    dropped: int
    counts: list
    pregate: list
    shots: int = 0
    short: bool = False
    close_time: int = 0
    handover: tuple = None
    end: tuple = None
    lost: bool = False
    beats: list = field(default_factory=list)
    raw: list = field(default_factory=list)
    classes: dict = field(default_factory=dict)


@dataclass
class Shot:
    accepted: bool


def saturate(value, limit):
    return value if value < limit else limit


def header_beat(hist, beam):
    s = hist.settings
    return (KIND_HEADER | BEAT_FORMAT << 4 | beam << 8 | s.mode << 12 | s.bin_shift << 16
            | s.dead_bins << 24 | s.num_bins << 32 | hist.shots << 48 | hist.dropped << 64
            | s.gate_start[beam] << 80 | hist.seq_first << 96 | hist.tod_first << 128)


def trailer_beat(hist, beam, classes, pregate):
    flags = 0
    flags |= int(hist.short) << FLAG_SHORT
    flags |= int(hist.dropped != 0) << FLAG_DROPS
    flags |= int(classes["no_info"] != 0) << FLAG_NO_INFO
    flags |= int(classes["saturated"] != 0) << FLAG_SATURATED
    flags |= int(classes["negative"] != 0) << FLAG_NEGATIVE
    flags |= int(classes["full"] != 0) << FLAG_FULL
    flags |= int(pregate == COUNT_MAX) << FLAG_PREGATE_FULL
    return (KIND_TRAILER | BEAT_FORMAT << 4 | beam << 8 | flags << 16
            | classes["no_info"] << 32 | classes["saturated"] << 48
            | classes["negative"] << 64 | classes["full"] << 80 | pregate << 96
            | hist.seq_first << 128)


def histogram_output(hist, beams):
    """Beats, raw words and class totals of a closed histogram."""
    s = hist.settings
    beats = []
    raw = []
    totals = {"saturated": 0, "full": 0}
    for beam in s.beams_enabled(beams):
        counts = hist.counts[beam]
        for word in range(s.stored_bins // 4):
            value = 0
            for lane in range(4):
                value |= int(counts[4 * word + lane]) << (16 * lane)
            raw.append((beam, word, value))
        values, classes = correct_beam(counts, s.mode, s.dead_bins, hist.shots,
                                       hist.pregate[beam])
        beats.append((header_beat(hist, beam), 0))
        for q in range(s.num_bins // 8):
            data = 0
            for r in range(8):
                data |= values[8 * q + r] << (32 * r)
            beats.append((data, 0))
        beats.append((trailer_beat(hist, beam, classes, hist.pregate[beam]), 1))
        totals["saturated"] += classes["saturated"]
        totals["full"] += classes["full"]
    return beats, raw, totals


# ------------------------------------------------------------------------------
# Model
# ------------------------------------------------------------------------------


class Model:
    def __init__(self, build, tod_base=0):
        self.build = build
        self.tod_base = tod_base
        self.time = 0
        self.bus_cycles = 0
        self.ready = 100
        self.ready_zero_since = None
        self.queued_since_zero = 0
        self.histograms = []
        self.raw_certain = True
        self.notes = []
        self._reset_state(reset_end=-10 * MARGIN - build.clear_cycles)

    # --------------------------------------------------------------------------
    # State
    # --------------------------------------------------------------------------
    def _reset_state(self, reset_end):
        build = self.build
        self.software = Settings.defaults(build)
        self.software_words = self._settings_words(self.software)
        self.staged = None
        self.active = Settings.defaults(build)
        self.commit_err = False
        self.enable = False
        self.counters = {name: 0 for name in COUNTER_NAMES}
        self.seq = 0
        self.drops = 0
        self.shot = None
        self.open_hist = None
        self.waiting = []
        self.reading = None
        self.clear_end = reset_end + build.clear_cycles
        self.last_activity = reset_end - 10 * MARGIN

    def _settings_words(self, settings):
        words = {}
        for offset, name, _ in settings_fields(self.build):
            words[offset] = getattr(settings, name)
        for b in range(self.build.beams):
            words[REG_GATE_START + 4 * b] = settings.gate_start[b]
        return words

    def _software_settings(self):
        w = self.software_words
        return Settings(w[REG_SHOTS], w[REG_NUM_BINS], w[REG_BIN_SHIFT], w[REG_MODE],
                        w[REG_DEAD_BINS], w[REG_BEAM_MASK],
                        tuple(w[REG_GATE_START + 4 * b] for b in range(self.build.beams)))

    def _count(self, name, amount=1):
        self.counters[name] = saturate(self.counters[name] + amount, COUNTER_MAX)

    # --------------------------------------------------------------------------
    # Readout timing
    # --------------------------------------------------------------------------
    def _readout_span(self, hist, ready):
        s = hist.settings
        beams = len(s.beams_enabled(self.build.beams))
        words = s.stored_bins // 4
        beats = 2 + s.num_bins // 8
        low = beams * words
        high = beams * (words + 8) + MARGIN
        if ready < 100:
            high = beams * max(words + 8, beats * 200 // ready) + MARGIN * 200 // ready
        return low, high

    def _beat_count(self, hist):
        s = hist.settings
        return len(s.beams_enabled(self.build.beams)) * (2 + s.num_bins // 8)

    def _queue_tail(self):
        return MARGIN + (OUT_QUEUE_DEPTH * 200 // self.ready if self.ready else 0)

    def _hand_over(self, hist, start):
        hist.handover = start
        hist.beats, hist.raw, hist.classes = histogram_output(hist, self.build.beams)
        if self.ready == 0:
            beats = self._beat_count(hist)
            if self.queued_since_zero + beats > OUT_QUEUE_DEPTH:
                hist.end = (None, None)
            else:
                low, high = self._readout_span(hist, 100)
                hist.end = (start[0] + low, start[1] + high)
            self.queued_since_zero += beats
        else:
            low, high = self._readout_span(hist, self.ready)
            hist.end = (start[0] + low, start[1] + high)
        self.reading = hist
        self._count("saturated_bins", hist.classes["saturated"])
        self._count("full_bins", hist.classes["full"])
        self._count("histograms", len(hist.settings.beams_enabled(self.build.beams)))

    def _stalled(self, hist):
        return hist.end[0] is None

    def _advance(self, t):
        """Apply every handover and readout end that is certain by cycle t."""
        while True:
            if self.reading is not None:
                if self._stalled(self.reading) or self.reading.end[1] > t:
                    return
                finished = self.reading
                self.reading = None
            else:
                finished = None
            if not self.waiting:
                return
            hist = self.waiting[0]
            ready_low = hist.close_time + DRAIN_CYCLES
            if finished is not None:
                start = (max(ready_low, finished.end[0]), max(ready_low, finished.end[1]) + 4)
            else:
                start = (ready_low, ready_low + 4)
            if start[1] > t and finished is None:
                return
            self.waiting.pop(0)
            self._hand_over(hist, start)

    def _bank_free(self, t):
        """True when a shot start at t finds a free bank (no histogram open)."""
        self._advance(t)
        held = len(self.waiting) + (self.reading is not None)
        if held < 2:
            return True
        # Both banks closed, the first still draining before its handover
        if self.reading is None:
            return False
        if self._stalled(self.reading) or t < self.reading.end[0] - MARGIN:
            return False
        raise ModelUncertain(f"shot start at cycle {t} while a histogram waits and the "
                             f"readout ends between {self.reading.end[0]} and "
                             f"{self.reading.end[1]}")

    def _quiescent(self, t):
        self._advance(t)
        if self.waiting:
            return False
        if self.reading is not None:
            return False
        if self.ready == 0 and self.queued_since_zero:
            return False
        return all(h.end is None or h.end[1] is None or h.end[1] + self._queue_tail() <= t
                   for h in self.histograms if not h.lost)

    # --------------------------------------------------------------------------
    # Framing
    # --------------------------------------------------------------------------
    def _in_clear(self, t):
        if t < self.clear_end - MARGIN:
            return True
        if t > self.clear_end + MARGIN:
            return False
        raise ModelUncertain(f"shot start at cycle {t} near the end of the clear after "
                             f"reset (cycle {self.clear_end})")

    def _close(self, t, short):
        hist = self.open_hist
        hist.short = short
        hist.close_time = t
        self.open_hist = None
        self.waiting.append(hist)

    def _end_shot(self, t):
        shot = self.shot
        self.shot = None
        if shot.accepted and self.open_hist is not None:
            hist = self.open_hist
            hist.shots += 1
            if hist.shots == hist.settings.shots:
                self._close(t, short=False)
            elif not self.enable:
                self._close(t, short=True)

    def _start_shot(self, t):
        if not self.enable:
            return
        tod = (self.tod_base + self.bus_cycles) & ((1 << 64) - 1)
        seq = self.seq
        self.seq = (self.seq + 1) & 0xFFFF_FFFF
        accepted = False
        if self._in_clear(t):
            accepted = False
        elif self.open_hist is not None:
            accepted = True
        elif self._bank_free(t):
            if self.staged is not None:
                self.active = self.staged
                self.staged = None
            s = self.active
            self.open_hist = Histogram(
                settings=s, seq_first=seq, tod_first=tod, dropped=self.drops,
                counts=[np.zeros(s.stored_bins, dtype=np.int64) for _ in range(self.build.beams)],
                pregate=[0] * self.build.beams)
            self.histograms.append(self.open_hist)
            self.drops = 0
            accepted = True
        if accepted:
            self._count("shots")
        else:
            self._count("dropped_shots")
            self.drops = saturate(self.drops + 1, COUNT_MAX)
        self.shot = Shot(accepted)

    def _bin_event(self, beam, code):
        hist = self.open_hist
        s = hist.settings
        difference = code - s.gate_start[beam]
        k = (difference >> s.bin_shift) + s.guard
        if k < 0:
            hist.pregate[beam] = saturate(hist.pregate[beam] + 1, COUNT_MAX)
            self._count("events_out")
        elif k < s.stored_bins:
            hist.counts[beam][k] = saturate(hist.counts[beam][k] + 1, COUNT_MAX)
            self._count("events_in")
        else:
            self._count("events_out")

    def _examine_enable(self, t):
        if self.shot is None and self.open_hist is not None and not self.enable:
            self._close(t, short=self.open_hist.shots < self.open_hist.settings.shots)

    def bus(self, start, end, valid, codes):
        t = self.time
        pulse_error = False
        if start:
            if end:
                if self.shot is not None:
                    self._end_shot(t)
                elif self.enable:
                    pulse_error = True
            elif self.shot is not None:
                pulse_error = True
                self._end_shot(t - 1)
            self._start_shot(t)
        stray = self._events(valid, codes)
        if end and not start:
            # The events of an end-only cycle belong to the shot that it closes.
            if self.shot is not None:
                self._end_shot(t)
            elif self.enable:
                pulse_error = True
        if pulse_error or stray:
            self._count("framing", int(pulse_error) + int(stray))
        if start or end or valid:
            self.last_activity = t
        self._examine_enable(t)
        self.time += 1
        self.bus_cycles += 1

    def _events(self, valid, codes):
        stray = False
        mask = self.active.beam_mask
        for beam in range(self.build.beams):
            if not (valid >> beam & 1) or not (mask >> beam & 1):
                continue
            if self.shot is None:
                if self.enable:
                    self._count("events_no_shot")
                    stray = True
            elif self.shot.accepted:
                self._bin_event(beam, codes[beam])
            else:
                self._count("events_dropped")
        return stray

    def idle(self, cycles):
        self._examine_enable(self.time)
        self.time += cycles
        self.bus_cycles += cycles
        self._advance(self.time)

    # --------------------------------------------------------------------------
    # Reset and ready
    # --------------------------------------------------------------------------
    def reset(self, cycles):
        t = self.time
        self._advance(t)
        for hist in self.histograms:
            if hist.lost:
                continue
            if hist.handover is None:
                hist.lost = True
                continue
            if self.ready_zero_since is not None and hist.handover[0] >= self.ready_zero_since:
                hist.lost = True
                if self._stalled(hist) or hist.end[1] > t:
                    self.raw_certain = False
                continue
            if hist.end[1] is not None and hist.end[1] + self._queue_tail() <= t:
                continue
            raise ModelUncertain(f"reset at cycle {t} while histogram {hist.seq_first} "
                                 "may be partly sent")
        if self.ready == 0:
            self.ready_zero_since = t
            self.queued_since_zero = 0
        self.time += cycles + 2
        self._reset_state(reset_end=self.time)

    def set_ready(self, percent):
        t = self.time
        self._advance(t)
        if percent == self.ready:
            return
        if percent == 0:
            if not self._quiescent(t):
                raise ModelUncertain(f"ready 0 at cycle {t} while beats may be in flight")
            self.ready_zero_since = t
            self.queued_since_zero = 0
        else:
            for hist in self.histograms:
                if hist.lost or hist.end is None:
                    continue
                if self._stalled(hist):
                    low, high = self._readout_span(hist, percent)
                    hist.end = (t, t + high)
                elif hist.end[1] > t:
                    low, high = self._readout_span(hist, percent)
                    hist.end = (hist.end[0], max(hist.end[1], t + high))
            self.ready_zero_since = None
        self.ready = percent

    # --------------------------------------------------------------------------
    # Register port
    # --------------------------------------------------------------------------
    def write(self, address, data, strobe=0xF):
        t = self.time
        self._advance(t)
        address &= 0xFFC
        byte_mask = sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)
        response = RESP_OKAY
        if address == REG_CTRL:
            if strobe & 1:
                if data & CTRL_COMMIT:
                    settings = self._software_settings()
                    if commit_allowed(self.build, settings):
                        self.staged = settings
                    else:
                        self.commit_err = True
                        response = RESP_SLVERR
                if response == RESP_OKAY:
                    self.enable = bool(data & CTRL_ENABLE)
                if data & CTRL_CLEAR_COUNTERS:
                    self.counters = {name: 0 for name in COUNTER_NAMES}
        elif address == REG_STATUS:
            if strobe & 1 and data & STATUS_COMMIT_ERR:
                self.commit_err = False
        elif address in self.software_words:
            width = self._field_width(address)
            old = self.software_words[address]
            value = (old & ~byte_mask | data & byte_mask) & ((1 << width) - 1)
            self.software_words[address] = value
        else:
            response = RESP_SLVERR
        self.time += ACCESS_CYCLES
        self._examine_enable(self.time)
        return response

    def _field_width(self, address):
        for offset, _, width in settings_fields(self.build):
            if offset == address:
                return width
        return 16

    def read(self, address):
        """Expected data, mask of the bits that are certain, and response."""
        t = self.time
        self._advance(t)
        address &= 0xFFC
        quiet = t - self.last_activity >= QUIET_CYCLES
        data, mask, response = 0, 0xFFFF_FFFF, RESP_OKAY
        if address == REG_ID:
            data = SPAD_ID
        elif address == REG_BUILD:
            data = self.build.build_word
        elif address == REG_RELEASE:
            data = RELEASE
        elif address == REG_CTRL:
            data = int(self.enable)
        elif address == REG_STATUS:
            data, mask = self._status(t, quiet)
        elif address == REG_SEQ_NEXT:
            data = self.seq
            mask = 0xFFFF_FFFF if quiet else 0
        elif address in self.software_words:
            data = self.software_words[address]
        elif REG_COUNTERS <= address < REG_COUNTERS + 4 * len(COUNTER_NAMES):
            name = COUNTER_NAMES[(address - REG_COUNTERS) // 4]
            data = self.counters[name]
            if name in FRAME_COUNTERS:
                certain = quiet
            else:
                certain = self._quiescent(t)
            mask = 0xFFFF_FFFF if certain else 0
        else:
            response = RESP_SLVERR
        self.time += ACCESS_CYCLES
        self._examine_enable(self.time)
        return data, mask, response

    def _status(self, t, quiet):
        data = 0
        mask = STATUS_COMMIT_ERR
        data |= STATUS_COMMIT_ERR if self.commit_err else 0
        if quiet:
            mask |= STATUS_COMMIT_PENDING | STATUS_SHOT_OPEN | STATUS_HIST_OPEN
            data |= STATUS_COMMIT_PENDING if self.staged is not None else 0
            data |= STATUS_SHOT_OPEN if self.shot is not None else 0
            data |= STATUS_HIST_OPEN if self.open_hist is not None else 0
        if t < self.clear_end - MARGIN:
            mask |= STATUS_CLEARING
            data |= STATUS_CLEARING
        elif t > self.clear_end + MARGIN:
            mask |= STATUS_CLEARING
        if self._quiescent(t):
            mask |= STATUS_HIST_WAITING | STATUS_READOUT_BUSY
        elif self.reading is not None and self.waiting and self._stalled(self.reading):
            mask |= STATUS_HIST_WAITING | STATUS_READOUT_BUSY
            data |= STATUS_HIST_WAITING | STATUS_READOUT_BUSY
        return data, mask

    # --------------------------------------------------------------------------
    # Waits
    # --------------------------------------------------------------------------
    def _flush_time(self):
        """Cycle by which every closed histogram has left the port."""
        t = self.time
        self._advance(t)
        horizon = t
        while self.waiting or self.reading is not None:
            if self.reading is not None and self._stalled(self.reading):
                raise ModelUncertain("wait for beats while the readout is held by ready 0")
            if self.reading is not None:
                horizon = max(horizon, self.reading.end[1])
            elif self.waiting:
                horizon = max(horizon, self.waiting[0].close_time + DRAIN_CYCLES + 4)
            self._advance(horizon)
        return horizon + self._queue_tail()

    def expected_beats(self):
        return sum(len(h.beats) for h in self.histograms if not h.lost and h.handover)

    def drain(self):
        self.time = max(self.time, self._flush_time())
        return self.expected_beats()

    def latency(self):
        self._advance(self.time)
        if not self.waiting and self.reading is None:
            raise ModelError("latency command with no histogram closed")
        self.time = max(self.time, self._flush_time())

    def end(self):
        self.time = max(self.time, self._flush_time())

    # --------------------------------------------------------------------------
    # Results
    # --------------------------------------------------------------------------
    @property
    def beats(self):
        result = []
        for hist in self.histograms:
            if hist.handover is not None and not hist.lost:
                result.extend(hist.beats)
        return result

    @property
    def raw_words(self):
        result = []
        for hist in self.histograms:
            if hist.handover is not None:
                result.extend(hist.raw)
        return result
