"""Viterbi detector unit tests against the bit-exact model and a full-length Viterbi."""

import os
import re
from pathlib import Path

import numpy as np
import pytest

import jh_code
import jh_viterbi
import simrun

BUILDS = {"large": (0, 8), "small": (1, 4)}
CW_BITS = 35328
INFO_BITS = 33792
TARGET = [6, 20, 24, 12, 2]
SHORT_TARGET = [10, 28, 20, 4, 0]
ROOT = Path(__file__).resolve().parents[2]
PSET = {"preamble_bits": 64, "postamble_bits": 32, "mark_primary": 0x00A3C5,
        "mark_secondary": 0x005A93, "mark_len": 16, "secondary_offset": 17664}

_binaries = {}


def binary(build):
    """Build the testbench once per build."""
    if build not in _binaries:
        index, _ = BUILDS[build]
        sources = simrun.read_filelist("dv/tb/vit/tb_vit.f")
        _binaries[build] = simrun.build(f"vit_{build}", "tb_vit", sources,
                                        parameters={"BUILD": index})
    return _binaries[build]


def equalize(nrz, target, sigma, rng):
    """Samples of NRZ bits (+-1) through the target, with integer noise, clamped to 8 bits."""
    x = 2.0 * np.asarray(nrz, dtype=np.int64) - 1
    lead = np.array([1, 1, -1, -1, 1, 1, -1, -1], dtype=np.float64)
    y = np.convolve(np.concatenate([lead, x]), target)[lead.size:lead.size + x.size]
    if sigma > 0:
        y = y + np.rint(rng.normal(0.0, sigma, y.size))
    return np.clip(np.rint(y), -128, 127).astype(np.int64)


def full_viterbi(samples, target, a, b):
    """Independent radix-2 Viterbi over the whole stream with the same integer metric."""
    y = np.concatenate([np.zeros(2, np.int64), np.asarray(samples, np.int64),
                        np.zeros(16, np.int64)])
    g = np.concatenate([np.asarray(target, np.int64), [0, 0]])
    h = np.convolve([16, a, b], np.asarray(target, np.int64))
    assert np.array_equal(h[:7], 16 * g + a * np.roll(g, 1) * (np.arange(7) >= 1)
                          + b * np.roll(g, 2) * (np.arange(7) >= 2))
    u = np.convolve(y, [16, a, b])[2:2 + len(samples) + 14]
    m = np.correlate(u, h, mode="full")[h.size - 1:h.size - 1 + len(samples)]
    metric = np.clip(m >> 8, -131072, 131071)
    corr = [int(np.dot(h[:7 - d], h[d:7])) >> 8 for d in range(5)]
    count = len(samples)
    states = np.arange(16)
    bits = (states[:, None] >> np.arange(3, -1, -1)[None, :]) & 1
    q = (2 * bits - 1) @ np.array(corr[1:5])
    pm = np.zeros(16, np.int64)
    choice = np.zeros((count, 16), np.uint8)
    for p in range(count):
        new = np.empty(16, np.int64)
        for bit in (0, 1):
            nxt = bit * 8 + (states >> 1)
            cand = pm + (2 * bit - 1) * (metric[p] - q)
            # states s and s^1 share a successor; keep the lower on ties
            lo, hi = states[0::2], states[1::2]
            take_hi = cand[hi] > cand[lo]
            nxt_pair = nxt[lo]
            new[nxt_pair] = np.where(take_hi, cand[hi], cand[lo])
            choice[p, nxt_pair] = take_hi
        pm = new
    state = int(np.argmax(pm))
    out = np.zeros(count, np.uint8)
    for p in range(count - 1, -1, -1):
        out[p] = state >> 3
        state = ((state << 1) & 15) | int(choice[p, state])
    return out


def pack_blocks(bits, lanes):
    blocks = np.asarray(bits, np.int64).reshape(-1, lanes)
    return (blocks << np.arange(lanes)).sum(axis=1)


def written_to_info(decisions, origin, pset, code):
    """Codeword from the decisions at the framed positions."""
    offset = int(pset["secondary_offset"])
    length = int(pset["mark_len"])
    written = np.concatenate([decisions[origin:origin + offset],
                              decisions[origin + offset + length:origin + CW_BITS + length]])
    codeword = np.empty(CW_BITS, np.uint8)
    codeword[code.written_to_codeword()] = written
    return codeword


EARLY_WARM = 16
EARLY_TAIL = 8


