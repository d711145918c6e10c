"""Checks of the channel waveform and the ADC model."""

import numpy as np
import pytest

import jh_adc
import jh_read
import jh_channel
import jh_viterbi


def test_clean_waveform_follows_levels():
    bits = np.random.default_rng(1).integers(0, 2, 3000)
    wave = jh_channel.waveform([(50, bits)], 3100, phase=0.5) / 4096.0
    # The middle of a run of nine settles at the written level
    middles = [i + 4 for i in range(bits.size - 9) if np.all(bits[i:i + 9] == bits[i])]
    assert len(middles) > 5
    centre = wave[(50 + np.array(middles)) * 64 + 32]
    assert np.all(np.abs(centre - (2 * bits[middles] - 1)) < 0.02)
    assert np.abs(wave).max() <= 1.0 + 1e-3
    assert np.all(wave[:40 * 64] == 0)


def test_isolated_transition_is_tanh():
    bits = np.concatenate([np.zeros(100, dtype=int), np.ones(100, dtype=int)])
    wave = jh_channel.waveform([(0, bits)], 200, t50=1.5) / 4096.0
    t = (np.arange(95 * 64, 105 * 64) - 100 * 64) / 64.0
    expected = np.tanh(np.log(3.0) * t / 1.5)
    assert np.max(np.abs(wave[95 * 64:105 * 64] - expected)) < 2e-3
    # 50% points are t50 apart
    half = np.interp([-0.5, 0.5], expected, t)
    assert abs(half[1] - half[0] - 1.5) < 1e-2


def test_noise_power_matches_snr_on_all_transitions():
    bits = np.arange(6000) % 2
    clean = jh_channel.waveform([(0, bits)], 6000).astype(float)
    noisy = jh_channel.waveform([(0, bits)], 6000, snr_db=20.0, seed=3).astype(float)
    power = np.mean(((noisy - clean) / 4096.0)[200 * 64:-200 * 64] ** 2)
    print(f"noise power {power:.5f}, target {10 ** -2:.5f}")
    assert 0.8e-2 < power < 1.25e-2


def test_frequency_offset_stretches_time():
    bits = np.random.default_rng(2).integers(0, 2, 4000)
    base = jh_channel.waveform([(0, bits)], 4100)
    fast = jh_channel.waveform([(0, bits)], 4100, ppm=1000.0)
    # 1000 ppm over 4000 bits is 4 bit periods of drift
    lag = np.argmax([np.dot(base[3000 * 64:3900 * 64].astype(float),
                            fast[3000 * 64 + d:3900 * 64 + d].astype(float)) for d in range(0, 400, 8)])
    assert abs(lag * 8 - 3.45 * 64) < 40


def test_asperity_adds_a_positive_burst():
    bits = np.random.default_rng(3).integers(0, 2, 3000)
    base = jh_channel.waveform([(0, bits)], 3000).astype(float)
    hit = jh_channel.waveform([(0, bits)], 3000, asperities=[(1000, 600, 2.0)]).astype(float)
    bump = (hit - base) / 4096.0
    assert bump[:1000 * 64].max() == 0
    assert bump[1000 * 64:1600 * 64].max() > 1.5
    assert np.all(bump[1000 * 64:1600 * 64] >= -1e-3)


