# ==============================================================================
# regs.py : register map, build figures and setting copies
# ==============================================================================
"""Register map and setting copies of the Sliders-LRP reference model.

The map follows the interface specification, section 8.2. A setting copy is a
plain dictionary from register offset to its masked value; ``Settings`` gives
the decoded fields of one copy.
"""

from dataclasses import dataclass


# ------------------------------------------------------------------------------
# Build figures
# ------------------------------------------------------------------------------
@dataclass(frozen=True)
class Figures:
    name: str
    channels: int
    nir: int
    gate: int
    max_shots: int
    queue: int

    @property
    def green(self):
        return [channel for channel in range(self.channels) if channel != self.nir]

    @property
    def log2_gate(self):
        return self.gate.bit_length() - 1

    @property
    def build_word(self):
        return (self.channels
                | self.log2_gate << 8
                | self.max_shots << 16
                | self.queue << 24)

    @property
    def stim_bits(self):
        return 2 * self.channels + 1 + 48 + 48 * self.channels


FIGURES = {
    "large": Figures("large", 8, 7, 2048, 64, 8),
    "small": Figures("small", 2, 1, 1024, 16, 4),
}


# ------------------------------------------------------------------------------
# Offsets
# ------------------------------------------------------------------------------
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
SEQ_NEXT = 0x010
CH_ENABLE = 0x100
SHOTS = 0x104
T0_WINDOW = 0x108
T0_THRESHOLD = 0x10C
T0_NOMINAL = 0x110
GATE_DELAY = 0x114
DELAY_MIN = 0x118
DELAY_MAX = 0x11C
TRACK_CTRL = 0x120
TRACK_TARGET = 0x124
TRACK_STEP = 0x128
WEIGHT = 0x140
COMBINE_SHIFT = 0x160
NIR_GAIN = 0x164
GAIN_STEP = 0x168
FILT_SHIFT = 0x16C
SURF_FACTOR = 0x170
SURF_WINDOW = 0x174
LANE_OFFSET = 0x178
BOT_BLANK = 0x180
BOT_FACTOR = 0x184
BOT_WIDTH = 0x188
BOT_CONF_MIN = 0x18C
SHALLOW_LIMIT = 0x190
DECAY_STEP = 0x194
GROUP_INDEX = 0x198
GREEN_TAIL = 0x19C
DECAY_MODE = 0x1A0
COEF_GREEN = 0x200
COEF_NIR = 0x280
GAIN_TABLE = 0x1000
DECAY_TABLE = 0x1800
TABLE_WORDS = 512
TABLE_ENTRIES = 1024
TAPS = 24

ID_VALUE = 0x534C5250

CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_CLEAR = 1 << 2

STATUS_BUSY = 1 << 0
STATUS_ERR = 1 << 1
STATUS_IDLE = 1 << 2
STATUS_GAIN_BANK = 1 << 4
STATUS_GAIN_PENDING = 1 << 5
STATUS_DECAY_BANK = 1 << 6
STATUS_DECAY_PENDING = 1 << 7
STATUS_ACTIVE_GEN = 0xF << 8
STATUS_STAGED_GEN = 0xF << 12

DECAY_MODE_REF = 1 << 0
DECAY_MODE_PHASE = 1 << 1
DECAY_MODE_LEAD_SHIFT = 8
DECAY_MODE_LEAD = 0x3 << DECAY_MODE_LEAD_SHIFT
DECAY_MODE_MASK = DECAY_MODE_REF | DECAY_MODE_PHASE | DECAY_MODE_LEAD


def decay_lead(mode):
    """LEAD field of a DECAY_MODE value, in bins."""
    return (mode & DECAY_MODE_LEAD) >> DECAY_MODE_LEAD_SHIFT


COUNTERS = [
    "TRIGGERS", "RECORDS", "DROPPED", "OVERRUNS", "T0_MISSING",
    "DEFERRED", "INVALID", "SKEW", "NAV_STALE", "SATURATED",
]
COUNTER_BASE = 0x300
COUNTER_MAX = (1 << 32) - 1

