"""Perpendicular recording channel: tanh transitions, noise mix, frequency offset, asperities."""

import functools

import numpy as np
from scipy import signal

from jh_adc import OS, quantize_waveform

# Noise power shares, referenced to an all-transitions pattern
MIX = {"jitter": 0.70, "colored": 0.20, "electronic": 0.05, "width": 0.05}
HALF_WIDTH = 8  # bit periods of tanh correction kept on each side of a transition


def levels(segments, total_bits):
    """Magnetization per bit period: +1/-1 where written, 0 elsewhere."""
    x = np.zeros(total_bits, dtype=np.float64)
    for start, bits in segments:
        bits = np.asarray(bits, dtype=np.float64)
        x[start:start + bits.size] = 2.0 * bits - 1.0
    return x


def _render(x, t50, jitter, width, ppm, phase):
    """Waveform at OS points per bit from bit levels, with per-transition jitter and width."""
    total = x.size * OS
    steps = np.diff(np.concatenate([[0.0], x, [0.0]])) / 2.0
    index = np.flatnonzero(steps)
    amplitude = steps[index]
    jitter = np.concatenate([jitter, [0.0]])
    width = np.concatenate([width, [0.0]])
    scale = OS * (1.0 + ppm * 1e-6)
    times = (index + phase) * scale + jitter[index] * OS
    widths = t50 * OS * (1.0 + width[index])

    # Build the far-field levels, then correct around each transition
    delta = np.zeros(total + 1)
    np.add.at(delta, np.clip(np.ceil(times).astype(np.int64), 0, total), 2.0 * amplitude)
    out = np.cumsum(delta)[:total]
    span = HALF_WIDTH * OS
    offsets = np.arange(-span, span + 1)
    centres = np.ceil(times).astype(np.int64)
    for chunk in range(0, index.size, 4096):
        sl = slice(chunk, chunk + 4096)
        points = centres[sl, None] + offsets[None, :]
        corr = points - times[sl, None]
        far = np.copysign(1.0, corr)

        # Evaluate amplitude * (tanh(ln 3 * (point - time) / width) - far) in place and in this
        # order, which keeps the rounding of every point. A transition rises from -1/2 to +1/2
        # of its swing in one width.
        corr *= np.log(3.0)
        corr /= widths[sl, None]
        np.tanh(corr, out=corr)
        corr -= far
        corr *= amplitude[sl, None]

        # Add the rows in transition order, which np.add.at keeps for every point
        if centres[sl].min() >= span and centres[sl].max() + span < total:
            np.add.at(out, points.reshape(-1), corr.reshape(-1))
        else:
            inside = (points >= 0) & (points < total)
            np.add.at(out, points[inside], corr[inside])
    return out


@functools.lru_cache(maxsize=None)
def _unit_powers(t50):
    """Noise power per unit sigma of jitter and width variation on all transitions."""
    bits = np.arange(4096) % 2
    x = 2.0 * bits - 1.0
    zero = np.zeros(x.size)
    clean = _render(x, t50, zero, zero, 0.0, 0.0)
    rng = np.random.default_rng(0)
    small = 1e-3
    jittered = _render(x, t50, small * rng.standard_normal(x.size), zero, 0.0, 0.0)
    widened = _render(x, t50, zero, small * rng.standard_normal(x.size), 0.0, 0.0)
    core = slice(64 * OS, -64 * OS)
    return (np.mean((jittered - clean)[core] ** 2) / small**2,
            np.mean((widened - clean)[core] ** 2) / small**2)


def colored_filter():
    """Low-pass shaping of the colored noise, cut off at half the bit rate."""
    return signal.butter(2, 0.5 / (OS / 2.0))


def waveform(segments, total_bits, snr_db=None, t50=1.4, ppm=0.0, phase=0.0,
             asperities=(), seed=1):
    """int16 waveform at OS points per bit.

    segments is a list of (start bit, NRZ bits). snr_db is the peak transition
    power over the total noise power (None for no noise). Each asperity is
    (start bit, length in bits, amplitude in transition peaks).
    """
    rng = np.random.default_rng(seed)
    x = levels(segments, total_bits)
    jitter = np.zeros(total_bits)
    width = np.zeros(total_bits)
    colored = electronic = None
    if snr_db is not None:
        noise_power = 10.0 ** (-snr_db / 10.0)
        jitter_unit, width_unit = _unit_powers(t50)
        jitter = rng.standard_normal(total_bits) * np.sqrt(MIX["jitter"] * noise_power / jitter_unit)
        width = rng.standard_normal(total_bits) * np.sqrt(MIX["width"] * noise_power / width_unit)
        b, a = colored_filter()
        raw = signal.lfilter(b, a, rng.standard_normal(total_bits * OS))
        colored = raw * np.sqrt(MIX["colored"] * noise_power / np.mean(raw**2))
        electronic = rng.standard_normal(total_bits * OS) * np.sqrt(MIX["electronic"] * noise_power)
    out = _render(x, t50, jitter, width, ppm, phase)
    if colored is not None:
        out += colored + electronic
    for start, length, amplitude in asperities:
        t = np.arange(int(length) * OS) / OS
        bump = amplitude * (1.0 - np.exp(-t / 4.0)) * np.exp(-t / (length / 3.0))
        begin = int(start) * OS
        stop = min(begin + bump.size, out.size)
        out[begin:stop] += bump[:stop - begin]
    return quantize_waveform(out)
