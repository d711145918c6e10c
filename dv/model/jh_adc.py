"""Testbench ADC model: integer interpolation of the oversampled waveform."""

import numpy as np

OS = 64
PI_STEPS = 128
PI_LATENCY = 4
ADC_MIN, ADC_MAX = -32, 31


def quantize_waveform(values):
    """Float channel output (units of the transition peak) to int16 points."""
    scaled = np.floor(4096.0 * np.asarray(values, dtype=np.float64) + 0.5)
    return np.clip(scaled, -32768, 32767).astype(np.int16)


def phases(codes, restarts=None):
    """Unwrapped phase p_n (units of T/128) for each clock of the PI code sequence.

    restarts flags the clocks in which the read gate rises. The phase starts again there from
    the signed 7-bit value of the effective code.
    """
    codes = np.asarray(codes, dtype=np.int64)
    effective = np.concatenate([np.zeros(PI_LATENCY, dtype=np.int64), codes])[:codes.size]
    previous = np.concatenate([[0], effective[:-1]])
    step = ((effective - previous + 64) % 128) - 64
    phase = np.cumsum(step)
    if restarts is None:
        return phase

    # Take each run between restarts from its own starting value
    restarts = np.asarray(restarts, dtype=bool)
    for n in np.flatnonzero(restarts):
        start = ((effective[n] + 64) % 128) - 64
        phase[n:] += start - phase[n]
    return phase


def samples(waveform, codes, lanes, gain=1, shift=8, restarts=None):
    """ADC codes (clocks x lanes) for clocks 0 .. len(codes)-1."""
    w = np.asarray(waveform, dtype=np.int64)
    p = phases(codes, restarts)
    clocks = np.arange(p.size, dtype=np.int64)[:, None]
    lane = np.arange(lanes, dtype=np.int64)[None, :]
    x = (clocks * lanes + lane) * PI_STEPS + p[:, None]
    i = x // 2

    def point(index):
        valid = (index >= 0) & (index < w.size)
        return np.where(valid, w[np.clip(index, 0, max(w.size - 1, 0))], 0)

    twice = np.where(x % 2 == 0, 2 * point(i), point(i) + point(i + 1))
    code = (twice * gain + (1 << shift)) >> (shift + 1)
    return np.clip(code, ADC_MIN, ADC_MAX).astype(np.int64)
