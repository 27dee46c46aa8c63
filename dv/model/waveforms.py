# ==============================================================================
# waveforms.py : seeded lidar waveforms with float64 truth
# ==============================================================================
"""Synthetic receiver waveforms of a green and NIR bathymetric lidar.

Time is measured in samples on the bus sample index of the interface
specification (section 1.1): sample j of the bus is the value at time j. Every
shot has a true outgoing-pulse time on that axis, and every return time in the
truth is a range in samples from it.

    instrument = INSTRUMENTS["large"]
    scenes = [Scene(trigger=..., t0_time=..., ...), ...]
    render = render_case(instrument, scenes, cycles, np.random.default_rng(7))
"""

import math
from dataclasses import dataclass

import numpy as np
from scipy import special

FULL_SCALE = 4095
SAMPLE_RATE = 1.536e9
LIGHT_SPEED = 299_792_458.0
GROUP_INDEX_WATER = 1.34

# Extent of a Gaussian pulse that is rendered, in standard deviations
PULSE_SPAN = 8.0
# Extent of the volume-backscatter decay that is rendered, in decay lengths
DECAY_SPAN = 25.0
# A surface clips when a sample within this many pulse sigmas of it is at full scale
CLIP_SPAN = 3.0


# ------------------------------------------------------------------------------
# Instrument
# ------------------------------------------------------------------------------
@dataclass(frozen=True)
class Channel:
    kind: str             # "green" or "nir"
    gain: float           # amplitude of a return per unit of scene level, counts
    floor: float          # standard deviation of the noise floor, counts
    shot_noise: float     # noise variance added per count of signal
    baseline: float       # ADC offset, counts


@dataclass(frozen=True)
class Instrument:
    build: str
    channels: tuple
    pulse_sigma: float    # outgoing pulse and surface return, samples
    t0_amplitude: float   # nominal T0 pickoff amplitude, counts
    t0_jitter: float      # relative RMS of the pulse energy from shot to shot
    t0_baseline: float
    t0_floor: float
    fire_delay: float     # earliest outgoing pulse after the trigger's first sample
    fire_spread: float    # the pulse falls uniformly in fire_delay + [0, fire_spread)

    @property
    def nir(self):
        return next(i for i, c in enumerate(self.channels) if c.kind == "nir")

    @property
    def green(self):
        return [i for i, c in enumerate(self.channels) if c.kind == "green"]


def _segment(gain, baseline):
    return Channel("green", gain, floor=3.0, shot_noise=0.5, baseline=baseline)


# Pulse, T0 pickoff and firing of both builds
PULSE = dict(
    pulse_sigma=2.0,
    t0_amplitude=3000.0,
    t0_jitter=0.02,
    t0_baseline=100.0,
    t0_floor=2.0,
    fire_delay=32.0,
    fire_spread=8.0,
)

# Large build: six segmented green detectors, one deep green channel with a
# higher gain (and more excess noise), one NIR surface channel
LARGE = Instrument(
    build="large",
    channels=(
        _segment(1.00, 196.0),
        _segment(0.93, 204.0),
        _segment(1.06, 188.0),
        _segment(0.97, 211.0),
        _segment(1.03, 199.0),
        _segment(0.95, 207.0),
        Channel("green", 3.0, floor=4.0, shot_noise=1.5, baseline=215.0),
        Channel("nir", 1.0, floor=3.0, shot_noise=0.5, baseline=202.0),
    ),
    **PULSE,
)

# Small build: one green and one NIR channel
SMALL = Instrument(
    build="small",
    channels=(
        Channel("green", 1.0, floor=3.0, shot_noise=0.5, baseline=193.0),
        Channel("nir", 1.0, floor=3.0, shot_noise=0.5, baseline=206.0),
    ),
    **PULSE,
)

INSTRUMENTS = {"large": LARGE, "small": SMALL}


def water_samples(depth_m, group_index=GROUP_INDEX_WATER):
    """Two-way travel time of a vertical water column, in samples."""
    return 2.0 * group_index * depth_m * SAMPLE_RATE / LIGHT_SPEED


