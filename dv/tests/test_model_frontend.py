"""Properties of the front-end and timing recovery models."""

import numpy as np
import pytest

import jh_adc
import jh_frontend
import jh_model
import jh_read
import jh_scenarios
import jh_write

ISI = [0.08, 0.38, 0.62, 0.42, 0.16, 0.04]
TARGET = [16, 32, 16, 0, 0]
DELAY = 8
GATE = 8
WINDOW_BLOCK = 6


def fe_pset(**fields):
    pset = {"target": TARGET, "fir_init": [0] * 7 + [128] + [0] * 8, "lms_shift": 3,
            "gain_shift": 6, "baseline_shift": 5, "ta_threshold": 24, "ta_hold": 64}
    pset.update(fields)
    return pset


def isi_read(samples, seed, offset=0.12, noise=0.02):
    """ADC codes of random NRZ through the ISI channel, and the bit each position decides."""
    rng = np.random.default_rng(seed)
    total = samples + DELAY + 16
    nrz = rng.choice([-1.0, 1.0], total)
    analog = np.convolve(nrz, ISI)[:total] + offset + rng.normal(0.0, noise, total)
    adc = np.clip(np.floor(16 * analog + 0.5), -32, 31).astype(int)
    bits = [int(nrz[p - DELAY] > 0) if p >= DELAY else 0 for p in range(samples)]
    return adc[:samples].tolist(), bits


