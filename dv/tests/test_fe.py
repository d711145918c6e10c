"""Read front end against an independent model of the front-end specification, and clock by
clock against the read model."""

import os
from pathlib import Path

import numpy as np
import pytest

import jh_frontend
import jh_pset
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
TA_OFF = 63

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


def fe_model(adc, bits, lanes, pset, hold=(-1, -1), start=START, restart=None,
             drop_at_start=True, hold_flags=False, split=None, fragment="keep", flush=None,
             flush_drops=True):
    """Clock-by-clock front end of doc/front_end.rst for one read.

    adc holds the samples of the gated blocks in order and bits the early decision of
    every gate position. A second rd_start_i pulses in clock restart, and drop_at_start
    False applies the updates in flight instead of dropping them. With hold_flags, hold_i
    follows asperity_o through the update delay, as jh_tr drives it. split is the first
    block and the gate-low clocks before it of a second fragment, which keeps the loops,
    or reloads them with fragment "reload", or also keeps the histories with "continue".
    flush_i pulses in clock flush, and flush_drops False applies the updates in flight and
    keeps the asperity tail instead. Returns the equalized samples, the error of every
    adapted sample in stream order and the asperity flag of every block.
    """
    blocks = len(adc) // lanes
    split_block, wedge = split if split is not None else (blocks, 0)
    fragment_clock = GATE + split_block + wedge if split is not None else None

    def block_at(clock):
        j = clock - GATE
        if j >= split_block:
            j -= wedge
            if j < split_block:
                return None
        return j if 0 <= j < blocks else None

    def window_block(j):
        return j - WINDOW >= (split_block if j >= split_block else 0)
    latency = EARLY_LATENCY[lanes]
    threshold = pset.get("ta_threshold", TA_OFF) * lanes
    base, gain, taps = 0, 16384, [0] * 16
    x_all = []
    y_all = []
    z_blocks = {}
    x_blocks = {}
    over = {}
    flags = []
    burst_before, tail_count = False, 0
    held = set()
    first_position = 0
    floors = {}
    decisions = [0, 0, 0, 0]
    pending = {}
    errors = []
    symbol = lambda d: 1 if d else -1
    starts = {start} if restart is None else {start, restart}
    last = GATE + blocks + wedge + latency + 8

    # A flush drops the blocks that arrive in its clock and the three before it
    dropped = set()
    if flush is not None:
        dropped = {block_at(c) for c in range(flush - 3, flush + 1)} - {None}
    for n in range(last):
        # Baseline step
        j = block_at(n)
        if j is not None:
            level = 0 if n in starts else base >> 8
            z_blocks[j] = [int(a) - level for a in adc[j * lanes:(j + 1) * lanes]]

        # Gain step and block excursion
        j = block_at(n - 1)
        if j is not None:
            z = z_blocks.pop(j)
            over[j] = abs(sum(z)) > threshold
            x_blocks[j] = [sat((v * (gain >> 6)) >> 6, -128, 127) for v in z]

        # FIR step on the history since the last read start. A block gated before that start
        # sees only its own samples.
        j = block_at(n - 2)
        if j is not None:
            x_all.extend(x_blocks.pop(j))
            floors[j] = min(first_position, j * lanes)
            coefficients = [t >> TAP_FRAC for t in taps]
            for k in range(lanes):
                p = j * lanes + k
                f = sum(coefficients[i] * (x_all[p - i] if p - i >= floors[j] else 0)
                        for i in range(16))
                y_all.append(sat(f >> 7, -128, 127))

        # Final step: asperity burst and tail
        j = block_at(n - 3)
        if j is not None and j not in dropped:
            ahead = block_at(n - 2)
            burst = over[j] and (burst_before or (ahead is not None and over[ahead]))
            flags.append(int(burst or tail_count != 0))
            if hold_flags and flags[-1]:
                held.add(n + 1 + latency + 3)

            # A block gated before the last read start leaves P and C to the new read
            if j * lanes >= first_position:
                burst_before = burst
                if burst:
                    tail_count = pset.get("ta_hold", 0)
                elif tail_count:
                    tail_count -= 1

        # Early decisions of a block that left latency clocks ago. A read start clears the
        # detector, so a block that left before it returns no decisions after it, and jh_tr
        # drops the blocks that leave in the three clocks after it.
        j = block_at(n - 4 - latency)
        exit_clock = n - latency
        stale = restart is not None and exit_clock <= restart + 3 and restart < n
        stale = stale or (flush is not None and n >= flush)
        if j is not None and window_block(j) and not stale:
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
                    terms[i] += e * (x_all[p - i] if p - i >= floors[j] else 0)
                gain_term += e if ideal >= 0 else -e
                base_term += e
            decisions = decisions[-4:]
            pending[n + 3] = (terms, gain_term, base_term)

        # Register updates at the end of the clock
        if flush_drops and n == flush:
            pending.clear()
        if n in pending:
            terms, gain_term, base_term = pending.pop(n)
            if not (hold[0] <= n <= hold[1] or n in held):
                taps = [sat(taps[i] - (terms[i] >> pset["lms_shift"]), -TAP_LIMIT, TAP_LIMIT - 1)
                        for i in range(16)]
                gain = sat(gain - ((gain_term * GAIN_STEP) >> pset["gain_shift"]), 0, 65535)
                base = sat(base + ((base_term * BASE_STEP) >> pset["baseline_shift"]),
                           -32768, 32767)

        # Read start: load the loops, clear the histories and drop the updates in flight
        if n in starts:
            base, gain = 0, 16384
            taps = [(value - 1024 if value >= 512 else value) << TAP_FRAC
                    for value in pset["fir_init"]]
            burst_before, tail_count = False, 0
            decisions = [0, 0, 0, 0]
            first_position = max(n - GATE, 0) * lanes
            if drop_at_start:
                pending.clear()

        # Second fragment: keep the loops and clear the sample histories
        if n == fragment_clock and fragment != "continue":
            if fragment == "reload":
                base, gain = 0, 16384
                taps = [(value - 1024 if value >= 512 else value) << TAP_FRAC
                        for value in pset["fir_init"]]
            burst_before, tail_count = False, 0
            decisions = [0, 0, 0, 0]
            first_position = split_block * lanes

        # Flush: clear the histories and, by the rule, the tail, keeping the loops
        if n == flush:
            decisions = [0, 0, 0, 0]
            first_position = (n + 1 - GATE) * lanes
            if flush_drops:
                burst_before, tail_count = False, 0
    kept = [y for p, y in enumerate(y_all) if p // lanes not in dropped]
    return np.array(kept), np.array(errors), flags


def make_case(lanes, samples, seed, offset, noise, scale=16, asperity=None):
    """Random NRZ through a known ISI channel with a DC offset, quantized by the ADC.

    asperity is (first sample, length, amplitude) of a baseline bump that rises in a few
    samples and decays over a third of its length, as thermal asperities do.
    """
    rng = np.random.default_rng(seed)
    count = samples + DELAY + 16
    x = rng.choice([-1.0, 1.0], count)
    analog = np.convolve(x, CHANNEL)[:count]
    analog = analog + offset + rng.normal(0.0, noise, count)
    if asperity is not None:
        first, length, amplitude = asperity
        t = np.arange(length, dtype=np.float64)
        bump = amplitude * (1.0 - np.exp(-t / 4.0)) * np.exp(-t / (length / 3.0))
        analog[first:first + length] += bump[:max(count - first, 0)]
    adc = np.clip(np.floor(scale * analog + 0.5), -32, 31).astype(int)
    # Gate position p sees the channel DELAY bits after the bit that its target centres on
    bits = [int(x[p - DELAY] > 0) if p >= DELAY else 0 for p in range(samples)]
    return list(adc[:samples]), bits


def write_case(folder, adc, bits, expect, lanes, pset, hold, start=START, restart=None,
               flags=None, hold_flags=False, split=None, flush=None):
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "adc.hex").write_text("".join(f"{a & 0xFF:02x}\n" for a in adc))
    (folder / "bits.hex").write_text("".join(f"{b}\n" for b in bits))
    (folder / "expect.hex").write_text("".join(f"{int(y) & 0xFF:02x}\n" for y in expect))
    config = [len(adc) // lanes, start, GATE, WINDOW, hold[0] & 0xFFFFFFFF,
              hold[1] & 0xFFFFFFFF, pset["lms_shift"], pset["gain_shift"],
              pset["baseline_shift"]] + [t & 0x7F for t in pset["target"]] + pset["fir_init"]
    config += [pset.get("ta_threshold", TA_OFF), pset.get("ta_hold", 0),
               -1 if restart is None else restart, int(hold_flags)]
    if split is not None or flush is not None:
        config += list(split) if split is not None else [-1, -1]
    if flush is not None:
        config += [flush, len(expect) // lanes]
    (folder / "config.hex").write_text("".join(f"{c & 0xFFFFFFFF:08x}\n" for c in config))
    flag_path = folder / "flags.hex"
    if flags is None:
        flag_path.unlink(missing_ok=True)
    else:
        flag_path.write_text("".join(f"{f}\n" for f in flags))


def read_output(folder):
    values = [int(line, 16) for line in (folder / "eq_out.hex").read_text().split()]
    return np.array([v - 256 if v >= 128 else v for v in values])


def pset_with(**fields):
    pset = {"target": TARGET, "fir_init": FIR_INIT, "lms_shift": 8, "gain_shift": 6,
            "baseline_shift": 6, "ta_threshold": 24, "ta_hold": 64}
    pset.update(fields)
    return pset


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_converges_bit_exact(build):
    """LMS, gain and baseline loops converge on an ISI channel and match the model."""
    _, lanes = BUILDS[build]
    samples = 6000
    pset = pset_with(lms_shift=3, baseline_shift=5)
    adc, bits = make_case(lanes, samples, seed=11, offset=0.12, noise=0.02)
    expect, errors, flags = fe_model(adc, bits, lanes, pset)
    print(f"[fe] {build}: model gives {len(expect)} samples, {len(errors)} adapted", flush=True)
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "converge"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), flags=flags)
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
    expect, _, flags = fe_model(adc, bits, lanes, pset, hold, start=GATE)
    free, _, _ = fe_model(adc, bits, lanes, pset, start=GATE)
    assert not np.array_equal(expect, free), "hold window has no effect on the model"
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "hold"
    write_case(folder, adc, bits, expect, lanes, pset, hold, start=GATE, flags=flags)
    simrun.run(binary(build), [f"+case={folder}"])
    assert np.array_equal(read_output(folder), expect)


