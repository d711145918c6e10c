"""Properties of the SISO detector model."""

import time

import numpy as np
import pytest

import jh_siso

LANES = 32
TWO_T = [1, 1, 0, 0]
PSET = {
    "target": [16, 32, 16, 0, 0],
    "event_enable": 0xFF,
    "event_bias": [0] * 8,
    "long_filter_off": 8,
    "mark_primary": 0xA3C5E1,
    "mark_secondary": 0x5A93C6,
    "mark_len": 24,
    "secondary_offset": 17664,
    "rs_parity": 32,
}


def truth_frame(pset, rng):
    """Random free bits with the known values in place and a 2T tail."""
    size = jh_siso.blocks(pset, LANES) * LANES
    known, value, tail = jh_siso.layout(pset, size)
    bits = rng.integers(0, 2, size)
    bits[known] = value[known]
    first_tail = int(np.argmax(tail))
    bits[tail] = [TWO_T[(q - first_tail) % 4] for q in np.nonzero(tail)[0]]
    return bits.astype(np.int64), known, tail


def read_samples(pset, bits, count, sigma, rng):
    """Sum of count noisy reads of the bits through the target, each clipped to 8 bits."""
    symbols = 2 * np.asarray(bits) - 1
    ideal = np.convolve(np.concatenate([-np.ones(4), symbols]), pset["target"])[4:4 + len(bits)]
    total = np.zeros(len(bits), dtype=np.int64)
    for read in range(3):
        one = np.clip(np.rint(ideal + rng.normal(0.0, sigma, len(bits))), -128, 127).astype(np.int64)
        total += np.where(np.asarray(count) > read, one, 0)
    return total


def make_frame(sample, count, hard, prior, asperity=None):
    size = len(sample)
    return {"sample": list(sample), "count": list(count),
            "asperity": list(asperity if asperity is not None else [0] * size),
            "hard": list(hard), "prior": list(prior)}


def literal_lambda(pset, iteration, frame, q):
    """lambda of one free bit, walked term by term from the specification."""
    size = len(frame["sample"])
    kind, value = jh_siso.classes(pset, frame["count"], frame["asperity"])
    g = pset["target"]
    prior = [0] * size if iteration == 0 else frame["prior"]

    def x(p):
        if p < 0 or p >= size:
            return -1
        return 2 * (value[p] if kind[p] == jh_siso.KNOWN else frame["hard"][p]) - 1

    def n(p):
        if p < 0 or p >= size or frame["asperity"][p] or frame["count"][p] == 0:
            return 0
        return frame["sample"][p] - frame["count"][p] * sum(g[i] * x(p - i) for i in range(5))

    def m(p):
        return sum(g[i] * n(p + i) for i in range(5))

    energy = jh_siso.event_energy(g)
    enable = jh_siso.enabled_events(pset, iteration)
    flip, retain = [], [0]
    for index, e in enumerate(jh_siso.EVENTS):
        for j in range(q - 6, q + 6):
            flips = [j + k for k in range(len(e)) if e[k] != 0]
            if not enable[index] or j < 0 or j + len(e) > size:
                continue
            if any(kind[p] != jh_siso.FREE for p in flips):
                continue
            if any(x(j + k) != x(j) * e[k] for k in range(len(e)) if e[k] != 0):
                continue
            filter_out = sum(e[k] * m(j + k) for k in range(len(e)))
            w = min(frame["count"][p] for p in flips)
            xs = [x(p) for p in range(j - 1, j + len(e) + 1)]
            after = [-v if (j - 1 + i) in flips else v for i, v in enumerate(xs)]
            d = sum(after[i] != after[i + 1] for i in range(len(xs) - 1)) - \
                sum(xs[i] != xs[i + 1] for i in range(len(xs) - 1))
            beta = pset["event_bias"][index]
            cost = (w * energy[index] + x(j) * filter_out) // 64
            cost -= sum(x(p) * prior[p] for p in flips)
            cost += -w * beta if d > 0 else (w * beta if d < 0 else 0)
            (flip if q in flips else retain).append(cost)
    if not flip:
        return 127
    return max(-127, min(127, min(flip) - min(retain)))