# ------------------------------------------------------------------------------
# Shot scene
# ------------------------------------------------------------------------------
@dataclass
class Scene:
    trigger: int                  # bus cycle of the trigger edge
    t0_time: float                # true outgoing-pulse time, samples
    t0_energy: float              # pulse energy relative to nominal
    surface_range: float          # surface return, samples from the outgoing pulse
    green_level: float            # green surface amplitude per unit channel gain
    nir_level: float              # NIR surface amplitude per unit channel gain
    volume_level: float = 0.0     # green backscatter at the surface, before the pulse blur
    volume_decay: float = 30.0    # 1/e length of the backscatter, samples
    bottom_depth: float = None    # bottom return, samples after the surface
    bottom_level: float = 0.0
    bottom_sigma: float = 2.0

    @property
    def surface_time(self):
        return self.t0_time + self.surface_range

    @property
    def bottom_time(self):
        if self.bottom_depth is None:
            return None
        return self.surface_time + self.bottom_depth


@dataclass
class Truth:
    scene: Scene
    surface_range: float
    bottom_range: float           # None without a bottom
    surface_amplitude: list       # noise-free peak per channel, counts
    bottom_amplitude: list
    surface_snr: list             # per channel, dB
    bottom_snr: list              # per channel, dB (None where the channel sees no bottom)
    surface_clipped: list         # per channel


# ------------------------------------------------------------------------------
# Pulse shapes
# ------------------------------------------------------------------------------
def gaussian(times, centre, sigma):
    return np.exp(-0.5 * ((times - centre) / sigma) ** 2)


def backscatter(times, start, sigma, decay):
    """Exponential decay from start, blurred by a Gaussian pulse of sigma.

    The convolution of exp(-u/decay) for u >= 0 with a unit-area Gaussian
    (an exponentially modified Gaussian), in log form so that it neither
    overflows before the surface nor loses precision far after it.
    """
    x = times - start
    log_value = (0.5 * (sigma / decay) ** 2 - x / decay
                 + special.log_ndtr(x / sigma - sigma / decay))
    return np.exp(log_value)


def t0_pulse(instrument, times, centre, energy):
    return instrument.t0_amplitude * energy * gaussian(times, centre, instrument.pulse_sigma)


# ------------------------------------------------------------------------------
# Signal to noise ratio
# ------------------------------------------------------------------------------
def snr_db(amplitude, floor):
    """Peak SNR: noise-free peak amplitude over the noise floor's standard deviation.

    The peak is that of the return pulse alone (the volume backscatter under
    it is not counted) before the ADC clips it. The floor is the noise without
    the signal's own shot noise.
    """
    if amplitude <= 0.0:
        return -math.inf
    return 20.0 * math.log10(amplitude / floor)


def lane_snr_db(amplitudes, floors, weights):
    """SNR of a weighted channel sum: sum of W a over the RMS of the summed floors."""
    amplitudes = np.asarray(amplitudes, dtype=np.float64)
    floors = np.asarray(floors, dtype=np.float64)
    weights = np.asarray(weights, dtype=np.float64)
    peak = float(weights @ amplitudes)
    spread = float(math.sqrt((weights ** 2) @ (floors ** 2)))
    if spread == 0.0:
        return -math.inf
    return snr_db(peak, spread)


# ------------------------------------------------------------------------------
# T0 lag of the nominal pulse
# ------------------------------------------------------------------------------
def t0_lag(instrument, threshold, phases=256):
    """Mean lag of the true outgoing-pulse time behind the T0 threshold crossing.

    The crossing is the linear interpolation of the interface specification,
    section 4.2, taken on the nominal noise-free pulse at every sub-sample
    phase and without the floor of the fraction. A real instrument calibrates
    this constant once. It is never taken from the data of a shot.
    """
    sigma = instrument.pulse_sigma
    samples = np.arange(-int(PULSE_SPAN * sigma) - 2, int(PULSE_SPAN * sigma) + 3)
    lags = []
    for phase in (np.arange(phases) + 0.5) / phases:
        values = instrument.t0_baseline + t0_pulse(instrument, samples.astype(np.float64),
                                                   phase, 1.0)
        above = values >= threshold
        hits = np.flatnonzero(above[1:] & ~above[:-1]) + 1
        if hits.size == 0:
            raise ValueError(f"the nominal T0 pulse never crosses {threshold}")
        s = hits[0]
        crossing = samples[s] - (values[s] - threshold) / (values[s] - values[s - 1])
        lags.append(phase - crossing)
    return float(np.mean(lags))


