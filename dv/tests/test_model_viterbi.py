"""Cross-checks of the Viterbi detector model."""

import numpy as np
import pytest

import jh_viterbi

TARGET = [16, 32, 16, 0, 0]


def scalar_metric(y, target, a, b, p):
    """M[p] from the definitions, one position at a time."""
    def sample(q):
        return int(y[q]) if 0 <= q < len(y) else 0

    def whitened(q):
        return 16 * sample(q) + a * sample(q - 1) + b * sample(q - 2)

    g = list(target) + [0, 0]
    h = [16 * g[i] + a * (g[i - 1] if i >= 1 else 0) + b * (g[i - 2] if i >= 2 else 0) for i in range(7)]
    m = sum(h[i] * whitened(p + i) for i in range(7))
    return max(-131072, min(131071, m >> 8)), h


def scalar_window(y, target, a, b, start, stop):
    """One window with radix-2-free bookkeeping: explicit survivors as lists."""
    _, h = scalar_metric(y, target, a, b, 0)
    corr = [0] + [sum(h[i] * h[i + d] for i in range(7 - d)) >> 8 for d in range(1, 5)]

    def x(bit):
        return 2 * bit - 1

    def qterm(state):
        return sum(corr[d] * x((state >> (4 - d)) & 1) for d in range(1, 5))

    metrics = [0] * 16
    survivors = [[] for _ in range(16)]
    for p in range(start, stop, 2):
        m0, _ = scalar_metric(y, target, a, b, p)
        m1, _ = scalar_metric(y, target, a, b, p + 1)
        new_metrics = []
        new_survivors = []
        for sn in range(16):
            bp, bp1 = (sn >> 2) & 1, (sn >> 3) & 1
            best = None
            for j in range(4):
                s = 4 * (sn % 4) + j
                smid = 8 * bp + 2 * (sn % 4) + (j >> 1)
                cand = metrics[s] + x(bp) * (m0 - qterm(s)) + x(bp1) * (m1 - qterm(smid))
                if best is None or cand > best[0]:
                    best = (cand, s)
            new_metrics.append(best[0])
            new_survivors.append(survivors[best[1]] + [bp, bp1])
        metrics, survivors = new_metrics, new_survivors
    top = max(range(16), key=lambda s: (metrics[s], -s))
    return survivors[top]


def scalar_detect(y, target, a, b, span, warmup, tail):
    out = []
    for k in range((len(y) + span - 1) // span):
        start = max(0, k * span - warmup)
        bits = scalar_window(y, target, a, b, start, k * span + span + tail)
        out += bits[k * span - start:k * span - start + span]
    return out[:len(y)]


def channel(bits, target, sigma, seed):
    x = 2 * np.asarray(bits) - 1
    y = np.convolve(x, target)[:x.size].astype(float)
    y += np.random.default_rng(seed).normal(0, sigma, y.size)
    return np.clip(np.round(y), -128, 127).astype(np.int64)


@pytest.mark.parametrize("a,b,sigma", [(0, 0, 0.0), (0, 0, 9.0), (-3, 2, 9.0), (4, -1, 14.0)])
def test_matches_scalar_reading(a, b, sigma):
    rng = np.random.default_rng(abs(a) + 10 * abs(b))
    bits = rng.integers(0, 2, 296)
    y = channel(bits, TARGET, sigma, 1)
    final, early = jh_viterbi.detect(y, TARGET, a, b, lanes=8)
    assert final.tolist() == scalar_detect(y, TARGET, a, b, 64, 32, 32)
    assert early.tolist() == scalar_detect(y, TARGET, a, b, 8, jh_viterbi.EARLY_WARMUP, jh_viterbi.EARLY_TAIL)
    print(f"a={a} b={b} sigma={sigma}: final errors {(final != bits).sum()}, early {(early != bits).sum()}")


def test_small_build_early_windows():
    bits = np.random.default_rng(4).integers(0, 2, 200)
    y = channel(bits, TARGET, 8.0, 2)
    _, early = jh_viterbi.detect(y, TARGET, 0, 0, lanes=4)
    assert early.tolist() == scalar_detect(y, TARGET, 0, 0, 4, jh_viterbi.EARLY_WARMUP, jh_viterbi.EARLY_TAIL)


def test_clean_sector_has_no_errors():
    bits = np.random.default_rng(8).integers(0, 2, 35600)
    y = channel(bits, TARGET, 0.0, 0)
    final, early = jh_viterbi.detect(y, TARGET, 0, 0)
    assert np.array_equal(final, bits) and np.array_equal(early, bits)


@pytest.mark.parametrize("target", [[16, 32, 16, 0, 0], [6, 20, 24, 12, 2], [8, 24, 24, 8, 0]])
def test_clean_decisions_on_several_targets(target):
    bits = np.random.default_rng(sum(target)).integers(0, 2, 20000)
    y = channel(bits, target, 0.0, 0)
    final, early = jh_viterbi.detect(y, target, 0, 0)
    assert np.array_equal(final, bits)
    assert np.array_equal(early, bits)


def test_final_beats_early_at_moderate_noise():
    bits = np.random.default_rng(12).integers(0, 2, 20000)
    y = channel(bits, TARGET, 13.0, 3)
    final, early = jh_viterbi.detect(y, TARGET, 0, 0)
    raw = ((y > 0).astype(int) != bits).sum()
    print(f"errors: final {(final != bits).sum()}, early {(early != bits).sum()}, slicer {raw}")
    assert (final != bits).sum() <= (early != bits).sum() < raw


def test_windows_close_to_full_length_viterbi():
    """At about 1e-2 full-length bit errors, windowing changes under 1 bit in 1,000."""
    bits = np.random.default_rng(21).integers(0, 2, 20000)
    y = channel(bits, TARGET, 12.0, 5)
    metric, corr = jh_viterbi.metric_inputs(np.concatenate([y, np.zeros(128, dtype=np.int64)]),
                                            TARGET, 0, 0)
    full = jh_viterbi.run_windows(metric, corr, [0], [bits.size])[0]
    final, _ = jh_viterbi.detect(y, TARGET, 0, 0)
    full_rate = (full != bits).mean()
    differ = (final != full).mean()
    print(f"full-length error rate {full_rate:.4f}, windowed differs in {differ:.5f}")
    assert 0.003 < full_rate < 0.03
    assert differ < 1e-3
