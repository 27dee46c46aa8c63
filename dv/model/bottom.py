# ==============================================================================
# bottom.py : bottom search on the green lane
# ==============================================================================
"""Bottom search of the reference model (interface specification, section
5.5), from the green lane's filtered samples and both lanes' surfaces.

``search()`` returns a ``Bottom`` with the record's bottom fields and flags
and a trace of the start, its lead, amplitudes and phase of DECAY_MODE,
the residual, every candidate, the kept list and the selection.
"""

from dataclasses import dataclass, field

import numpy as np

import regs

# ------------------------------------------------------------------------------
# Readings of section 5.5 that its text leaves open
# ------------------------------------------------------------------------------
# SHALLOW follows the merged width alone. It is set with or without a
# selected bottom (NO_BOTTOM may be set as well), and never without a start.
SHALLOW_NEEDS_BOTTOM = False

# The candidate width compared with BOT_WIDTH is the capped width (63 at most),
# the value the record carries.
WIDTH_LIMITS_ON_CAPPED = True

# ------------------------------------------------------------------------------
# Figures of section 5.5
# ------------------------------------------------------------------------------
NIR_DECISION_LEAD = 16
NIR_START_SPAN = 16
GAP_CLOSE = 4
KEPT = 8
WIDTH_LIMIT = 63
CONF_LIMIT = 31
FRACTION_LIMIT = 128
PHASE_LIMIT = 255
# Filter support of output bin b: input bins b - 11 to b + 12 (section 5.3)
FILTER_LEAD = 11
FILTER_LAG = 12
POSITION_LIMIT = (1 << 20) - 1
WATER_PATH_LIMIT = (1 << 18) - 1
AMP_LIMIT = 0xFFFF
TABLE_LAST = 1023
WINDOW_LIMIT = 32
# Green start on the rising edge (LEAD above 0 with PHASE): the quarter level
# is floor(y(m) / 4), bins m - 1 to m - 6 are searched for the crossing, and
# the start's reference lies 1209/256 bin after it
EDGE_SHIFT = 2
EDGE_SPAN = 6
EDGE_DISTANCE = 1209
# Decay-table entries are unsigned Q1.15
DECAY_SHIFT = 15

LANE_NIR = "nir"
LANE_GREEN = "green"


# ------------------------------------------------------------------------------
# Inputs and results
# ------------------------------------------------------------------------------
@dataclass(frozen=True)
class BottomSettings:
    blank: int = 24
    factor: int = 1024
    width_min: int = 1
    width_max: int = 63
    conf_min: int = 0
    shallow_limit: int = 3
    decay_step: int = 0
    offset_green: int = 0
    offset_nir: int = 0
    window: int = 8
    ref: bool = False
    phase: bool = False
    lead: int = 0

    @classmethod
    def from_copy(cls, copy):
        """Decoded from a setting copy (register offset to masked value)."""
        def signed16(value):
            value &= 0xFFFF
            return value - 0x10000 if value & 0x8000 else value

        return cls(
            blank=copy[regs.BOT_BLANK] & 0x3FF,
            factor=copy[regs.BOT_FACTOR] & 0xFFFF,
            width_min=copy[regs.BOT_WIDTH] & 0x3F,
            width_max=copy[regs.BOT_WIDTH] >> 8 & 0x3F,
            conf_min=copy[regs.BOT_CONF_MIN] & 0x1F,
            shallow_limit=copy[regs.SHALLOW_LIMIT] & 0xFF,
            decay_step=copy[regs.DECAY_STEP] & 0x3,
            offset_green=signed16(copy[regs.LANE_OFFSET]),
            offset_nir=signed16(copy[regs.LANE_OFFSET] >> 16),
            window=copy[regs.SURF_WINDOW] & 0x3F,
            ref=bool(copy[regs.DECAY_MODE] & regs.DECAY_MODE_REF),
            phase=bool(copy[regs.DECAY_MODE] & regs.DECAY_MODE_PHASE),
            lead=regs.decay_lead(copy[regs.DECAY_MODE]),
        )


@dataclass
class LaneSurface:
    """The parts of a lane's surface (section 5.4) that the search uses."""
    found: bool
    start: int = 0
    peak: int = 0
    position: int = 0
    edge: bool = False