def flagged_span(flags):
    """First and last flagged block; the flags must form one run."""
    flagged = np.flatnonzero(flags)
    assert flagged.size, "no block flagged"
    assert flagged[-1] - flagged[0] + 1 == flagged.size, "flags are not one run"
    return int(flagged[0]), int(flagged[-1])


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_asperity_flags_and_hold(build):
    """An asperity burst is flagged from its first block through the tail, and the loops
    hold for the updates of the flagged blocks, bit-exact with the model."""
    _, lanes = BUILDS[build]
    latency = EARLY_LATENCY[lanes]
    samples = 4000
    pset = pset_with(lms_shift=3, baseline_shift=5, ta_threshold=24, ta_hold=40)
    bump = (1600, 600, 4.0)
    adc, bits = make_case(lanes, samples, seed=21, offset=0.1, noise=0.02, scale=12,
                          asperity=bump)

    # hold_i follows the flags through the update delay, as jh_tr drives it
    expect, _, flags = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True)
    free, _, free_flags = fe_model(adc, bits, lanes, pset, start=GATE)
    first, last = flagged_span(flags)
    over = [abs(sum(adc[j * lanes:(j + 1) * lanes])) > 24 * lanes for j in range(len(flags))]
    print(f"[fe] {build}: blocks {first} to {last} flagged, bump from block "
          f"{bump[0] // lanes}, {sum(free_flags)} blocks flagged without the hold", flush=True)
    assert first * lanes <= bump[0] + 16, "the burst was flagged late"
    assert not any(over[:first]), "a block over the threshold before the burst"
    assert not np.array_equal(expect, free), "hold has no effect on the model"
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "asperity"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), start=GATE, flags=flags,
               hold_flags=True)
    simrun.run(binary(build), [f"+case={folder}"])
    got = read_output(folder)
    assert np.array_equal(got, expect), "equalized samples differ from the model"
    got_flags = [int(v) for v in (folder / "flag_out.hex").read_text().split()]
    assert got_flags == flags, "asperity_o differs from the model"

    # Error energy after the tail, with and without the hold
    symbols = 2 * np.array(bits) - 1
    ideal = np.convolve(symbols, TARGET)[:len(bits)]
    after = slice((last + 1) * lanes, (last + 1) * lanes + 500)
    held = float(np.mean((got[after] - ideal[after]) ** 2))
    loose = float(np.mean((free[after] - ideal[after]) ** 2))
    print(f"[fe] {build}: error energy over 500 samples after the tail {held:.1f} with the "
          f"hold, {loose:.1f} without", flush=True)
    assert held < loose, "holding the loops did not help after the burst"