# ------------------------------------------------------------------------------
# Rendering
# ------------------------------------------------------------------------------
@dataclass
class Rendered:
    adc: np.ndarray       # [cycles, channels, 4] uint16
    t0: np.ndarray        # [cycles, 4] uint16
    truth: list


def _span(centre_low, centre_high, margin, samples):
    low = max(0, int(math.floor(centre_low - margin)))
    high = min(samples, int(math.ceil(centre_high + margin)) + 1)
    return low, high


def render_case(instrument, scenes, cycles, rng):
    samples = 4 * cycles
    channels = instrument.channels
    sigma = instrument.pulse_sigma
    signal = np.zeros((len(channels), samples), dtype=np.float64)
    t0_signal = np.zeros(samples, dtype=np.float64)

    for scene in scenes:
        low, high = _span(scene.t0_time, scene.t0_time, PULSE_SPAN * sigma, samples)
        times = np.arange(low, high, dtype=np.float64)
        t0_signal[low:high] += t0_pulse(instrument, times, scene.t0_time, scene.t0_energy)

        surface = scene.surface_time
        bottom = scene.bottom_time
        end = surface + DECAY_SPAN * scene.volume_decay
        if bottom is not None:
            end = max(end, bottom + PULSE_SPAN * scene.bottom_sigma)
        low, high = _span(surface, end, PULSE_SPAN * sigma, samples)
        times = np.arange(low, high, dtype=np.float64)
        surface_shape = gaussian(times, surface, sigma)
        volume_shape = backscatter(times, surface, sigma, scene.volume_decay)
        bottom_shape = (gaussian(times, bottom, scene.bottom_sigma) if bottom is not None
                        else np.zeros_like(times))
        for index, channel in enumerate(channels):
            if channel.kind == "nir":
                signal[index, low:high] += channel.gain * scene.nir_level * surface_shape
                continue
            signal[index, low:high] += channel.gain * (
                scene.green_level * surface_shape
                + scene.volume_level * volume_shape
                + scene.bottom_level * bottom_shape)

    # Shot noise: variance grows with the signal on top of the floor
    floors = np.array([c.floor for c in channels])[:, None]
    excess = np.array([c.shot_noise for c in channels])[:, None]
    spread = np.sqrt(floors ** 2 + excess * np.maximum(signal, 0.0))
    noisy = signal + spread * rng.standard_normal(signal.shape)
    baselines = np.array([c.baseline for c in channels])[:, None]
    adc = np.clip(np.rint(baselines + noisy), 0, FULL_SCALE).astype(np.uint16)

    t0_noisy = t0_signal + instrument.t0_floor * rng.standard_normal(samples)
    t0 = np.clip(np.rint(instrument.t0_baseline + t0_noisy), 0, FULL_SCALE).astype(np.uint16)

    truth = [shot_truth(instrument, scene, adc) for scene in scenes]
    return Rendered(
        adc=adc.reshape(len(channels), cycles, 4).transpose(1, 0, 2).copy(),
        t0=t0.reshape(cycles, 4),
        truth=truth,
    )


def shot_truth(instrument, scene, adc):
    channels = instrument.channels
    surface_amplitude = []
    bottom_amplitude = []
    for channel in channels:
        if channel.kind == "nir":
            surface_amplitude.append(channel.gain * scene.nir_level)
            bottom_amplitude.append(0.0)
        else:
            surface_amplitude.append(channel.gain * scene.green_level)
            bottom_amplitude.append(channel.gain * scene.bottom_level
                                    if scene.bottom_depth is not None else 0.0)

    surface = scene.surface_time
    margin = CLIP_SPAN * instrument.pulse_sigma
    low = max(0, int(math.ceil(surface - margin)))
    high = min(adc.shape[1], int(math.floor(surface + margin)) + 1)
    clipped = [bool((adc[index, low:high] >= FULL_SCALE).any()) for index in range(len(channels))]

    return Truth(
        scene=scene,
        surface_range=scene.surface_range,
        bottom_range=(scene.surface_range + scene.bottom_depth
                      if scene.bottom_depth is not None else None),
        surface_amplitude=surface_amplitude,
        bottom_amplitude=bottom_amplitude,
        surface_snr=[snr_db(a, c.floor) for a, c in zip(surface_amplitude, channels)],
        bottom_snr=[snr_db(a, c.floor) if c.kind == "green" and scene.bottom_depth is not None
                    else None for a, c in zip(bottom_amplitude, channels)],
        surface_clipped=clipped,
    )
