# ==============================================================================
# ranging.py : depth arithmetic, nav tag matching and gate tracker
# ==============================================================================
"""Range unit of the reference model (interface specification, sections 5.6,
5.7 and 7).

``depth()`` is the fixed-point depth and horizontal offset. ``NavMatcher`` is
the tag FIFO of the nav stream, stepped once per cycle. ``NavStream`` drives
the beats of a stimulus the way the testbench does. ``Tracker`` holds the
gate tracker's value.
"""

import math
from collections import deque
from dataclasses import dataclass, field

# ------------------------------------------------------------------------------
# Readings of sections 5.6, 5.7, 7 and 8.2 that their text leaves open
# ------------------------------------------------------------------------------
# Section 7: "the latest sine taken" is the sine of the latest beat matched
# to a shot ("that beat is taken and its sine used"). The other reading,
# "received", is the sine of the latest beat taken into the FIFO.
LATEST_SINE_FROM = "matched"

# Section 7: s_nav_tready in a cycle shows room before that cycle's pops, so
# a full FIFO stays not ready in the cycle in which a match frees a place.
TREADY_SEES_SAME_CYCLE_POP = False

# Section 7: a beat handshaken in a cycle in which the FIFO is emptied
# (disabled, no shot in flight) is emptied with it. The flush keeps the
# latest sine, which only a reset clears.
FLUSH_DROPS_SAME_CYCLE_BEAT = True
FLUSH_CLEARS_LATEST_SINE = False

# Sections 7 and 8.2: CNT_NAV_STALE counts records flagged NAV_STALE that
# enter the output queue, in their slot cycle, as the other record counters.
# A record dropped at a full queue is not counted, but its match still
# updates the FIFO and the latest sine.
NAV_STALE_COUNTED_AT_SLOT = True

# Section 5.6: GROUP_INDEX 0 has no defined result. The model refuses it, so
# cases must keep GROUP_INDEX above 0.
GROUP_INDEX_ZERO_ALLOWED = False

# Section 5.7: the tracker runs after every FINAL record whatever the
# tracking enable holds, because the enable only selects the source of the
# delay at placement. It also runs for a FINAL record that is later dropped
# at a full output queue, because the range unit sits ahead of the queue.
TRACK_WHILE_DISABLED = True
TRACK_DROPPED_RECORDS = True

# Section 5.7: the surface position p is the reported surface's corrected
# position (section 5.4, Q12.8, offset included), not the surface range.
TRACK_POSITION = "reported_position"

# ------------------------------------------------------------------------------
# Figures
# ------------------------------------------------------------------------------
PATH_FACTOR = 1598893 << 8
DEPTH_LIMIT = 65535
HORIZ_LIMIT = 32767
TRIG_FRACTION = 18
SINE_LIMIT = (1 << TRIG_FRACTION) - 1
INDEX_FRACTION = 22
BEAM_FRACTION = 15
ROUND_SHIFT = 8 + TRIG_FRACTION
NAV_DEPTH = 16
TAG_MASK = 0xFFFF
TAG_EARLIER_LOW = 1
TAG_EARLIER_HIGH = 32767
MATCH_LAG = 2
TRACKER_LATENCY = 100
DELAY_LIMIT = 65535
MISS_LIMIT = 255


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# ------------------------------------------------------------------------------
# Range and depth (section 5.6)
# ------------------------------------------------------------------------------
@dataclass
class Depth:
    depth_mm: int
    horiz_mm: int
    sin_w: int
    cos_w: int
    path: int


