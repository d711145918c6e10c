"""Front-end unit testbench against the front-end model."""

import numpy as np
import pytest

import jh_frontend
import jh_read
import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
ISI = [0.08, 0.38, 0.62, 0.42, 0.16, 0.04]
DELAY = 8
GATE = 8
WINDOW = 6
NO_HOLD = (-1, -1)

_binaries = {}


def binary(build):
    """Build the unit testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/fe/tb_fe.f")
        _binaries[build] = simrun.build(f"fe_xcheck_{build}", "tb_fe", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def isi_read(samples, seed, offset, noise, scale=16):
    """ADC codes of random NRZ through the ISI channel and the bit each position decides."""
    rng = np.random.default_rng(seed)
    total = samples + DELAY + 16
    nrz = rng.choice([-1.0, 1.0], total)
    analog = np.convolve(nrz, ISI)[:total] + offset + rng.normal(0.0, noise, total)
    adc = np.clip(np.floor(scale * analog + 0.5), -32, 31).astype(int)
    bits = [int(nrz[p - DELAY] > 0) if p >= DELAY else 0 for p in range(samples)]
    return adc[:samples].tolist(), bits


def model_output(pset, lanes, adc, bits, start, hold):
    """Drive the model exactly as the testbench drives the unit."""
    model = jh_frontend.FrontEnd(pset, lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    blocks = len(adc) // lanes
    early = {}
    out = []
    flags = []
    for n in range(GATE + blocks + latency + 16):
        block = n - GATE
        gate = 0 <= block < blocks
        index = early.pop(n, None)
        y = model.clock(rd_start=n == start, gate=gate,
                        adc=adc[block * lanes:(block + 1) * lanes] if gate else None,
                        early_valid=index is not None,
                        early_bits=bits[index * lanes:(index + 1) * lanes] if index is not None
                        else None,
                        hold=hold[0] <= n <= hold[1])
        if y is not None:
            if len(out) // lanes >= WINDOW:
                early[n + latency] = len(out) // lanes
            out.extend(y)
            flags.append(int(model.asperity))
    return out, flags


def run_case(build, name, pset, adc, bits, start, hold):
    _, lanes = BUILDS[build]
    expect, flags = model_output(pset, lanes, adc, bits, start, hold)
    print(f"[fe-xcheck] {build} {name}: {len(expect)} samples and {sum(flags)} flagged "
          f"blocks from the model", flush=True)
    assert len(expect) == len(adc)
    folder = simrun.BUILD / "sim" / f"fe_xcheck_{build}" / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "adc.hex").write_text("".join(f"{a & 0xFF:02x}\n" for a in adc))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in bits))
    (folder / "expect.hex").write_text("".join(f"{y & 0xFF:02x}\n" for y in expect))
    config = [len(adc) // lanes, start, GATE, WINDOW, hold[0] & 0xFFFFFFFF,
              hold[1] & 0xFFFFFFFF, pset["lms_shift"], pset["gain_shift"],
              pset["baseline_shift"]] + [t & 0x7F for t in pset["target"]]
    config += [v & 0x3FF for v in pset["fir_init"]]
    config += [pset["ta_threshold"], pset["ta_hold"]]
    (folder / "config.hex").write_text("".join(f"{c:08x}\n" for c in config))
    (folder / "flags.hex").write_text("".join(f"{f}\n" for f in flags))
    simrun.run(binary(build), [f"+case={folder}"])
    return np.array(expect), flags


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_converge(build):
    """Fast loops on the ISI channel with a DC offset, rd_start ahead of the gate."""
    pset = {"target": [16, 32, 16, 0, 0], "fir_init": [0] * 7 + [128] + [0] * 8,
            "lms_shift": 3, "gain_shift": 6, "baseline_shift": 5, "ta_threshold": 24,
            "ta_hold": 64}
    adc, bits = isi_read(4000, seed=71, offset=0.15, noise=0.03)
    run_case(build, "converge", pset, adc, bits, start=2, hold=NO_HOLD)


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_extremes(build):
    """Odd initial taps, a clipping channel and extreme shifts, the gate rising with rd_start."""
    rng = np.random.default_rng(83)
    fir = [int(v) for v in rng.integers(-60, 60, 16)]
    fir[6] = 300
    fir[9] = -512
    pset = {"target": [10, 40, 30, -8, 3], "fir_init": fir, "lms_shift": 1, "gain_shift": 0,
            "baseline_shift": 0, "ta_threshold": 20, "ta_hold": 5}
    adc, bits = isi_read(2400, seed=89, offset=-0.6, noise=0.2, scale=40)
    expect, _ = run_case(build, "extremes", pset, adc, bits, start=GATE,
                      hold=(GATE + 200, GATE + 260))
    assert np.count_nonzero(np.abs(expect) == 128) > 0 or np.count_nonzero(expect == 127) > 0


# Timing recovery through the ADC model of the interface specification
OS = 64
PI_LATENCY = 4
EQ_SCALE = 4
TR_START = 20
LOCK_WORD = 35
TR_GATE = 20
KIND = {"primary": 1, "secondary": 2, "missed": 3}
_tr_binaries = {}


def tr_binary(build):
    """Build the timing testbench once per build."""
    if build not in _tr_binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/tr/tb_tr.f")
        _tr_binaries[build] = simrun.build(f"tr_xcheck_{build}", "tb_tr", sources,
                                           parameters={"BUILD": index})
    return _tr_binaries[build]


def mark_bits(value, length):
    return [(value >> (length - 1 - j)) & 1 for j in range(length)]


def written_bits(pset, lanes, rng, data_bits):
    """2T pattern from the first sample, primary mark, data, secondary mark, data."""
    lead = TR_GATE * lanes
    bits = [[1, 1, 0, 0][(m - lead) % 4] for m in range(lead + pset["preamble_bits"])]
    bits += mark_bits(pset["mark_primary"], pset["mark_len"])
    bits += rng.integers(0, 2, pset["secondary_offset"]).tolist()
    bits += mark_bits(pset["mark_secondary"], pset["mark_len"])
    bits += rng.integers(0, 2, data_bits).tolist()
    return bits


def target_wave(bits, target, offset, frequency, noise, rng):
    """Sinc-shaped target response at OS points a bit, bit m centred at m (1 + frequency) + offset."""
    span = 12
    points = int((len(bits) * (1 + frequency) + abs(offset) + span) * OS)
    signal = np.zeros(points)
    local = np.arange(-span * OS, (span + len(target)) * OS)
    for m, bit in enumerate(bits):
        centre = m * (1 + frequency) + offset
        index = int(np.floor(centre * OS)) + local
        keep = (index >= 0) & (index < points)
        t = index[keep] / OS - centre
        pulse = sum(g * np.sinc(t - i) * np.exp(-((t - i) / 6.0) ** 2)
                    for i, g in enumerate(target) if g)
        signal[index[keep]] += (2 * bit - 1) * pulse
    signal += rng.normal(0.0, noise, points)
    return np.clip(np.floor(64 * signal + 0.5), -32768, 32767).astype(np.int64)


def adc_phase(phase, before, effective, rise):
    """Unwrapped ADC phase of the interface specification, taken back into one bit period at
    a gate rise."""
    if rise:
        return ((effective + 64) % 128) - 64
    return phase + ((effective - before + 64) % 128) - 64


def adc_code(wave, position, gain=1, shift=8):
    """ADC model: twice the interpolated point, scaled and rounded half up."""
    def point(i):
        return int(wave[i]) if 0 <= i < len(wave) else 0
    index = position >> 1
    twice = point(index) + point(index + 1) if position & 1 else 2 * point(index)
    return max(-32, min(31, (twice * gain + (1 << shift)) >> (shift + 1)))


def tr_model_run(pset, lanes, wave, decisions, blocks, clocks):
    """Closed loop as the testbench runs it: ADC, front-end stand-in, early decisions."""
    tr = jh_frontend.TimingRecovery(pset, lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    codes = []
    flags = []
    adc = []
    early = {}
    phase, before = 0, 0
    window_blocks = 0
    syncs = []
    for n in range(clocks):
        flags.append(int(tr.hold(n)) | int(tr.timing_lost) << 1)
        effective = codes[n - PI_LATENCY] if n >= PI_LATENCY else 0
        phase = adc_phase(phase, before, effective, n == TR_GATE)
        before = effective
        adc.append([adc_code(wave, (n * lanes + k) * 128 + phase) for k in range(lanes)])
        gate_clock = n - jh_frontend.FE_LATENCY - TR_GATE
        eq_valid = 0 <= gate_clock < blocks
        eq = [EQ_SCALE * a for a in adc[n - jh_frontend.FE_LATENCY]] if eq_valid else None
        index = early.pop(n, None)
        bits = decisions[index * lanes:(index + 1) * lanes] if index is not None else None
        code, start, active, sync = tr.clock(rd_start=n == TR_START, eq_valid=eq_valid, eq=eq,
                                             early_valid=index is not None, early_bits=bits)
        codes.append(code)
        if start or active:
            early[n + latency] = window_blocks
            window_blocks += 1
        if sync is not None:
            syncs.append((n, sync))
    return [c | f << 7 for c, f in zip(codes, flags)], syncs


def lock_words(config, pset):
    """Append the lock fields of the set at their configuration words."""
    return config + [0xFFFFFFFF] * (LOCK_WORD - len(config)) + [
        pset["timing_freq_limit"], pset["timing_lock_threshold"], pset["timing_lock_window"]]


def run_tr_case(build, name, pset, offset, frequency, flips_primary=(), flips_secondary=(),
                seed=3, data_bits=2000, short_by=0):
    _, lanes = BUILDS[build]
    rng = np.random.default_rng(seed)
    bits = written_bits(pset, lanes, rng, data_bits)
    wave = target_wave(bits, pset["target"], offset, frequency, 0.01, rng)
    shift = lanes.bit_length() - 1
    window_block = max(pset["preamble_bits"] - pset["search_window"] // 2, 0) >> shift
    decisions = list(bits[(TR_GATE + window_block) * lanes:])
    primary = pset["preamble_bits"] - window_block * lanes
    secondary = primary + pset["mark_len"] + pset["secondary_offset"]
    for j in flips_primary:
        decisions[primary + j] ^= 1
    for j in flips_secondary:
        decisions[secondary + j] ^= 1
    blocks = (len(bits) - TR_GATE * lanes) // lanes - 8 - short_by // lanes
    clocks = TR_GATE + blocks + 64
    codes, syncs = tr_model_run(pset, lanes, wave, decisions, blocks, clocks)
    print(f"[tr-xcheck] {build} {name}: {clocks} clocks, sync {syncs}", flush=True)
    assert len(syncs) == 1, "the model gives one sync result a read"
    kind, origin = syncs[0][1]
    config = [TR_START, TR_GATE, blocks, clocks, len(wave), pset["preamble_bits"],
              pset["search_window"], pset["mark_len"], pset["mark_primary"],
              pset["mark_secondary"], pset["mark_tolerance"], pset["secondary_offset"],
              pset["plant_delay"], pset["timing_kp_acq"], pset["timing_ki_acq"],
              pset["timing_kp_track"], pset["timing_ki_track"], KIND[kind], origin, 1, 8]
    config += [t & 0x7F for t in pset["target"]]
    folder = simrun.BUILD / "sim" / f"tr_xcheck_{build}" / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "wave.hex").write_text("".join(f"{int(w) & 0xFFFF:04x}\n" for w in wave))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in decisions))
    (folder / "expect_pi.hex").write_text("".join(f"{c:03x}\n" for c in codes))
    (folder / "config.hex").write_text("".join(f"{c & 0xFFFFFFFF:08x}\n"
                                               for c in lock_words(config, pset)))
    output = simrun.run(tr_binary(build), [f"+case={folder}"])

    # The testbench logs the clock of the sync pulse, which the model also gives
    seen = [int(line.split("clock")[1].split(":")[0]) for line in output.splitlines()
            if "sync kind" in line]
    assert seen == [syncs[0][0]], f"sync pulse in clock {seen}, model {syncs[0][0]}"
    return kind, origin, primary + pset["mark_len"]


def tr_pset(**fields):
    pset = {"preamble_bits": 512, "search_window": 64, "mark_len": 16, "mark_primary": 0xF791,
            "mark_secondary": 0xF748, "mark_tolerance": 2, "secondary_offset": 1500,
            "plant_delay": 4, "timing_kp_acq": 2, "timing_ki_acq": 7, "timing_kp_track": 4,
            "timing_ki_track": 9, "target": [16, 32, 16, 0, 0], "timing_freq_limit": 512,
            "timing_lock_threshold": 128, "timing_lock_window": 8}
    pset.update(fields)
    return pset


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_primary(build):
    """Phase step and frequency offset, primary mark with one error."""
    kind, origin, nominal = run_tr_case(build, "primary", tr_pset(), 0.3, 400e-6,
                                        flips_primary=(5,))
    assert (kind, origin) == ("primary", nominal)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_secondary_other_loop(build):
    """Other target, plant delay, gains and mark length; the primary is lost, the secondary found."""
    pset = tr_pset(target=[8, 24, 24, 8, 0], plant_delay=2, timing_kp_acq=3, timing_ki_acq=8,
                   timing_kp_track=5, timing_ki_track=11, mark_len=20, mark_primary=0xF3A5C,
                   mark_secondary=0x0C5B3, mark_tolerance=1, secondary_offset=1200,
                   preamble_bits=400, search_window=48)
    kind, origin, nominal = run_tr_case(build, "secondary", pset, -0.4, -250e-6,
                                        flips_primary=(2, 11), seed=8)
    assert (kind, origin) == ("secondary", nominal)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_missed(build):
    """Both marks beyond the tolerance give one missed result."""
    kind, _, _ = run_tr_case(build, "missed", tr_pset(), 0.2, 0.0,
                             flips_primary=(0, 4, 8), flips_secondary=(1, 6, 11), seed=6)
    assert kind == "missed"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_read_ends_first(build):
    """A read that ends before the secondary region gives missed after its last decision."""
    kind, _, _ = run_tr_case(build, "short", tr_pset(), -0.15, 150e-6,
                             flips_primary=(0, 4, 8, 12), seed=12, short_by=2400)
    assert kind == "missed"


def split_bits(pset, lanes, rng, split_bit, data_bits):
    """Both fragments of a split sector from the first sample on, with the wedge between.

    Returns the bits, the gated blocks of the first fragment, the clock of the second
    gate rise and the gated blocks of the second fragment.
    """
    pattern = [1, 1, 0, 0]
    data = rng.integers(0, 2, pset["secondary_offset"] + data_bits).tolist()

    def fragment(preamble, first, stop):
        bits = [pattern[m % 4] for m in range(preamble)]
        bits += mark_bits(pset["mark_primary"], pset["mark_len"])
        offset = pset["secondary_offset"]
        if first <= offset < stop:
            return bits + data[first:offset] + mark_bits(pset["mark_secondary"],
                                                         pset["mark_len"]) + data[offset:stop]
        return bits + data[first:stop]

    lead = [pattern[(m - TR_GATE * lanes) % 4] for m in range(TR_GATE * lanes)]
    first = fragment(pset["preamble_bits"], 0, split_bit)
    blocks = -(-len(first) // lanes) + 4
    first += [pattern[m % 4] for m in range(len(first), blocks * lanes)]
    wedge = rng.integers(0, 2, SPLIT_WEDGE * lanes).tolist()
    second = fragment(pset["split_preamble_bits"], split_bit, len(data))
    return lead + first + wedge + second, blocks, TR_GATE + blocks + SPLIT_WEDGE, \
        len(second) // lanes - 8


SPLIT_WEDGE = 40


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("split_bit", [1000, 2000])
def test_tr_split(build, split_bit):
    """Both fragments of a split read against the model: PI codes with the loop started again
    at the second fragment, and each fragment's sync result and its clock, with the secondary mark in the
    second fragment (split at bit 1,000) or in the first (split at bit 2,000)."""
    _, lanes = BUILDS[build]
    pset = tr_pset(split_preamble_bits=128)
    rng = np.random.default_rng(split_bit)
    bits, blocks, gate2, blocks2 = split_bits(pset, lanes, rng, split_bit, 2000)

    # Write the second fragment against its own gate, as the formatter places it
    wedge_bit = (TR_GATE + blocks) * lanes
    first_wave = target_wave(bits, pset["target"], 0.25, 300e-6, 0.01, rng)
    second_wave = target_wave(bits[wedge_bit:], pset["target"], 0.25, 300e-6, 0.01, rng)
    cut = (wedge_bit + SPLIT_WEDGE * lanes // 2) * OS
    wave = np.concatenate([first_wave[:cut], second_wave[cut - wedge_bit * OS:]])
    first_set, second_set = jh_read.fragment_psets(pset, split_bit)

    # Window streams of both fragments, in the order jh_vit returns them
    shift = lanes.bit_length() - 1
    decisions = []
    for gate, count, frame in ((TR_GATE, blocks, first_set), (gate2, blocks2, second_set)):
        window_block = max(frame["preamble_bits"] - frame["search_window"] // 2, 0) >> shift
        decisions += bits[(gate + window_block) * lanes:(gate + count) * lanes]

    # Model, driven as the testbench drives the unit
    tr = jh_frontend.TimingRecovery(first_set, lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    clocks = gate2 + blocks2 + 64
    codes, expected, early, syncs = [], [], {}, []
    phase, before, window_blocks = 0, 0, 0
    adc = []
    for n in range(clocks):
        flags = int(tr.hold(n)) | int(tr.timing_lost) << 1
        effective = codes[n - PI_LATENCY] if n >= PI_LATENCY else 0
        phase = adc_phase(phase, before, effective, n in (TR_GATE, gate2))
        before = effective
        adc.append([adc_code(wave, (n * lanes + k) * 128 + phase) for k in range(lanes)])
        gate_clock = n - jh_frontend.FE_LATENCY
        eq_valid = (TR_GATE <= gate_clock < TR_GATE + blocks
                    or gate2 <= gate_clock < gate2 + blocks2)
        eq = [EQ_SCALE * a for a in adc[gate_clock]] if eq_valid else None
        index = early.pop(n, None)
        chunk = decisions[index * lanes:(index + 1) * lanes] if index is not None else None
        if n == gate2:
            tr.pset = second_set
        code, start, active, sync = tr.clock(rd_start=n == TR_START, eq_valid=eq_valid, eq=eq,
                                             early_valid=index is not None, early_bits=chunk,
                                             fragment=n == gate2)
        codes.append(code)
        expected.append(code | flags << 7)
        if start or active:
            early[n + latency] = window_blocks
            window_blocks += 1
        if sync is not None:
            syncs.append((n, sync))
    print(f"[tr-xcheck] {build} split {split_bit}: {clocks} clocks, sync {syncs}", flush=True)
    assert [kind for _, (kind, _) in syncs] == ["primary", "primary"], \
        "the model does not find both primary marks"

    config = [TR_START, TR_GATE, blocks, clocks, len(wave), pset["preamble_bits"],
              pset["search_window"], pset["mark_len"], pset["mark_primary"],
              pset["mark_secondary"], pset["mark_tolerance"], pset["secondary_offset"],
              pset["plant_delay"], pset["timing_kp_acq"], pset["timing_ki_acq"],
              pset["timing_kp_track"], pset["timing_ki_track"], KIND[syncs[0][1][0]],
              syncs[0][1][1], 1, 8]
    config += [t & 0x7F for t in pset["target"]] + [0xFFFFFFFF, 0xFFFFFFFF]
    config += [split_bit, gate2, blocks2, pset["split_preamble_bits"], KIND[syncs[1][1][0]],
               syncs[1][1][1]]
    folder = simrun.BUILD / "sim" / f"tr_xcheck_{build}" / f"split_{split_bit}"
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "wave.hex").write_text("".join(f"{int(w) & 0xFFFF:04x}\n" for w in wave))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in decisions))
    (folder / "expect_pi.hex").write_text("".join(f"{c:03x}\n" for c in expected))
    (folder / "config.hex").write_text("".join(f"{c & 0xFFFFFFFF:08x}\n"
                                               for c in lock_words(config, pset)))
    output = simrun.run(tr_binary(build), [f"+case={folder}"])
    seen = [int(line.split("clock")[1].split(":")[0]) for line in output.splitlines()
            if "sync kind" in line]
    assert seen == [n for n, _ in syncs], f"sync pulses in clocks {seen}, model {syncs}"
