"""Timing recovery and sync marks against an independent model of the specification."""

import os
from pathlib import Path

import numpy as np
import pytest

import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
EARLY_LATENCY = {8: 23, 4: 20}
PI_LATENCY = 4
FE_LATENCY = 4
OS = 64
TARGET = [16, 32, 16, 0, 0]
ANGLE = [1024, 605, 319, 162, 81, 41, 20, 10]
START = 20
PLANT_MOD = 1 << 24
FREQ_FRACTION = 5
DAMP_SHIFT = 2
GATE = 20
PSET = {"preamble_bits": 512, "search_window": 64, "mark_len": 16, "mark_primary": 0xF791,
        "mark_secondary": 0xF748, "mark_tolerance": 2, "secondary_offset": 1500,
        "plant_delay": 4, "kp_acq": 2, "ki_acq": 7, "kp_track": 4, "ki_track": 9,
        "freq_limit": 512, "lock_threshold": 128, "lock_window": 8}
CONFIG_ABSENT = 0xFFFFFFFF
CONFIG_LOCK = 35
DATA_BITS = 2500
KIND = {"primary": 1, "secondary": 2, "missed": 3}

_binaries = {}


def binary(build):
    """Build the testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/tr/tb_tr.f")
        _binaries[build] = simrun.build(f"tr_{build}", "tb_tr", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def mark_bits(value, length):
    return [(value >> (length - 1 - j)) & 1 for j in range(length)]


def written_stream(lanes, seed):
    """NRZ bits from the first sample on: 2T pattern, primary mark, data, secondary mark, data."""
    rng = np.random.default_rng(seed)
    lead = GATE * lanes
    pattern = [1, 1, 0, 0]
    bits = [pattern[(m - lead) % 4] for m in range(lead + PSET["preamble_bits"])]
    bits += mark_bits(PSET["mark_primary"], PSET["mark_len"])
    bits += list(rng.integers(0, 2, PSET["secondary_offset"]))
    bits += mark_bits(PSET["mark_secondary"], PSET["mark_len"])
    bits += list(rng.integers(0, 2, DATA_BITS))
    return [int(b) for b in bits]


def raised_cosine(t, beta=0.5):
    t = np.asarray(t, dtype=np.float64)
    denominator = 1.0 - (2.0 * beta * t) ** 2
    safe = np.where(np.abs(denominator) < 1e-9, 1.0, denominator)
    value = np.sinc(t) * np.cos(np.pi * beta * t) / safe
    return np.where(np.abs(denominator) < 1e-9, np.pi / 4 * np.sinc(1 / (2 * beta)), value)


def waveform(bits, offset, frequency, noise, seed, target=TARGET):
    """Target-shaped signal sampled OS times a bit, bit m centred at m (1 + frequency) + offset."""
    rng = np.random.default_rng(seed + 1)
    span = 10
    points = int((len(bits) * (1 + frequency) + offset + span) * OS)
    signal = np.zeros(points)
    symbols = 2 * np.array(bits) - 1
    pulse_points = np.arange(-span * OS, (span + len(target)) * OS)
    for m, symbol in enumerate(symbols):
        centre = m * (1 + frequency) + offset
        first = int(np.floor(centre * OS)) - span * OS
        index = first + np.arange(pulse_points.size)
        keep = (index >= 0) & (index < points)
        t = index[keep] / OS - centre
        shape = sum(g * raised_cosine(t - i) for i, g in enumerate(target) if g)
        signal[index[keep]] += symbol * shape
    signal += rng.normal(0.0, noise, points)
    return np.clip(np.floor(64 * signal + 0.5), -32768, 32767).astype(np.int64)


def adc_model(wave, position):
    index = position >> 1
    def point(i):
        return int(wave[i]) if 0 <= i < len(wave) else 0
    twice = point(index) + point(index + 1) if position & 1 else 2 * point(index)
    return max(-32, min(31, (twice + 256) >> 9))


def zero_phase_span(lanes):
    """First and last gate position of the zero-phase sums."""
    first = PI_LATENCY * lanes
    return first, min(first + 31, 55)


def jump_block(lanes):
    """First block sampled after the zero-phase jump."""
    return (zero_phase_span(lanes)[1] + 1) // lanes + 10


def tr_model(wave, decisions, lanes, clocks, blocks, asperity=None, drop=True, split=None,
             parked=None, pset=None, discard=True, handover=True, trace=None):
    """Clock-by-clock ADC, front-end stand-in and timing loop of doc/front_end.rst.

    asperity is the first and last gated block with asperity_i high. drop False keeps the
    errors of flagged blocks, to show that the flags matter. split gives the second gate's
    clock, gated blocks and preamble length, and with restart set that gate is a new read
    rather than a fragment. parked, when given, collects the Phi that each loop stop sets
    back to 0. discard and handover False count the previous read's late blocks and start a
    fragment from F = 0, to show that those rules matter. trace, when given, collects F at
    the end of every clock, the mode of every loop update and the lock monitor's mean after
    every tracking update. Returns the PI code of every clock, its hold_o with timing_lost_o
    in bit 1, and the zero-phase sums of the last read or fragment.
    """
    p = pset or PSET
    target = p.get("target", TARGET)
    limit = p["freq_limit"]
    early_latency = EARLY_LATENCY[lanes]
    shift = lanes.bit_length() - 1
    preamble = p["preamble_bits"]
    window_block = max(preamble - p["search_window"] // 2, 0) >> shift
    zps_first, zps_last = zero_phase_span(lanes)
    acq_first = jump_block(lanes) + FE_LATENCY + p["plant_delay"]
    phi, freq, plant = 0, 0, 0
    plant_history = {}
    codes = []
    adc_blocks = []
    phase, before = 0, 0
    rises = {GATE} | ({split["gate"]} if split is not None else set())
    restart = split is not None and split.get("restart", False)
    sector = ended = window_open = running = tracking = False
    block = 0
    i_sum = q_sum = 0
    zps_done = None
    fold = None
    x = y = z = 0
    window_count = 0
    early_at = {}
    line = {}
    history = [0, 0, 0, 0]
    last_load = None
    errors = {}
    holds = []
    hold_at = set()
    lost = False
    lock_sum = 0
    start = None
    second = False
    symbol = lambda d: 1 if d else -1
    for n in range(clocks):
        holds.append(int(n in hold_at) | int(lost) << 1)
        code = phi >> 8
        codes.append(code)
        effective = codes[n - PI_LATENCY] if n >= PI_LATENCY else 0
        if n in rises and (n != GATE or blocks > 0):
            phase = ((effective + 64) % 128) - 64
        else:
            phase += ((effective - before + 64) % 128) - 64
        before = effective
        adc_blocks.append([adc_model(wave, (n * lanes + k) * 128 + phase) for k in range(lanes)])
        gate_clock = n - FE_LATENCY - GATE
        eq_valid = 0 <= gate_clock < blocks
        if split is not None:
            eq_valid = eq_valid or 0 <= n - FE_LATENCY - split["gate"] < split["blocks"]
        eq = [4 * a for a in adc_blocks[n - FE_LATENCY]] if eq_valid else [0] * lanes

        # Blocks that reach the loop less than FE_LATENCY clocks after the start are the last read's
        own = eq_valid and (start is None or n - start >= FE_LATENCY or not discard)
        in_sector = sector and own and not ended
        window_start = in_sector and not window_open and block == window_block
        window_active = in_sector and (window_open or block == window_block)
        stopping = ended or (block > 0 and not eq_valid)
        flagged = (own and asperity is not None
                   and asperity[0] <= gate_clock <= asperity[1])
        line[n] = (in_sector, eq, flagged, block)
        if flagged:
            hold_at.add(n + early_latency + 3)
        if window_active:
            early_at[n + early_latency] = window_count
            window_count += 1

            # The front end does not adapt on a second fragment's blocks before its jump
            if second and block < acq_first:
                hold_at.add(n + early_latency + 3)

        if n == START or (restart and n == split["gate"]):
            sector, ended, window_open, running, tracking = True, False, False, False, False
            block, i_sum, q_sum, zps_done = 0, 0, 0, None
            # Phi holds at a read start, the stop of the read before loads 0
            freq, plant, plant_history = 0, 0, {}
            history, last_load, errors = [0, 0, 0, 0], None, {}
            hold_at = {h for h in hold_at if h > n + early_latency + 3}
            # The detector drops the decisions still due
            early_at = {c: count for c, count in early_at.items() if c <= n}
            lost, lock_sum, start, second = False, 0, n, False
            if trace is not None:
                trace.setdefault("freq", []).append(freq >> FREQ_FRACTION)
            continue
        if split is not None and n == split["gate"]:
            # Second fragment: the loop runs again from Phi = 0 on the F of the first fragment
            preamble = split["preamble"]
            window_block = max(preamble - p["search_window"] // 2, 0) >> shift
            ended, window_open, running, tracking, second = False, False, True, False, True
            block, i_sum, q_sum, zps_done = 0, 0, 0, None
            phi, plant, plant_history = 0, 0, {}
            freq = 0 if lost or not handover else freq
            history, last_load, errors = [0, 0, 0, 0], None, {}
            lock_sum = 0
            if trace is not None:
                trace.setdefault("freq", []).append(freq >> FREQ_FRACTION)
            continue

        # Zero-phase start
        if in_sector and zps_first // lanes <= block <= zps_last // lanes:
            for k in range(lanes):
                value = eq[k]
                if k % 4 == 0:
                    i_sum += value
                elif k % 4 == 1:
                    q_sum += value
                elif k % 4 == 2:
                    i_sum -= value
                else:
                    q_sum -= value
            if block == zps_last // lanes:
                zps_done = n
        jump = 0
        if zps_done is not None:
            step = n - zps_done
            if step == 1:
                fold = (i_sum, q_sum)
                if (q_sum > 0 and i_sum >= 0) or (q_sum == 0 and i_sum == 0):
                    x, y = q_sum, i_sum
                elif q_sum <= 0 and i_sum > 0:
                    x, y = i_sum, -q_sum
                elif q_sum < 0 and i_sum <= 0:
                    x, y = -q_sum, -i_sum
                else:
                    x, y = -i_sum, q_sum
                z = 0
            elif 2 <= step <= 9:
                i = step - 2
                if y >= 0:
                    x, y, z = x + (y >> i), y - (x >> i), z + ANGLE[i]
                else:
                    x, y, z = x - (y >> i), y + (x >> i), z - ANGLE[i]
            elif step == 10:
                jump = (1024 - z + 8) >> 4

        # Detector input of this clock
        ideal = None
        if n in early_at:
            position = early_at[n] * lanes
            window = history + [decisions[position + k] for k in range(lanes)]
            ideal = [sum(target[i] * symbol(window[4 + k - i]) for i in range(5))
                     for k in range(lanes)]
            history = window[-4:]
        tail_valid, tail_eq, tail_flag, tail_block = line.get(n - early_latency,
                                                              (False, None, False, 0))
        load = None
        early = False
        if ideal is not None and tail_valid and sector:
            load = (True, tail_eq, ideal)
            tracking = True
            load_flag = tail_flag
            # The second fragment drops the errors of blocks sampled before its jump
            early = second and tail_block < acq_first
        elif (in_sector and not tracking and block >= acq_first
              and block * lanes + lanes + 4 <= preamble):
            load = (False, eq, [-32 if v < 0 else 32 for v in eq])
            load_flag = flagged
        if load is not None and (load_flag and drop or early):
            # A flagged block gives no error, and the next block pairs with zeros
            last_load = None
        elif load is not None:
            mode, samples, ideals = load
            if last_load is not None and last_load[0] == mode:
                previous = (last_load[1], last_load[2])
            else:
                previous = (0, 0)
            total = 0
            for k in range(lanes):
                before_y, before_ideal = previous if k == 0 else (samples[k - 1], ideals[k - 1])
                total += before_y * ideals[k] - samples[k] * before_ideal
            errors[n + 3] = (mode, (total * 16) >> shift)
            last_load = (mode, samples[-1], ideals[-1])

        # Loop filter with the plant model
        plant_history[n] = plant
        error_valid = (n in errors) and not stopping and sector
        run = (running or error_valid) and not stopping and sector
        correction = 0
        if error_valid:
            mode, e = errors[n]
            delay = p["plant_delay"] + 7 + (early_latency if mode else 0)
            recent = (plant - plant_history.get(n - delay, 0)) % PLANT_MOD
            recent = recent - PLANT_MOD if recent >= PLANT_MOD // 2 else recent
            kp = p["kp_track"] if mode else p["kp_acq"]
            ki = p["ki_track"] if mode else p["ki_acq"]
            # F has five fraction bits, and a tracking update steps the phase by a quarter of
            # F's own step
            step = ((e + recent) << FREQ_FRACTION) >> ki
            correction = -((e + recent) >> kp) - ((step >> DAMP_SHIFT) if mode else 0)
        if run:
            phi = (phi + (freq >> FREQ_FRACTION) + correction) % 32768
        if jump:
            phi = (phi + 256 * jump) % 32768
            if not second:
                plant = (plant + 256 * jump) % PLANT_MOD

        # The loop parks Phi at 0 when it stops, dropping a late jump
        if stopping:
            if phi and parked is not None:
                parked.append((n, phi))
            phi = 0
        if error_valid:
            plant = (plant + correction) % PLANT_MOD
            fine_limit = limit << FREQ_FRACTION
            freq = max(-fine_limit, min(fine_limit, freq - step))
            running = True
            if trace is not None:
                trace.setdefault("updates", []).append((n, mode, freq >> FREQ_FRACTION))

            # Lock judgement on the tracking errors
            if mode:
                window = p["lock_window"]
                lock_sum = lock_sum - (lock_sum >> window) + min(abs(e), 65535)
                if trace is not None:
                    trace.setdefault("lock", []).append((n, lock_sum >> (window + 6)))
                if abs(freq) == fine_limit or lock_sum >> (window + 6) >= p["lock_threshold"]:
                    lost = True
        if stopping:
            running = False
        if in_sector:
            block += 1
        if window_start:
            window_open = True
        if block > 0 and not eq_valid:
            ended = True
        if trace is not None:
            trace.setdefault("freq", []).append(freq >> FREQ_FRACTION)
    return codes, holds, fold


def unwrap(codes, rises=(GATE,)):
    """Effective phase in PI steps per clock, as the ADC model sees it, taken back into one
    bit period at each gate rise."""
    phase, before, result = 0, 0, []
    for n in range(len(codes)):
        effective = codes[n - PI_LATENCY] if n >= PI_LATENCY else 0
        if n in rises:
            phase = ((effective + 64) % 128) - 64
        else:
            phase += ((effective - before + 64) % 128) - 64
        before = effective
        result.append(phase)
    return np.array(result)


def simulate(build, name, wave, decisions, codes, holds, config, pset=None, own_syncs=False):
    """Write one case, run it on the RTL and compare every clock with the model.

    own_syncs leaves the sync results to the caller, in sync_out.txt of the returned folder.
    Returns the PI codes, the hold_o and timing_lost_o bits of every clock and the folder."""
    p = pset or PSET
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"tr_{build}" / name
    folder.mkdir(parents=True, exist_ok=True)
    config = list(config) + [CONFIG_ABSENT] * (CONFIG_LOCK - len(config))
    config += [p["freq_limit"], p["lock_threshold"], p["lock_window"]]
    if own_syncs:
        config.append(1)
    (folder / "wave.hex").write_text("".join(f"{int(w) & 0xFFFF:04x}\n" for w in wave))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in decisions))
    (folder / "expect_pi.hex").write_text("".join(f"{c | h << 7:03x}\n"
                                                   for c, h in zip(codes, holds)))
    (folder / "config.hex").write_text("".join(f"{c:08x}\n" for c in config))
    simrun.run(binary(build), [f"+case={folder}"])
    out = [int(v, 16) for v in (folder / "pi_out.hex").read_text().split()]
    got = [v & 0x7F for v in out]
    flags = [v >> 7 for v in out]
    assert got == codes, "pi_code_o differs from the model"
    assert [v & 1 for v in flags] == [h & 1 for h in holds], "hold_o differs from the model"
    assert [v >> 1 for v in flags] == [h >> 1 for h in holds], \
        "timing_lost_o differs from the model"
    return got, flags, folder


def run_case(build, name, offset, frequency, flips_primary=(), flips_secondary=(), seed=3,
             delay=0, asperity=None, bump=None, gate_blocks=None, pset=None, result=None,
             settle=True):
    """Model and simulate one read; the loop settles with sample k on written bit k - delay.

    asperity is the first and last gated block flagged on asperity_i, and bump the first
    block, length in blocks and height in ADC steps of a baseline shift under the flags.
    gate_blocks gives a gate that falls before the search window opens. pset replaces the
    test set, and result, when given, receives the flags, the model trace and the gate.
    """
    _, lanes = BUILDS[build]
    bits = written_stream(lanes, seed)
    wave = waveform(bits, offset, frequency, noise=0.01, seed=seed)
    if bump is not None:
        first, length, height = bump
        begin = (GATE + first) * lanes * OS
        end = min(begin + length * lanes * OS, len(wave))
        t = np.arange(end - begin) / (lanes * OS)
        shape = height * 512 * (1.0 - np.exp(-t / 2.0)) * np.exp(-t / (length / 3.0))
        wave[begin:end] = np.clip(wave[begin:end] + shape.astype(np.int64), -32768, 32767)
    shift = lanes.bit_length() - 1
    window_block = (PSET["preamble_bits"] - PSET["search_window"] // 2) >> shift
    first = (GATE + window_block) * lanes
    decisions = list(bits[first - delay:])
    primary = PSET["preamble_bits"] - window_block * lanes + delay
    secondary = primary + PSET["mark_len"] + PSET["secondary_offset"]
    for j in flips_primary:
        decisions[primary + j] ^= 1
    for j in flips_secondary:
        decisions[secondary + j] ^= 1
    blocks = gate_blocks or (len(bits) - GATE * lanes) // lanes - 8
    clocks = GATE + blocks + 64
    if gate_blocks is not None:
        kind = "missed"
    elif len(flips_primary) <= PSET["mark_tolerance"]:
        kind = "primary"
    elif len(flips_secondary) <= PSET["mark_tolerance"]:
        kind = "secondary"
    else:
        kind = "missed"
    origin = primary + PSET["mark_len"]
    print(f"[tr] {build} {name}: modelling {clocks} clocks, expecting {kind} at {origin}",
          flush=True)
    trace = {}
    codes, holds, fold = tr_model(wave, decisions, lanes, clocks, blocks, asperity, pset=pset,
                                  trace=trace)
    print(f"[tr] {build} {name}: zero-phase sums I = {fold[0]}, Q = {fold[1]}", flush=True)

    # Check that the decisions line up with the bit cells the loop has settled on
    end_preamble = GATE + FE_LATENCY + PSET["preamble_bits"] // lanes
    sample = end_preamble * lanes
    settled_bit = (sample + unwrap(codes)[end_preamble] / 128 - offset) / (1 + frequency)
    if gate_blocks is None and settle:
        assert round(sample - settled_bit) == delay, "the loop settled on other bit cells"

    p = pset or PSET
    config = [START, GATE, blocks, clocks, len(wave), p["preamble_bits"], p["search_window"],
              p["mark_len"], p["mark_primary"], p["mark_secondary"], p["mark_tolerance"],
              p["secondary_offset"], p["plant_delay"], p["kp_acq"], p["ki_acq"],
              p["kp_track"], p["ki_track"], KIND[kind], origin, 1, 8] + TARGET
    if asperity is not None:
        config += list(asperity)
    got, flags, _ = simulate(build, name, wave, decisions, codes, holds, config, pset)
    if asperity is not None:
        loose, _, _ = tr_model(wave, decisions, lanes, clocks, blocks, asperity, drop=False,
                               pset=pset)
        assert loose != codes, "the flags have no effect on the model"
    if result is not None:
        result.update(flags=flags, trace=trace, clocks=clocks, blocks=blocks)

    # Phase error of the RTL's own code against the written bit cells
    phase = unwrap(got)
    n = np.arange(clocks)
    ideal = 128 * (offset + frequency * n * lanes)
    error = (phase - ideal + 64) % 128 - 64
    # The loop stops with the samples, so only the gated clocks count
    return error[:GATE + FE_LATENCY + blocks], lanes, fold, codes


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_acquire_and_track(build):
    """Phase step and frequency offset: acquisition, tracking bound and the primary mark."""
    result = {}
    error, lanes, _, _ = run_case(build, "clean", offset=0.3, frequency=400e-6, result=result)
    assert not any(flag >> 1 for flag in result["flags"]), "a locked read was judged out of lock"
    end_preamble = GATE + FE_LATENCY + PSET["preamble_bits"] // lanes
    tracking = GATE + FE_LATENCY + (PSET["preamble_bits"] + 400) // lanes
    settled = np.abs(error[end_preamble - 8:end_preamble]).max()
    worst = np.abs(error[tracking:]).max()
    rms = float(np.sqrt(np.mean(error[tracking:] ** 2)))
    print(f"[tr] {build}: phase error {settled:.1f} steps at the end of the preamble, "
          f"{worst:.1f} worst and {rms:.1f} rms while tracking", flush=True)
    assert settled <= 10, "loop did not acquire within the preamble"
    assert worst <= 20 and rms <= 8, "tracking error too large"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_negative_phase_and_tolerance(build):
    """Phase step the other way, falling frequency, two mark errors still found."""
    error, lanes, _, _ = run_case(build, "tolerance", offset=-0.35, frequency=-300e-6,
                               flips_primary=(0, 9), seed=4)
    tracking = GATE + FE_LATENCY + (PSET["preamble_bits"] + 400) // lanes
    assert np.abs(error[tracking:]).max() <= 20


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_zero_in_phase_sum(build):
    """Preamble zero crossings on the I samples: I is exactly 0 and Q negative, so the fold
    takes the (-X, -Y) row and the loop settles two bit cells behind the written stream."""
    error, lanes, fold, _ = run_case(build, "zero_i", offset=1.5, frequency=100e-6, seed=7,
                                  delay=2)
    assert fold[0] == 0 and fold[1] < 0, "stimulus did not give I = 0 with Q < 0"
    end_preamble = GATE + FE_LATENCY + PSET["preamble_bits"] // lanes
    tracking = GATE + FE_LATENCY + (PSET["preamble_bits"] + 400) // lanes
    settled = np.abs(error[end_preamble - 8:end_preamble]).max()
    worst = np.abs(error[tracking:]).max()
    print(f"[tr] {build}: phase error {settled:.1f} steps at the end of the preamble, "
          f"{worst:.1f} worst while tracking", flush=True)
    assert settled <= 10, "loop did not acquire within the preamble"
    assert worst <= 20, "tracking error too large"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_secondary_recovery(build):
    """A primary mark with three errors is missed and the origin comes from the secondary."""
    run_case(build, "secondary", offset=0.1, frequency=200e-6, flips_primary=(1, 5, 12),
             flips_secondary=(3,), seed=5)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_missed(build):
    """Both marks corrupted beyond the tolerance give one missed result."""
    run_case(build, "missed", offset=0.2, frequency=0.0, flips_primary=(0, 4, 8, 12),
             flips_secondary=(2, 6, 10), seed=6)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_asperity_coast(build):
    """Flagged blocks give no error while a baseline bump sits on the samples: the loop
    coasts on its frequency, hold_o follows the flags, and tracking resumes without a step."""
    _, lanes = BUILDS[build]
    data_block = (PSET["preamble_bits"] + PSET["mark_len"] + 1200) // lanes
    length = 480 // lanes
    tail = 24
    asperity = (data_block, data_block + length + tail)
    error, lanes, _, _ = run_case(build, "asperity", offset=0.25, frequency=300e-6, seed=9,
                               asperity=asperity, bump=(data_block, length, 40))
    resume = GATE + FE_LATENCY + asperity[1] + 1
    during = np.abs(error[GATE + FE_LATENCY + asperity[0]:resume]).max()
    after = np.abs(error[resume:resume + 200]).max()
    print(f"[tr] {build}: phase error {during:.1f} steps worst under the flags, "
          f"{after:.1f} worst over 200 clocks after them", flush=True)
    assert during <= 20, "the loop drifted while it coasted"
    assert after <= 20, "tracking resumed with a phase step"


WEDGE = 40


def split_stream(lanes, seed, split_bit, preamble2, flips):
    """NRZ bits from the first sample on for a sector split at written bit split_bit.

    The first fragment ends with the 2T pattern, the wedge holds random servo bits and the
    second fragment starts at its gate with its own preamble. flips maps each of the four
    marks (first and second primary, first and second secondary) to the bits to corrupt.
    Returns the bits, the first bit of the wedge, both gates and the gated blocks of each
    fragment, and the gate position of each fragment's primary mark.
    """
    rng = np.random.default_rng(seed)
    p = PSET
    data = [int(b) for b in rng.integers(0, 2, p["secondary_offset"] + DATA_BITS)]
    secondary = p["secondary_offset"]

    def mark(name, value):
        bits = mark_bits(value, p["mark_len"])
        for j in flips.get(name, ()):
            bits[j] ^= 1
        return bits

    def fragment(preamble, first, stop, suffix):
        bits = [[1, 1, 0, 0][m % 4] for m in range(preamble)]
        bits += mark("primary" + suffix, p["mark_primary"])
        if first <= secondary < stop:
            bits += data[first:secondary] + mark("secondary" + suffix, p["mark_secondary"])
            bits += data[secondary:stop]
        else:
            bits += data[first:stop]
        return bits

    lead = [[1, 1, 0, 0][m % 4] for m in range(-GATE * lanes, 0)]
    first = fragment(p["preamble_bits"], 0, split_bit, "")
    blocks1 = -(-len(first) // lanes) + 4
    first += [[1, 1, 0, 0][m % 4] for m in range(len(first), blocks1 * lanes)]
    gate2 = GATE + blocks1 + WEDGE
    wedge = [int(b) for b in rng.integers(0, 2, WEDGE * lanes)]
    second = fragment(preamble2, split_bit, len(data), "2")
    blocks2 = len(second) // lanes - 8
    bits = lead + first + wedge + second
    return bits, (GATE + blocks1) * lanes, (blocks1, gate2, blocks2), \
        (p["preamble_bits"], preamble2)


def mark_result(flips, suffix, has_secondary):
    """Kind of a fragment's result from the errors put on its marks."""
    if len(flips.get("primary" + suffix, ())) <= PSET["mark_tolerance"]:
        return "primary"
    if has_secondary and len(flips.get("secondary" + suffix, ())) <= PSET["mark_tolerance"]:
        return "secondary"
    return "missed"


