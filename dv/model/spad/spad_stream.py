# ==============================================================================
# spad_stream.py : seeded photon streams of a SPAD beam
# ==============================================================================
"""Seeded photon streams and their detections, per beam and shot.

Photons arrive as a Poisson number of signal photons per shot, Gaussian in
time about the return centre, on a uniform background that starts at code 0,
so the part of it ahead of the gate is the pre-gate background. Times are in
TDC codes (continuous). The detector then applies its non-paralyzable dead
time in codes: after a detection at time t it detects nothing before
t + dead_codes, whatever the bin width. With first-photon detection a shot
gives one detection at most. A detection's code is the floor of its time.
"""

from dataclasses import dataclass

import numpy as np

CODE_MAX = 0xFFFF


@dataclass
class Return:
    centre: float
    sigma: float
    signal: float
    background: float
    span: float

    def photons(self, rng):
        """Arrival times of one shot's photons, in codes, sorted."""
        signal = rng.normal(self.centre, self.sigma, rng.poisson(self.signal))
        background = rng.uniform(0.0, self.span, rng.poisson(self.background * self.span))
        times = np.concatenate([signal, background])
        times = times[(times >= 0.0) & (times < CODE_MAX + 1)]
        return np.sort(times)


def detect(times, dead_codes, first_photon):
    """Detections of a sorted photon stream with non-paralyzable dead time."""
    detections = []
    alive_from = -np.inf
    for t in times:
        if t >= alive_from:
            detections.append(int(t))
            if first_photon:
                break
            alive_from = t + dead_codes
    return detections


def shot_codes(rng, returns, dead_codes, first_photon, limit=None, shuffle=0.5):
    """Detected codes of every beam for one shot.

    ``returns`` holds one Return (or None for a silent beam) per beam. With
    ``limit`` each beam keeps its first ``limit`` detections, as a TDC whose
    window closes. The events of a beam are shuffled with probability
    ``shuffle`` and sent in code order otherwise.
    """
    codes = []
    for beam_return in returns:
        if beam_return is None:
            codes.append([])
            continue
        found = detect(beam_return.photons(rng), dead_codes, first_photon)
        if limit is not None:
            found = found[:limit]
        if rng.random() < shuffle:
            rng.shuffle(found)
        codes.append(found)
    return codes


def bus_cycles(codes, length, beams):
    """Bus cycles of one shot: (start, end, valid, codes) for each of length cycles.

    Beam b carries its i-th event in cycle i. The shot start is in cycle 0 and
    the shot end in the last cycle, and both carry events.
    """
    most = max((len(c) for c in codes), default=0)
    if most > length:
        raise ValueError(f"{most} events on one beam do not fit in a shot of {length} cycles")
    cycles = []
    for i in range(length):
        valid = 0
        values = [0] * beams
        for beam, beam_codes in enumerate(codes):
            if i < len(beam_codes):
                valid |= 1 << beam
                values[beam] = beam_codes[i]
        cycles.append((int(i == 0), int(i == length - 1), valid, values))
    return cycles


def histogram_truth(returns, shots):
    """Signal photons expected per beam over a histogram (generator's rate)."""
    return [0.0 if r is None else r.signal * shots for r in returns]