def depth_detail(water_path, sine, group_index):
    """Depth with its intermediate values. sine is signed Q1.15, group_index Q2.22."""
    if group_index == 0:
        if not GROUP_INDEX_ZERO_ALLOWED:
            raise ValueError("GROUP_INDEX 0 has no defined depth")
        return Depth(0, 0, 0, 0, 0)
    # Both rounded to nearest (section 5.6)
    shift = TRIG_FRACTION + INDEX_FRACTION - BEAM_FRACTION
    sin_w = min(SINE_LIMIT, ((abs(sine) << (shift + 1)) + group_index) // (2 * group_index))
    cos_w = (math.isqrt((1 << (2 * TRIG_FRACTION + 2)) - 4 * sin_w * sin_w) + 1) // 2
    path = water_path * PATH_FACTOR // group_index
    half = 1 << (ROUND_SHIFT - 1)
    depth_mm = min(DEPTH_LIMIT, (path * cos_w + half) >> ROUND_SHIFT)
    horiz = min(HORIZ_LIMIT, (path * sin_w + half) >> ROUND_SHIFT)
    if sine < 0:
        horiz = -horiz
    elif sine == 0:
        horiz = 0
    return Depth(depth_mm, horiz, sin_w, cos_w, path)


def depth(water_path, sine, group_index):
    """(depth_mm, horiz_mm) from W (Q10.8), sigma (Q1.15) and n (Q2.22)."""
    result = depth_detail(water_path, sine, group_index)
    return result.depth_mm, result.horiz_mm


# ------------------------------------------------------------------------------
# Nav tag FIFO (section 7)
# ------------------------------------------------------------------------------
@dataclass
class NavMatch:
    tag: int
    sine: int
    stale: bool
    dropped: list = field(default_factory=list)


def beat_tag(data):
    return data & TAG_MASK


def beat_sine(data):
    return signed16(data >> 16)


def tag_earlier(beat, shot):
    """A beat's tag is earlier than the shot's: the 16-bit difference lies in 1 to 32,767."""
    difference = (shot - beat) & TAG_MASK
    return TAG_EARLIER_LOW <= difference <= TAG_EARLIER_HIGH


class NavMatcher:
    """Tag FIFO and latest sine. Call ``step`` once per working cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.fifo = deque()
        self.latest = 0

    @property
    def tready(self):
        return len(self.fifo) < NAV_DEPTH

    def match(self, seq):
        """Match a shot whose gate ended two cycles ago; pops what it uses."""
        tag = seq & TAG_MASK
        dropped = []
        while self.fifo and tag_earlier(beat_tag(self.fifo[0]), tag):
            dropped.append(self.fifo.popleft())
        if self.fifo and beat_tag(self.fifo[0]) == tag:
            self.latest = beat_sine(self.fifo.popleft())
            return NavMatch(tag, self.latest, False, dropped)
        return NavMatch(tag, self.latest, True, dropped)

    def step(self, tvalid, tdata, match_seq=None, flush=False):
        """One cycle: returns (beat taken, NavMatch or None).

        The match sees the beats taken up to the cycle before, so a beat
        must be taken by cycle E + 1 to count for a shot matched in E + 2.
        """
        ready = self.tready
        result = None
        if match_seq is not None:
            result = self.match(match_seq)
        if TREADY_SEES_SAME_CYCLE_POP:
            ready = self.tready
        taken = bool(tvalid) and ready
        if taken:
            self.fifo.append(tdata & ((1 << 64) - 1))
            if LATEST_SINE_FROM == "received":
                self.latest = beat_sine(tdata)
        if flush:
            kept = self.fifo[-1] if taken and not FLUSH_DROPS_SAME_CYCLE_BEAT else None
            self.fifo.clear()
            if kept is not None:
                self.fifo.append(kept)
            if FLUSH_CLEARS_LATEST_SINE:
                self.latest = 0
        return taken, result


class NavStream:
    """Beats of a stimulus, each offered from its cycle on and held until taken."""

    def __init__(self, beats):
        firsts = [first for first, _ in beats]
        if firsts != sorted(firsts):
            raise ValueError("nav beats must be offered in the order of their first cycles")
        self.pending = deque(beats)
        self.taken = []

    def offer(self, cycle):
        if self.pending and self.pending[0][0] <= cycle:
            return True, self.pending[0][1]
        return False, 0

    def accept(self, cycle):
        first, data = self.pending.popleft()
        self.taken.append((first, cycle, data))


# ------------------------------------------------------------------------------
# Gate tracker (section 5.7)
# ------------------------------------------------------------------------------
@dataclass
class TrackStep:
    surface: bool
    position: int
    delay: int
    error: int
    misses: int
    value: int


class Tracker:
    def __init__(self):
        self.reset()

    def reset(self):
        self.value = None
        self.misses = 0
        self.history = []

    def final_record(self, surface, position, delay, target, step, hold):
        """Update after a FINAL record; position is Q12.8, target Q12.8."""
        error = None
        if surface:
            error = clamp((position - target) // 256, -step, step)
            self.value = clamp(delay + error, 0, DELAY_LIMIT)
            self.misses = 0
        else:
            self.misses = min(self.misses + 1, MISS_LIMIT)
            if self.misses >= hold:
                self.value = None
        self.history.append(TrackStep(surface, position, delay, error, self.misses, self.value))
        return self.value

    def source(self, tracking, gate_delay):
        """Delay source of a k = 0 shot before the clamp of section 4.3."""
        if tracking and self.value is not None:
            return self.value
        return gate_delay