def run_split_case(build, name, split_bit, preamble2, offset, offset2, frequency, flips=None,
                   seed=11, slip=False, result=None, asperity=None, bump=None):
    """Model and simulate a split read whose second fragment is written offset2 - offset
    of a bit away from the first; returns the phase error of every clock, the gates and
    the lanes.

    slip returns the first fragment's decisions one bit late after its primary mark, and
    result, when given, receives the flags, the model trace and the second gate. asperity is
    the first and last block of the second fragment flagged on asperity_i, and bump the first
    block, length in blocks and height in ADC steps of a baseline shift under the flags."""
    _, lanes = BUILDS[build]
    flips = flips or {}
    p = PSET
    bits, wedge_bit, (blocks1, gate2, blocks2), preambles = split_stream(
        lanes, seed, split_bit, preamble2, flips)

    # Write the second fragment at its own phase from the wedge on, placed against its gate
    # as the formatter places it, so the bits slipped in the first fragment do not move it
    wave_first = waveform(bits, offset, frequency, noise=0.01, seed=seed)
    wave_second = waveform(bits[wedge_bit:], offset2, frequency, noise=0.01, seed=seed + 2)
    cut = (wedge_bit + WEDGE * lanes // 2) * OS
    wave = np.concatenate([wave_first[:cut], wave_second[cut - wedge_bit * OS:]])
    if bump is not None:
        first, length, height = bump
        begin = (gate2 + first) * lanes * OS
        end = min(begin + length * lanes * OS, len(wave))
        t = np.arange(end - begin) / (lanes * OS)
        shape = height * 512 * (1.0 - np.exp(-t / 2.0)) * np.exp(-t / (length / 3.0))
        wave[begin:end] = np.clip(wave[begin:end] + shape.astype(np.int64), -32768, 32767)

    # Flags count gated blocks from the first gate, as the testbench does
    flagged = None
    if asperity is not None:
        flagged = (gate2 - GATE + asperity[0], gate2 - GATE + asperity[1])

    # Window streams of both fragments, in the order jh_vit returns them
    shift = lanes.bit_length() - 1
    decisions = []
    expected = []
    holders = [p["secondary_offset"] < split_bit, p["secondary_offset"] >= split_bit]
    for index, (gate, blocks, preamble) in enumerate(((GATE, blocks1, preambles[0]),
                                                     (gate2, blocks2, preambles[1]))):
        window_block = max(preamble - p["search_window"] // 2, 0) >> shift
        start = (gate + window_block) * lanes
        decisions += bits[start:start + (blocks - window_block) * lanes]
        suffix = "" if index == 0 else "2"
        kind = mark_result(flips, suffix, holders[index])
        origin = preamble - window_block * lanes + p["mark_len"]
        expected.append((kind, origin))
    clocks = gate2 + blocks2 + 64
    split = {"gate": gate2, "blocks": blocks2, "preamble": preamble2}
    print(f"[tr] {build} {name}: split at bit {split_bit}, second gate at clock {gate2}, "
          f"expecting {expected}", flush=True)
    # Garbled decisions in the first fragment change it
    first_stream = (blocks1 - (max(preambles[0] - p["search_window"] // 2, 0) >> shift)) * lanes
    rng = np.random.default_rng(seed + 5)
    garbled = [int(b) for b in rng.integers(0, 2, first_stream)] + decisions[first_stream:]
    if slip:
        keep = expected[0][1]
        decisions = (decisions[:keep] + decisions[keep - 1:first_stream - 1]
                     + decisions[first_stream:])
    trace = {}
    codes, holds, fold = tr_model(wave, decisions, lanes, clocks, blocks1, flagged, split=split,
                                  trace=trace)
    other, _, _ = tr_model(wave, garbled, lanes, clocks, blocks1, flagged, split=split)
    assert other[:gate2] != codes[:gate2], "garbled decisions do not change the first fragment"

    # The second fragment starts from the F that the first one left
    handed = trace["freq"][gate2]
    print(f"[tr] {build} {name}: F {trace['freq'][gate2 - 1]} at the end of the first fragment, "
          f"{handed} at the start of the second, first fragment lost "
          f"{bool(holds[gate2] >> 1)}", flush=True)
    assert handed == (0 if holds[gate2] >> 1 else trace["freq"][gate2 - 1])
    if handed != 0:
        reset, _, _ = tr_model(wave, decisions, lanes, clocks, blocks1, flagged, split=split,
                               handover=False)
        assert reset[gate2:] != codes[gate2:], "the kept F has no effect on the model"

    config = [START, GATE, blocks1, clocks, len(wave), p["preamble_bits"], p["search_window"],
              p["mark_len"], p["mark_primary"], p["mark_secondary"], p["mark_tolerance"],
              p["secondary_offset"], p["plant_delay"], p["kp_acq"], p["ki_acq"],
              p["kp_track"], p["ki_track"], KIND[expected[0][0]], expected[0][1], 1, 8]
    config += TARGET + list(flagged or (CONFIG_ABSENT, CONFIG_ABSENT))
    config += [split_bit, gate2, blocks2, preamble2, KIND[expected[1][0]], expected[1][1]]
    got, flags, _ = simulate(build, name, wave, decisions, codes, holds, config)
    if flagged is not None:
        loose, _, _ = tr_model(wave, decisions, lanes, clocks, blocks1, flagged, drop=False,
                               split=split)
        assert loose != codes, "the flags have no effect on the model"
    if result is not None:
        result.update(flags=flags, trace=trace, clocks=clocks, gate2=gate2)

    # Phase error against the bit cells of each fragment
    phase = unwrap(got, (GATE, gate2))
    n = np.arange(clocks)
    ideal = 128 * np.where(n < gate2 - 8, offset + frequency * n * lanes,
                           offset2 + frequency * (n * lanes - wedge_bit))
    error = (phase - ideal + 64) % 128 - 64

    # The second fragment must settle on its own bit cells, not one cell off
    end_preamble = gate2 + FE_LATENCY + preamble2 // lanes
    sample = end_preamble * lanes
    settled_bit = wedge_bit + (sample + phase[end_preamble] / 128 - wedge_bit - offset2) / (
        1 + frequency)
    cells = round(sample - settled_bit)
    return error, (gate2, blocks2, cells), lanes


def lock_peak(result, first, last):
    """Largest mean of the lock monitor over the tracking updates in clocks first to last."""
    means = [mean for n, mean in result["trace"].get("lock", []) if first <= n <= last]
    return max(means) if means else 0


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_restarts_loop(build):
    """The second fragment acquires on the split preamble from Phi = 0 and the F that the
    first fragment left, and both fragments find their primary marks."""
    preamble2 = 255
    error, (gate2, blocks2, cells), lanes = run_split_case(
        build, "split", split_bit=1000, preamble2=preamble2, offset=0.2, offset2=-0.15,
        frequency=300e-6)
    end_preamble = gate2 + FE_LATENCY + preamble2 // lanes
    tracking = gate2 + FE_LATENCY + (preamble2 + 400) // lanes
    last = gate2 + FE_LATENCY + blocks2
    settled = np.abs(error[end_preamble - 4:end_preamble]).max()
    worst = np.abs(error[tracking:last]).max()
    rms = float(np.sqrt(np.mean(error[tracking:last] ** 2)))
    print(f"[tr] {build}: second fragment phase error {settled:.1f} steps at the end of its "
          f"preamble, {worst:.1f} worst and {rms:.1f} rms while tracking", flush=True)
    assert cells == 0, "the second fragment settled on other bit cells"
    assert worst <= 20 and rms <= 8, "tracking error too large in the second fragment"
    assert settled <= 10, "second fragment did not acquire within its preamble"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_secondary_in_second(build):
    """A primary mark missed in the second fragment is placed back through the secondary
    mark that this fragment holds."""
    run_split_case(build, "split_secondary", split_bit=1000, preamble2=255, offset=-0.1,
                   offset2=0.3, frequency=-200e-6, flips={"primary2": (1, 5, 12)}, seed=12)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_missed_first(build):
    """A first fragment without the secondary mark and with its primary mark missed reports
    missed and is not placed back across the wedge, while the second finds its own mark."""
    run_split_case(build, "split_missed", split_bit=1000, preamble2=255, offset=0.1,
                   offset2=-0.2, frequency=100e-6, flips={"primary": (0, 4, 8, 12)}, seed=13)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_at_secondary(build):
    """Split where the secondary mark starts, so it follows the second primary mark directly:
    with the second primary missed, the secondary gives the origin a primary would give, the
    first bit of the secondary mark."""
    run_split_case(build, "split_at_secondary", split_bit=PSET["secondary_offset"],
                   preamble2=255, offset=0.15, offset2=0.05, frequency=150e-6,
                   flips={"primary2": (0, 5, 10)}, seed=16)


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_secondary_in_first(build):
    """With the secondary mark in the first fragment, a second fragment whose primary mark
    is missed reports missed. With the reset split preamble of 64 bits the zero-phase jump
    lands in the data after tracking has started, and the loop must neither undo it nor judge
    the read out of lock."""
    result = {}
    error, (gate2, blocks2, _), lanes = run_split_case(
        build, "split_first_secondary", split_bit=2000, preamble2=64, offset=0.3, offset2=0.0,
        frequency=200e-6, flips={"primary2": (2, 6, 10)}, seed=14, result=result)
    assert not any(flag >> 1 for flag in result["flags"]), "a locked split read was judged lost"
    tracking = gate2 + FE_LATENCY + (64 + 400) // lanes
    span = error[tracking:gate2 + FE_LATENCY + blocks2]
    worst = np.abs(span).max()
    rms = float(np.sqrt(np.mean(span ** 2)))
    print(f"[tr] {build}: second fragment phase error {worst:.1f} steps worst and {rms:.1f} "
          f"rms while tracking after a 64-bit preamble", flush=True)
    assert worst <= 20, "tracking error too large after a short split preamble"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_short_preamble_tracks(build):
    """After the reset split preamble of 64 bits at 300 ppm, the second fragment tracks within
    the bounds of an unsplit read, and the zero-phase jump after the tracking start does not
    judge the read out of lock."""
    result = {}
    error, (gate2, blocks2, cells), lanes = run_split_case(
        build, "split_short", split_bit=1000, preamble2=64, offset=0.2, offset2=-0.15,
        frequency=300e-6, result=result)
    assert not any(flag >> 1 for flag in result["flags"]), "a locked split read was judged lost"
    tracking = gate2 + FE_LATENCY + (64 + 400) // lanes
    span = error[tracking:gate2 + FE_LATENCY + blocks2]
    worst = np.abs(span).max()
    rms = float(np.sqrt(np.mean(span ** 2)))
    print(f"[tr] {build}: second fragment after 64 bits at 300 ppm, {worst:.1f} steps worst and "
          f"{rms:.1f} rms while tracking", flush=True)
    assert cells == 0, "the second fragment settled on other bit cells"
    assert worst <= 20 and rms <= 8, "tracking error too large after a short split preamble"


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("preamble2,frequency", [(64, 400e-6), (64, -400e-6), (128, -300e-6),
                                                  (255, -400e-6)])
def test_tr_split_tracks_offsets(build, preamble2, frequency):
    """The second fragment tracks within the bounds of an unsplit read at the rated offsets of
    either sign, after the reset split preamble and longer ones, and the lock monitor's mean
    stays under half the threshold in both fragments."""
    result = {}
    error, (gate2, blocks2, cells), lanes = run_split_case(
        build, f"split_{preamble2}_{round(frequency * 1e6)}", split_bit=1000,
        preamble2=preamble2, offset=-0.1, offset2=0.3, frequency=frequency, seed=17,
        result=result)
    tracking = gate2 + FE_LATENCY + (preamble2 + 400) // lanes
    span = error[tracking:gate2 + FE_LATENCY + blocks2]
    worst = np.abs(span).max()
    rms = float(np.sqrt(np.mean(span ** 2)))
    peaks = (lock_peak(result, 0, gate2), lock_peak(result, gate2, result["clocks"]))
    print(f"[tr] {build}: second fragment after {preamble2} bits at {frequency * 1e6:.0f} ppm, "
          f"{worst:.1f} steps worst and {rms:.1f} rms while tracking, lock mean peaks {peaks} "
          f"against {PSET['lock_threshold']}", flush=True)
    assert not any(flag >> 1 for flag in result["flags"]), "a locked split read was judged lost"
    assert max(peaks) < PSET["lock_threshold"] // 2, "the lock monitor came near its threshold"
    assert cells == 0, "the second fragment settled on other bit cells"
    assert worst <= 20 and rms <= 8, "tracking error too large in the second fragment"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_asperity_in_second(build):
    """An asperity 800 bits into the second fragment after the reset split preamble: the
    loop coasts under the flags on the kept F, hold_o follows them, and the fragment tracks
    within the bound under the flags and after them."""
    _, lanes = BUILDS[build]
    first = 800 // lanes
    length = 400 // lanes
    tail = 24
    result = {}
    error, (gate2, blocks2, cells), lanes = run_split_case(
        build, "split_asperity", split_bit=1000, preamble2=64, offset=0.2, offset2=-0.15,
        frequency=300e-6, result=result, asperity=(first, first + length + tail),
        bump=(first, length, 41))
    holds = sum(flag & 1 for flag in result["flags"][gate2:])
    begin = gate2 + FE_LATENCY + first
    resume = gate2 + FE_LATENCY + first + length + tail + 1
    last = gate2 + FE_LATENCY + blocks2
    assert resume + 200 <= last, "the asperity leaves no 200 clocks of the fragment after it"
    during = np.abs(error[begin:resume]).max()
    after = np.abs(error[resume:resume + 200]).max()
    tracking = gate2 + FE_LATENCY + (64 + 400) // lanes
    worst = np.abs(error[tracking:last]).max()
    print(f"[tr] {build}: {holds} hold clocks in the second fragment, phase error {during:.1f} "
          f"steps under the flags, {after:.1f} over 200 clocks after them, {worst:.1f} worst "
          f"while tracking", flush=True)
    # The window blocks before the jump hold the front-end loops as well
    window_block = (64 - PSET["search_window"] // 2) // lanes
    early = jump_block(lanes) + FE_LATENCY + PSET["plant_delay"] - window_block
    assert holds == length + tail + 1 + early, "hold_o does not follow the flags"
    assert not any(flag >> 1 for flag in result["flags"]), "a locked split read was judged lost"
    assert cells == 0, "the second fragment settled on other bit cells"
    assert during <= 20, "the loop drifted while it coasted"
    assert after <= 20 and worst <= 20, "tracking error too large in the second fragment"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_split_lost_first_fragment(build):
    """A first fragment whose decisions slip a bit after its primary mark is judged out of
    lock. The flag holds through the second fragment to the end of the run, and the second
    fragment starts from F = 0."""
    result = {}
    run_split_case(build, "split_lost", split_bit=1000, preamble2=255, offset=0.2, offset2=-0.15,
                   frequency=300e-6, slip=True, result=result)
    lost = [flag >> 1 for flag in result["flags"]]
    rise = lost.index(1) if 1 in lost else None
    print(f"[tr] {build}: judged out of lock in clock {rise}", flush=True)
    assert rise is not None, "the garbled fragment was not judged out of lock"
    assert rise < result["gate2"], "the first fragment was not judged out of lock"
    assert all(lost[rise:]), "the judgement did not hold through the second fragment"
    assert result["trace"]["freq"][result["gate2"]] == 0, "the second fragment kept F"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_short_gate_parks_phase(build):
    """A gate that falls after acquisition has started but before the search window opens
    stops the loop: Phi goes back to 0 and the read gives one missed result."""
    _, lanes = BUILDS[build]
    shift = lanes.bit_length() - 1
    window_block = (PSET["preamble_bits"] - PSET["search_window"] // 2) >> shift
    acq_first = jump_block(lanes) + FE_LATENCY + PSET["plant_delay"]
    blocks = (acq_first + window_block) // 2
    _, _, _, codes = run_case(build, "short_gate", offset=0.3, frequency=300e-6, seed=15,
                              gate_blocks=blocks)
    stop = GATE + FE_LATENCY + blocks
    print(f"[tr] {build}: gate of {blocks} blocks, window at block {window_block}, "
          f"last code before the stop {codes[stop]}", flush=True)
    assert any(codes[GATE:stop + 1]), "the loop never moved during the gate"
    assert not any(codes[stop + 1:]), "Phi is not parked at 0 after the stop"


def run_two_reads(build, name, frequency, seed):
    """A read whose detector returns its data bits one bit late, then a read of
    another sector written at its own phase against its gate, WEDGE clocks after the first.

    Returns the PI codes of both reads, those of the second read alone, the Phi values that
    the loop stops parked, the second gate and the lanes.
    """
    _, lanes = BUILDS[build]
    p = PSET
    shift = lanes.bit_length() - 1
    window_block = (p["preamble_bits"] - p["search_window"] // 2) >> shift
    nominal = p["preamble_bits"] - window_block * lanes

    # First read: preamble, primary mark and 1,200 data bits, then the wedge
    first = written_stream(lanes, seed)
    blocks1 = (p["preamble_bits"] + p["mark_len"] + 1200) // lanes
    wedge_bit = (GATE + blocks1) * lanes
    second = written_stream(lanes, seed + 1)[GATE * lanes:]
    bits = first[:wedge_bit + WEDGE * lanes] + second
    gate2 = GATE + blocks1 + WEDGE
    blocks2 = len(second) // lanes - 8
    clocks = gate2 + blocks2 + 64

    # Each read written at its own phase, placed against its gate
    wave_first = waveform(bits, 0.3, frequency, noise=0.01, seed=seed)
    wave_second = waveform(bits[wedge_bit:], -0.2, frequency, noise=0.01, seed=seed + 2)
    cut = (wedge_bit + WEDGE * lanes // 2) * OS
    wave = np.concatenate([wave_first[:cut], wave_second[cut - wedge_bit * OS:]])

    # Decisions one bit late after the first primary mark pull the first read a bit cell off
    start = (GATE + window_block) * lanes
    stream1 = bits[start:wedge_bit]
    keep = nominal + p["mark_len"]
    stream1 = stream1[:keep] + stream1[keep - 1:-1]
    start2 = (gate2 + window_block) * lanes
    stream2 = bits[start2:start2 + (blocks2 - window_block) * lanes]
    again = {"gate": gate2, "blocks": blocks2, "preamble": p["preamble_bits"], "restart": True}
    parked = []
    print(f"[tr] {build} {name}: first read of {blocks1} blocks, second from clock {gate2}",
          flush=True)
    codes, holds, _ = tr_model(wave, stream1 + stream2, lanes, clocks, blocks1, split=again,
                               parked=parked)
    alone, _, _ = tr_model(wave, stream2, lanes, clocks, 0, split=again)

    origin = nominal + p["mark_len"]
    config = [START, GATE, blocks1, clocks, len(wave), p["preamble_bits"], p["search_window"],
              p["mark_len"], p["mark_primary"], p["mark_secondary"], p["mark_tolerance"],
              p["secondary_offset"], p["plant_delay"], p["kp_acq"], p["ki_acq"],
              p["kp_track"], p["ki_track"], KIND["primary"], origin, 1, 8]
    config += TARGET + [CONFIG_ABSENT, CONFIG_ABSENT, 0, gate2, blocks2, 0, KIND["primary"],
                        origin, 1]
    _, flags, _ = simulate(build, name, wave, stream1 + stream2, codes, holds, config)
    return codes, alone, parked, gate2, blocks2, lanes, wedge_bit, flags


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_lost_read_leaves_no_trace(build):
    """A read that slips a bit cell on late decisions, then a new read: the second read
    gives exactly the PI codes it gives alone, and settles on its own bit cells."""
    frequency = 400e-6
    codes, alone, parked, gate2, blocks2, lanes, wedge_bit, flags = run_two_reads(
        build, "lost_read", frequency, seed=21)
    phase = unwrap(codes, (GATE, gate2))
    first_end = GATE + FE_LATENCY + (PSET["preamble_bits"] + PSET["mark_len"] + 1200) // lanes
    ideal = 128 * (0.3 + frequency * first_end * lanes)
    drift = abs(phase[first_end] - ideal) / 128
    print(f"[tr] {build}: first read ends {drift:.2f} bit periods off, parked Phi {parked}",
          flush=True)
    assert parked and parked[0][0] < gate2, "the first read's loop did not stop with Phi set"
    assert drift >= 0.5, "the first read did not lose its bit cells"
    assert codes[gate2:] == alone[gate2:], "the lost read changes the next one"

    # The second read settles on its own bit cells
    end_preamble = gate2 + FE_LATENCY + PSET["preamble_bits"] // lanes
    sample = end_preamble * lanes
    settled = wedge_bit + (sample + phase[end_preamble] / 128 - wedge_bit + 0.2) / (1 + frequency)
    assert round(sample - settled) == 0, "the second read settled on other bit cells"

    # The first read is judged out of lock, and the flag holds until the clock after the start
    lost = [flag >> 1 for flag in flags]
    rise = lost.index(1) if 1 in lost else None
    print(f"[tr] {build}: first read judged out of lock in clock {rise}, second read from "
          f"clock {gate2}", flush=True)
    assert rise is not None and GATE < rise < gate2, "the lost read was not judged in its gate"
    assert all(lost[rise:gate2 + 1]), "the flag fell before the next read start"
    assert not any(lost[gate2 + 1:]), "the flag of the lost read reached the next read"


@pytest.mark.parametrize("build", ["large", "small"])
def test_tr_freq_limit_clamps(build):
    """A limit of 40 below the F that 400 ppm needs: F stops at the limit in acquisition and
    in tracking, and the read is judged out of lock at the first tracking update there."""
    pset = dict(PSET, freq_limit=40)
    result = {}
    run_case(build, "freq_limit", offset=0.3, frequency=400e-6, pset=pset, result=result,
             settle=False)
    updates = result["trace"]["updates"]
    acquisition = [abs(freq) for _, mode, freq in updates if not mode]
    tracking = [(n, abs(freq)) for n, mode, freq in updates if mode]
    print(f"[tr] {build}: largest F {max(acquisition)} in acquisition and "
          f"{max(f for _, f in tracking)} in tracking, limit 40", flush=True)
    assert max(acquisition) == 40 and max(f for _, f in tracking) == 40
    assert all(abs(freq) <= 40 for freq in result["trace"]["freq"])
    judged = next(n for n, freq in tracking if freq == 40)
    lost = [flag >> 1 for flag in result["flags"]]
    assert lost.index(1) == judged + 1, "the flag does not follow the first update at the limit"

    # The limit changes the loop
    free = {}
    run_case(build, "freq_free", offset=0.3, frequency=400e-6, result=free)
    assert max(abs(freq) for freq in free["trace"]["freq"]) > 40


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("gap", [1, 4, 9])
def test_tr_previous_blocks_dropped(build, gap):
    """A short read, then a read gate that rises gap clocks after its fall: the blocks of the
    short read still in the front end are no blocks of the new read, which finds its mark at
    the nominal origin."""
    _, lanes = BUILDS[build]
    p = PSET
    shift = lanes.bit_length() - 1
    window_block = (p["preamble_bits"] - p["search_window"] // 2) >> shift
    acq_first = jump_block(lanes) + FE_LATENCY + p["plant_delay"]
    blocks1 = (acq_first + window_block) // 2

    # Each read written at its own phase against its gate
    first = written_stream(lanes, 31)
    wedge_bit = (GATE + blocks1) * lanes
    second = written_stream(lanes, 32)[GATE * lanes:]
    bits = first[:wedge_bit + gap * lanes] + second
    gate2 = GATE + blocks1 + gap
    blocks2 = len(second) // lanes - 8
    clocks = gate2 + blocks2 + 64
    wave_first = waveform(bits, 0.3, 300e-6, noise=0.01, seed=31)
    wave_second = waveform(bits[wedge_bit + gap * lanes:], -0.2, 300e-6, noise=0.01, seed=33)
    cut = (wedge_bit + gap * lanes) * OS
    wave = np.concatenate([wave_first[:cut], wave_second])
    start2 = (gate2 + window_block) * lanes
    decisions = bits[start2:start2 + (blocks2 - window_block) * lanes]

    again = {"gate": gate2, "blocks": blocks2, "preamble": p["preamble_bits"], "restart": True}
    print(f"[tr] {build} gap {gap}: short read of {blocks1} blocks, next gate at clock {gate2}",
          flush=True)
    codes, holds, _ = tr_model(wave, decisions, lanes, clocks, blocks1, split=again)
    counted, _, _ = tr_model(wave, decisions, lanes, clocks, blocks1, split=again, discard=False)
    late = max(0, FE_LATENCY - 1 - gap)
    print(f"[tr] {build} gap {gap}: {late} blocks of the short read arrive after the start",
          flush=True)
    if late:
        assert counted != codes, "counting the late blocks has no effect on the model"
    origin = p["preamble_bits"] - window_block * lanes + p["mark_len"]
    config = [START, GATE, blocks1, clocks, len(wave), p["preamble_bits"], p["search_window"],
              p["mark_len"], p["mark_primary"], p["mark_secondary"], p["mark_tolerance"],
              p["secondary_offset"], p["plant_delay"], p["kp_acq"], p["ki_acq"],
              p["kp_track"], p["ki_track"], KIND["missed"], 0, 1, 8]
    config += TARGET + [CONFIG_ABSENT, CONFIG_ABSENT, 0, gate2, blocks2, 0, KIND["primary"],
                        origin, 1]
    _, _, folder = simulate(build, f"restart_gap{gap}", wave, decisions, codes, holds, config,
                            own_syncs=True)

    # The new read gives one result, its primary mark at the nominal origin
    results = [tuple(int(v) for v in line.split())
               for line in (folder / "sync_out.txt").read_text().splitlines()]
    print(f"[tr] {build} gap {gap}: sync results (clock, kind, origin) {results}", flush=True)
    after = [r for r in results if r[0] > gate2]
    before = [r for r in results if r[0] <= gate2]
    assert len(after) == 1 and after[0][1:] == (KIND["primary"], origin), \
        "the new read did not give exactly one primary result at the nominal origin"
    assert all(kind == KIND["missed"] for _, kind, _ in before) and len(before) <= 1


# Next read soon after a fall, on the reset preamble and an exact target
RECENT_PSET = dict(PSET, preamble_bits=320, target=[12, 40, 12, 0, 0])
RECENT_CODE = 60
RECENT_OFFSET = -0.2


def signed_code(code):
    return ((code + 64) % 128) - 64


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("frequency", [300e-6, -300e-6], ids=["plus300", "minus300"])
@pytest.mark.parametrize("gap", [1, 2, 4, 5, 6, 8, 9])
def test_tr_start_soon_after_fall(build, frequency, gap):
    """A read that ends far from code 0, then a clean read of another sector whose gate rises
    gap clocks after the fall: the new read is not judged out of lock, tracks within the bound
    and finds its primary mark on the bit cells that it settled on."""
    _, lanes = BUILDS[build]
    p = RECENT_PSET
    target = p["target"]
    shift = lanes.bit_length() - 1
    preamble = p["preamble_bits"]
    window_block = (preamble - p["search_window"] // 2) >> shift
    nominal = preamble - window_block * lanes

    # First read: preamble, primary mark and data, ending near code RECENT_CODE of its sign
    rng = np.random.default_rng(41)
    first = [[1, 1, 0, 0][m % 4] for m in range(-GATE * lanes, preamble)]
    first += mark_bits(p["mark_primary"], p["mark_len"])
    first += [int(b) for b in rng.integers(0, 2, 900)]
    blocks1 = len(first) // lanes - GATE
    gate2 = GATE + blocks1 + gap
    want = RECENT_CODE if frequency > 0 else -RECENT_CODE
    offset1 = want / 128 - frequency * (gate2 + PI_LATENCY) * lanes
    offset1 -= round(offset1)

    # Second read written noise-free at its own phase against its gate
    second = [[1, 1, 0, 0][m % 4] for m in range(preamble)]
    second += mark_bits(p["mark_primary"], p["mark_len"])
    second += [int(b) for b in rng.integers(0, 2, 1328)]
    blocks2 = len(second) // lanes - 8
    clocks = gate2 + blocks2 + 64
    cut = gate2 * lanes
    bits = first[:cut] + [0] * (cut - len(first[:cut])) + second
    wave_first = waveform(bits, offset1, frequency, noise=0.01, seed=41, target=target)
    wave_second = waveform(second, RECENT_OFFSET, 0.0, noise=0.0, seed=42, target=target)
    wave = np.concatenate([wave_first[:cut * OS], wave_second])

    # Decisions on each read's own bit cells, the second read's taken from where it settles
    # The first read's blocks that reach the loop after the start open no window position.
    counted1 = min(blocks1, gate2 - GATE - FE_LATENCY + 1)
    start1 = (GATE + window_block) * lanes
    stream1 = first[start1:(GATE + counted1) * lanes]
    again = {"gate": gate2, "blocks": blocks2, "preamble": preamble, "restart": True}
    end_preamble = gate2 + FE_LATENCY + preamble // lanes

    def stream2(delay):
        begin = window_block * lanes - delay
        return second[begin:begin + (blocks2 - window_block) * lanes]

    print(f"[tr] {build} gap {gap} {frequency * 1e6:+.0f} ppm: first read of {blocks1} blocks "
          f"at offset {offset1:.3f}, second from clock {gate2}", flush=True)
    codes, holds, _ = tr_model(wave, stream1 + stream2(0), lanes, clocks, blocks1, split=again,
                               pset=p)
    phase = unwrap(codes, (GATE, gate2))
    delay = round(RECENT_OFFSET - phase[end_preamble] / 128)
    if delay != 0:
        codes, holds, _ = tr_model(wave, stream1 + stream2(delay), lanes, clocks, blocks1,
                                   split=again, pset=p)
        phase = unwrap(codes, (GATE, gate2))
    stop1 = GATE + blocks1 + FE_LATENCY
    last1 = signed_code(codes[min(gate2, stop1)])
    print(f"[tr] {build} gap {gap}: first read ends at code {last1}, second read settles "
          f"{delay} bits off its gate", flush=True)
    assert abs(last1) >= 40, "the first read does not end far from code 0"

    # Run both reads, results of the second read checked below
    origin1 = nominal + p["mark_len"]
    origin2 = nominal + delay + p["mark_len"]
    config = [START, GATE, blocks1, clocks, len(wave), preamble, p["search_window"],
              p["mark_len"], p["mark_primary"], p["mark_secondary"], p["mark_tolerance"],
              p["secondary_offset"], p["plant_delay"], p["kp_acq"], p["ki_acq"],
              p["kp_track"], p["ki_track"], KIND["primary"], origin1, 1, 8]
    config += target + [CONFIG_ABSENT, CONFIG_ABSENT, 0, gate2, blocks2, 0, KIND["primary"],
                        origin2, 1]
    got, flags, folder = simulate(build, f"soon_{gap}_{'plus' if frequency > 0 else 'minus'}",
                                  wave, stream1 + stream2(delay), codes, holds, config, pset=p,
                                  own_syncs=True)

    # Phase error of the second read against its own bit cells
    phase = unwrap(got, (GATE, gate2))
    error = (phase - 128 * RECENT_OFFSET + 64) % 128 - 64
    settled = np.abs(error[end_preamble - 8:end_preamble]).max()
    tracking = gate2 + FE_LATENCY + (preamble + 400) // lanes
    span = error[tracking:gate2 + FE_LATENCY + blocks2]
    worst = np.abs(span).max()
    rms = float(np.sqrt(np.mean(span ** 2)))
    lost = [flag >> 1 for flag in flags]
    results = [tuple(int(v) for v in line.split())
               for line in (folder / "sync_out.txt").read_text().splitlines()]
    after = [r for r in results if r[0] > gate2]
    print(f"[tr] {build} gap {gap}: second read {settled:.1f} steps off at the end of its "
          f"preamble, {worst:.1f} worst and {rms:.1f} rms while tracking, judged "
          f"{'out of lock' if any(lost[gate2 + 1:]) else 'in lock'}, results {after}",
          flush=True)
    assert not any(lost[GATE:gate2 + 1]), "the first read was judged out of lock"
    assert not any(lost[gate2 + 1:]), "the second read was judged out of lock"
    assert settled <= 10, "the second read did not acquire within its preamble"
    assert worst <= 20 and rms <= 8, "tracking error too large in the second read"
    assert abs(delay) <= 1, "the second read settled more than a bit period off its gate"
    assert len(after) == 1 and after[0][1:] == (KIND["primary"], origin2), \
        "the second read did not give one primary result on its settled bit cells"


def test_tr_gate_sequence_on_rtl():
    """The directed sequence of the gate-level test on the RTL of the large build, so that a
    netlist failure of make gate can be told apart from a wrong expected value."""
    sources = [str(simrun.ROOT / name) for name in
               ("rtl/jh_pkg.sv", "rtl/jh_tr_sync.sv", "rtl/jh_tr.sv", "dv/tb/gate/tb_tr_gate.sv")]
    simrun.run(simrun.build("tr_gate_rtl", "tb_tr_gate", sources))


# Split reads through jh_fe and jh_tr together, on a clean channel whose response is exactly
# the target, so that any phase error is the loops' own
EXACT_TARGET = [12, 40, 12, 0, 0]
FRAGMENT_EXTRA = 4
WEDGE_CASES = {15000: 40, 19000: 120, 4000: 32, 27000: 64}
CONFIG_FRONT = 39

_front_binaries = {}


def front_binary(build):
    """The timing testbench with jh_fe between the ADC model and the unit."""
    if build not in _front_binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/tr/tb_tr.f")
        sources.insert(-1, str(simrun.ROOT / "rtl" / "jh_fe.sv"))
        _front_binaries[build] = simrun.build(f"tr_fe_{build}", "tb_tr", sources,
                                              parameters={"BUILD": index, "FRONT_END": 1})
    return _front_binaries[build]


def simulate_front(build, name, pset, config, wave, decisions, codes, holds):
    """Run one case of the timing testbench with jh_fe in front, its front-end fields added
    to config, and check the PI codes, holds and lock flags against the model. Returns the
    testbench's output words."""
    config = config + [pset["lms_shift"], pset["gain_shift"], pset["baseline_shift"],
                       pset["ta_threshold"], pset["ta_hold"], pset["ta_run"]]
    config += [value & 0x3FF for value in pset["fir_init"]]
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"tr_fe_{build}" / name
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "wave.hex").write_text("".join(f"{int(w) & 0xFFFF:04x}\n" for w in wave))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in decisions))
    (folder / "expect_pi.hex").write_text("".join(f"{c | h << 7:03x}\n"
                                                   for c, h in zip(codes, holds)))
    (folder / "config.hex").write_text("".join(f"{c & 0xFFFFFFFF:08x}\n" for c in config))
    simrun.run(front_binary(build), [f"+case={folder}"])
    out = [int(v, 16) for v in (folder / "pi_out.hex").read_text().split()]
    assert [v & 0x7F for v in out] == codes, "pi_code_o differs from the model"
    assert [v >> 7 for v in out] == holds, "hold_o or timing_lost_o differs from the model"
    return out


def shaped_wave(levels, target, offset, frequency):
    """Waveform of bit levels (+1, -1, or 0 where nothing is written) shaped by the target,
    bit j centred at (j + offset) (1 + frequency)."""
    span = 10
    points = int((levels.size * (1 + frequency) + offset + span) * OS)
    signal = np.zeros(points)
    pulse = np.arange(-span * OS, (span + len(target)) * OS)
    written = np.flatnonzero(levels)
    for first in range(0, written.size, 2048):
        bits = written[first:first + 2048]
        centre = (bits + offset) * (1 + frequency)
        index = np.floor(centre * OS).astype(np.int64)[:, None] + pulse[None, :]
        t = index / OS - centre[:, None]
        shape = sum(g * raised_cosine(t - i) for i, g in enumerate(target) if g)
        keep = (index >= 0) & (index < points)
        np.add.at(signal, index[keep], (levels[bits][:, None] * shape)[keep])
    return np.clip(np.floor(64 * signal + 0.5), -32768, 32767).astype(np.int64)


def run_front_split(build, split_bit, frequency, offset, seed):
    """Model and simulate a split read of random codeword bits through jh_fe and jh_tr.

    The second fragment is written at the first fragment's phase, a whole number of bit
    periods after it. Returns the phase error of every clock, the lock flags, both gates and
    the lanes.
    """
    import jh_pset
    import jh_read
    import jh_write

    _, lanes = BUILDS[build]
    pset = jh_pset.defaults()
    pset["target"] = list(EXACT_TARGET)
    rng = np.random.default_rng(seed)
    written = rng.integers(0, 2, jh_write.CW_BITS).astype(np.uint8)
    first, second = jh_write.frame_split(written, pset, split_bit)

    # Place both fragments against their gates, with the 2T pattern to the first gate's fall
    gate1 = -(-first.size // lanes) + FRAGMENT_EXTRA
    first = np.concatenate([first, jh_write.two_t_pattern(gate1 * lanes - first.size)])
    gate2 = GATE + gate1 + WEDGE_CASES[split_bit]
    blocks2 = -(-second.size // lanes)
    clocks = gate2 + blocks2 + 64
    levels = np.zeros((clocks + 16) * lanes)
    levels[GATE * lanes:GATE * lanes + first.size] = 2.0 * first - 1.0
    levels[gate2 * lanes:gate2 * lanes + second.size] = 2.0 * second - 1.0
    print(f"[tr] {build} front split {split_bit}: gates of {gate1} and {blocks2} blocks, second "
          f"from clock {gate2}, {frequency * 1e6:.0f} ppm, shaping the waveform", flush=True)
    wave = shaped_wave(levels, EXACT_TARGET, offset, frequency)

    # Expected PI codes, flags and early decisions from the read model
    first_pset, second_pset = jh_read.fragment_psets(pset, split_bit)
    windows = [{"rise": GATE, "gate": gate1, "pset": first_pset},
               {"rise": gate2, "gate": blocks2, "pset": second_pset, "fragment": True}]
    flags = []
    codes, fronts = jh_read.run_front(wave, windows, lanes, flags=flags)
    codes, flags = codes[:clocks], flags[:clocks]
    holds = [int(hold) | int(lost) << 1 for hold, lost in flags]
    decisions = list(fronts[0].early) + list(fronts[1].early)
    syncs = [front.sync for front in fronts]
    print(f"[tr] {build} front split {split_bit}: model sync results {syncs}", flush=True)
    nominal = [jh_read.window_block(p, lanes) for p in (first_pset, second_pset)]
    origins = [int(p["preamble_bits"]) - block * lanes + int(p["mark_len"])
               for p, block in zip((first_pset, second_pset), nominal)]
    assert all(kind == "primary" for kind, _ in syncs), "the model missed a primary mark"

    # Case words of the testbench
    config = [START, GATE, gate1, clocks, len(wave), pset["preamble_bits"],
              pset["search_window"], pset["mark_len"], pset["mark_primary"],
              pset["mark_secondary"], pset["mark_tolerance"], pset["secondary_offset"],
              pset["plant_delay"], pset["timing_kp_acq"], pset["timing_ki_acq"],
              pset["timing_kp_track"], pset["timing_ki_track"], KIND["primary"], syncs[0][1],
              1, 8]
    config += EXACT_TARGET + [CONFIG_ABSENT, CONFIG_ABSENT]
    config += [split_bit, gate2, blocks2, pset["split_preamble_bits"], KIND["primary"],
               syncs[1][1], 0, pset["timing_freq_limit"], pset["timing_lock_threshold"],
               pset["timing_lock_window"], CONFIG_ABSENT]
    assert len(config) == CONFIG_FRONT
    out = simulate_front(build, f"split_{split_bit}_{round(frequency * 1e6)}", pset, config,
                         wave, decisions, codes, holds)
    got = [v & 0x7F for v in out]
    print(f"[tr] {build} front split {split_bit}: primary origins {syncs[0][1]} and "
          f"{syncs[1][1]}, nominal {origins}", flush=True)

    # Phase error of the RTL's own code against the written bit cells
    phase = unwrap(got, (GATE, gate2))
    n = np.arange(clocks)
    ideal = 128 * (offset + frequency * n * lanes)
    error = (phase - ideal + 64) % 128 - 64
    return error, [v >> 8 for v in out], (gate1, gate2, blocks2), lanes


def tracking_span(error, start, stop):
    span = error[start:stop]
    return float(np.abs(span).max()), float(np.sqrt(np.mean(span ** 2)))


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("split_bit,frequency,offset", [(15000, 0.0, 1.0), (19000, 0.0, 1.0),
                                                        (4000, 400e-6, 0.0),
                                                        (27000, -400e-6, 0.0)])
def test_tr_front_split_tracks(build, split_bit, frequency, offset):
    """A split read through jh_fe and jh_tr on a clean channel of the exact target, with the
    reset parameters and the 64-bit split preamble. The second fragment, written at the first
    fragment's phase, must track within the bounds of an unsplit read while the equalizer
    adapts beside the loop, and no fragment is judged out of lock."""
    error, lost, (gate1, gate2, blocks2), lanes = run_front_split(
        build, split_bit, frequency, offset, seed=split_bit)
    acq_first = jump_block(lanes) + FE_LATENCY + PSET["plant_delay"]
    # The first fragment is judged after the frequency acquisition that its 320-bit preamble
    # leaves unfinished at 400 ppm has settled
    first = tracking_span(error, GATE + FE_LATENCY + (320 + 1000) // lanes,
                          GATE + FE_LATENCY + gate1)
    second = tracking_span(error, gate2 + FE_LATENCY + acq_first, gate2 + FE_LATENCY + blocks2)
    print(f"[tr] {build} front split {split_bit} at {frequency * 1e6:.0f} ppm: first fragment "
          f"{first[0]:.1f} worst and {first[1]:.1f} rms, second fragment {second[0]:.1f} worst "
          f"and {second[1]:.1f} rms while tracking", flush=True)
    assert not any(lost), "a clean split read was judged out of lock"
    assert first[0] <= 20 and first[1] <= 8, "tracking error too large in the first fragment"
    assert second[0] <= 20 and second[1] <= 8, "tracking error too large in the second fragment"


def run_front_read(build, frequency, seed):
    """Model and simulate one whole read of random codeword bits through jh_fe and jh_tr on
    a clean channel of the exact target. Returns the unwrapped phase of the RTL's own code
    against the written bit cells, the lock flag of every clock and the gate."""
    import jh_pset
    import jh_read
    import jh_write

    _, lanes = BUILDS[build]
    pset = jh_pset.defaults()
    pset["target"] = list(EXACT_TARGET)
    rng = np.random.default_rng(seed)
    written = rng.integers(0, 2, jh_write.CW_BITS).astype(np.uint8)
    framed = jh_write.frame(written, pset)
    gate = -(-framed.size // lanes) + FRAGMENT_EXTRA
    clocks = GATE + gate + 64
    levels = np.zeros((clocks + 16) * lanes)
    levels[GATE * lanes:GATE * lanes + framed.size] = 2.0 * framed - 1.0
    print(f"[tr] {build} front read of {gate} blocks at {frequency * 1e6:+.0f} ppm, shaping the "
          f"waveform", flush=True)
    wave = shaped_wave(levels, EXACT_TARGET, 0.0, frequency)

    # Expected PI codes, flags and early decisions from the read model
    flags = []
    codes, fronts = jh_read.run_front(wave, [{"rise": GATE, "gate": gate, "pset": pset}], lanes,
                                      flags=flags)
    codes, flags = codes[:clocks], flags[:clocks]
    holds = [int(hold) | int(lost) << 1 for hold, lost in flags]
    kind, origin = fronts[0].sync
    print(f"[tr] {build} front read at {frequency * 1e6:+.0f} ppm: model sync {kind} {origin}",
          flush=True)

    config = [START, GATE, gate, clocks, len(wave), pset["preamble_bits"],
              pset["search_window"], pset["mark_len"], pset["mark_primary"],
              pset["mark_secondary"], pset["mark_tolerance"], pset["secondary_offset"],
              pset["plant_delay"], pset["timing_kp_acq"], pset["timing_ki_acq"],
              pset["timing_kp_track"], pset["timing_ki_track"], KIND[kind], origin, 1, 8]
    config += EXACT_TARGET + [CONFIG_ABSENT, CONFIG_ABSENT]
    config += [CONFIG_ABSENT, CONFIG_ABSENT, CONFIG_ABSENT, pset["split_preamble_bits"],
               CONFIG_ABSENT, CONFIG_ABSENT, 0, pset["timing_freq_limit"],
               pset["timing_lock_threshold"], pset["timing_lock_window"], CONFIG_ABSENT]
    assert len(config) == CONFIG_FRONT
    out = simulate_front(build, f"read_{round(frequency * 1e6)}", pset, config, wave,
                         fronts[0].early, codes, holds)
    got = [v & 0x7F for v in out]

    # Phase of the RTL's own code against the written bit cells, in PI steps
    phase = unwrap(got, (GATE,))
    ideal = 128 * frequency * np.arange(clocks) * lanes
    return phase - ideal, [v >> 8 for v in out], gate, lanes


# Offsets beyond the reset frequency limit (about 1,950 ppm large and 3,900 ppm small)
BEYOND_RANGE = {"large": [3000e-6, -3000e-6, 4000e-6, -4000e-6],
                "small": [5000e-6, -5000e-6, 6000e-6, -6000e-6]}


@pytest.mark.parametrize("build,frequency", [(build, frequency)
                                             for build in ("large", "small")
                                             for frequency in BEYOND_RANGE[build]])
def test_tr_front_beyond_range_judged(build, frequency):
    """A whole read through jh_fe and jh_tr at a bit-rate offset beyond the reset frequency
    limit, with the reset parameters. The loop cannot follow it, so its code slips against
    the written bit cells, and the lock monitor must judge the read out of lock before its
    gate falls."""
    drift, lost, gate, lanes = run_front_read(build, frequency, seed=round(abs(frequency) * 1e6))
    end = GATE + FE_LATENCY + gate
    track_from = GATE + FE_LATENCY + (320 + 1000) // lanes
    slip = float(np.abs(drift[track_from:end] - drift[track_from]).max())
    judged = [n for n in range(GATE + 1, end + 2) if lost[n]]
    print(f"[tr] {build} front read at {frequency * 1e6:+.0f} ppm: code moved up to {slip:.0f} "
          f"PI steps off the written cells while tracking, judged out of lock "
          f"{'from clock ' + str(judged[0] - GATE) + ' after the rise' if judged else 'never'}",
          flush=True)
    assert slip >= 128, "the loop followed an offset beyond its frequency limit"
    assert judged, "a read that slipped bit cells was not judged out of lock"