def run_flags(over, run, hold):
    """Asperity flag of every block of a read with the gate open throughout, by the rule
    of the front-end document for a run of ta_run blocks."""
    rest = max(run, 1) - 1
    flags = []
    burst_before, tail_count = False, 0
    for j, block_over in enumerate(over):
        ahead = over[j + 1:j + 1 + rest]
        burst = block_over and (burst_before or (len(ahead) == rest and all(ahead)))
        flags.append(int(burst or tail_count != 0))
        burst_before = burst
        if burst:
            tail_count = hold
        elif tail_count:
            tail_count -= 1
    return flags


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_asperity_run_length(build):
    """Every ta_run value flags the groups of blocks over the threshold that the document
    gives for it, with the loops held so that the baseline stays at zero."""
    _, lanes = BUILDS[build]
    threshold, hold, level = 12, 3, 20

    # Groups of 1 to 4 blocks over the threshold, one of them negative, a group of two
    # inside the tail of a run of three, and clean blocks between them
    levels = [0] * 10
    for group in (1, 2, 3, 4, -3):
        levels += [level if group > 0 else -level] * abs(group) + [0] * 8
    levels += [level] * 3 + [0] + [level] * 2 + [0] * 10
    samples = len(levels) * lanes
    adc, bits = make_case(lanes, samples, seed=31, offset=0.0, noise=0.02, scale=4)
    adc = [sat(a + levels[p // lanes], -32, 31) for p, a in enumerate(adc)]
    over = [abs(sum(adc[j * lanes:(j + 1) * lanes])) > threshold * lanes
            for j in range(len(levels))]
    assert over == [value != 0 for value in levels], "data noise crosses the threshold"

    # The loops never update, so the equalized samples do not depend on the run
    hold_window = (0, 1 << 20)
    expected = {run: run_flags(over, run, hold) for run in range(4)}
    assert expected[0] == expected[1]
    assert len({tuple(flags) for flags in expected.values()}) == 3, "runs flag alike"
    base = pset_with(lms_shift=3, baseline_shift=5, ta_threshold=threshold, ta_hold=hold)
    samples_out, _, model_flags = fe_model(adc, bits, lanes, base, hold_window, start=GATE)
    assert model_flags == expected[2], "the reset run differs from the burst model"

    for run in range(4):
        flags = expected[run]
        print(f"[fe] {build}: run {run} flags blocks {np.flatnonzero(flags).tolist()}",
              flush=True)
        folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / f"run{run}"
        write_case(folder, adc, bits, samples_out, lanes, base, hold_window, start=GATE,
                   flags=flags)
        simrun.run(binary(build), [f"+case={folder}", f"+ta_run={run}"])
        assert np.array_equal(read_output(folder), samples_out), "equalized samples differ"
        got_flags = [int(v) for v in (folder / "flag_out.hex").read_text().split()]
        assert got_flags == flags, f"asperity_o differs from the rule for run {run}"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_restart_drops_updates(build):
    """A read start with loop updates in flight drops them, so the read starts from the
    loaded values, bit-exact with the model."""
    _, lanes = BUILDS[build]
    samples = 3000
    pset = pset_with(lms_shift=3, baseline_shift=5)
    adc, bits = make_case(lanes, samples, seed=13, offset=0.15, noise=0.02)
    restart = GATE + 300
    expect, _, flags = fe_model(adc, bits, lanes, pset, start=GATE, restart=restart)
    applied, _, _ = fe_model(adc, bits, lanes, pset, start=GATE, restart=restart,
                             drop_at_start=False)
    assert not np.array_equal(expect, applied), "no update was in flight at the restart"
    print(f"[fe] {build}: restart in clock {restart}, "
          f"{int(np.count_nonzero(expect != applied))} samples depend on the rule", flush=True)
    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "restart"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), start=GATE, restart=restart,
               flags=flags)
    simrun.run(binary(build), [f"+case={folder}"])
    assert np.array_equal(read_output(folder), expect), "equalized samples differ from the model"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_restart_leaves_no_tail(build):
    """Two blocks over the threshold just before a read start with the gate high make a burst
    of the previous read, which is flagged, but leave P and C cleared for the new read,
    bit-exact with the model."""
    _, lanes = BUILDS[build]
    samples = 1600
    restart_block = 120
    restart = GATE + restart_block
    threshold, hold, level = 12, 40, 20
    adc, bits = make_case(lanes, samples, seed=43, offset=0.0, noise=0.02, scale=4)
    raised = range((restart_block - 2) * lanes, restart_block * lanes)
    for p in raised:
        adc[p] = sat(adc[p] + level, -32, 31)
    over = [abs(sum(adc[j * lanes:(j + 1) * lanes])) > threshold * lanes
            for j in range(samples // lanes)]
    assert np.flatnonzero(over).tolist() == [restart_block - 2, restart_block - 1], \
        "the blocks over the threshold are not the two before the restart"

    pset = pset_with(lms_shift=3, baseline_shift=5, ta_threshold=threshold, ta_hold=hold)
    expect, _, flags = fe_model(adc, bits, lanes, pset, start=GATE, restart=restart,
                                hold_flags=True)
    print(f"[fe] {build}: restart in clock {restart}, blocks "
          f"{np.flatnonzero(flags).tolist()} flagged", flush=True)
    assert flags[restart_block - 2] == 1, "the burst before the restart is not flagged"
    assert not any(flags[restart_block:]), "the new read starts inside a tail"

    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "restart_tail"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), start=GATE, restart=restart,
               flags=flags, hold_flags=True)
    simrun.run(binary(build), [f"+case={folder}"])
    assert np.array_equal(read_output(folder), expect), "equalized samples differ from the model"
    got_flags = [int(v) for v in (folder / "flag_out.hex").read_text().split()]
    assert got_flags == flags, "asperity_o differs from the model"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_split_keeps_loops(build):
    """The second fragment of a split sector starts from the loop values of the first and
    with cleared histories, so an asperity tail does not run across the wedge, bit-exact
    with the model."""
    _, lanes = BUILDS[build]
    samples = 4000
    wedge = 40
    split_block = 2400 // lanes
    pset = pset_with(lms_shift=3, baseline_shift=5, ta_threshold=24, ta_hold=40)
    bump = (2400 - 180, 170, 4.0)
    adc, bits = make_case(lanes, samples, seed=31, offset=0.12, noise=0.02, scale=12,
                          asperity=bump)
    split = (split_block, wedge)
    expect, _, flags = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True,
                                split=split)
    reload, _, _ = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True,
                            split=split, fragment="reload")
    _, _, carried = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True,
                             split=split, fragment="continue")
    second = flags[split_block:]
    print(f"[fe] {build}: {sum(flags[:split_block])} blocks flagged in the first fragment, "
          f"{sum(second)} in the second, {sum(carried[split_block:])} with the tail carried "
          f"across the wedge", flush=True)
    assert sum(carried[split_block:]) > 0, "no asperity tail reaches the second fragment"
    assert not any(second[:4]), "the second fragment starts inside a tail"

    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "split"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), start=GATE, flags=flags,
               hold_flags=True, split=split)
    simrun.run(binary(build), [f"+case={folder}"])
    got = read_output(folder)
    assert np.array_equal(got, expect), "equalized samples differ from the model"
    got_flags = [int(v) for v in (folder / "flag_out.hex").read_text().split()]
    assert got_flags == flags, "asperity_o differs from the model"

    # Error energy at the start of the second fragment, with the loops kept and reloaded
    symbols = 2 * np.array(bits) - 1
    ideal = np.convolve(symbols, TARGET)[:len(bits)]
    first = (split_block + WINDOW) * lanes
    span = slice(first, first + 200)
    kept = float(np.mean((got[span] - ideal[span]) ** 2))
    fresh = float(np.mean((reload[span] - ideal[span]) ** 2))
    print(f"[fe] {build}: error energy over the first 200 samples of the second fragment's "
          f"window {kept:.1f} with the loops kept, {fresh:.1f} reloaded", flush=True)
    assert kept < fresh / 2, "keeping the loops did not help the second fragment"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_flush_in_flight(build):
    """A flush with blocks, updates and an asperity tail in flight drops the blocks and the
    updates, clears the tail and keeps the loops for the blocks of a gate that stays high,
    bit-exact with the model."""
    _, lanes = BUILDS[build]
    samples = 3200
    flush_block = 120
    flush = GATE + flush_block

    # Fast loops, so that the three updates in flight change the samples after the flush
    pset = pset_with(lms_shift=2, gain_shift=4, baseline_shift=3, ta_threshold=24, ta_hold=40)

    # A short bump just before the flush leaves its tail running at the flush, while the
    # updates in flight still come from clean blocks
    bump = ((flush_block - 18) * lanes, 10 * lanes, 6.0)
    adc, bits = make_case(lanes, samples, seed=41, offset=0.12, noise=0.02, scale=12,
                          asperity=bump)
    expect, _, flags = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True,
                                flush=flush)
    applied, _, kept_tail = fe_model(adc, bits, lanes, pset, start=GATE, hold_flags=True,
                                     flush=flush, flush_drops=False)
    before = flags[:flush_block - 3]
    after = flags[flush_block - 3:]
    print(f"[fe] {build}: flush in clock {flush}, {len(flags)} of {samples // lanes} blocks "
          f"leave, {sum(before[-18:])} flagged just before it, {sum(after)} after it "
          f"({sum(kept_tail[flush_block - 3:])} with the tail kept), "
          f"{int(np.count_nonzero(expect != applied))} samples depend on the dropped updates",
          flush=True)
    assert len(flags) == samples // lanes - 4, "a flush must drop exactly four blocks"
    assert sum(before[-18:]) > 0 and sum(after) == 0, "the tail was not running at the flush"
    assert kept_tail != flags, "clearing the tail has no effect on the flags"
    assert not np.array_equal(expect, applied), "no update was in flight at the flush"

    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / "flush"
    write_case(folder, adc, bits, expect, lanes, pset, (-1, -1), start=GATE, flags=flags,
               hold_flags=True, flush=flush)
    simrun.run(binary(build), [f"+case={folder}"])
    assert np.array_equal(read_output(folder), expect), "equalized samples differ from the model"
    got_flags = [int(v) for v in (folder / "flag_out.hex").read_text().split()]
    assert got_flags == flags, "asperity_o differs from the model"