OKAY = 0
SLVERR = 2


# ------------------------------------------------------------------------------
# Setting registers: offset, name, field mask, default
# ------------------------------------------------------------------------------
def setting_table(figures):
    rows = [
        (CH_ENABLE, "CH_ENABLE", (1 << figures.channels) - 1, (1 << figures.channels) - 1),
        (SHOTS, "SHOTS", 0x7F, 1),
        (T0_WINDOW, "T0_WINDOW", 0x03FF03FF, 64 << 16),
        (T0_THRESHOLD, "T0_THRESHOLD", 0xFFF, 2048),
        (T0_NOMINAL, "T0_NOMINAL", 0xFFFF, 0),
        (GATE_DELAY, "GATE_DELAY", 0xFFFF, 256),
        (DELAY_MIN, "DELAY_MIN", 0xFFFF, 0),
        (DELAY_MAX, "DELAY_MAX", 0xFFFF, 0xFFFF),
        (TRACK_CTRL, "TRACK_CTRL", 0xFF01, 8 << 8),
        (TRACK_TARGET, "TRACK_TARGET", 0xFFFFF, 0),
        (TRACK_STEP, "TRACK_STEP", 0xFFFF, 64),
    ]
    rows += [(WEIGHT + 4 * channel, f"WEIGHT[{channel}]", 0xFF, 1)
             for channel in range(figures.channels)]
    rows += [
        (COMBINE_SHIFT, "COMBINE_SHIFT", 0x1F, 0),
        (NIR_GAIN, "NIR_GAIN", 0xFFFF, 4096),
        (GAIN_STEP, "GAIN_STEP", 0x3, 0),
        (FILT_SHIFT, "FILT_SHIFT", 0x1F1F, 0),
        (SURF_FACTOR, "SURF_FACTOR", 0xFFFFFFFF, 1024 | 1024 << 16),
        (SURF_WINDOW, "SURF_WINDOW", 0x3F, 8),
        (LANE_OFFSET, "LANE_OFFSET", 0xFFFFFFFF, 0),
        (BOT_BLANK, "BOT_BLANK", 0x3FF, 24),
        (BOT_FACTOR, "BOT_FACTOR", 0xFFFF, 1024),
        (BOT_WIDTH, "BOT_WIDTH", 0x3F3F, 1 | 63 << 8),
        (BOT_CONF_MIN, "BOT_CONF_MIN", 0x1F, 0),
        (SHALLOW_LIMIT, "SHALLOW_LIMIT", 0xFF, 3),
        (DECAY_STEP, "DECAY_STEP", 0x3, 0),
        (GROUP_INDEX, "GROUP_INDEX", 0xFFFFFF, 5620367),
        (GREEN_TAIL, "GREEN_TAIL", 0x1F00FF, 80 | 8 << 16),
        (DECAY_MODE, "DECAY_MODE", DECAY_MODE_MASK, 0),
    ]
    rows += [(COEF_GREEN + 4 * tap, f"COEF_GREEN[{tap}]", 0xFFF, 0) for tap in range(TAPS)]
    rows += [(COEF_NIR + 4 * tap, f"COEF_NIR[{tap}]", 0xFFF, 0) for tap in range(TAPS)]
    return {offset: (name, mask, default) for offset, name, mask, default in rows}


def default_copy(figures):
    return {offset: default for offset, (_, _, default) in setting_table(figures).items()}


