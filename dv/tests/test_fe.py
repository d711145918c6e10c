"""Read front end against an independent model of the front-end specification."""

import os
from pathlib import Path

import numpy as np
import pytest

import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
EARLY_LATENCY = {8: 23, 4: 20}
TARGET = [16, 32, 16, 0, 0]
FIR_INIT = [0] * 7 + [128] + [0] * 8
CHANNEL = [0.08, 0.38, 0.62, 0.42, 0.16, 0.04]
DELAY = 8
START = 2
GATE = 8
WINDOW = 6
TAP_FRAC = 12
TAP_LIMIT = 1 << (10 + TAP_FRAC - 1)
GAIN_STEP = 16
BASE_STEP = 8

_binaries = {}


def binary(build):
    """Build the testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/fe/tb_fe.f")
        _binaries[build] = simrun.build(f"fe_{build}", "tb_fe", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def sat(value, low, high):
    return max(low, min(high, value))


def fe_model(adc, bits, lanes, pset, hold=(-1, -1), start=START):
    """Clock-by-clock front end of doc/front_end.rst for one read.

    adc holds the samples of the gated blocks in order and bits the early decision of
    every gate position. Returns the equalized samples and the error of every adapted
    sample in stream order.
    """
    blocks = len(adc) // lanes
    latency = EARLY_LATENCY[lanes]
    base, gain, taps = 0, 16384, [0] * 16
    x_all = []
    y_all = []
    z_blocks = {}
    x_blocks = {}
    decisions = [0, 0, 0, 0]
    pending = {}
    errors = []
    symbol = lambda d: 1 if d else -1
    last = GATE + blocks + latency + 8
    for n in range(last):
        # Baseline, gain and FIR steps of the blocks in flight
        j = n - GATE
        if 0 <= j < blocks:
            level = 0 if n == start else base >> 8
            z_blocks[j] = [int(a) - level for a in adc[j * lanes:(j + 1) * lanes]]
        j = n - GATE - 1
        if 0 <= j < blocks:
            x_blocks[j] = [sat((z * (gain >> 6)) >> 6, -128, 127) for z in z_blocks.pop(j)]
        j = n - GATE - 2
        if 0 <= j < blocks:
            x_all.extend(x_blocks.pop(j))
            coefficients = [t >> TAP_FRAC for t in taps]
            for k in range(lanes):
                p = j * lanes + k
                f = sum(coefficients[i] * (x_all[p - i] if p - i >= 0 else 0)
                        for i in range(16))
                y_all.append(sat(f >> 7, -128, 127))
        # Early decisions of a block that left latency clocks ago
        j = n - GATE - 4 - latency
        if WINDOW <= j < blocks:
            terms = [0] * 16
            gain_term = 0
            base_term = 0
            for k in range(lanes):
                p = j * lanes + k
                decisions.append(bits[p])
                ideal = sum(pset["target"][i] * symbol(decisions[-1 - i]) for i in range(5))
                e = y_all[p] - ideal
                errors.append(e)
                for i in range(16):
                    terms[i] += e * (x_all[p - i] if p - i >= 0 else 0)
                gain_term += e if ideal >= 0 else -e
                base_term += e
            decisions = decisions[-4:]
            pending[n + 3] = (terms, gain_term, base_term)
        # Register updates at the end of the clock
        if n in pending:
            terms, gain_term, base_term = pending.pop(n)
            if not hold[0] <= n <= hold[1]:
                taps = [sat(taps[i] - (terms[i] >> pset["lms_shift"]), -TAP_LIMIT, TAP_LIMIT - 1)
                        for i in range(16)]
                gain = sat(gain - ((gain_term * GAIN_STEP) >> pset["gain_shift"]), 0, 65535)
                base = sat(base + ((base_term * BASE_STEP) >> pset["baseline_shift"]),
                           -32768, 32767)
        if n == start:
            base, gain = 0, 16384
            taps = [(value - 1024 if value >= 512 else value) << TAP_FRAC for value in pset["fir_init"]]
    return np.array(y_all), np.array(errors)


def make_case(lanes, samples, seed, offset, noise):
    """Random NRZ through a known ISI channel with a DC offset, quantized by the ADC."""
    rng = np.random.default_rng(seed)
    count = samples + DELAY + 16
    x = rng.choice([-1.0, 1.0], count)
    analog = np.convolve(x, CHANNEL)[:count]
    analog = analog + offset + rng.normal(0.0, noise, count)
    adc = np.clip(np.floor(16 * analog + 0.5), -32, 31).astype(int)
    # Gate position p sees the channel DELAY bits after the bit that its target centres on
    bits = [int(x[p - DELAY] > 0) if p >= DELAY else 0 for p in range(samples)]
    return list(adc[:samples]), bits


def write_case(folder, adc, bits, expect, lanes, pset, hold, start=START):
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "adc.hex").write_text("".join(f"{a & 0xFF:02x}\n" for a in adc))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in bits))
    (folder / "expect.hex").write_text("".join(f"{int(y) & 0xFF:02x}\n" for y in expect))
    config = [len(adc) // lanes, start, GATE, WINDOW, hold[0] & 0xFFFFFFFF,
              hold[1] & 0xFFFFFFFF, pset["lms_shift"], pset["gain_shift"],
              pset["baseline_shift"]] + [t & 0x7F for t in pset["target"]] + pset["fir_init"]
    (folder / "config.hex").write_text("".join(f"{c:08x}\n" for c in config))


def read_output(folder):
    values = [int(line, 16) for line in (folder / "eq_out.hex").read_text().split()]
    return np.array([v - 256 if v >= 128 else v for v in values])


def pset_with(**fields):
    pset = {"target": TARGET, "fir_init": FIR_INIT, "lms_shift": 8, "gain_shift": 6,
            "baseline_shift": 6}
    pset.update(fields)
    return pset


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_converges_bit_exact(build):
    """LMS, gain and baseline loops converge on an ISI channel and match the model."""
    _, lanes = BUILDS[build]
    samples = 6000
    pset = pset_with(lms_shift=3, baseline_shift=5)
    adc, bits = make_case(lanes, samples, seed=11, offset=0.12, noise=0.02)
    expect, errors = fe_model(adc, bits, lanes, pset)
    print(f"[fe] {build}: model gives {len(expect)} samples, {len(errors)} adapted", flush=True)
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "converge"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1))
    simrun.run(binary(build), [f"+case={folder}"])

    # The RTL output itself must have converged to the target
    got = read_output(folder)
    assert np.array_equal(got, expect), "equalized samples differ from the model"
    first = WINDOW * lanes
    symbols = 2 * np.array(bits) - 1
    ideal = np.convolve(symbols, TARGET)[:len(bits)]
    error = got[first:] - ideal[first:]
    early = float(np.mean(error[:200] ** 2))
    late = float(np.mean(error[-1000:] ** 2))
    print(f"[fe] {build}: error energy {early:.1f} in the first 200, {late:.1f} in the last "
          f"1000 samples", flush=True)
    assert late < 20.0, "equalizer did not reach the target"
    assert late < early / 8, "error energy did not fall"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_hold_freezes_loops(build):
    """hold_i skips every update in its clocks, bit-exact with the model."""
    _, lanes = BUILDS[build]
    samples = 2000
    pset = pset_with(lms_shift=7, gain_shift=5, baseline_shift=5)
    adc, bits = make_case(lanes, samples, seed=5, offset=-0.2, noise=0.03)
    hold = (GATE + 60, GATE + 140)
    # The gate rises with rd_start_i, as at the top level
    expect, _ = fe_model(adc, bits, lanes, pset, hold, start=GATE)
    free, _ = fe_model(adc, bits, lanes, pset, start=GATE)
    assert not np.array_equal(expect, free), "hold window has no effect on the model"
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "hold"
    write_case(folder, adc, bits, expect, lanes, pset, hold, start=GATE)
    simrun.run(binary(build), [f"+case={folder}"])
    assert np.array_equal(read_output(folder), expect)