# Two reads driven clock by clock against the read model, the second rising a few clocks
# after the first one's gate falls
SOON_RISE = 8
SOON_BLOCKS = 160
SOON_TARGET = [12, 40, 12, 0, 0]
FE_LATENCY = 4
UPDATE_DELAY = 3
SCRIPT_WORD = 38
CFG_ABSENT = 0xFFFFFFFF
TAP_BITS = 22


def target_read(samples, seed, offset, noise):
    """ADC codes of random bits through a channel whose response is exactly the target, and
    the decision of every position behind the reset FIR, which delays by 7 bits."""
    rng = np.random.default_rng(seed)
    lead = FIR_INIT.index(128) + 2
    bits = rng.integers(0, 2, samples + lead)
    response = [g // 4 for g in SOON_TARGET[:3]]
    analog = np.convolve(2 * bits - 1, response)[lead:samples + lead]
    analog = analog + offset + rng.normal(0.0, noise, samples)
    adc = np.clip(np.floor(analog + 0.5), -32, 31).astype(int)
    return adc.tolist(), bits[2:samples + 2].tolist()


def soon_script(lanes, pset, gap, raised=0):
    """Clock script of read A, gap clocks with the gate low and read B, with the outputs and
    loop registers of the read model in every clock.

    Both reads take early decisions from block 0 on, as with a search window that opens
    there. As at the top level, the blocks that leave in a read start clock or the three
    after it give no decision, because jh_tr drops them, and jh_vit returns no decision due
    after a start. hold_i follows the flags of the blocks that jh_tr keeps. raised adds that
    many ADC steps to the last two blocks of read A.
    """
    latency = EARLY_LATENCY[lanes]
    adc_a, bits_a = target_read(SOON_BLOCKS * lanes, seed=50 + gap, offset=1.5, noise=0.3)
    adc_b, bits_b = target_read(SOON_BLOCKS * lanes, seed=60 + gap, offset=0.0, noise=0.0)
    for p in range((SOON_BLOCKS - 2) * lanes, SOON_BLOCKS * lanes):
        adc_a[p] = sat(adc_a[p] + raised, -32, 31)
    rise_b = SOON_RISE + SOON_BLOCKS + gap
    reads = [(SOON_RISE, adc_a, bits_a), (rise_b, adc_b, bits_b)]
    starts = [SOON_RISE, rise_b]
    clocks = rise_b + SOON_BLOCKS + latency + 16

    def block_of(clock):
        """Read and block gated in a clock, or None."""
        for index, (rise, _, _) in enumerate(reads):
            if 0 <= clock - rise < SOON_BLOCKS:
                return index, clock - rise
        return None

    model = jh_frontend.FrontEnd(pset, lanes)
    early, holds = {}, set()
    drive, state = [], []
    counts = {"late": 0, "late_flagged": 0, "updates": 0, "flagged": 0, "head_flagged": 0}
    for n in range(clocks):
        registers = (model.base, model.gain, list(model.taps))
        gated = block_of(n)
        adc = None
        if gated is not None:
            index, block = gated
            adc = reads[index][1][block * lanes:(block + 1) * lanes]
        bits = early.pop(n, None)
        out = model.clock(rd_start=n in starts, gate=gated is not None, adc=adc,
                          early_valid=bits is not None, early_bits=bits, hold=n in holds)

        # Decisions and holds of the block that leaves, as jh_tr and jh_vit give them
        if out is not None:
            index, block = block_of(n - FE_LATENCY)
            kept = not any(start <= n < start + FE_LATENCY for start in starts)
            counts["late"] += int(index == 0 and n > rise_b)
            counts["late_flagged"] += int(index == 0 and n > rise_b and model.asperity)
            counts["flagged"] += int(index == 1 and model.asperity)
            head = index == 1 and block < pset["ta_hold"]
            counts["head_flagged"] += int(head and model.asperity)
            if kept and not any(n < start < n + latency for start in starts):
                early[n + latency] = reads[index][2][block * lanes:(block + 1) * lanes]
                counts["updates"] += int(index == 1)
            if kept and model.asperity and not any(n <= start <= n + latency + UPDATE_DELAY - 1
                                                   for start in starts):
                holds.add(n + latency + UPDATE_DELAY)

        # Drive word and expected word of the clock
        word = int(n in starts) | int(gated is not None) << 1 | int(n in holds) << 3
        word |= int(bits is not None) << 4 | int(n > starts[0]) << 5
        word |= sum(b << k for k, b in enumerate(bits or [])) << 8
        word |= sum((a & 0xFF) << (16 + 8 * k) for k, a in enumerate(adc or []))
        drive.append(word)
        want = int(out is not None) | int(model.asperity) << 1
        want |= sum((y & 0xFF) << (2 + 8 * k) for k, y in enumerate(out or []))
        base, gain, taps = registers
        out_width = 2 + 8 * lanes
        want |= (base & 0xFFFF) << out_width | gain << (out_width + 16)
        want |= sum((t & ((1 << TAP_BITS) - 1)) << (out_width + 32 + TAP_BITS * i)
                    for i, t in enumerate(taps))
        state.append(want)
    return drive, state, counts, model


def run_soon(build, name, gap, raised=0, ta_run=2, threshold=24):
    """Model and simulate read A, the gate gap and read B; return the read model's counts."""
    _, lanes = BUILDS[build]
    pset = jh_pset.defaults()
    pset["target"] = list(SOON_TARGET)
    pset["ta_run"] = ta_run
    pset["ta_threshold"] = threshold
    drive, state, counts, model = soon_script(lanes, pset, gap, raised)
    loaded = [(v - 1024 if v >= 512 else v) << TAP_FRAC for v in pset["fir_init"]]
    print(f"[fe] {build} {name}: gap {gap}, {counts['late']} blocks of read A leave after "
          f"read B starts, {counts['updates']} updates and {counts['flagged']} flagged "
          f"blocks of read B, {len(drive)} clocks", flush=True)
    assert counts["updates"] >= SOON_BLOCKS - 8, "read B does not adapt from its first blocks"
    counts["moved"] = model.taps != loaded

    folder = Path(os.environ.get("JH_BUILD", "build")) / "sim" / f"fe_{build}" / name
    folder.mkdir(parents=True, exist_ok=True)
    config = [0, CFG_ABSENT, 0, 0, CFG_ABSENT, CFG_ABSENT, pset["lms_shift"],
              pset["gain_shift"], pset["baseline_shift"]]
    config += [t & 0x7F for t in pset["target"]] + [v & 0x3FF for v in pset["fir_init"]]
    config += [pset["ta_threshold"], pset["ta_hold"]]
    config += [CFG_ABSENT] * (SCRIPT_WORD - len(config)) + [len(drive)]
    (folder / "config.hex").write_text("".join(f"{c & 0xFFFFFFFF:08x}\n" for c in config))
    (folder / "drive.hex").write_text("".join(f"{w:x}\n" for w in drive))
    (folder / "state.hex").write_text("".join(f"{w:x}\n" for w in state))
    (folder / "flags.hex").unlink(missing_ok=True)
    simrun.run(binary(build), [f"+case={folder}", f"+ta_run={ta_run}"])
    return counts


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("gap", [0, 1, 2, 3, 8])
def test_fe_start_soon_after_fall(build, gap):
    """Read B rises gap clocks after the gate of read A falls, and its window opens at block 0.
    The blocks of read A that leave after the start stay out of read B's FIR history and LMS
    windows, so every output and loop register of both reads is the read model's, clock by
    clock. Gaps of 3 and 8 leave no block of read A after the start."""
    counts = run_soon(build, f"soon_{gap}", gap)
    assert counts["late"] == max(FE_LATENCY - 1 - gap, 0)
    assert counts["moved"], "read B leaves the taps at their loaded values"


@pytest.mark.parametrize("build", ["large", "small"])
def test_fe_start_soon_after_burst(build):
    """With a run of one block, the last two blocks of read A over the threshold and a gap of
    one clock, read A's last block is a burst block that leaves after read B starts. It must
    leave P and C cleared, so that no tail of it flags read B's first ta_hold blocks, against
    the read model. Read B's own data can pass the threshold later in the small build."""
    counts = run_soon(build, "soon_burst", 1, raised=24, ta_run=1, threshold=16)
    assert counts["late"] == FE_LATENCY - 2
    assert counts["late_flagged"] == counts["late"], "read A's late blocks are not a burst"
    assert counts["head_flagged"] == 0, "read A's burst leaves a tail in read B"