def test_event_energy():
    """G of the single-bit and dibit events on the reset target."""
    print("[siso-model] event energies", flush=True)
    energy = jh_siso.event_energy([16, 32, 16, 0, 0])
    assert energy[0] == 16 * 16 + 32 * 32 + 16 * 16
    assert energy[1] == 16 ** 2 + 16 ** 2 + 16 ** 2 + 16 ** 2


def test_clean_frame_is_kept():
    """No noise and the true path: no flip, and every free L_s is large."""
    rng = np.random.default_rng(3)
    pset = dict(PSET)
    truth, known, tail = truth_frame(pset, rng)
    count = np.ones(len(truth), dtype=np.int64)
    sample = read_samples(pset, truth, count, 0.0, rng)
    started = time.time()
    hard, ls = jh_siso.siso_pass(make_frame(sample, count, truth, [0] * len(truth)), pset, 0)
    print(f"[siso-model] clean pass over {len(truth)} positions in {time.time() - started:.1f} s",
          flush=True)
    assert time.time() - started < 60
    free = ~known & ~tail
    assert np.array_equal(hard, truth)
    assert np.abs(ls[free]).min() >= 8
    assert np.all(ls[~free] == 0)
    # A positive L_s means bit 0
    assert np.all(np.sign(ls[free]) == np.where(truth[free] == 0, 1, -1))


@pytest.mark.parametrize("index", range(8))
def test_single_event_is_corrected(index):
    """One wrong event on a mildly noisy frame is undone and the rest is kept."""
    rng = np.random.default_rng(100 + index)
    pset = dict(PSET)
    truth, known, tail = truth_frame(pset, rng)
    event = jh_siso.EVENTS[index]
    start = 9001 + 37 * index
    for k, e in enumerate(event):
        if e != 0:
            truth[start + k] = truth[start] if e > 0 else 1 - truth[start]
    count = np.ones(len(truth), dtype=np.int64)
    sample = read_samples(pset, truth, count, 1.0, rng)
    wrong = truth.copy()
    for k, e in enumerate(event):
        if e != 0:
            wrong[start + k] ^= 1
    hard, ls = jh_siso.siso_pass(make_frame(sample, count, wrong, [0] * len(truth)), pset, 0)
    errors = np.count_nonzero(hard != truth)
    print(f"[siso-model] event {index} at {start}: {errors} errors left", flush=True)
    assert errors == 0

    # The corrected bits leave with L_s of the true sign, positive for bit 0
    flipped = [start + k for k, e in enumerate(event) if e != 0]
    assert np.all(ls[flipped] * (1 - 2 * truth[flipped]) > 0)


def test_asperity_and_known_bits():
    """Erased bits follow the prior with L_s = 0, known bits never flip, the prior is 0 at iteration 0."""
    rng = np.random.default_rng(7)
    pset = dict(PSET)
    pset["event_bias"] = [1, 2, 0, 3, 1, 0, 2, 1]
    truth, known, tail = truth_frame(pset, rng)
    size = len(truth)
    count = np.ones(size, dtype=np.int64)
    count[5000:5100] = 0
    sample = read_samples(pset, truth, count, 4.0, rng)
    asperity = np.zeros(size, dtype=np.int64)
    asperity[12000:12200] = 1
    sample[12000:12200] = rng.integers(-400, 400, 200)
    hard = truth.copy()
    hard[known] ^= 1
    prior = rng.integers(-31, 32, size)
    frame = make_frame(sample, count, hard, prior, asperity)
    for iteration in (0, 2):
        out_hard, ls = jh_siso.siso_pass(frame, pset, iteration)
        print(f"[siso-model] iteration {iteration}: {np.count_nonzero(out_hard != truth)} wrong bits",
              flush=True)
        assert np.array_equal(out_hard[known], truth[known])
        assert np.all(ls[known] == 0) and np.all(ls[tail] == 0)
        assert np.array_equal(out_hard[tail], hard[tail])
        erased = (~known) & (~tail) & ((asperity == 1) | (count == 0))
        assert np.count_nonzero(erased) > 250
        assert np.all(ls[erased] == 0)
        used = prior if iteration else np.zeros(size, dtype=np.int64)
        expect = np.where(used < 0, 1, np.where(used > 0, 0, hard))
        assert np.array_equal(out_hard[erased], expect[erased])


