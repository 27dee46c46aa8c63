# ==============================================================================
# case_settings.py : register settings of the top-level case generators
# ==============================================================================
"""Templates, gain tables and the register profile that gen_cases.py and
gen_reconfig.py build their cases on."""

import numpy as np

import calibration
import dsp
import regs
from stimulus import Wave

# ------------------------------------------------------------------------------
# Build figures
# ------------------------------------------------------------------------------
# CH_ENABLE, channel weights, COMBINE_SHIFT, NIR_GAIN and GAIN_STEP
CHANNELS = {
    "large": (0xFF, [2, 2, 2, 2, 2, 2, 3, 4], 2, 6144, 3),
    "small": (0x3, [3, 2], 1, 5120, 2),
}


# ------------------------------------------------------------------------------
# Tables
# ------------------------------------------------------------------------------
def template(amplitude, sigma, lobe=0.0):
    taps = np.arange(regs.TAPS) - (regs.TAPS - 1) / 2
    shape = amplitude * np.exp(-0.5 * (taps / sigma) ** 2)
    shape -= lobe * np.exp(-0.5 * (taps / (3 * sigma)) ** 2)
    coefficients = np.rint(shape).astype(int)
    assert (coefficients == coefficients[::-1]).all()
    return [int(c) & 0xFFF for c in coefficients]


def gain_table(seed, low, high, ripple, jitter):
    """Ramp from low to high over the whole table with a seeded sine ripple
    and jitter, Q4.12."""
    rng = np.random.default_rng(seed)
    index = np.arange(regs.TABLE_ENTRIES)
    ramp = low + (high - low) * index / (regs.TABLE_ENTRIES - 1)
    wobble = ripple * np.sin(index / 9.0 + rng.uniform(0, 6))
    wobble = wobble + rng.integers(-jitter, jitter + 1, index.size)
    return np.clip(np.rint(ramp + wobble), 0, 0xFFFF).astype(np.int64)


def entries_for(values, build):
    figures = regs.FIGURES[build]
    used = dsp.table_entries_used(values[regs.GAIN_STEP], figures.gate)
    return min(int(used[-1]) + 9, regs.TABLE_ENTRIES)


def decay_entries_for(values, build):
    used = dsp.table_entries_used(values[regs.DECAY_STEP], regs.FIGURES[build].gate)
    return int(used[-1]) + 1


# ------------------------------------------------------------------------------
# Profile
# ------------------------------------------------------------------------------
def profile(build, filt, factor, bottom_factor, decay_step, changes=None):
    """Settings of a case as {offset: value}, in the order they are written,
    with the given FILT_SHIFT, SURF_FACTOR, BOT_FACTOR and DECAY_STEP."""
    figures = regs.FIGURES[build]
    values = {}
    enable, weights, combine, nir_gain, step = CHANNELS[build]
    values[regs.CH_ENABLE] = enable
    values.update({
        regs.SHOTS: 1,
        regs.T0_WINDOW: 0 | 16 << 16,
        regs.T0_THRESHOLD: 1800,
        regs.T0_NOMINAL: 14,
        regs.GATE_DELAY: 1200,
        regs.DELAY_MIN: 40,
        regs.DELAY_MAX: 60000,
        regs.TRACK_CTRL: 6 << 8,
    })
    for channel, weight in enumerate(weights):
        values[regs.WEIGHT + 4 * channel] = weight
    green = template(400, 2.5)
    nir = template(600, 1.8, lobe=40)
    # The green offset holds the tail correction of a lone pulse of the
    # waves' width (section 5.4)
    green_offset = calibration.green_offset(green, filt & 0x1F, Wave.sigma)
    values.update({
        regs.COMBINE_SHIFT: combine,
        regs.NIR_GAIN: nir_gain,
        regs.GAIN_STEP: step,
        regs.FILT_SHIFT: filt,
        regs.SURF_FACTOR: factor,
        regs.SURF_WINDOW: 16,
        regs.LANE_OFFSET: green_offset | ((128 - 40) & 0xFFFF) << 16,
        regs.BOT_BLANK: 24,
        regs.BOT_FACTOR: bottom_factor,
        regs.BOT_WIDTH: 3 | 63 << 8,
        regs.SHALLOW_LIMIT: 3,
        regs.DECAY_STEP: decay_step,
    })
    for tap in range(regs.TAPS):
        values[regs.COEF_GREEN + 4 * tap] = green[tap]
        values[regs.COEF_NIR + 4 * tap] = nir[tap]
    values.update(changes or {})
    assert all(regs.decode(a, figures)[0] == "setting" for a in values)
    return values