@dataclass
class Candidate:
    opened: int
    closed: int = None
    above: int = 0
    peak: int = None
    amplitude: int = None
    threshold: int = 0
    conf: int = 0
    order: int = 0

    @property
    def width(self):
        return min(self.above, WIDTH_LIMIT)

    def describe(self):
        return (f"#{self.order} bins {self.opened}..{self.closed} width={self.width}"
                f" m={self.peak} amp={self.amplitude} thr={self.threshold} conf={self.conf}")


@dataclass
class Bottom:
    found: bool = False
    peak: int = 0
    fraction: int = 0
    position: int = 0
    amplitude: int = 0
    width: int = 0
    conf: int = 0
    edge: bool = False
    shallow: bool = False
    merged: int = 0
    water_path: int = 0
    start_lane: str = None
    start_edge: bool = False
    start: int = None
    lead: int = 0
    start_amp: int = 0
    start_position: int = 0
    reference_amp: int = 0
    phase: int = 0
    edge_bin: int = None
    edge_fraction: int = 0
    moved: np.ndarray = None
    candidates: list = field(default_factory=list)
    kept: list = field(default_factory=list)
    selected: Candidate = None
    residual: np.ndarray = None
    threshold: np.ndarray = None

    def fields(self):
        """Record fields of section 6.1 that the bottom fills (depth aside)."""
        if not self.found:
            return {"WATER_PATH": 0, "BOT_AMP": 0, "BOT_WIDTH": 0, "CONF": 0}
        return {
            "WATER_PATH": self.water_path,
            "BOT_AMP": min(self.amplitude, AMP_LIMIT),
            "BOT_WIDTH": self.width,
            "CONF": self.conf,
        }

    def describe(self):
        if self.start is None:
            return "  bottom no start"
        lines = [f"  bottom start {self.start_lane} s={self.start} k={self.lead}"
                 f" A={self.start_amp}"
                 f" A_r={self.reference_amp} p={self.phase}"
                 f"{'' if self.edge_bin is None else f' e={self.edge_bin} phi={self.edge_fraction}'}"
                 f" pos_start={self.start_position} merged={self.merged}"
                 f"{' SHALLOW' if self.shallow else ''}"]
        for candidate in self.candidates:
            kept = "kept" if candidate in self.kept else "dropped"
            chosen = " selected" if candidate is self.selected else ""
            lines.append(f"    {candidate.describe()} {kept}{chosen}")
        if self.found:
            lines.append(f"  bottom m={self.peak} frac={self.fraction} pos={self.position}"
                         f" amp={self.amplitude} width={self.width} conf={self.conf}"
                         f" water_path={self.water_path}{' EDGE' if self.edge else ''}")
        else:
            lines.append("  bottom none selected")
        return "\n".join(lines)


# ------------------------------------------------------------------------------
# Arithmetic
# ------------------------------------------------------------------------------
def table_curve(table, step, length):
    """Interpolated table value for offsets 0 to length - 1 (section 5.2)."""
    table = np.asarray(table, dtype=np.int64)
    offsets = np.arange(length, dtype=np.int64)
    index = offsets >> step
    rest = offsets - (index << step)
    first = table[np.minimum(index, TABLE_LAST)]
    second = table[np.minimum(index + 1, TABLE_LAST)]
    return first + (((second - first) * rest) >> step)


def start_phase(start, start_position, settings):
    """Distance in 1/256 bin from bin s + k to the start lane's surface in
    the green lane, clamped to +-255."""
    return clamp(start_position - 256 * (start + settings.lead) - settings.offset_green,
                 -PHASE_LIMIT, PHASE_LIMIT)


def start_amplitude(y, start, phase, settings):
    """A: y(s), or with LEAD and PHASE y read between bin s and bin
    s + sgn p, |p| / 256 of the way."""
    level = int(y[start])
    if settings.lead == 0 or not settings.phase or phase == 0:
        return max(0, level)
    neighbour_bin = start + (1 if phase > 0 else -1)
    neighbour = level
    if 0 <= neighbour_bin < len(y):
        neighbour = int(y[neighbour_bin])
    return max(0, level + ((abs(phase) * (neighbour - level)) >> 8))