def run_front_end(pset, lanes, adc, bits, start=GATE, hold=()):
    """Drive the model as a unit: gate from clock GATE, decisions from WINDOW_BLOCK on."""
    model = jh_frontend.FrontEnd(pset, lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    blocks = len(adc) // lanes
    early = {}
    out = []
    for n in range(GATE + blocks + latency + 16):
        block = n - GATE
        gate = 0 <= block < blocks
        early_block = early.pop(n, None)
        y = model.clock(rd_start=n == start, gate=gate,
                        adc=adc[block * lanes:(block + 1) * lanes] if gate else None,
                        early_valid=early_block is not None,
                        early_bits=bits[early_block * lanes:(early_block + 1) * lanes]
                        if early_block is not None else None,
                        hold=n in hold)
        if y is not None:
            index = len(out) // lanes
            if index >= WINDOW_BLOCK:
                early[n + latency] = index
            out.extend(y)
    return np.array(out)


@pytest.mark.parametrize("lanes", [8, 4])
def test_equalizer_converges(lanes):
    """LMS, gain and baseline loops bring the ISI channel onto the target."""
    adc, bits = isi_read(6000, seed=11)
    y = run_front_end(fe_pset(), lanes, adc, bits)
    assert len(y) == len(adc)
    ideal = np.convolve(2 * np.array(bits) - 1, TARGET)[:len(bits)]
    error = (y - ideal)[WINDOW_BLOCK * lanes:]
    early = float(np.mean(error[:200] ** 2))
    late = float(np.mean(error[-1000:] ** 2))
    print(f"[fe-model] L={lanes}: error energy {early:.1f} first, {late:.1f} last", flush=True)
    assert late < 20.0 and late < early / 8


@pytest.mark.parametrize("lanes", [8, 4])
def test_front_end_latency_and_identity(lanes):
    """With the loops frozen, a tap of 128 on tap 7 alone delays x by 7 positions at gain 1."""
    adc, bits = isi_read(400, seed=5, offset=0.0)
    blocks = len(adc) // lanes
    y = run_front_end(fe_pset(), lanes, adc, bits, hold=set(range(10000)))
    expected = [4 * adc[p - 7] if p >= 7 else 0 for p in range(blocks * lanes)]
    expected = np.clip(expected, -128, 127)
    print(f"[fe-model] L={lanes}: {len(y)} identity samples", flush=True)
    assert np.array_equal(y, expected)


@pytest.mark.parametrize("lanes", [8, 4])
def test_hold_changes_output(lanes):
    """hold_i skips the updates in its clocks."""
    adc, bits = isi_read(2000, seed=5, offset=-0.2, noise=0.03)
    pset = fe_pset(lms_shift=7, gain_shift=5)
    free = run_front_end(pset, lanes, adc, bits)
    held = run_front_end(pset, lanes, adc, bits, hold=set(range(GATE + 60, GATE + 141)))
    print(f"[fe-model] L={lanes}: {np.count_nonzero(free != held)} samples change", flush=True)
    assert np.count_nonzero(free != held) > 0


def test_cordic_jump():
    """The jump moves the preamble phase to the nearest odd multiple of 45 degrees."""
    for true_phase in np.linspace(-170.0, 170.0, 35):
        # Sum over eight periods of samples 32 sin(pi p / 2 + phase)
        i_sum = q_sum = 0
        for position in range(16, 48):
            value = int(round(32 * np.sin(np.pi * position / 2 + np.radians(true_phase))))
            if position % 4 == 0:
                i_sum += value
            elif position % 4 == 2:
                i_sum -= value
            elif position % 4 == 1:
                q_sum += value
            else:
                q_sum -= value
        jump = jh_frontend.cordic_jump(i_sum, q_sum)
        # A PI step is T/128 = 360/512 degrees of the 4T sine, and a larger code samples later
        moved = true_phase + jump * 360.0 / 512.0
        residual = (moved - 45.0) % 90.0
        residual = min(residual, 90.0 - residual)
        assert residual < 2.0, f"phase {true_phase}: jump {jump} leaves {moved}"
    print("[fe-model] CORDIC jump lands on 45 degrees for 35 phases", flush=True)


def mark_bits(value, length):
    return [(value >> (length - 1 - j)) & 1 for j in range(length)]


@pytest.mark.parametrize("errors", [0, 1, 2, 3])
def test_mark_search_tolerance(errors):
    """A primary with up to mark_tolerance errors is found, beyond it the secondary."""
    rng = np.random.default_rng(40 + errors)
    pset = {"preamble_bits": 512, "search_window": 64, "mark_len": 16, "mark_primary": 0xF791,
            "mark_secondary": 0xF748, "mark_tolerance": 2, "secondary_offset": 1500}
    lanes = 8
    window_block = (512 - 32) >> 3
    start = 512 - window_block * lanes
    stream = [[1, 1, 0, 0][p % 4] for p in range(start)]
    primary = mark_bits(pset["mark_primary"], 16)
    for j in rng.choice(16, errors, replace=False):
        primary[j] ^= 1
    # Keep zeros around the secondary so that no random pattern lies within the tolerance
    stream += primary + rng.integers(0, 2, 1400).tolist() + [0] * 100
    stream += mark_bits(pset["mark_secondary"], 16) + [0] * 200
    search = jh_frontend.MarkSearch(pset, window_block, lanes)
    found = None
    for block in range(len(stream) // lanes):
        found = found or search.push(stream[block * lanes:(block + 1) * lanes])
    print(f"[fe-model] {errors} mark errors: {found}", flush=True)
    if errors <= 2:
        assert found == ("primary", start + 16)
    else:
        assert found == ("secondary", start + 16)


def tr_closed_loop(lanes, offset, frequency, bits_after=600, seed=3):
    """Timing loop reading a target-shaped waveform through the ADC model."""
    pset = {"preamble_bits": 512, "search_window": 64, "mark_len": 16, "mark_primary": 0xF791,
            "mark_secondary": 0xF748, "mark_tolerance": 2, "secondary_offset": 1500,
            "plant_delay": 4, "timing_kp_acq": 2, "timing_ki_acq": 7, "timing_kp_track": 4,
            "timing_ki_track": 9, "target": TARGET, "timing_freq_limit": 512,
            "timing_lock_threshold": 128, "timing_lock_window": 8}
    rng = np.random.default_rng(seed)
    gate = 20
    lead = gate * lanes
    bits = [[1, 1, 0, 0][(m - lead) % 4] for m in range(lead + 512)]
    bits += mark_bits(0xF791, 16) + rng.integers(0, 2, bits_after).tolist()
    os_points = jh_adc.OS
    points = int((len(bits) * (1 + frequency) + abs(offset) + 12) * os_points)
    t = np.arange(points) / os_points
    signal = np.zeros(points)
    for m, bit in enumerate(bits):
        centre = m * (1 + frequency) + offset
        near = np.abs(t - centre - 2) < 8
        shape = sum(g * np.sinc(t[near] - centre - i) for i, g in enumerate(TARGET))
        signal[near] += (2 * bit - 1) * shape
    wave = np.clip(np.floor(64 * signal + 0.5), -32768, 32767).astype(np.int64)
    tr = jh_frontend.TimingRecovery(pset, lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    blocks = len(bits) // lanes - gate - 8
    codes = []
    adc = {}
    early = {}
    phase, before = 0, 0
    window_count = 0
    errors = []
    for n in range(gate + blocks + 40):
        # ADC model at the commanded phase, front-end stand-in of gain 4
        effective = codes[n - jh_adc.PI_LATENCY] if n >= jh_adc.PI_LATENCY else 0
        phase += ((effective - before + 64) % 128) - 64
        before = effective
        x = [(n * lanes + k) * 128 + phase for k in range(lanes)]
        point = lambda i: int(wave[i]) if 0 <= i < len(wave) else 0
        twice = [2 * point(v >> 1) if v % 2 == 0 else point(v >> 1) + point((v >> 1) + 1)
                 for v in x]
        adc[n] = [max(-32, min(31, (s + 256) >> 9)) for s in twice]
        block = n - jh_frontend.FE_LATENCY - gate
        eq_valid = 0 <= block < blocks
        eq = [4 * a for a in adc[n - jh_frontend.FE_LATENCY]] if eq_valid else None
        index = early.pop(n, None)
        early_bits = None
        if index is not None:
            early_bits = bits[lead + index * lanes: lead + (index + 1) * lanes]
        code, start, active, _ = tr.clock(rd_start=n == gate - 2, eq_valid=eq_valid, eq=eq,
                                          early_valid=index is not None, early_bits=early_bits)
        codes.append(code)
        if active:
            early[n + latency] = tr.window_block + window_count
            window_count += 1
        errors.append(((phase - 128 * (offset + frequency * n * lanes)) + 64) % 128 - 64)
    return np.array(errors), gate


@pytest.mark.parametrize("lanes", [8, 4])
def test_timing_loop_acquires_phase_step(lanes):
    """A 0.3 T step with 400 ppm is acquired within 10 PI steps by the end of the preamble."""
    errors, gate = tr_closed_loop(lanes, 0.3, 400e-6)
    end = gate + jh_frontend.FE_LATENCY + 512 // lanes
    settled = np.abs(errors[end - 8:end]).max()
    tracking = np.abs(errors[end + 400 // lanes:end + 560 // lanes]).max()
    print(f"[fe-model] L={lanes}: phase error {settled:.1f} at the end of the preamble, "
          f"{tracking:.1f} worst while tracking", flush=True)
    assert np.abs(errors[:gate]).max() > 30
    assert settled <= 10
    assert tracking <= 20


def lock_pset(**fields):
    pset = {"preamble_bits": 160, "split_preamble_bits": 64, "search_window": 64,
            "mark_len": 16, "mark_primary": 0xF791, "mark_secondary": 0xF748,
            "mark_tolerance": 2, "secondary_offset": 1500, "plant_delay": 4,
            "timing_kp_acq": 2, "timing_ki_acq": 7, "timing_kp_track": 4, "timing_ki_track": 9,
            "target": TARGET, "timing_freq_limit": 512, "timing_lock_threshold": 128,
            "timing_lock_window": 8}
    pset.update(fields)
    return pset


def drive_open_loop(pset, lanes, batch, plan, seed=5, amplitude=100):
    """Scalar models of every row and the batched model on random samples and decisions.

    plan maps a clock to "start" or "fragment" and gives the gated clocks under "gate".
    Returns per clock the PI codes, F and timing_lost of both, rows first.
    """
    rng = np.random.default_rng(seed)
    clocks = max(plan["gate"]) + 80
    latency = jh_frontend.EARLY_LATENCY[lanes]
    eq = rng.integers(-amplitude, amplitude, (clocks, batch, lanes))
    bits = rng.integers(0, 2, (clocks, batch, lanes))
    singles = [jh_frontend.TimingRecovery(dict(pset), lanes) for _ in range(batch)]
    group = jh_frontend.TimingRecoveryBatch(dict(pset), lanes, batch)
    early = set()
    seen = {"single": [], "batch": []}
    for n in range(clocks):
        event = plan.get(n)
        valid = (n - jh_frontend.FE_LATENCY) in plan["gate"]
        due = n in early
        codes = []
        for row, model in enumerate(singles):
            code, _, active, _ = model.clock(
                rd_start=event == "start", eq_valid=valid, eq=eq[n, row].tolist() if valid else None,
                early_valid=due, early_bits=bits[n, row].tolist() if due else None,
                fragment=event == "fragment")
            codes.append((code, model.freq, model.timing_lost))
        code, _, active_batch, _ = group.clock(
            rd_start=event == "start", eq_valid=valid, eq=eq[n] if valid else None,
            early_valid=due, early_bits=bits[n] if due else None, fragment=event == "fragment")
        assert active_batch == active
        if active:
            early.add(n + latency)
        seen["single"].append(codes)
        seen["batch"].append([(int(c), int(f), bool(lost)) for c, f, lost
                              in zip(code, group.freq, group.timing_lost)])
    return seen


@pytest.mark.parametrize("lanes", [8, 4])
def test_lock_judgement_batch_equals_scalar(lanes):
    """Random decisions run F to a limit of 60 and judge the read out of lock. The flag holds
    through the second fragment, which starts from F = 0, and the next read start clears it.
    The batched model gives the scalar values of every row in every clock."""
    pset = lock_pset(timing_freq_limit=60)
    gate = set(range(10, 310)) | set(range(350, 650)) | set(range(700, 900))
    plan = {10: "start", 350: "fragment", 700: "start", "gate": gate}
    seen = drive_open_loop(pset, lanes, 3, plan)
    assert seen["single"] == seen["batch"], "the batched model differs from the scalar one"
    lost = [[row[2] for row in clock] for clock in seen["single"]]
    freq = [[row[1] for row in clock] for clock in seen["single"]]
    first = min(n for n in range(len(lost)) if any(lost[n]))
    print(f"[fe-model] L={lanes}: judged in clock {first}, F {freq[first]}", flush=True)
    assert first < 350 and all(all(lost[n]) for n in range(340, 700))
    assert max(abs(f) for clock in freq for f in clock) == 60
    assert freq[350] == [0, 0, 0], "a fragment of a lost read kept F"
    assert not any(lost[700]), "the read start did not clear the judgement"


@pytest.mark.parametrize("lanes", [8, 4])
def test_fragment_keeps_freq(lanes):
    """A second fragment of a read that is not judged out of lock starts from the F that the
    first fragment ended with, and a read start loads F = 0."""
    pset = lock_pset(timing_lock_threshold=255)
    gate = set(range(10, 200)) | set(range(240, 400)) | set(range(440, 600))
    plan = {10: "start", 240: "fragment", 440: "start", "gate": gate}
    seen = drive_open_loop(pset, lanes, 2, plan, amplitude=12)
    assert seen["single"] == seen["batch"]
    freq = [[row[1] for row in clock] for clock in seen["single"]]
    lost = [[row[2] for row in clock] for clock in seen["single"]]
    print(f"[fe-model] L={lanes}: F {freq[239]} before the fragment, {freq[240]} at its start, "
          f"lost {lost[239]}", flush=True)
    assert not any(lost[239]), "the first fragment was judged out of lock"
    assert freq[240] == freq[239] and all(freq[240])
    assert freq[440] == [0, 0]


@pytest.mark.parametrize("lanes", [8, 4])
def test_previous_blocks_not_counted(lanes):
    """Blocks that arrive in the FE_LATENCY - 1 clocks after a read start belong to the read
    before: the window of the new read opens at the same clock with or without them."""
    pset = lock_pset()
    window = {}
    for extra in (False, True):
        model = jh_frontend.TimingRecovery(dict(pset), lanes)
        opened = None
        for n in range(300):
            valid = 10 <= n < 40 or (extra and 41 <= n < 44) or n >= 44
            _, start, _, _ = model.clock(rd_start=n in (6, 40), eq_valid=valid,
                                         eq=[1] * lanes if valid else None)
            if start and n > 40:
                opened = n
        window[extra] = opened
    print(f"[fe-model] L={lanes}: window of the second read at clock {window}", flush=True)
    assert window[False] is not None and window[False] == window[True]


# Asperity of the split read test, as (bits into the second fragment, length in bits, height
# in transition peaks of 16 ADC steps)
SPLIT_ASPERITY = (2400, 400, 41 / 16)


def asperity_read(lanes, split_bit, ppm, split):
    """A noise-free read of one sector, split at split_bit or whole, with SPLIT_ASPERITY on the
    same written bits. Returns the read, its result and the unwrapped phase of every clock."""
    pset = jh_model.tuned_pset()
    rng = np.random.default_rng(split_bit)
    data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
    lba = 0x8640
    nrz = jh_write.encode_sector(data, lba, pset)["nrz"]
    rise = jh_model.READ_FIRST_GATE
    read = {"tag": 0, "lba": lba, "pset": pset, "pset_id": jh_model.READ_SET, "rise": rise,
            "gate": -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS, "written": data,
            "snr_db": None, "ppm": ppm}
    segments = [(rise * lanes, nrz)]
    start, length, height = SPLIT_ASPERITY
    mark_len = int(pset["mark_len"])
    assert split_bit > int(pset["secondary_offset"]), "the secondary mark must be in the first"
    if split:
        jh_scenarios.shape_read([read], {"split": split_bit}, segments, lanes)
        at = (read["rise2"] - rise) * lanes + start
        end = read["rise2"] + read["gate2"]
    else:
        written = split_bit + start - int(pset["split_preamble_bits"]) - mark_len
        at = int(pset["preamble_bits"]) + 2 * mark_len + written
        end = rise + read["gate"]
    read["asperities"] = [(at, length, height)]
    wave = jh_model.read_waveform([read], segments, (end + 300) * lanes, lanes, seed=7)
    codes, results, _ = jh_read.model_reads(wave, [read], lanes)
    restarts = np.zeros(len(codes), dtype=bool)
    restarts[[rise] + ([read["rise2"]] if split else [])] = True
    return read, results[0], jh_adc.phases(codes, restarts)


@pytest.mark.parametrize("lanes", [8, 4])
@pytest.mark.parametrize("ppm", [300.0, -300.0])
def test_split_asperity_decodes_as_whole(lanes, ppm):
    """A 400-bit asperity of 41 ADC steps 2,400 bits into the second fragment of a split read
    after the reset split preamble: the split sector decodes as the whole sector with the same
    asperity does, and its second fragment follows the whole read's phase on the same written
    bits within the tracking bound."""
    split_bit = 19000
    read, split_result, split_phase = asperity_read(lanes, split_bit, ppm, True)
    whole, whole_result, whole_phase = asperity_read(lanes, split_bit, ppm, False)
    codes = [r["status"]["code"] for r in (split_result, whole_result)]
    lost = [r["status"]["timing_lost"] for r in (split_result, whole_result)]

    # Both reads place written bit j at the same clock offset from their own gate rises, apart
    # from the marks and preambles before it
    pset = read["pset"]
    mark_len = int(pset["mark_len"])
    second_lead = int(pset["split_preamble_bits"]) + mark_len
    whole_lead = int(pset["preamble_bits"]) + 2 * mark_len + split_bit
    settle = (second_lead + 400) // lanes
    difference = []
    for clock in range(read["rise2"] + settle, read["rise2"] + read["gate2"] - 8):
        position = (clock - read["rise2"]) * lanes - second_lead + whole_lead
        if position % lanes == 0:
            difference.append(split_phase[clock] - whole_phase[whole["rise"] + position // lanes])
    difference = np.array(difference)
    centre = int(np.median(difference))
    spread = np.abs((difference - centre + 64) % 128 - 64).max()
    print(f"[fe-model] L={lanes} {ppm:+.0f} ppm: codes split {codes[0]} whole {codes[1]}, "
          f"unsatisfied {split_result['status']['unsatisfied']} and "
          f"{whole_result['status']['unsatisfied']}, lost {lost}, second fragment "
          f"{spread} PI steps worst off the whole read", flush=True)
    assert codes[1] == jh_read.SC_OK, "the whole sector does not decode with the asperity"
    assert codes[0] == codes[1] and split_result["data"] == whole_result["data"] == whole[
        "written"], "the split sector does not decode as the whole sector"
    assert lost == [0, 0], "a locked read was judged out of lock"
    assert spread <= 20, "the second fragment wanders off the phase of the whole read"