def adc_by_hand(w, codes, lanes, gain, shift):
    """Direct reading of the interpolation rules, one sample at a time."""
    out = []
    p = 0
    previous = 0
    for n in range(len(codes)):
        e = codes[n - 4] if n >= 4 else 0
        d = ((e - previous + 64) % 128) - 64
        p += d
        previous = e
        row = []
        for k in range(lanes):
            x = (n * lanes + k) * 128 + p
            i = x // 2

            def point(j):
                return int(w[j]) if 0 <= j < len(w) else 0
            s = 2 * point(i) if x % 2 == 0 else point(i) + point(i + 1)
            row.append(max(-32, min(31, (s * gain + (1 << shift)) // (1 << (shift + 1)))))
        out.append(row)
    return np.array(out)


@pytest.mark.parametrize("lanes,gain,shift", [(8, 1, 8), (4, 3, 9), (8, 7, 6)])
def test_adc_matches_rules(lanes, gain, shift):
    rng = np.random.default_rng(lanes + gain)
    w = rng.integers(-32768, 32768, 200 * lanes * 64).astype(np.int16)
    codes = np.cumsum(rng.integers(-70, 71, 190)) % 128
    assert np.array_equal(jh_adc.samples(w, codes, lanes, gain, shift),
                          adc_by_hand(w, codes, lanes, gain, shift))


def test_adc_phase_unwraps_across_the_code_wrap():
    codes = np.array([120, 126, 2, 8, 8, 8, 8, 8, 8, 8])
    phases = jh_adc.phases(codes)
    assert phases.tolist() == [0, 0, 0, 0, -8, -2, 2, 8, 8, 8]


def test_adc_rounds_half_up_and_clamps():
    w = np.array([127, 128, -128, -129, 30000, -30000], dtype=np.int16)
    codes = np.zeros(1, dtype=int)
    # Lane k samples point 64k, so spread the points out
    wave = np.zeros(6 * 64, dtype=np.int16)
    wave[::64] = w
    got = jh_adc.samples(wave, codes, 6)[0].tolist()
    assert got == [0, 1, 0, -1, 31, -32]


def test_detector_reads_a_clean_adc_stream():
    """Channel, ADC and Viterbi agree on a clean sector fragment at the right phase."""
    bits = np.random.default_rng(4).integers(0, 2, 4000)
    wave = jh_channel.waveform([(0, bits)], 4100, t50=1.0, phase=0.5)
    samples = jh_adc.samples(wave, np.zeros(4100 // 8, dtype=int), 8, gain=1, shift=6).reshape(-1)
    target = np.linalg.lstsq(
        np.stack([np.roll(2 * bits - 1, i) for i in range(3)], axis=1)[10:3990],
        samples[10:3990], rcond=None)[0]
    taps = [int(round(v)) for v in target] + [0, 0]
    final, _ = jh_viterbi.detect(samples[:4000], taps, 0, 0)
    errors = int((final[10:3990] != bits[10:3990]).sum())
    print(f"fitted target {taps}, {errors} errors")
    assert errors == 0


def test_adc_phase_restarts_at_gate_rise():
    # Gain a whole bit period, then raise a gate with the effective code at 8
    codes = np.array([40, 80, 120, 32, 72, 8, 8, 8, 8, 8, 8, 8])
    plain = jh_adc.phases(codes)
    restarts = np.zeros(codes.size, dtype=bool)
    restarts[10] = True
    again = jh_adc.phases(codes, restarts)
    print(f"phases without a restart {plain.tolist()}, with one in clock 10 {again.tolist()}")
    assert plain[9] == 136
    assert again[:10].tolist() == plain[:10].tolist()
    assert again[10:].tolist() == [8, 8]

    # Take a code past 63 as negative
    codes = np.array([0, 0, 0, 0, 100, 100])
    restarts = np.array([False, False, False, False, True, False])
    assert jh_adc.phases(codes, restarts).tolist() == [0, 0, 0, 0, 0, 0]
    restarts = np.array([False] * 5 + [True])
    codes = np.array([100, 100, 100, 100, 100, 100])
    assert jh_adc.phases(codes, restarts)[5] == -28


def test_clocked_adc_restarts_as_the_vector_model():
    lanes = 8
    rng = np.random.default_rng(4)
    wave = rng.integers(-32768, 32768, 120 * lanes * 64).astype(np.int16)
    codes = np.cumsum(rng.integers(-60, 61, 100)) % 128
    rises = [17, 55, 56]
    restarts = np.isin(np.arange(codes.size), rises)
    adc = jh_read.Adc(wave, lanes, rises=rises)
    clocked = []
    for n, code in enumerate(codes):
        clocked.append(adc.clock(n))
        adc.codes.append(int(code))
    assert np.array_equal(np.array(clocked), jh_adc.samples(wave, codes, lanes, restarts=restarts))
    assert not np.array_equal(np.array(clocked), jh_adc.samples(wave, codes, lanes))