def reference_amplitude(y, start, amplitude, settings):
    """A_r: A, or with REF the level of the last blanked bin (0 past the gate)."""
    if not settings.ref:
        return amplitude
    last = start + settings.blank
    if last > len(y) - 1:
        return 0
    return max(0, int(y[last]))


def moved_curve(curve, phase, blank):
    """E(0) to E(blank) from D(0) to D(blank) (curve), moved by phase p.

    E(j) = D(j) + floor(|p| (D(j - sgn p) - D(j)) / 256) for 1 <= j <= blank,
    E(0) = D(0), and D(blank + 1) is taken as D(blank)."""
    base = np.asarray(curve[:blank + 1], dtype=np.int64)
    moved = base.copy()
    if phase == 0 or blank == 0:
        return moved
    if phase > 0:
        neighbour = base[:-1]
    else:
        neighbour = np.append(base[2:], base[blank])
    moved[1:] = base[1:] + ((abs(phase) * (neighbour - base[1:])) >> 8)
    return moved


def parabola_fraction(a, p, q):
    numerator = q - a
    denominator = 2 * (2 * p - a - q)
    if denominator <= 0:
        return 0
    magnitude = min(FRACTION_LIMIT, (256 * abs(numerator)) // denominator)
    if numerator > 0:
        return magnitude
    if numerator < 0:
        return -magnitude
    return 0


def edge_bin(m, gate):
    """The fit reads bins m - 1 to m + 1, whose filter support leaves the gate."""
    return m - 1 - FILTER_LEAD < 0 or m + 1 + FILTER_LAG > gate - 1


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def decision_bin(surface, window, gate):
    window = min(max(window, 1), WINDOW_LIMIT)
    return min(surface.start + window - 1, gate - 1)


def start_bin(green, nir, settings, gate):
    """Start lane, start bin and start position, or (None, None, 0)."""
    if nir.found:
        use_nir = not green.found
        if green.found:
            use_nir = (decision_bin(nir, settings.window, gate)
                       <= decision_bin(green, settings.window, gate) + NIR_DECISION_LEAD)
        if use_nir:
            shift = (settings.offset_nir - settings.offset_green + 128) // 256
            start = clamp(nir.peak + shift - settings.lead, nir.peak - NIR_START_SPAN,
                          nir.peak + NIR_START_SPAN)
            start = clamp(start, 0, gate - 1)
            return LANE_NIR, start, nir.position
    if green.found:
        return LANE_GREEN, max(0, green.peak - settings.lead), green.position
    return None, None, 0


def green_edge(y, peak):
    """(e, phi) of a green start's rising edge, or None.

    y_q = floor(y(m) / 4); e - 1 is the highest of bins m - 1 down to m - 6
    (in the gate) with y at or below y_q, and the edge crosses y_q phi / 256
    bin before bin e."""
    level = int(y[peak]) >> EDGE_SHIFT
    for below in range(peak - 1, max(peak - 1 - EDGE_SPAN, -1), -1):
        if int(y[below]) <= level:
            edge = below + 1
            rise = int(y[edge]) - int(y[below])
            return edge, min(PHASE_LIMIT, (256 * (int(y[edge]) - level)) // rise)
    return None


def start_point(y, green, nir, settings, gate):
    """Start lane, start bin, start position, phase and the green edge
    (e, phi) or None; (None, None, 0, 0, None) without a start."""
    lane, start, position = start_bin(green, nir, settings, gate)
    if lane is None:
        return None, None, 0, 0, None
    if lane == LANE_GREEN and settings.lead > 0 and settings.phase:
        edge = green_edge(y, green.peak)
        if edge is not None:
            e, phi = edge
            reference = 256 * e - phi + EDGE_DISTANCE
            start = min((reference >> 8) - settings.lead, gate - 1)
            phase = clamp(reference - 256 * (start + settings.lead), -PHASE_LIMIT, PHASE_LIMIT)
            return lane, start, position, phase, edge
    return lane, start, position, start_phase(start, position, settings), None


# ------------------------------------------------------------------------------
# Search
# ------------------------------------------------------------------------------
def search(y, gain, noise, settings, decay, green, nir):
    """Bottom of one gate.

    y: green lane filtered samples (S bins); gain: green G(b) per bin; noise:
    green lane noise (Q16.4); decay: active decay table (1,024 entries);
    green, nir: lane surfaces with found, start (b0), peak (m) and position.
    """
    y = np.asarray(y, dtype=np.int64)
    gain = np.asarray(gain, dtype=np.int64)
    gate = len(y)
    result = Bottom()

    lane, start, start_position, phase, edge = start_point(y, green, nir, settings, gate)
    if lane is None:
        return result
    result.start_lane = lane
    # The start lane's surface has its own edge state when it is not the
    # reported one, that is a green start under an NIR surface
    result.start_edge = lane == LANE_GREEN and nir.found and green.edge
    result.start = start
    result.lead = settings.lead
    result.start_position = start_position
    result.phase = phase
    if edge is not None:
        result.edge_bin, result.edge_fraction = edge
    amplitude = start_amplitude(y, start, phase, settings)
    result.start_amp = amplitude
    reference = reference_amplitude(y, start, amplitude, settings)
    result.reference_amp = reference

    # Decay curve D, and E over the blanking
    length = gate - start
    curve = table_curve(decay, settings.decay_step, max(length, settings.blank + 2))
    moved = moved_curve(curve, phase if settings.phase else 0, settings.blank)
    result.moved = moved

    # Residual and threshold
    threshold = ((noise * gain) >> 12) * settings.factor >> 12
    residual = np.zeros(gate, dtype=np.int64)
    blanked = min(length, settings.blank + 1)
    residual[start:start + blanked] = (y[start:start + blanked]
                                       - ((amplitude * moved[:blanked]) >> DECAY_SHIFT))
    residual[start + blanked:] = (y[start + blanked:]
                                  - ((reference * curve[blanked:length]) >> DECAY_SHIFT))
    above = np.zeros(gate, dtype=bool)
    above[start:] = residual[start:] > threshold[start:]
    result.residual = residual
    result.threshold = threshold

    # Merged width: above bins from s + 1 to s + BOT_BLANK, not capped
    window_end = min(gate - 1, start + settings.blank)
    result.merged = int(np.count_nonzero(above[start + 1:window_end + 1]))
    result.shallow = result.merged > settings.shallow_limit

    # Candidates
    candidates = []
    current = None
    gap = 0
    for b in range(start + settings.blank + 1, gate):
        if current is None:
            if not above[b]:
                continue
            current = Candidate(opened=b, order=len(candidates))
        if above[b]:
            gap = 0
            current.above += 1
            value = int(residual[b])
            if current.amplitude is None or value > current.amplitude:
                current.amplitude = value
                current.peak = b
        else:
            gap += 1
        if gap == GAP_CLOSE or b == gate - 1:
            current.closed = b
            current.threshold = int(threshold[current.peak])
            if current.threshold == 0:
                current.conf = CONF_LIMIT
            else:
                current.conf = min(CONF_LIMIT, (4 * current.amplitude) // current.threshold)
            candidates.append(current)
            current = None
            gap = 0
    result.candidates = candidates

    # Ranking and selection
    ranked = sorted(candidates, key=lambda c: (-c.amplitude, c.order))
    result.kept = sorted(ranked[:KEPT], key=lambda c: c.order)
    eligible = []
    for candidate in result.kept:
        width = candidate.width if WIDTH_LIMITS_ON_CAPPED else candidate.above
        if (settings.width_min <= width <= settings.width_max
                and candidate.conf >= settings.conf_min):
            eligible.append(candidate)
    if SHALLOW_NEEDS_BOTTOM and not eligible:
        result.shallow = False
    if not eligible:
        return result
    chosen = max(eligible, key=lambda c: c.peak)
    result.selected = chosen

    # Fit and water path
    m = chosen.peak
    result.found = True
    result.peak = m
    result.amplitude = chosen.amplitude
    result.width = chosen.width
    result.conf = chosen.conf
    result.edge = edge_bin(m, gate)
    if 0 < m < gate - 1:
        result.fraction = parabola_fraction(int(residual[m - 1]), int(residual[m]),
                                            int(residual[m + 1]))
    result.position = clamp(256 * m + result.fraction + settings.offset_green, 0,
                            POSITION_LIMIT)
    result.water_path = clamp(result.position - start_position, 0, WATER_PATH_LIMIT)
    return result