def windowed(samples, target, a, b, span, warm, tail):
    """Decisions of the windows defined for the detector, window n deciding span bits."""
    count = samples.size
    padded = np.concatenate([samples, np.zeros(2 * span + tail + 16, np.int64)])
    metric, corr = jh_viterbi.metric_inputs(padded, target, a, b)
    windows = -(-count // span)
    out = np.zeros(windows * span, np.uint8)
    clipped = [n for n in range(windows) if n * span - warm < 0]
    for n in clipped:
        bits = jh_viterbi.run_windows(metric, corr, [0], [n * span + span + tail])
        out[n * span:(n + 1) * span] = bits[0, n * span:(n + 1) * span]
    rest = np.arange(len(clipped), windows)
    if rest.size:
        starts = rest * span - warm
        bits = jh_viterbi.run_windows(metric, corr, starts, starts + warm + span + tail)
        out[rest[0] * span:] = bits[:, warm:warm + span].reshape(-1)
    return out[:count]


def expected_window(build, samples, target, a, b, origin=-1, sync_block=-1, expect_info=True,
                    pset=PSET, code=None):
    """Model decisions, info words and syndrome flag of one window, with its config row."""
    _, lanes = BUILDS[build]
    samples = np.asarray(samples, np.int64)
    assert samples.size % lanes == 0
    final, _ = jh_viterbi.detect(samples, target, a, b, lanes=lanes)
    assert np.array_equal(final, windowed(samples, target, a, b, 64, 32, 32))
    early = windowed(samples, target, a, b, lanes, EARLY_WARM, EARLY_TAIL)
    words = []
    syndrome = 0
    if origin >= 0 and code is not None and expect_info:
        offset = int(pset["secondary_offset"])
        length = int(pset["mark_len"])
        stream = np.concatenate([final, np.zeros(CW_BITS + origin + length, np.uint8)])
        codeword = written_to_info(stream, origin, pset, code)
        written = np.arange(CW_BITS)
        positions = origin + written + np.where(written >= offset, length, 0)
        available = int(np.count_nonzero(positions < samples.size))
        complete = code.codeword_to_written()[:INFO_BITS].reshape(-1, 64).max(axis=1) < available
        info = codeword[:INFO_BITS].reshape(-1, 64).astype(np.uint64)
        values = (info << np.arange(64, dtype=np.uint64)).sum(axis=1, dtype=np.uint64)
        words = [(i, int(v)) for i, v in enumerate(values) if complete[i]]
        if available == CW_BITS:
            syndrome = int(not code.syndrome(codeword).any())
    last_block = (origin + CW_BITS - 1 + int(pset["mark_len"])) // lanes if origin >= 0 else -1
    row = [samples.size // lanes, sync_block, origin, syndrome, len(words), last_block]
    row += list(target) + [a, b, int(pset["mark_len"]), int(pset["secondary_offset"])]
    return {"samples": samples, "final": final, "early": early, "words": words,
            "syndrome": syndrome, "row": row}


def run_windows(tmp_path, build, windows, gaps=0, restart=0, idle=0, start=0, spacing=None,
                seed=1, split=0, split_window=1):
    """Write a case of up to 48 windows, run the testbench and return its output.

    Window w > 0 has its read start idle clocks after the end of window w - 1, or with that
    window's last block when idle is -1, and its window start the given clocks after its read
    start. spacing lists (idle, start) per window from window 1, or idle and start hold for all.
    """
    _, lanes = BUILDS[build]
    case = tmp_path / f"case_{build}"
    case.mkdir(parents=True, exist_ok=True)
    if spacing is None:
        spacing = [(idle, start)] * (len(windows) - 1)
    spacing = [(0, 0)] + list(spacing)
    config = [" ".join(str(int(v)) for v in [len(windows), gaps, restart, split, split_window])]
    config += [" ".join(str(int(v)) for v in window["row"][:6] + list(gap) + window["row"][6:])
               for window, gap in zip(windows, spacing)]
    (case / "config.txt").write_text("\n".join(config) + "\n")
    samples = np.concatenate([window["samples"] for window in windows])
    np.savetxt(case / "samples.txt", samples.reshape(-1, lanes), fmt="%d")
    lines = []
    for window in windows:
        lines += [f"{h} {e}" for h, e in zip(pack_blocks(window["final"], lanes),
                                             pack_blocks(window["early"], lanes))]
    for window in windows:
        lines += [f"{i} {v:016x}" for i, v in window["words"]]
    (case / "expect.txt").write_text("\n".join(lines) + "\n")
    return simrun.run(binary(build), [f"+case={case}"], seed=seed)


def run_case(tmp_path, build, samples, target, a, b, origin=-1, sync_block=-1, gaps=0,
             expect_info=True, restart=0, pset=PSET, code=None, seed=1):
    """Run one window and return the model decisions."""
    window = expected_window(build, samples, target, a, b, origin=origin, sync_block=sync_block,
                             expect_info=expect_info, pset=pset, code=code)
    output = run_windows(tmp_path, build, [window], gaps=gaps, restart=restart, seed=seed)
    return window["final"], window["early"], output


def random_stream(rng, blocks, lanes):
    return rng.integers(0, 2, blocks * lanes).astype(np.uint8)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("target,a,b", [(TARGET, 0, 0), (SHORT_TARGET, -3, 1),
                                        (SHORT_TARGET, 2, -2)])
def test_clean_stream(tmp_path, build, target, a, b):
    """Clean samples give back the written bits, in both paths and across every window."""
    rng = np.random.default_rng(11)
    _, lanes = BUILDS[build]
    nrz = random_stream(rng, 600 // lanes * 4, lanes)
    samples = equalize(nrz, target, 0, rng)
    print(f"[vit] clean {build} target {target} a={a} b={b}: {nrz.size} bits", flush=True)
    assert np.array_equal(full_viterbi(samples, target, a, b), nrz)
    final, early, _ = run_case(tmp_path, build, samples, target, a, b)
    assert np.array_equal(final, nrz)
    assert np.array_equal(early, nrz)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("a,b", [(0, 0), (-2, 1)])
def test_noisy_stream(tmp_path, build, a, b):
    """Noisy samples match the model bit for bit, and the windows stay near a full-length run."""
    rng = np.random.default_rng(23 + a)
    _, lanes = BUILDS[build]
    nrz = random_stream(rng, 4096 // lanes, lanes)
    samples = equalize(nrz, SHORT_TARGET, 10.0, rng)
    final, early, _ = run_case(tmp_path, build, samples, SHORT_TARGET, a, b, gaps=0)
    full = full_viterbi(samples, SHORT_TARGET, a, b)
    differences = int(np.count_nonzero(final != full))
    errors = int(np.count_nonzero(full != nrz))
    early_differences = int(np.count_nonzero(early != full))
    print(f"[vit] noisy {build} a={a} b={b}: {errors} full-length errors, {differences} final "
          f"and {early_differences} early differences from full length in {nrz.size} bits",
          flush=True)
    assert errors > 0, "noise too weak to exercise the detector"
    assert differences <= max(2, nrz.size // 1000)
    assert early_differences <= nrz.size // 20


@pytest.mark.parametrize("build", ["large", "small"])
def test_valid_gaps(tmp_path, build):
    """Gaps in the sample valid change the timing only."""
    rng = np.random.default_rng(5)
    _, lanes = BUILDS[build]
    nrz = random_stream(rng, 1024 // lanes, lanes)
    samples = equalize(nrz, SHORT_TARGET, 5.0, rng)
    print(f"[vit] gaps {build}", flush=True)
    run_case(tmp_path, build, samples, SHORT_TARGET, -1, 1, gaps=30, seed=3)


def two_t(count):
    return np.resize(np.array([1, 1, 0, 0], np.uint8), count)


def mark(pattern, length):
    return np.array([(pattern >> (length - 1 - i)) & 1 for i in range(length)], np.uint8)


def frame(written, pset):
    """Preamble, primary mark, codeword with the secondary mark at its offset, postamble."""
    offset = int(pset["secondary_offset"])
    length = int(pset["mark_len"])
    return np.concatenate([two_t(int(pset["preamble_bits"])), mark(pset["mark_primary"], length),
                           written[:offset], mark(pset["mark_secondary"], length),
                           written[offset:], two_t(int(pset["postamble_bits"]))])


def sector(rng, pset, corrupt=0):
    """NRZ of one framed random codeword, and the code."""
    code = jh_code.Code.load(ROOT / "rtl" / "jh_code_main_pkg.sv")
    info = rng.integers(0, 2, INFO_BITS).astype(np.uint8)
    codeword = code.encode(info)
    assert not code.syndrome(codeword).any()
    written = codeword[code.written_to_codeword()]
    nrz = frame(written, pset)
    origin = int(pset["preamble_bits"]) + int(pset["mark_len"])
    for position in rng.choice(CW_BITS - 100, corrupt, replace=False) + 50:
        nrz[origin + position] ^= 1
    code.info = info
    return nrz, origin, code


def pad_to_blocks(nrz, lanes):
    extra = (-nrz.size) % lanes
    return np.concatenate([nrz, np.array([1, 1, 0, 0] * 2, np.uint8)[:extra]])


@pytest.mark.parametrize("build", ["large", "small"])
def test_clean_codeword(tmp_path, build):
    """A clean codeword gives its info words and a zero syndrome one clock after its last bit."""
    rng = np.random.default_rng(7)
    _, lanes = BUILDS[build]
    nrz, origin, code = sector(rng, PSET)
    nrz = pad_to_blocks(nrz, lanes)
    samples = equalize(nrz, TARGET, 2.0, rng)
    print(f"[vit] clean codeword {build}: {nrz.size} stream bits, origin {origin}", flush=True)
    final, _, output = run_case(tmp_path, build, samples, TARGET, 0, 0, origin=origin,
                                sync_block=(origin + 40) // lanes, code=code)
    # The last bits see the zero samples appended after the stream
    assert np.array_equal(final[:-8], nrz[:-8])
    decided = written_to_info(final, origin, PSET, code)
    assert not code.syndrome(decided).any()
    assert np.array_equal(decided[:INFO_BITS], code.info)
    assert "syndrome zero" not in output


@pytest.mark.parametrize("build", ["large", "small"])
def test_corrupt_codeword(tmp_path, build):
    """Flipped written bits leave checks unsatisfied."""
    rng = np.random.default_rng(9)
    _, lanes = BUILDS[build]
    nrz, origin, code = sector(rng, PSET, corrupt=3)
    nrz = pad_to_blocks(nrz, lanes)
    samples = equalize(nrz, TARGET, 0, rng)
    print(f"[vit] corrupt codeword {build}", flush=True)
    final, _, _ = run_case(tmp_path, build, samples, TARGET, 0, 0, origin=origin,
                           sync_block=(origin + 40) // lanes, code=code)
    assert code.syndrome(written_to_info(final, origin, PSET, code)).any()


@pytest.mark.parametrize("build", ["large", "small"])
def test_late_and_missed_sync(tmp_path, build):
    """An origin behind the released decisions, or a missed sync, gives a non-zero syndrome pulse only."""
    rng = np.random.default_rng(13)
    _, lanes = BUILDS[build]
    nrz, origin, code = sector(rng, PSET)
    nrz = pad_to_blocks(nrz[:8000], lanes)
    samples = equalize(nrz, TARGET, 0, rng)
    print(f"[vit] late sync {build}", flush=True)
    run_case(tmp_path, build, samples, TARGET, 0, 0, origin=origin,
             sync_block=(origin + 1200) // lanes, expect_info=False, code=code)
    print(f"[vit] missed sync {build}", flush=True)
    run_case(tmp_path, build, samples, TARGET, 0, 0, origin=-1, sync_block=100, code=code)


@pytest.mark.parametrize("build", ["large", "small"])
def test_restart_and_short_stream(tmp_path, build):
    """A new sector after an abandoned window starts clean, and a stream cut inside the codeword closes."""
    rng = np.random.default_rng(17)
    _, lanes = BUILDS[build]
    nrz, origin, code = sector(rng, PSET)
    nrz = pad_to_blocks(nrz[:12000], lanes)
    samples = equalize(nrz, TARGET, 3.0, rng)
    print(f"[vit] restart {build}", flush=True)
    run_case(tmp_path, build, samples, TARGET, 0, 0, origin=origin,
             sync_block=(origin + 40) // lanes, restart=37, code=code)


# Full-rate read spacing: gates GATE_CLOCKS apart fall 12 clocks before the next rise, the front
# end adds 4 clocks, and the window opens WINDOW_BLOCK blocks into the next read
GATE_CLOCKS = {"large": 4480, "small": 8960}
GATE_FALL = 12
FE_LATENCY = 4
SHORT_GAP = {"large": 13, "small": 15}
GATE_HIGH = {"large": 4468, "small": 8948}
PSET_B = dict(PSET, preamble_bits=160, postamble_bits=40, mark_len=20, mark_primary=0x0F0F3,
              mark_secondary=0x0E8B5, secondary_offset=20000)
SEARCH_WINDOW = 64
FINAL_LATENCY = {"large": 78, "small": 75}


def stream_of(nrz, blocks, lanes):
    """The window stream: the framed sector, then the 2T pattern up to the gate fall."""
    assert nrz.size <= blocks * lanes
    return np.concatenate([nrz, two_t(blocks * lanes - nrz.size)])


@pytest.mark.parametrize("build", ["large", "small"])
def test_full_rate_drain(tmp_path, build):
    """Two sectors GATE_CLOCKS apart: the first drains across the next read start, both exactly."""
    rng = np.random.default_rng(29)
    _, lanes = BUILDS[build]
    window_block = (int(PSET_B["preamble_bits"]) - SEARCH_WINDOW // 2) // lanes
    idle = GATE_FALL - FE_LATENCY
    start = FE_LATENCY + window_block
    first_blocks = GATE_CLOCKS[build] - idle - start
    nrz_a, origin_a, code_a = sector(rng, PSET)
    nrz_b, origin_b, code_b = sector(rng, PSET_B)
    samples_a = equalize(stream_of(nrz_a, first_blocks, lanes), TARGET, 2.0, rng)
    samples_b = equalize(pad_to_blocks(nrz_b, lanes), SHORT_TARGET, 1.0, rng)
    print(f"[vit] full rate {build}: {first_blocks} blocks, next read {idle} clocks after the "
          f"end, its window {start} clocks later", flush=True)
    first = expected_window(build, samples_a, TARGET, 0, 0, origin=origin_a,
                            sync_block=(origin_a + 40) // lanes, code=code_a)
    second = expected_window(build, samples_b, SHORT_TARGET, -2, 1, origin=origin_b,
                             sync_block=(origin_b + 40) // lanes, pset=PSET_B, code=code_b)
    assert first["syndrome"] == 1 and second["syndrome"] == 1, "the model sectors must be clean"
    assert len(first["words"]) == len(second["words"]) == INFO_BITS // 64
    decided = written_to_info(second["final"], origin_b, PSET_B, code_b)
    assert np.array_equal(decided[:INFO_BITS], code_b.info)
    output = run_windows(tmp_path, build, [first, second], idle=idle, start=start)
    for line in output.splitlines():
        if line.startswith("[tb] window"):
            print(line, flush=True)
    # Each sector flags its own first hard block and first info word once, the draining one too
    for window in (0, 1):
        assert f"[tb] window {window}: 1 first hard blocks, 1 first info words" in output


@pytest.mark.parametrize("build", ["large", "small"])
def test_drain_at_shortest_gap(tmp_path, build):
    """A window start 13 (15) clocks after the end drains the first window at every alignment."""
    rng = np.random.default_rng(31)
    _, lanes = BUILDS[build]
    per_window = 64 // lanes
    for extra in range(per_window):
        blocks = 20 * per_window + extra
        first = expected_window(build, equalize(random_stream(rng, blocks, lanes), TARGET, 4.0,
                                                rng), TARGET, 0, 0, sync_block=5)
        second = expected_window(build, equalize(random_stream(rng, 150, lanes), SHORT_TARGET, 4.0,
                                                 rng), SHORT_TARGET, 2, -2, sync_block=5)
        print(f"[vit] shortest gap {build}: first window {blocks} blocks", flush=True)
        run_windows(tmp_path, build, [first, second], idle=2, start=SHORT_GAP[build] - 2,
                    seed=extra + 1)


def gate_spacing(gate_low, window_block):
    """Read start and window start of the next read, for its gate low gate_low clocks.

    The timing loop drops the blocks that reach it less than FE_LATENCY clocks after the read
    start, so with the gate low for at most 3 clocks the previous stream ends in the clock after
    the read start.
    """
    idle = gate_low - FE_LATENCY if gate_low >= FE_LATENCY else -1
    return idle, FE_LATENCY + window_block


@pytest.mark.parametrize("build", ["large", "small"])
def test_drain_any_gap(tmp_path, build):
    """A window start at any gap after the end drains the first window, which then leaves whole."""
    rng = np.random.default_rng(37)
    _, lanes = BUILDS[build]
    per_window = 64 // lanes
    for gate_low in (1, 3, 4, 9, 12):
        for window_block in (0, 2):
            for extra in (1, per_window // 2 + 1, 0):
                blocks = 12 * per_window + extra
                first = expected_window(build, equalize(random_stream(rng, blocks, lanes), TARGET,
                                                        4.0, rng), TARGET, 0, 0, sync_block=5)
                second = expected_window(build, equalize(random_stream(rng, 120, lanes),
                                                         SHORT_TARGET, 4.0, rng),
                                         SHORT_TARGET, 2, -2, sync_block=5)
                idle, start = gate_spacing(gate_low, window_block)
                print(f"[vit] {build}: gate low {gate_low}, window block {window_block}, first "
                      f"window {blocks} blocks", flush=True)
                run_windows(tmp_path, build, [first, second], idle=idle, start=start,
                            seed=extra + 1)


@pytest.mark.parametrize("build", ["large", "small"])
def test_full_rate_window_at_block_zero(tmp_path, build):
    """Three clean sectors GATE_CLOCKS apart with the window at block 0 all leave whole."""
    rng = np.random.default_rng(53)
    _, lanes = BUILDS[build]
    pset = dict(PSET, preamble_bits=320)
    target = [12, 40, 12, 0, 0]
    idle, start = gate_spacing(GATE_CLOCKS[build] - GATE_HIGH[build], 0)
    windows = []
    for _ in range(3):
        nrz, origin, code = sector(rng, pset)
        samples = equalize(stream_of(nrz, GATE_HIGH[build], lanes), target, 2.0, rng)
        window = expected_window(build, samples, target, 0, 0, origin=origin,
                                 sync_block=(origin + 40) // lanes, pset=pset, code=code)
        assert window["syndrome"] == 1, "the model sector must be clean"
        windows.append(window)
    print(f"[vit] full rate {build}: three reads of {GATE_HIGH[build]} blocks, the next read "
          f"{idle} clocks after each end, its window {start} clocks later", flush=True)
    output = run_windows(tmp_path, build, windows, idle=idle, start=start)
    for window in range(3):
        assert f"[tb] window {window}: 1 first hard blocks, 1 first info words" in output


# A long run of reads spaced a few clocks past GATE_CLOCKS, so that every stream ends one or
# two blocks into its last window. Every stream is held to the table's final latency, so a window
# that waits fails at its own read, and 17 reads carry a delay that grows at every read past the
# 15 (30) clocks at which a waiting engine's metrics would be overwritten.
RUN_READS = 17
RUN_SPACING_EXTRA = 2


@pytest.mark.parametrize("build,gate_low", [("large", 1), ("small", 1), ("small", GATE_FALL)])
def test_full_rate_long_run(tmp_path, build, gate_low):
    """Seventeen clean sectors with the window at block 0 and the gate low for one clock, or for
    12, spaced at a count of clocks that is not a multiple of 64 / L, all leave whole and at the
    table's final latency."""
    rng = np.random.default_rng(61 + gate_low)
    _, lanes = BUILDS[build]
    per_window = 64 // lanes
    pset = dict(PSET, preamble_bits=320)
    target = [12, 40, 12, 0, 0]
    spacing = GATE_CLOCKS[build] + gate_low + RUN_SPACING_EXTRA
    blocks = spacing - gate_low
    idle, start = gate_spacing(gate_low, 0)
    gap = max(gate_low, 3)
    rest = blocks % per_window or per_window
    growth = max(0, per_window - rest - gap)
    assert spacing % per_window != 0
    # Pick a spacing at which L engines, or whole last windows on the outputs, would fall behind
    # at every read
    assert growth * (RUN_READS - 1) > (15 if build == "large" else 30), \
        "the spacing must leave less than a window's clocks after each last window"
    print(f"[vit] long run {build}: {RUN_READS} reads of {blocks} blocks, {spacing} clocks "
          f"apart, gate low {gate_low}, {growth} clocks short of a window after each end",
          flush=True)
    windows = []
    for read in range(RUN_READS):
        nrz, origin, code = sector(rng, pset)
        samples = equalize(stream_of(nrz, blocks, lanes), target, 2.0, rng)
        window = expected_window(build, samples, target, 0, 0, origin=origin,
                                 sync_block=(origin + 40) // lanes, pset=pset, code=code)
        assert window["syndrome"] == 1, "the model sector must be clean"
        windows.append(window)
        if read % 10 == 9:
            print(f"[vit] long run {build}: {read + 1} model sectors", flush=True)
    output = run_windows(tmp_path, build, windows, idle=idle, start=start)

    # Hold every stream to the table, so that no delay can add up
    latencies = [int(v) for v in re.findall(r"info words, latency (\d+)", output)]
    assert len(latencies) == RUN_READS
    print(f"[vit] long run {build}: final latency {min(latencies)} to {max(latencies)} clocks",
          flush=True)
    for window in range(RUN_READS):
        assert f"[tb] window {window}: 1 first hard blocks, 1 first info words" in output
    assert max(latencies) <= FINAL_LATENCY[build]


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("split_bit", [1, 8])
def test_short_fragment_after_full_rate(tmp_path, build, split_bit):
    """A split sector whose first fragment holds a few codeword bits, right behind a whole sector
    at full rate, leaves whole while that sector still drains."""
    rng = np.random.default_rng(59 + split_bit)
    _, lanes = BUILDS[build]
    pset = dict(PSET, preamble_bits=128, postamble_bits=255)
    nrz, origin, code = sector(rng, pset)
    first = expected_window(build, equalize(pad_to_blocks(nrz, lanes), TARGET, 2.0, rng),
                            TARGET, 0, 0, origin=origin, sync_block=(origin + 40) // lanes,
                            pset=pset, code=code)
    assert first["syndrome"] == 1, "the model sector must be clean"
    fragments, _, _ = split_case(build, split_bit)
    assert fragments[1]["syndrome"] == 1, "the model split sector must be clean"
    blocks = fragments[0]["row"][0]
    # The sync result of so short a fragment comes with its last block
    fragments[0]["row"][1] = min(fragments[0]["row"][1], blocks - 1)
    spacing = [gate_spacing(GATE_CLOCKS[build] - first["row"][0], 0),
               (FRAGMENT_GATE - FE_LATENCY - blocks, FE_LATENCY)]
    print(f"[vit] {build}: split at written bit {split_bit} behind a whole sector, first "
          f"fragment {blocks} blocks, spacing {spacing}", flush=True)
    output = run_windows(tmp_path, build, [first] + fragments, spacing=spacing,
                         split=split_bit, split_window=2)
    assert "[tb] window 2: 0 first hard blocks" in output


# Split reads: the gate stays low for GATE_LOW clocks between the fragments, and the second
# fragment's window opens SPLIT_WINDOW clocks after its start
GATE_LOW = 40
SPLIT_WINDOW = 4
FRAGMENT_GATE = 32
SPLIT_PREAMBLE = 64
FRAGMENT_TAIL = 24


def split_sector(rng, pset, split_bit):
    """NRZ of the two fragments of one split codeword, their origins and the code."""
    code = jh_code.Code.load(ROOT / "rtl" / "jh_code_main_pkg.sv")
    info = rng.integers(0, 2, INFO_BITS).astype(np.uint8)
    codeword = code.encode(info)
    written = codeword[code.written_to_codeword()]
    offset = int(pset["secondary_offset"])
    length = int(pset["mark_len"])
    primary = mark(pset["mark_primary"], length)
    secondary = mark(pset["mark_secondary"], length)
    head = written[:split_bit]
    rest = written[split_bit:]
    if offset < split_bit:
        head = np.concatenate([head[:offset], secondary, head[offset:]])
    else:
        cut = offset - split_bit
        rest = np.concatenate([rest[:cut], secondary, rest[cut:]])
    first = np.concatenate([two_t(int(pset["preamble_bits"])), primary, head,
                            two_t(FRAGMENT_TAIL)])
    second = np.concatenate([two_t(SPLIT_PREAMBLE), primary, rest,
                             two_t(int(pset["postamble_bits"]))])
    origins = [int(pset["preamble_bits"]) + length, SPLIT_PREAMBLE + length]
    code.info = info
    return [first, second], origins, code


def split_positions(split_bit, origins, pset):
    """Stream position of every written bit, in the fragment that holds it."""
    offset = int(pset["secondary_offset"])
    length = int(pset["mark_len"])
    written = np.arange(CW_BITS)
    second = written >= split_bit
    positions = np.where(second, origins[1] + written - split_bit, origins[0] + written)
    positions += np.where((written >= offset) & (second == (offset >= split_bit)), length, 0)
    return second, positions


def split_case(build, split_bit, found=(True, True), seed=41):
    """Windows of the two fragments with the joined info words and one syndrome pulse."""
    rng = np.random.default_rng(seed + split_bit)
    _, lanes = BUILDS[build]
    fragments, origins, code = split_sector(rng, PSET, split_bit)
    windows = []
    for fragment, origin, hit in zip(fragments, origins, found):
        samples = equalize(pad_to_blocks(fragment, lanes), TARGET, 2.0, rng)
        window = expected_window(build, samples, TARGET, 0, 0, origin=origin if hit else -1,
                                 sync_block=(origin + 40) // lanes, expect_info=False)
        window["origin"] = origin if hit else -1
        windows.append(window)

    # Join the decisions of both fragments into the codeword
    second, positions = split_positions(split_bit, origins, PSET)
    bits = np.zeros(CW_BITS, np.uint8)
    for part in (0, 1):
        here = second == bool(part)
        if found[part]:
            final = windows[part]["final"]
            assert positions[here].max() < final.size
            bits[here] = final[positions[here]]
    codeword = np.empty(CW_BITS, np.uint8)
    codeword[code.written_to_codeword()] = bits
    info = codeword[:INFO_BITS].reshape(-1, 64).astype(np.uint64)
    values = (info << np.arange(64, dtype=np.uint64)).sum(axis=1, dtype=np.uint64)
    latest = code.codeword_to_written()[:INFO_BITS].reshape(-1, 64).max(axis=1)
    words = [[], []]
    for index, value in enumerate(values):
        part = int(latest[index] >= split_bit)
        if found[part] and (part == 0 or found[0] or latest[index] >= split_bit):
            words[part].append((index, int(value)))
    syndrome = int(all(found) and not code.syndrome(codeword).any())
    last = int(positions[-1]) // lanes if found[1] else -1
    for part, window in enumerate(windows):
        window["words"] = words[part]
        window["syndrome"] = syndrome if part == 1 else 0
        window["row"][2] = window["origin"]
        window["row"][3] = window["syndrome"]
        window["row"][4] = len(words[part])
        window["row"][5] = last if part == 1 else -1
    return windows, code, bits


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("split_bit", [10000, 17664, 20000])
def test_split_sector(tmp_path, build, split_bit):
    """Both fragments of a split sector give one codeword, its info words and one syndrome pulse."""
    windows, code, bits = split_case(build, split_bit)
    assert windows[1]["syndrome"] == 1, "the model sector must be clean"
    codeword = np.empty(CW_BITS, np.uint8)
    codeword[code.written_to_codeword()] = bits
    assert np.array_equal(codeword[:INFO_BITS], code.info)
    print(f"[vit] split {build} at written bit {split_bit}: {len(windows[0]['words'])} and "
          f"{len(windows[1]['words'])} info words", flush=True)
    output = run_windows(tmp_path, build, windows, idle=GATE_LOW, start=SPLIT_WINDOW,
                         split=split_bit)
    assert "[tb] window 1: 0 first hard blocks" in output


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("found", [(False, True), (True, False)])
def test_split_fragment_missed(tmp_path, build, found):
    """A fragment without its mark closes the sector as an abort, and the words of the other stay."""
    windows, _, _ = split_case(build, 10000, found=found)
    print(f"[vit] split {build} with marks found {found}: {len(windows[0]['words'])} and "
          f"{len(windows[1]['words'])} info words", flush=True)
    output = run_windows(tmp_path, build, windows, idle=GATE_LOW, start=SPLIT_WINDOW,
                         split=10000)
    assert "[tb] window 1: 0 first hard blocks" in output


EARLY_LATENCY = {"large": 23, "small": 20}


@pytest.mark.parametrize("build", ["large", "small"])
def test_gate_just_past_mark(tmp_path, build):
    """A first fragment whose gate falls a few blocks after its primary mark still gives its bits,
    because the sync result comes two clocks after the mark's early decisions. A result well
    after the fragment's final decisions gives none."""
    _, lanes = BUILDS[build]
    fragments, _, _ = split_case(build, 1)
    mark_block = (fragments[0]["origin"] - 1) // lanes
    assert fragments[0]["row"][0] - 1 - mark_block <= FRAGMENT_TAIL // lanes + 2
    assert fragments[1]["syndrome"] == 1, "the model split sector must be clean"
    fragments[0]["row"][1] = mark_block + EARLY_LATENCY[build] + 2
    print(f"[vit] {build}: gate {fragments[0]['row'][0] - 1 - mark_block} blocks past the mark, "
          f"sync at block "
          f"{fragments[0]['row'][1]}", flush=True)
    run_windows(tmp_path, build, fragments, idle=GATE_LOW, start=SPLIT_WINDOW, split=1)

    # Expect the words of a fragment without its origin when the result comes too late
    late, _, _ = split_case(build, 1, found=(False, True))
    late[0]["row"][2] = fragments[0]["origin"]
    late[0]["row"][1] = mark_block + EARLY_LATENCY[build] + 2 + 32
    assert late[1]["syndrome"] == 0
    print(f"[vit] {build}: sync at block {late[0]['row'][1]}, after the final decisions",
          flush=True)
    run_windows(tmp_path, build, late, idle=GATE_LOW, start=SPLIT_WINDOW, split=1)


@pytest.mark.parametrize("build", ["large", "small"])
def test_short_streams(tmp_path, build):
    """A gate that falls just after the window opens closes its stream with a non-zero syndrome."""
    rng = np.random.default_rng(43)
    _, lanes = BUILDS[build]
    for blocks in range(1, 2 * 64 // lanes + 2):
        first = expected_window(build, equalize(random_stream(rng, blocks, lanes), TARGET, 0, rng),
                                TARGET, 0, 0, sync_block=blocks // 2)
        second = expected_window(build, equalize(random_stream(rng, 150, lanes), TARGET, 4.0,
                                                 rng), TARGET, 0, 0, sync_block=5)
        print(f"[vit] short stream {build}: {blocks} blocks", flush=True)
        run_windows(tmp_path, build, [first, second], idle=40, start=20, seed=blocks)


def test_engine_gate_sequence_on_rtl():
    """The two windows of the engine's gate-level test on the RTL, so that a netlist failure of
    make gate can be told apart from a wrong expected value."""
    sources = [str(ROOT / name) for name in (
        "rtl/jh_vit_pkg.sv", "rtl/jh_vit_acs.sv", "rtl/jh_vit_best.sv", "rtl/jh_vit_engine.sv",
        "dv/tb/gate/tb_vit_engine_gate.sv")]
    print("[vit] window engine: gate-level windows on the RTL", flush=True)
    output = simrun.run(simrun.build("vit_engine_gate_rtl", "tb_vit_engine_gate", sources))
    assert "[gate] PASS" in output