def test_literal_spot_check():
    """The vectorized pass agrees with a term-by-term walk on random positions."""
    rng = np.random.default_rng(19)
    pset = dict(PSET)
    pset["event_bias"] = [3, 1, 2, 0, 1, 4, 2, 1]
    pset["event_enable"] = 0xEF
    truth, known, tail = truth_frame(pset, rng)
    size = len(truth)
    count = rng.integers(0, 4, size)
    sample = read_samples(pset, truth, count, 8.0, rng)
    asperity = (rng.random(size) < 0.01).astype(np.int64)
    hard = np.where(rng.random(size) < 0.05, 1 - truth, truth)
    prior = rng.integers(-32, 32, size)
    frame = make_frame(sample, count, hard, prior, asperity)
    iteration = 3
    out_hard, ls = jh_siso.siso_pass(frame, pset, iteration)
    kind, _ = jh_siso.classes(pset, count, asperity)
    free = np.nonzero(kind == jh_siso.FREE)[0]
    chosen = list(rng.choice(free, 150, replace=False)) + [int(free[0]), int(free[-1])]
    flips = 0
    for q in chosen:
        lam = literal_lambda(pset, iteration, frame, int(q))
        llr = lam if hard[q] == 0 else -lam
        assert ls[q] == max(-31, min(31, llr - prior[q])), f"L_s at {q}"
        assert out_hard[q] == (hard[q] ^ (lam < 0)), f"hard bit at {q}"
        flips += lam < 0
    print(f"[siso-model] {len(chosen)} positions walked, {flips} of them flip", flush=True)
    assert flips > 0


def test_float_twin_tracks_integer():
    """The floating-point pass gives the same decisions on a noisy frame, bar near-ties."""
    rng = np.random.default_rng(29)
    pset = dict(PSET)
    truth, known, tail = truth_frame(pset, rng)
    count = np.ones(len(truth), dtype=np.int64)
    sample = read_samples(pset, truth, count, 6.0, rng)
    hard = np.where(rng.random(len(truth)) < 0.01, 1 - truth, truth)
    prior = rng.integers(0, 9, len(truth)) * (1 - 2 * truth)
    frame = make_frame(sample, count, hard, prior)
    fixed_hard, fixed_ls = jh_siso.siso_pass(frame, pset, 1)
    float_hard, float_ls = jh_siso.siso_pass_float(frame, pset, 1)
    differ = np.count_nonzero(fixed_hard != float_hard)
    free = (~known) & (~tail)
    gap = np.abs(np.clip(float_ls[free], -31, 31) - fixed_ls[free])
    print(f"[siso-model] float twin: {differ} hard bits differ, largest L_s gap {gap.max():.2f}",
          flush=True)
    # Decisions differ only where the floor moves a near-zero LLR across the tie
    posterior = float_ls + prior
    assert differ <= len(truth) // 200
    assert np.all(np.abs(posterior[fixed_hard != float_hard]) < 2.0)
    # Each cost loses under one unit to the floor, so lambda moves by at most 2
    assert np.percentile(gap, 99) <= 2.0
    assert np.count_nonzero(fixed_hard != truth) < np.count_nonzero(hard != truth)