# ------------------------------------------------------------------------------
# Address decode
# ------------------------------------------------------------------------------
def decode(address, figures):
    """Return (kind, detail) for a byte address; kind None when unmapped."""
    address &= 0x1FFC
    if address == ID:
        return "const", ID_VALUE
    if address == BUILD:
        return "const", figures.build_word
    if address == CTRL:
        return "ctrl", None
    if address == STATUS:
        return "status", None
    if address == SEQ_NEXT:
        return "seq", None
    table = setting_table(figures)
    if address in table:
        return "setting", table[address]
    if COUNTER_BASE <= address < COUNTER_BASE + 4 * len(COUNTERS):
        return "counter", (address - COUNTER_BASE) // 4
    if GAIN_TABLE <= address < GAIN_TABLE + 4 * TABLE_WORDS:
        return "gain", (address - GAIN_TABLE) // 4
    if DECAY_TABLE <= address < DECAY_TABLE + 4 * TABLE_WORDS:
        return "decay", (address - DECAY_TABLE) // 4
    return None, None


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def name_of(address, figures):
    kind, detail = decode(address, figures)
    if kind == "setting":
        return detail[0]
    if kind == "counter":
        return "CNT_" + COUNTERS[detail]
    if kind in ("gain", "decay"):
        return f"{kind.upper()}_TABLE[{detail}]"
    names = {ID: "ID", BUILD: "BUILD", CTRL: "CTRL", STATUS: "STATUS", SEQ_NEXT: "SEQ_NEXT"}
    return names.get(address & 0x1FFC, f"0x{address:03X}")


# ------------------------------------------------------------------------------
# Decoded view of one setting copy
# ------------------------------------------------------------------------------
def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Settings:
    def __init__(self, copy, figures):
        self.copy = dict(copy)
        self.figures = figures

    def __getitem__(self, offset):
        return self.copy[offset]

    @property
    def ch_enable(self):
        return [bool(self.copy[CH_ENABLE] >> channel & 1)
                for channel in range(self.figures.channels)]

    @property
    def shots(self):
        value = self.copy[SHOTS]
        return min(max(value, 1), self.figures.max_shots)

    @property
    def t0_start(self):
        return self.copy[T0_WINDOW] & 0x3FF

    @property
    def t0_length(self):
        return max(self.copy[T0_WINDOW] >> 16 & 0x3FF, 1)

    @property
    def t0_threshold(self):
        return self.copy[T0_THRESHOLD]

    @property
    def t0_nominal(self):
        return self.copy[T0_NOMINAL]

    @property
    def gate_delay(self):
        return self.copy[GATE_DELAY]

    @property
    def delay_min(self):
        return self.copy[DELAY_MIN]

    @property
    def delay_max(self):
        return self.copy[DELAY_MAX]

    @property
    def tracking(self):
        return bool(self.copy[TRACK_CTRL] & 1)

    @property
    def weights(self):
        return [self.copy[WEIGHT + 4 * channel] for channel in range(self.figures.channels)]

    @property
    def combine_shift(self):
        return self.copy[COMBINE_SHIFT]

    @property
    def nir_gain(self):
        return self.copy[NIR_GAIN]

    @property
    def gain_step(self):
        return self.copy[GAIN_STEP]

    @property
    def filt_shift(self):
        return self.copy[FILT_SHIFT] & 0x1F, self.copy[FILT_SHIFT] >> 8 & 0x1F

    @property
    def surf_factor(self):
        return self.copy[SURF_FACTOR] & 0xFFFF, self.copy[SURF_FACTOR] >> 16

    @property
    def surf_window(self):
        return min(max(self.copy[SURF_WINDOW], 1), 32)

    @property
    def lane_offset(self):
        value = self.copy[LANE_OFFSET]
        return signed(value, 16), signed(value >> 16, 16)

    @property
    def green_tail(self):
        """Tail weight (Q0.8) and distance in bins of the green fit."""
        return self.copy[GREEN_TAIL] & 0xFF, self.copy[GREEN_TAIL] >> 16 & 0x1F

    @property
    def decay_mode(self):
        """REF and PHASE bits and the LEAD field of DECAY_MODE."""
        mode = self.copy[DECAY_MODE]
        return (bool(mode & DECAY_MODE_REF), bool(mode & DECAY_MODE_PHASE),
                decay_lead(mode))

    @property
    def coef_green(self):
        return [signed(self.copy[COEF_GREEN + 4 * tap], 12) for tap in range(TAPS)]

    @property
    def coef_nir(self):
        return [signed(self.copy[COEF_NIR + 4 * tap], 12) for tap in range(TAPS)]
