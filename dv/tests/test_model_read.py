"""Read model parts against independent readings of the specification."""

import numpy as np
import pytest

import jh_crc
import jh_decoder
import jh_frontend
import jh_pset
import jh_read
import jh_viterbi
import jh_write
import test_tr

TR_CASES = [(0.3, 400e-6, (), ()), (-0.4, -300e-6, (3, 9), ()), (0.1, 0.0, (1, 2, 3), (5,)),
            (0.2, 0.0, (1, 2, 3), (1, 2, 3))]


def timing_pset():
    p = test_tr.PSET
    pset = jh_pset.defaults()
    pset.update(preamble_bits=p["preamble_bits"], search_window=p["search_window"],
                mark_len=p["mark_len"], mark_primary=p["mark_primary"],
                mark_secondary=p["mark_secondary"], mark_tolerance=p["mark_tolerance"],
                secondary_offset=p["secondary_offset"], plant_delay=p["plant_delay"],
                timing_kp_acq=p["kp_acq"], timing_ki_acq=p["ki_acq"],
                timing_kp_track=p["kp_track"], timing_ki_track=p["ki_track"],
                target=list(test_tr.TARGET))
    return pset


def timing_codes(wave, decisions, lanes, clocks, blocks):
    """The model's timing loop driven the way the timing testbench drives the unit."""
    tr = jh_frontend.TimingRecovery(timing_pset(), lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    codes, adc, early, syncs = [], [], {}, []
    phase = before = count = 0
    for n in range(clocks):
        effective = codes[n - 4] if n >= 4 else 0
        phase += ((effective - before + 64) % 128) - 64
        before = effective
        adc.append([test_tr.adc_model(wave, (n * lanes + k) * 128 + phase) for k in range(lanes)])
        eq_valid = 0 <= n - 4 - test_tr.GATE < blocks
        eq = [4 * a for a in adc[n - 4]] if eq_valid else None
        window = early.pop(n, None)
        bits = decisions[window * lanes:(window + 1) * lanes] if window is not None else None
        code, _, active, sync = tr.clock(rd_start=n == test_tr.START, eq_valid=eq_valid, eq=eq,
                                         early_valid=window is not None, early_bits=bits)
        codes.append(code)
        if active:
            early[n + latency] = count
            count += 1
        if sync:
            syncs.append(sync)
    return codes, syncs


@pytest.mark.parametrize("lanes", [8, 4])
@pytest.mark.parametrize("offset,frequency,flips_primary,flips_secondary", TR_CASES)
def test_timing_loop_matches_the_timing_testbench_model(lanes, offset, frequency, flips_primary,
                                                        flips_secondary):
    bits = test_tr.written_stream(lanes, 3)
    wave = test_tr.waveform(bits, offset, frequency, 0.01, 3)
    shift = lanes.bit_length() - 1
    window_block = (test_tr.PSET["preamble_bits"] - test_tr.PSET["search_window"] // 2) >> shift
    decisions = list(bits[(test_tr.GATE + window_block) * lanes:])
    primary = test_tr.PSET["preamble_bits"] - window_block * lanes
    secondary = primary + test_tr.PSET["mark_len"] + test_tr.PSET["secondary_offset"]
    for j in flips_primary:
        decisions[primary + j] ^= 1
    for j in flips_secondary:
        decisions[secondary + j] ^= 1
    blocks = (len(bits) - test_tr.GATE * lanes) // lanes - 8
    clocks = test_tr.GATE + blocks + 64
    want = test_tr.tr_model(wave, decisions, lanes, clocks, blocks)
    # The unit test's model may return more than the codes
    if isinstance(want, tuple):
        want = want[0]
    codes, syncs = timing_codes(wave, decisions, lanes, clocks, blocks)
    differ = [n for n in range(clocks) if codes[n] != want[n]]
    print(f"[read-model] timing loop, {lanes} lanes: {len(differ)} of {clocks} codes differ, "
          f"sync {syncs}")
    assert not differ
    assert len(syncs) == 1


@pytest.mark.parametrize("lanes", [8, 4])
def test_incremental_early_detector_matches_whole_stream_windows(lanes):
    rng = np.random.default_rng(lanes)
    bits = rng.integers(0, 2, 4000)
    x = 2 * bits - 1
    y = np.clip(np.round(np.convolve(x, [16, 32, 16, 0, 0])[:x.size]
                         + rng.normal(0, 12.0, x.size)), -128, 127).astype(np.int64)
    pset = jh_pset.defaults()
    detector = jh_read.EarlyDetector(pset, lanes)
    out = []
    pushed = 0
    for window in range(y.size // lanes):
        # Push blocks only as far as the window needs, then the rest at the end
        while pushed < y.size // lanes and (pushed - window) < 2 + 16 // lanes:
            detector.push(y[pushed * lanes:(pushed + 1) * lanes])
            pushed += 1
        if pushed == y.size // lanes:
            detector.end()
        out.extend(detector.bits(window))
    metric, corr = jh_viterbi.metric_inputs(np.concatenate([y, np.zeros(120, dtype=np.int64)]),
                                            [16, 32, 16, 0, 0], 0, 0)
    want = jh_viterbi._decide(metric, corr, y.size, lanes, jh_read.EARLY_WARMUP,
                              jh_read.EARLY_TAIL)
    print(f"[read-model] early detector, {lanes} lanes: {int((np.array(out) != bits).sum())} "
          f"errors on {bits.size} bits")
    assert np.array_equal(np.array(out), want)


class FixedLoop:
    """Pass results given in advance, for the scheduler rules alone."""

    def __init__(self, converge_at=None, stall_from=None):
        self.converge_at = converge_at
        self.stall_from = stall_from
        self.checkpoints = []

    def upto(self, count):
        while len(self.checkpoints) < count:
            n = len(self.checkpoints) + 1
            converged = self.converge_at is not None and n >= self.converge_at
            syndrome = np.zeros(1536, dtype=np.uint8)
            if not converged:
                same = self.stall_from is not None and n >= self.stall_from
                syndrome[(7 if same else n) % 1536] = 1
            self.checkpoints.append({"converged": converged, "unsatisfied": int(syndrome.sum()),
                                     "syndrome": syndrome})
        return self.checkpoints[count - 1]


def sector(tag, start, arrival, loop=None, clean=False, missed=False, max_iterations=12):
    pset = jh_pset.defaults()
    pset["max_iterations"] = max_iterations
    return {"tag": tag, "start": start, "arrival": arrival, "pset": pset, "extended": 0,
            "sync_missed": missed, "clean": clean, "loop": loop, "secondary": False}


def schedule(sectors, lanes=8):
    scheduler = jh_read.Scheduler(sectors, lanes)
    scheduler.run(lambda s: {"roots": 0})
    return scheduler


def test_single_sector_alternates_padded_passes():
    one = sector(0, 100, 4600, FixedLoop(converge_at=3))
    schedule([one])
    starts = [(kind, start) for kind, start, _ in one["phases"]]
    print(f"[read-model] single sector phases {starts}")
    assert [k for k, _ in starts] == ["siso", "dec"] * 3
    assert starts[0][1] == 4602
    gaps = [b[1] - a[1] for a, b in zip(starts, starts[1:])]
    # SISO_CLOCKS = 1,150 and DEC_CLOCKS = 660, each with the open and start cycles
    assert gaps == [1152, 662] * 2 + [1152]
    assert (one["exit_reason"], one["iterations"], one["budget_hit"]) == (1, 3, 0)


def test_pair_ping_pongs_and_budget_stops():
    older = sector(0, 100, 4600, FixedLoop())
    younger = sector(1, 4700, 9200, FixedLoop(converge_at=2))
    schedule([older, younger])
    assert (older["exit_reason"], older["iterations"], older["budget_hit"]) == (3, 12, 1)
    assert (younger["exit_reason"], younger["iterations"]) == (1, 2)

    # The younger sector joins at the first open cycle after its arrival
    opens = [start - 1 for _, start, _ in older["phases"]]
    first = younger["phases"][0][1] - 1
    assert first == min(o for o in opens if o > 9200)
    assert any(abs(a[1] - b[1]) == 0 for a in older["phases"] for b in younger["phases"])


def test_stall_rule_exits_with_stalled():
    one = sector(0, 100, 4600, FixedLoop(stall_from=2))
    schedule([one])
    # Sets of passes 2, 3, 4 and 5 are equal, so pass 5 stalls at the reset value of 3
    assert (one["exit_reason"], one["iterations"], one["budget_hit"]) == (2, 5, 0)


def test_clean_and_missed_sectors_skip_the_loop():
    clean = sector(0, 100, 4600, clean=True)
    missed = sector(1, 4700, 9200, missed=True)
    schedule([clean, missed])
    assert clean["stored"] and clean["iterations"] == 0 and clean["complete"] == 4600
    assert not missed["stored"] and missed["code"] == jh_read.SC_SYNC_MISSED


def test_full_rate_without_convergence_forces_stops_and_never_overruns():
    full = jh_read.GATE_CLOCKS[8]
    sectors = [sector(k, 100 + k * full, 100 + k * full + 4500, FixedLoop()) for k in range(12)]
    schedule(sectors)
    codes = [s["code"] for s in sectors]
    forced = [s["tag"] for s in sectors if s.get("forced_stop")]
    print(f"[read-model] full rate, no convergence: iterations "
          f"{[s['iterations'] for s in sectors]}, forced stops {forced}")
    assert jh_read.SC_OVERRUN not in codes
    assert forced
    for s in sectors:
        assert s["iterations"] <= s["budget"]
        if s.get("forced_stop"):
            assert s["exit_reason"] == 3 and s["budget_hit"] == 0


def test_crc_cause_tells_an_lba_mismatch_from_data_errors():
    data = bytes(range(256)) * 16
    lba = 0x0000_1234_5678
    stored = jh_crc.crc32(data, lba)
    assert jh_read.crc_cause(data, lba ^ 0x0042, stored) == jh_read.CAUSE_LBA
    assert jh_read.crc_cause(data, lba ^ 0x1_0000, stored) == jh_read.CAUSE_CRC
    broken = bytes([data[0] ^ 1]) + data[1:]
    assert jh_read.crc_cause(broken, lba, stored) == jh_read.CAUSE_CRC


def test_erasures_rescue_a_stopped_sector_and_fall_back_to_errors_only():
    pset = dict(jh_pset.defaults(), erase_cap=38)
    data = bytes((7 * i) & 0xFF for i in range(4096))
    lba = 0x77
    info = jh_write.encode_sector(data, lba, pset)["info"].copy()
    parity = jh_write.effective_parity(pset["rs_parity"])
    flags = np.zeros(2747 + parity, dtype=bool)

    # 30 broken symbols: beyond errors-only (t = 20), inside 2e + f with 30 flagged
    broken = list(range(100, 2800, 90))[:30]
    for m in broken:
        info[12 * m] ^= 1
        flags[m] = True
    stopped = jh_read.rs_finish(info, lba, pset, flags, jh_read.EXIT_STOPPED)
    converged = jh_read.rs_finish(info, lba, pset, flags, jh_read.EXIT_CONVERGED)
    print(f"[read-model] erasures: stopped {stopped['code']} {stopped['rs_errors']} "
          f"{stopped['rs_erasures']}, converged {converged['code']}")
    assert (stopped["code"], stopped["rs_errors"], stopped["rs_erasures"]) == (0, 0, 30)
    assert stopped["data"] == data

    # The reset cap of 24 takes no map of 30 flags, so RS decodes errors-only and fails
    capped = jh_read.rs_finish(info, lba, jh_pset.defaults(), flags, jh_read.EXIT_STOPPED)
    assert (capped["code"], capped["rs_erasures"]) == (jh_read.SC_FAILED, 0)
    assert (converged["code"], converged["cause"]) == (jh_read.SC_FAILED, jh_read.CAUSE_RS)

    # A wrong map fails (2e + f = 42), and the errors-only retry corrects the 16 errors
    info = jh_write.encode_sector(data, lba, pset)["info"].copy()
    for m in range(10, 170, 10):
        info[12 * m + 3] ^= 1
    wrong = np.zeros_like(flags)
    wrong[500:510] = True
    retry = jh_read.rs_finish(info, lba, pset, wrong, jh_read.EXIT_STALLED)
    assert (retry["code"], retry["rs_errors"], retry["rs_erasures"]) == (0, 16, 0)


def test_status_packing_round_trip():
    rng = np.random.default_rng(5)
    status = {name: int(rng.integers(0, 1 << width)) for name, width in jh_read.STATUS_FIELDS}
    assert jh_read.unpack_status(jh_read.pack_status(status)) == status

    # The lock flag leads, and every older field keeps its bit position
    packed = jh_read.pack_status(status)
    assert jh_read.STATUS_BITS == 101
    assert packed >> 100 == status["timing_lost"]
    assert (packed >> 92) & 0xFF == status["tag"]
    assert packed & 0x7FF == status["unsatisfied"]
    assert jh_decoder.STALL_COUNT_MAX == 15
