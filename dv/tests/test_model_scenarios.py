"""Corner-case scenarios of the read model, checked against their own intent"""

import functools

import numpy as np
import pytest

import jh_frontend
import jh_ldpc_code
import jh_model
import jh_pset
import jh_read
import jh_scenarios
import jh_scoreboard
import jh_write
import simrun

EXIT_STOPPED = 3

# Parity checks of the main code, half of which fail on random decisions
CHECKS = 1536

# Waveform points that the top-level testbench holds
WAVE_POINTS = 1 << 25


# Stimuli chosen on the timing loop before its frequency fraction and tracking phase step, whose
# outcome has moved with the present loop
BURST_LARGE = ("the heavy sector of bursty needs 7 passes in the large build, where its flips "
               "were chosen for 12")
BURST_SMALL = ("the heavy sector of bursty needs 14 passes in the small build, where its flips "
               "were chosen for 12")
COMBINE_HOLD = ("a read of the combine scenario that its noise was chosen to fail and hold is not "
                "held")
LOCK_NEXT = ("the read after the lost read of lock_loss decodes but not on its first pass, where "
             "its noise was chosen for a clean read")
SPLIT_HOLD = ("the split reads 2 to 4 of split_combine are held 1, 0, 1 in the large build, where "
              "the stimulus was chosen for 1, 1, 0")

@functools.cache
def case(name, lanes):
    """The model's expected results of a scenario, as the top-level test writes them."""
    folder = simrun.BUILD / "scenarios" / f"{name}_{lanes}"
    print(f"[scenario] {name}, {lanes} lanes, in {folder}", flush=True)
    built = jh_model.build_case(folder, lanes, name, seed=1)
    assert built["wave"].size <= WAVE_POINTS, f"{name} does not fit the testbench waveform"
    return built


def statuses(result_case):
    return [read["result"]["status"] for read in result_case["reads"]]


def report(result_case):
    for read in result_case["reads"]:
        status = read["result"]["status"]
        print(f"[scenario] tag {status['tag']}: code {status['code']} exit {status['exit_reason']} "
              f"iterations {status['iterations']} secondary {status['secondary_sync']} asperity "
              f"{status['asperity']} rs_errors {status['rs_errors']}", flush=True)


def decoded(read):
    return read["result"]["status"]["code"] == jh_read.SC_OK and \
        read["result"]["data"] == read["written"]


def test_gate_length_rule():
    pset = jh_pset.defaults()

    # Whole sector with the reset framing: 320 + 16 + 35,328 + 16 bits
    assert jh_read.gate_clocks_needed(pset, 8) == 4460
    assert jh_read.gate_clocks_needed(pset, 4) == 8920

    # Second fragment from bit 10,000 holds the secondary mark, from bit 20,000 it does not
    assert jh_read.gate_clocks_needed(pset, 8, 10000, second_fragment=True) == -(-25424 // 8)
    assert jh_read.gate_clocks_needed(pset, 8, 20000, second_fragment=True) == -(-15408 // 8)


@pytest.mark.parametrize("lanes", [8, 4])
def test_gate_limit_moves_with_placement(lanes):
    pset = jh_pset.defaults()
    nominal = jh_read.gate_clocks_needed(pset, lanes)

    # Last codeword bit where a nominal sync result places it, then half a window late
    window = jh_read.window_block(pset, lanes) * lanes
    mark_len = int(pset["mark_len"])
    last = int(pset["preamble_bits"]) - window + 2 * mark_len + jh_write.CW_BITS - 1
    late = int(pset["search_window"]) // 2
    assert jh_read.gate_clocks_placed(pset, lanes, last) == nominal
    assert jh_read.gate_clocks_placed(pset, lanes, last + late) == nominal + late // lanes


@pytest.mark.parametrize("lanes", [8, 4])
def test_late_gate(lanes):
    result = case("late_gate", lanes)
    report(result)
    reads = result["reads"]
    pset = reads[1]["pset"]
    late = jh_scenarios.late_bits(pset)
    detections = [read["result"]["sector"]["detection"] for read in reads]
    origins = [detection.origin for detection in detections]
    limits = [jh_read.gate_clocks_placed(pset, lanes, detection.positions[-1])
              for detection in detections]
    print(f"[scenario] data {late} bits late, origins {origins}, gates "
          f"{[read['gate'] for read in reads]}, limits {limits}")
    assert origins[1] == origins[2] == origins[0] + late
    assert jh_read.gate_clocks_needed(pset, lanes) < reads[1]["gate"] < limits[1]
    assert reads[2]["gate"] == limits[2]
    aborted = reads[1]["result"]["status"]
    assert aborted["code"] == jh_read.SC_ABORTED
    assert reads[1]["result"]["data"] == bytes(jh_write.DATA_BYTES)
    assert all(decoded(reads[k]) for k in (0, 2, 3))


def test_pad_parity():
    result = case("pad_parity", 8)
    report(result)
    reads = result["reads"]
    parities = [int(read["pset"]["rs_parity"]) for read in reads]
    iterated = [read["result"]["status"]["iterations"] for read in reads]
    print(f"[scenario] rs_parity {parities}, iterations {iterated}")
    assert sorted(set(parities)) == [16, 64]
    assert all(count > 0 for count in iterated), "a clean sector never reaches the decoder"


def test_read_abort():
    result = case("read_abort", 8)
    report(result)
    reads = result["reads"]
    aborted = reads[1]["result"]
    assert aborted["status"]["code"] == jh_read.SC_ABORTED
    assert aborted["status"]["iterations"] == 0 and aborted["status"]["exit_reason"] == 0
    assert aborted["data"] == bytes(jh_write.DATA_BYTES)
    assert reads[3]["result"]["status"]["code"] == jh_read.SC_SYNC_MISSED
    assert all(decoded(reads[k]) for k in (0, 2, 4))


def test_write_abort():
    settings = jh_model.scenario("write_abort", 8)
    writes = jh_model.write_scenario(8, np.random.default_rng(1), jh_model.scenario_psets())
    jh_scenarios.shape_writes(settings, writes, 8)
    index, _ = settings["abort_write"]
    write = writes[index]
    nrz = write["encoded"]["nrz"]
    print(f"[scenario] write {index}: gate {write['gates'][0]} clocks for {nrz.size} frame bits")
    assert write["code"] == jh_scenarios.SC_ABORTED
    assert write["gates"][0] * 8 < nrz.size
    assert np.array_equal(write["frags"][0], nrz[:write["gates"][0] * 8])


def test_secondary_sync():
    result = case("secondary", 8)
    report(result)
    for index, read in enumerate(result["reads"]):
        status = read["result"]["status"]
        damaged = index in (1, 2, 3)
        assert status["secondary_sync"] == int(damaged)
        assert decoded(read)
        if damaged:
            assert status["exit_reason"] == 1 and status["iterations"] >= 1


@pytest.mark.parametrize("lanes", [
    pytest.param(8, marks=pytest.mark.xfail(strict=True, reason=BURST_LARGE)),
    pytest.param(4, marks=pytest.mark.xfail(strict=True, reason=BURST_SMALL))])
def test_bursty_load(lanes):
    result = case("bursty", lanes)
    report(result)
    needs = [jh_scenarios.needed_iterations(read["result"]) for read in result["reads"]]
    print(f"[scenario] needed iterations {needs}, intended {jh_scenarios.BURST_NEEDS[lanes]}")
    assert needs == jh_scenarios.BURST_NEEDS[lanes]
    assert jh_scenarios.load_condition(needs)
    assert max(needs) == 12

    # Throughput target: nothing overruns or stops short, and each sector leaves once in order
    for status, need in zip(statuses(result), needs):
        assert status["code"] == jh_read.SC_OK
        assert status["iterations"] == need
        assert status["exit_reason"] != EXIT_STOPPED
    assert [s["tag"] for s in statuses(result)] == list(range(len(needs)))
    assert all(decoded(read) for read in result["reads"])


@pytest.mark.parametrize("triple", jh_scenarios.STREAM_TRIPLES, ids=str)
def test_edge_streams(triple):
    """Edge streams hold every window away from the heavy sector at 10 and meet the load rule."""
    for chunk in range(20):
        rng = np.random.default_rng(chunk)
        pattern = triple or jh_scenarios.edge_triple(rng)
        for sectors in (jh_scenarios.STREAM_SECTORS, 200):
            needs, heavy = jh_scenarios.edge_needs(pattern, sectors, rng)
            mean, largest, beside = jh_scenarios.window_loads(needs)
            print(f"[scenario] triple {pattern}, {sectors} sectors: heavy at {heavy}, window load "
                  f"mean {mean:.2f}, largest {largest:.2f}, {beside:.2f} beside the heavy sector")
            assert jh_scenarios.load_condition(needs), needs
            assert heavy and all(needs[k] == 12 for k in heavy)
            assert all(later - earlier >= 32 for earlier, later in zip(heavy, heavy[1:]))
            for start in range(sectors - 2):
                if not set(heavy) & {start, start + 1, start + 2}:
                    assert sum(needs[start:start + 3]) == jh_scenarios.STREAM_WINDOW
            assert mean >= jh_scenarios.STREAM_MEAN_LOAD and largest == 10 / 3


def test_load_condition_refuses():
    """The rule checker refuses a window over 10.5, a heavy sector with a heavy pair beside it,
    and two heavy sectors closer than 32."""
    base = [4, 3, 3] * 12
    assert jh_scenarios.load_condition(base)
    assert not jh_scenarios.load_condition(base[:3] + [4, 4, 4] + base[6:])
    heavy = list(base)
    heavy[3] = 12
    assert jh_scenarios.load_condition(heavy)
    near = list(heavy)
    near[4] = 4
    assert not jh_scenarios.load_condition(near)
    twice = list(heavy)
    twice[30] = 12
    assert not jh_scenarios.load_condition(twice)


@pytest.mark.parametrize("lanes", [8, 4])
def test_slot_fill(lanes):
    result = case("slot_fill", lanes)
    report(result)
    reads = result["reads"]
    oldest = reads[0]["result"]["sector"]
    status = reads[0]["result"]["status"]
    assert status["exit_reason"] == EXIT_STOPPED and status["budget_hit"] == 1
    assert status["iterations"] == 12

    # The gate of the second-last read takes the last free slot just before the twelfth pass ends
    _, _, close = [phase for phase in oldest["phases"] if phase[0] == "dec"][-1]
    scheduler = result["scheduler"]
    filler = reads[-2]["result"]["sector"]
    print(f"[scenario] last pass ends at {close}, filling gate at {filler['start']}, "
          f"slots free before it ends {len(scheduler.slots.free(close))}")
    assert 0 < close - filler["start"] < jh_read.TIMING_MARGIN
    assert len(scheduler.slots.free(close)) == 0
    assert reads[-1]["result"]["status"]["code"] != jh_read.SC_OVERRUN
    assert all(s["code"] != jh_read.SC_OVERRUN for s in statuses(result))


def test_asperity():
    result = case("asperity", 8)
    report(result)
    flagged = [s["asperity"] for s in statuses(result)]
    assert flagged == [0, 1, 1, 1, 0]
    assert decoded(result["reads"][1])
    assert all(decoded(result["reads"][k]) for k in (0, 4))


# Marks that each split read finds in its two fragments, and whether it runs the loop
SPLIT_KINDS = [("primary", "primary"), ("primary", "primary"), ("primary", "secondary"),
               ("secondary", "primary"), ("primary", "secondary"), ("primary", "missed"),
               ("missed", "primary"), ("missed", "missed"), ("primary", "primary")]
SPLIT_LOOPS = [False] + [True] * 6 + [False, True]


@pytest.mark.parametrize("lanes", [8, 4])
def test_split_sectors(lanes):
    """Split reads at several split bits, through their secondary marks or with missing marks."""
    result = case("split", lanes)
    report(result)
    pset = jh_pset.defaults()
    offset = int(pset["secondary_offset"])
    reads = result["reads"]
    splits = [read for read in reads if read.get("split")]
    bits = [read["split"] for read in splits]
    print(f"[scenario] split bits {bits}", flush=True)

    # Split bits on both sides of the secondary mark, and one inside its search region
    assert any(bit <= offset for bit in bits) and any(bit > offset for bit in bits)
    assert any(0 < abs(bit - offset) <= int(pset["search_window"]) // 2 for bit in bits)
    assert len(splits) == len(SPLIT_KINDS)
    for read, kinds, loop in zip(splits, SPLIT_KINDS, SPLIT_LOOPS):
        sector = read["result"]["sector"]
        status = read["result"]["status"]
        found = tuple(part.kind for part in sector["detection"].parts)
        print(f"[scenario] tag {read['tag']}: split at {read['split']}, marks {found}, loop "
              f"{sector['loop'] is not None}", flush=True)
        assert found == kinds, f"tag {read['tag']}"
        assert (sector["loop"] is not None) == loop, f"tag {read['tag']}"
        assert status["secondary_sync"] == int("secondary" in kinds)

        # Only a sector with no mark in either fragment is sync missed, with zero data
        if kinds == ("missed", "missed"):
            assert status["code"] == jh_read.SC_SYNC_MISSED
            assert status["iterations"] == 0
            assert read["result"]["data"] == bytes(jh_write.DATA_BYTES)
            continue
        assert decoded(read), f"tag {read['tag']} not decoded"
        assert status["iterations"] >= int(loop)
        assert sector["clean"] == (not loop)
    assert all(decoded(read) for read in reads if not read.get("split"))


@pytest.mark.xfail(strict=True, reason=COMBINE_HOLD)
def test_combining():
    result = case("combine", 8)
    report(result)
    reads = result["reads"]
    assert decoded(reads[0]) and decoded(reads[-1])
    index = 1
    recovered = []
    for lba, noise in jh_scenarios.COMBINE_GROUPS:
        group = reads[index:index + len(noise)]
        index += len(noise)

        # Walk the group: a failed read holds its slot, and each later read merges into it
        held = False
        combined = 0
        for read in group:
            status = read["result"]["status"]
            assert read["lba"] == lba and read["written"] == group[0]["written"]

            # A read with no mark has no origin to merge by, and leaves the held slot alone
            if status["code"] == jh_read.SC_SYNC_MISSED:
                assert status["reads"] == 0 and read["result"]["held"] == 0
                continue
            assert status["reads"] == (combined if held else 0)
            failed = status["code"] != jh_read.SC_OK
            holds = status["code"] == jh_read.SC_FAILED and status["reads"] < jh_read.READS_MAX
            assert read["result"]["held"] == int(holds)
            if not failed:
                assert decoded(read)
                recovered.append(status["reads"] + 1)
            combined = status["reads"] + 1
            held = holds
    print(f"[scenario] sectors recovered from {recovered} reads")
    assert recovered == jh_scenarios.COMBINE_RECOVERED


def test_combining_releases_on_the_fourth_read():
    """Four noisy reads of one sector with a budget of 2: the slot is held, merged and let go."""
    lanes = 8
    pset = jh_model.tuned_pset()
    pset["max_iterations"] = 2

    # Keep the erasure map well under 2t - 2, so that a failed read fails RS instead of passing it
    # with a wrong codeword, which would free the slot
    pset["erase_cap"] = 20
    rng = np.random.default_rng(5)
    data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
    lba = 0x890

    # Flip written bits, so that combining four reads cannot recover the sector either
    written = jh_write.encode_sector(data, lba, pset)["written"].copy()
    written[rng.permutation(jh_write.CW_BITS)[:900]] ^= 1
    nrz = jh_write.frame(written, pset)
    spacing = 2 * jh_model.gate_period(lanes)

    # Read at 16 dB, where no read loses lock, because a read that lost lock is never held
    reads = []
    for index in range(4):
        rise = jh_model.READ_FIRST_GATE + index * spacing
        reads.append({"tag": index, "lba": lba, "pset": pset, "pset_id": 2, "rise": rise,
                      "gate": -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS, "written": data,
                      "snr_db": 16.0, "combine": 1})
    total_bits = (reads[-1]["rise"] + reads[-1]["gate"] + 300) * lanes
    segments = [(read["rise"] * lanes, nrz) for read in reads]
    wave = jh_model.read_waveform(reads, segments, total_bits, lanes, seed=3)
    _, results, _ = jh_read.model_reads(wave, reads, lanes)
    for result in results:
        status = result["status"]
        print(f"[scenario] tag {status['tag']}: code {status['code']} reads {status['reads']} "
              f"held {result['held']} unsatisfied {status['unsatisfied']}", flush=True)

    # Every read fails at this noise, so each merges into the held slot until the fourth
    assert [r["status"]["code"] for r in results] == [jh_read.SC_FAILED] * 4
    assert [r["status"]["reads"] for r in results] == [0, 1, 2, 3]
    assert [r["held"] for r in results] == [1, 1, 1, 0]


def sector_frame(written, pset):
    """Frame of a whole sector from the written bits, marks included, and its data positions.

    Marks and pad bits are known to the SISO, and the 1T pad pattern gives next to no signal, so
    only the other codeword bits are data positions.
    """
    length = int(pset["mark_len"])
    offset = int(pset["secondary_offset"])
    frame = np.concatenate([jh_write.mark_bits(pset["mark_primary"], length), written[:offset],
                            jh_write.mark_bits(pset["mark_secondary"], length), written[offset:]])
    codeword = jh_ldpc_code.tables().written_to_codeword
    pad = codeword >= 12 * (2747 + jh_read.effective_parity(pset))
    pad &= codeword < jh_write.INFO_BITS
    data = np.concatenate([np.zeros(length, dtype=bool), ~pad[:offset],
                           np.zeros(length, dtype=bool), ~pad[offset:]])
    return frame, data


# A noise-free read leaves a few Viterbi errors beside the weak 1T pad runs, while a frame that
# is off by one bit differs on about half of its data bits
PLACEMENT_ERRORS = 16


@pytest.mark.parametrize("lanes", [8, 4])
def test_split_placement(lanes):
    """Slot frame of every split read against the sector frame, fragment by fragment."""
    result = case("split", lanes)
    report(result)
    for read in result["reads"]:
        if not read.get("split"):
            continue
        detection = read["result"]["sector"]["detection"]
        pset = read["pset"]
        written = jh_write.encode_sector(read["written"], read["lba"], pset)["written"]
        want, data = sector_frame(written, pset)
        q = np.arange(want.size)
        _, count, hard, _ = detection.frame_sources(q)

        # The second fragment starts at written bit split_bit, after the secondary mark if it holds it
        split = read["split"]
        boundary = int(pset["mark_len"]) + split
        if int(pset["secondary_offset"]) < split:
            boundary += int(pset["mark_len"])
        kinds = [part.kind for part in detection.parts]
        print(f"[scenario] tag {read['tag']}: split at {split}, frame boundary {boundary}, "
              f"marks {kinds}", flush=True)
        for part, span in zip(detection.parts, (q < boundary, q >= boundary)):
            if part.kind == "missed":
                assert not count[span].any() and not hard[span].any()
            else:
                assert count[span].all()
                bad = np.flatnonzero(span & data & (hard != want))
                print(f"[scenario] tag {read['tag']}: {bad.size} of {int((span & data).sum())} "
                      f"data bits differ from the written frame", flush=True)
                assert bad.size <= PLACEMENT_ERRORS, f"tag {read['tag']}: first at {bad[:4]}"


@pytest.mark.parametrize("lanes", [8, 4])
def test_short_gate(lanes):
    result = case("short_gate", lanes)
    report(result)
    reads = result["reads"]
    short = reads[1]["result"]
    blocks = len(short["sector"]["front"].blocks)
    print(f"[scenario] short gate of {reads[1]['gate']} clocks gives {blocks} blocks", flush=True)
    assert not short["sector"]["front"].blocks
    assert short["status"]["code"] == jh_read.SC_SYNC_MISSED
    assert short["data"] == bytes(jh_write.DATA_BYTES)
    assert short["sector"]["detection"].final.size == 0
    assert decoded(reads[0]) and decoded(reads[2])


def test_mark_edges():
    """Errors beside both marks need the loop, and every sector is recovered."""
    result = case("mark_edges", 8)
    report(result)
    flipped = jh_scenarios.mark_edge_bits(jh_pset.defaults())
    print(f"[scenario] written bits flipped: {flipped}", flush=True)
    reads = result["reads"]
    assert all(decoded(read) for read in reads)
    assert all(read["result"]["status"]["iterations"] >= 1 for read in reads[:2])
    assert reads[0]["result"]["status"]["exit_reason"] == 1


@pytest.mark.xfail(strict=True, reason=LOCK_NEXT)
def test_lock_loss():
    result = case("lock_loss", 8)
    report(result)
    reads = result["reads"]
    for read in reads:
        detection = read["result"]["sector"]["detection"]
        print(f"[scenario] tag {read['tag']} snr {read['snr_db']}: sync {detection.kind} origin "
              f"{detection.origin}, clean {detection.clean}, unsatisfied {detection.unsatisfied}")
    lost = reads[1]["result"]["sector"]["detection"]
    assert lost.unsatisfied is None or 2 * lost.unsatisfied > CHECKS, "the loop kept its lock"
    assert not decoded(reads[1])
    assert all(decoded(reads[k]) for k in (0, 2, 3))
    assert reads[2]["result"]["sector"]["detection"].clean

    # Check that the clean read sees exactly what it would see with no read before it
    _, fronts = jh_read.run_front(result["wave"], [reads[2]], 8)
    alone = fronts[0]
    after = reads[2]["result"]["sector"]["front"]
    print(f"[scenario] clean read: {len(after.blocks)} window blocks after the lost read, "
          f"{len(alone.blocks)} alone")
    assert alone.blocks == after.blocks and alone.eq == after.eq


# The lock monitor is part of the timing loop's model, and without it no read is flagged
LOCK_MONITOR = hasattr(jh_frontend.TimingRecovery(jh_pset.defaults(), 8), "timing_lost")


def column(result_case, name):
    return [read["result"]["status"][name] for read in result_case["reads"]]


@pytest.mark.xfail(not LOCK_MONITOR, strict=True,
                   reason="the timing loop model has no lock monitor, so no read loses lock")
@pytest.mark.parametrize("lanes", [8, 4])
def test_lock_retry(lanes):
    result = case("lock_retry", lanes)
    report(result)
    reads = result["reads"]
    print(f"[scenario] timing_lost {column(result, 'timing_lost')}, reads "
          f"{column(result, 'reads')}, held {[r['result']['held'] for r in reads]}", flush=True)
    assert column(result, "timing_lost") == [1, 0, 0, 1, 0, 1, 0]

    # A failed first read that lost lock is not held, and its retry is decoded alone
    assert column(result, "code")[0] == jh_read.SC_FAILED
    assert reads[0]["result"]["held"] == 0
    assert decoded(reads[1]) and reads[1]["result"]["status"]["reads"] == 0

    # An aborted merged retry that lost lock releases the slot, so the next failed read holds
    assert column(result, "code")[2] == jh_read.SC_FAILED and reads[2]["result"]["held"] == 1
    assert column(result, "code")[3] == jh_read.SC_ABORTED
    assert reads[3]["result"]["status"]["reads"] == 0 and reads[3]["result"]["held"] == 0
    assert column(result, "code")[4] == jh_read.SC_FAILED and reads[4]["result"]["held"] == 1
    assert reads[4]["result"]["status"]["reads"] == 0

    # A merged retry that lost lock releases the slot, so the clean retry after it is alone
    assert reads[5]["result"]["status"]["reads"] == 0 and reads[5]["result"]["held"] == 0
    assert decoded(reads[6]) and reads[6]["result"]["status"]["reads"] == 0
    assert result["scheduler"].held is None

    # Each flagged record counts once and raises EV_TIMING_LOST
    counts, events = jh_scoreboard.predict_case(result)
    assert counts["STAT_TIMING_LOST"] == 3
    assert events >> jh_scoreboard.EV_TIMING_LOST & 1


@pytest.mark.parametrize("lanes", [
    pytest.param(8, marks=pytest.mark.xfail(strict=True, reason=SPLIT_HOLD)), 4])
def test_split_combine(lanes):
    result = case("split_combine", lanes)
    report(result)
    reads = result["reads"]
    kinds = [[part.kind for part in read["result"]["sector"]["detection"].parts]
             if read.get("split") else None for read in reads]
    print(f"[scenario] marks {kinds}, reads {column(result, 'reads')}, held "
          f"{[r['result']['held'] for r in reads]}", flush=True)

    # A failed split read whose second fragment found no mark is not held
    assert kinds[0] == ["primary", "missed"]
    assert column(result, "code")[0] == jh_read.SC_FAILED and reads[0]["result"]["held"] == 0
    assert decoded(reads[1]) and reads[1]["result"]["status"]["reads"] == 0

    # A failed split read is held, and each split retry merges into it by fragment
    assert column(result, "code")[2:4] == [jh_read.SC_FAILED] * 2
    assert [r["result"]["held"] for r in reads[2:5]] == [1, 1, 0]
    assert column(result, "reads")[2:5] == [0, 1, 2]
    assert kinds[4] == ["primary", "secondary"]
    for index, count in ((3, 2), (4, 3)):
        loop = reads[index]["result"]["sector"]["loop"]
        per_bit = loop.count[loop.codeword_frame]
        print(f"[scenario] read {index}: read counts {sorted(set(per_bit.tolist()))} over the "
              f"codeword", flush=True)
        assert (per_bit == count).all()

    # The sector is recovered, and nothing is held after it
    assert decoded(reads[4]) and decoded(reads[5])
    assert result["scheduler"].held is None
    assert column(result, "timing_lost") == [0] * len(reads)


@functools.cache
def range_case(lanes):
    """The lock_range case. The testbench streams its waveform, so it is not held to WAVE_POINTS."""
    folder = simrun.BUILD / "scenarios" / f"lock_range_{lanes}"
    print(f"[scenario] lock_range, {lanes} lanes, in {folder}", flush=True)
    return jh_model.build_case(folder, lanes, "lock_range", seed=1)


@pytest.mark.parametrize("lanes", [8, 4])
def test_lock_range(lanes):
    """Every read past the frequency range that fails is judged out of lock and never held."""
    result = range_case(lanes)
    report(result)
    reads = result["reads"]
    offsets = jh_scenarios.RANGE_PPM[lanes]
    for index, read in enumerate(reads):
        sector = read["result"]["sector"]
        status = read["result"]["status"]
        judged = "never" if sector["lost_clock"] is None else \
            f"{sector['lost_clock'] - read['rise']} clocks after the rise"
        print(f"[scenario] read {index}: {read['ppm']:+.0f} ppm, LBA 0x{read['lba']:x}, code "
              f"{status['code']}, timing_lost {status['timing_lost']} (judged {judged}), held "
              f"{read['result']['held']}, reads {status['reads']}", flush=True)

    # Check the stimulus: the set, a sector for each offset, the retries and the spacing
    pset = dict(jh_pset.defaults(), target=list(jh_scenarios.EXACT_TARGET), max_iterations=2,
                stall_iterations=0)
    assert jh_scenarios.EXACT_TARGET == [12, 40, 12, 0, 0]
    assert all(read["pset"] == pset for read in reads)
    assert [read["ppm"] for read in reads] == offsets + [0.0] * len(jh_scenarios.RANGE_RETRIES)
    assert len({read["lba"] for read in reads[:len(offsets)]}) == len(offsets)
    for read, again in zip(reads[len(offsets):], jh_scenarios.RANGE_RETRIES):
        origin = reads[again % len(offsets)]
        assert read["lba"] == origin["lba"] and read["written"] == origin["written"]
    assert all(read["combine"] == 1 and read["snr_db"] is None for read in reads)
    period = jh_model.gate_period(lanes)
    for earlier, later in zip(reads, reads[1:]):
        assert later["rise"] - earlier["rise"] - earlier["gate"] >= 2.5 * period
        assert jh_scenarios.zone_hold_end(earlier["result"]["sector"]) < later["rise"]
    assert not any(read["result"]["sector"]["notes"] for read in reads)

    # Check the lock rule on the model's own results
    outcomes = jh_scenarios.range_model_outcomes(result)
    problems = jh_scenarios.range_problems(outcomes, lanes)
    counts, events = jh_scoreboard.predict_case(result)
    failed = sum(1 for read in reads[:len(offsets)] if not decoded(read))
    if counts["STAT_TIMING_LOST"] != failed:
        problems.append(f"STAT_TIMING_LOST {counts['STAT_TIMING_LOST']}, expected {failed}")
    if failed and not events >> jh_scoreboard.EV_TIMING_LOST & 1:
        problems.append("EV_TIMING_LOST is not raised")
    if result["scheduler"].held is not None:
        problems.append("a slot is still held after the reads")
    assert not problems, "; ".join(problems)


def test_gate_gap_judgement():
    """A read whose next gate rises soon after its fall: its stream, its abort and the next read."""
    result = case("gate_gap", 8)
    report(result)
    reads = result["reads"]
    codes = column(result, "code")
    print(f"[scenario] gate_gap codes {codes}", flush=True)
    assert codes[1::2][:3] == [jh_read.SC_ABORTED] * 3

    # A gap of 1 cuts the stream at the next read start, which still gives its block to the
    # earlier window, while the blocks of the FE_LATENCY - 1 clocks after it are dropped
    cut = reads[1]["result"]["sector"]["front"]
    following = reads[2]["result"]["sector"]["front"]
    assert following.start - cut.gate_end == 1
    assert cut.end_clock == following.start
    assert cut.block_clocks[-1] == following.start
    assert len(cut.early) + cut.dropped_early * 8 == len(cut.blocks) * 8

    # A gap past FE_LATENCY leaves the stream to end on its own
    wide = reads[5]["result"]["sector"]["front"]
    assert wide.end_clock < reads[6]["result"]["sector"]["front"].start
    assert all(decoded(reads[k]) for k in (0, 6, 7))


def test_gate_gap_mark_judgement():
    """A next gate before the sync result aborts the read, a sync result before it is judged."""
    result = case("gate_gap_mark", 8)
    report(result)
    reads = result["reads"]
    first = reads[1]["result"]["sector"]["front"]
    second = reads[3]["result"]["sector"]["front"]
    following = [reads[k]["result"]["sector"]["front"].start for k in (2, 4)]
    print(f"[scenario] sync results {first.sync_clock} and {second.sync_clock}, next starts "
          f"{following}", flush=True)

    # The gap of 9 comes before the sync result, so the read is aborted with no mark judged
    assert first.sync_clock is None and first.gate_end + 9 == following[0]
    assert reads[1]["result"]["status"]["code"] == jh_read.SC_ABORTED
    assert not reads[1]["result"]["sector"]["sync_missed"]

    # The gap of 40 leaves the sync result before the next start, and its gate is judged short
    assert second.gate_end < second.sync_clock <= following[1]
    assert reads[3]["result"]["status"]["code"] == jh_read.SC_ABORTED
    assert all(decoded(reads[k]) for k in (0, 2, 4, 5))


def test_defect_scenarios():
    """Each defect scenario gives the model results that its top-level check relies on."""
    # Every read of the odd set and of the exact-target reads at full rate decodes clean
    assert all(decoded(read) for read in case("odd_parity", 8)["reads"])
    fullrate = case("fullrate_gap", 8)
    assert all(decoded(read) for read in fullrate["reads"])
    rises = [read["rise"] for read in fullrate["reads"]]
    assert {b - a for a, b in zip(rises, rises[1:])} == {jh_read.GATE_CLOCKS[8]}
    assert all(read["gate"] == jh_read.GATE_CLOCKS[8] - jh_scenarios.FULLRATE_LOW_CLOCKS
               for read in fullrate["reads"])
    assert jh_read.window_block(fullrate["reads"][0]["pset"], 8) == 0

    # The split with four bits in its first fragment decodes behind a whole sector
    tiny = case("split_tiny", 8)
    assert tiny["reads"][1]["split"] == jh_scenarios.TINY_SPLIT_BIT
    assert all(decoded(read) for read in tiny["reads"])

    # Sector A is held through three reads and a fourth with no mark, and B decodes alone
    other = case("held_other_sector", 8)
    reads = other["reads"]
    assert column(other, "code")[:4] == [jh_read.SC_FAILED] * 3 + [jh_read.SC_SYNC_MISSED]
    assert [read["result"]["held"] for read in reads[:3]] == [1, 1, 1]
    assert column(other, "reads")[:3] == [0, 1, 2]
    assert decoded(reads[4]) and reads[4]["result"]["status"]["reads"] == 0
    assert reads[4]["lba"] != reads[0]["lba"] and reads[4]["combine"] == 1

    # The merged retry that lost lock is not held, and the read after it is
    lost = case("lost_lock_held", 8)
    reads = lost["reads"]
    assert column(lost, "timing_lost") == [0, 1, 0]
    assert [read["result"]["held"] for read in reads] == [1, 0, 1]
    assert column(lost, "code") == [jh_read.SC_FAILED] * 3


def test_rule_defect_scenarios():
    """The offset-gap and split-phase cases hold the situations that their rule tests judge."""
    lanes = 8
    full = jh_read.GATE_CLOCKS[lanes]

    # Each read at -300 ppm ends far from code 0 and its gate falls the named clocks before the
    # clean read at 0 ppm, which rises GATE_CLOCKS after it
    offset = case("offset_gap", lanes)
    reads = offset["reads"]
    ends = []
    for number, gap in enumerate(jh_scenarios.OFFSET_GAP_CLOCKS):
        first, clean = reads[2 * number], reads[2 * number + 1]
        assert first["ppm"] == jh_scenarios.OFFSET_PPM and clean["ppm"] == 0.0
        assert clean["rise"] - first["rise"] == full
        assert clean["rise"] - (first["rise"] + first["gate"]) == gap
        assert first["pset"]["target"] == jh_scenarios.EXACT_TARGET
        ends.append(((offset["codes"][first["rise"] + first["gate"] - 1] + 64) % 128) - 64)
    print(f"[scenario] offset reads end at codes {ends}", flush=True)
    assert all(abs(end) >= 32 for end in ends), ends
    assert all(decoded(reads[2 * number]) for number in range(len(ends)))

    # Split reads with the reset framing and the exact target, the gate low 32 to 120 clocks
    # between the fragments, then the first sector read whole from the same written bits
    phase = case("split_phase", lanes)
    reads = phase["reads"]
    splits = [(read["split"], read["rise2"] - read["rise"] - read["gate"]) for read in reads[:-1]]
    assert splits == jh_scenarios.PHASE_SPLITS[lanes]
    assert all(32 <= wedge <= 120 for _, wedge in splits)
    pset = reads[0]["pset"]
    assert pset == dict(jh_pset.defaults(), target=list(jh_scenarios.EXACT_TARGET))
    assert reads[-1].get("split") is None and reads[-1]["written"] == reads[0]["written"]
    assert reads[-1]["lba"] == reads[0]["lba"]
    assert all(decoded(read) for read in reads)
