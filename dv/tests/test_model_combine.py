"""Merge of a combining retry in the read model"""

import numpy as np
import pytest

import jh_frontend
import jh_model
import jh_pset
import jh_read
import jh_scenarios
import jh_siso
import jh_write

POSITIONS = 4000


def merge_by_position(held, source):
    """The merge table of the scheduler document, one position at a time."""
    sample, count, hard, flags = (list(map(int, v)) for v in held)
    for q in range(len(sample)):
        retry_sample, retry_count, _, retry_flag = (int(v[q]) for v in source)

        # Skip positions that either read did not place, and flagged retry samples
        if count[q] == 0 or retry_count == 0 or retry_flag:
            continue
        if flags[q]:
            sample[q], count[q], flags[q] = retry_sample, 1, 0
        elif count[q] < jh_read.COUNT_MAX:
            total = sample[q] + retry_sample
            sample[q] = max(-jh_read.SAMPLE_SUM_MAX - 1, min(jh_read.SAMPLE_SUM_MAX, total))
            count[q] += 1
    return sample, count, hard, flags


def random_slot(rng, reads_held):
    count = rng.integers(0, reads_held + 1, POSITIONS)
    sample = np.where(count > 0, rng.integers(-32 * reads_held, 32 * reads_held + 1, POSITIONS), 0)
    flags = (rng.random(POSITIONS) < 0.05) & (count > 0)
    hard = rng.integers(0, 2, POSITIONS)
    return sample, count, hard, flags.astype(np.int64)


def test_merge_follows_the_position_table():
    rng = np.random.default_rng(7)
    for reads_held in range(1, jh_read.COUNT_MAX + 1):
        held = random_slot(rng, reads_held)
        source = random_slot(rng, 1)
        got = jh_read.merge_frame(held, source)
        want = merge_by_position(held, source)
        for name, a, b in zip(("sample", "count", "hard", "flag"), got, want):
            differ = int(np.sum(np.asarray(a) != np.asarray(b)))
            print(f"[combine] {reads_held} held reads: {name} differs at {differ} positions")
            assert differ == 0


def test_merge_cases():
    """A flagged or unplaced retry sample, a flagged held sample, a full count and a sum."""
    held = (np.array([10, 10, 10, 10, 10, 0, 500]), np.array([1, 1, 1, 4, 2, 0, 3]),
            np.array([1, 0, 1, 0, 1, 0, 1]), np.array([0, 0, 1, 0, 0, 0, 0]))
    source = (np.array([5, 5, 7, 5, 5, 5, 20]), np.array([1, 0, 1, 1, 1, 1, 1]),
              np.array([0, 0, 0, 0, 0, 0, 0]), np.array([1, 0, 0, 0, 0, 0, 0]))
    sample, count, hard, flags = jh_read.merge_frame(held, source)
    print(f"[combine] samples {list(sample)}, counts {list(count)}, flags {list(flags)}")
    assert list(sample) == [10, 10, 7, 10, 15, 0, jh_read.SAMPLE_SUM_MAX]
    assert list(count) == [1, 1, 1, 4, 3, 0, 4]
    assert list(flags) == [0, 0, 0, 0, 0, 0, 0]
    assert list(hard) == list(held[2])


# Merge end against the closed form of the scheduler document, for a gapless stream

class Front:
    def __init__(self, pset, window, blocks, sync):
        self.pset = pset
        self.block_clocks = [window + k for k in range(blocks)]
        self.sync_clock = sync


class Detection:
    def __init__(self, front, origin, mark_len):
        self.front = front
        self.origin = origin
        self.mark_len = mark_len


def closed_form(lanes, base, source_base, pset, window, stored, request, store_end):
    size = jh_read.SISO_LANES[lanes]
    last_block = (jh_siso.blocks(pset, size) - 1) * size
    first_word = base // size
    words = (base + last_block + size - 1) // size - first_word + 1
    source_first = first_word + (source_base - base) // size
    full = stored // size - 1
    last_full = min(full, source_first + words)
    ends = [request + 2 * words + 10]
    if last_full >= max(source_first, 0):
        written = window + (last_full + 1) * size // lanes - 1
        ends.append(written + 2 * (source_first + words - last_full) + 6)
    if full < source_first + words:
        ends.append(store_end + 2 * (source_first + words - max(full + 1, source_first)) + 5)
    return max(ends)


@pytest.mark.parametrize("lanes", [8, 4])
def test_merge_end_closed_form(lanes):
    """Origins on and off a word, a late request, a cut store and a source that starts early."""
    pset = jh_pset.defaults()
    mark_len = int(pset["mark_len"])
    frame = 2 * mark_len + jh_write.CW_BITS
    rng = np.random.default_rng(11)
    checked = 0
    for _ in range(200):
        base = int(rng.integers(0, 4000))
        source_base = int(rng.integers(-200, 4000))
        window = 1000
        blocks = int(rng.integers(1, (source_base + frame) // lanes + 400))
        blocks = max(1, min(blocks, jh_read.SLOT_CAPACITY // lanes))
        sync = window + int(rng.integers(0, blocks + 300))
        arrival = window + blocks + int(rng.integers(0, 200))
        front = Front(pset, window, blocks, sync)
        sector = {"detection": Detection(front, source_base + mark_len, mark_len), "arrival": arrival}
        held = {"base": base, "pset": pset}
        got = jh_read.merge_end(sector, lanes, held)
        store_end = arrival + jh_read.MERGE_STORE_END_DELAY
        stored = min(blocks, store_end - window) * lanes
        want = closed_form(lanes, base, source_base, pset, window, stored,
                           sync + jh_read.MERGE_REQUEST_DELAY, store_end)
        if got != want:
            print(f"[combine] base {base}, source base {source_base}, {blocks} blocks, sync {sync}, "
                  f"arrival {arrival}: rule {got}, closed form {want}")
        assert got == want
        checked += 1
    print(f"[combine] {lanes} lanes: {checked} merge ends equal the closed form")


# Held-slot rule for reads that lose lock, with the lock flag forced over chosen clocks so that
# the rule is checked apart from the lock monitor

LOST_AFTER_CLOCKS = 1000
LOCK_LANES = 8


def forced_loss(windows):
    """A timing loop whose lock flag is high exactly over the given clock windows."""

    class ForcedLoss(jh_frontend.TimingRecovery):
        def __init__(self, *args, **kwargs):
            super().__init__(*args, **kwargs)
            self.clocks_run = 0
            self.timing_lost = False

        def clock(self, *args, **kwargs):
            out = super().clock(*args, **kwargs)
            self.timing_lost = any(first <= self.clocks_run < last for first, last in windows)
            self.clocks_run += 1
            return out

    return ForcedLoss


def hopeless_reads(count, gates=None):
    """Reads of one sector with combine set that all fail, whatever is combined."""
    lanes = LOCK_LANES
    pset = jh_scenarios.combine_pset()
    rng = np.random.default_rng(5)
    data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
    lba = 0x898
    written = jh_write.encode_sector(data, lba, pset)["written"].copy()
    written[rng.permutation(jh_write.CW_BITS)[:jh_scenarios.HOPELESS_FLIPS]] ^= 1
    nrz = jh_write.frame(written, pset)
    spacing = 2 * jh_model.gate_period(lanes)
    reads = []
    for index in range(count):
        gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
        reads.append({"tag": index, "lba": lba, "pset": pset, "pset_id": 3,
                      "rise": jh_model.READ_FIRST_GATE + index * spacing,
                      "gate": (gates or {}).get(index, gate), "written": data, "snr_db": 14.0,
                      "combine": 1})
    total_bits = (reads[-1]["rise"] + reads[-1]["gate"] + 300) * lanes
    segments = [(read["rise"] * lanes, nrz) for read in reads]
    wave = jh_model.read_waveform(reads, segments, total_bits, lanes, seed=3)
    return reads, wave


def run_lost(monkeypatch, lost, gates=None, count=3):
    """Model results with the lock flag forced high from inside each read in lost to the next rise."""
    reads, wave = hopeless_reads(count, gates)
    rises = [read["rise"] for read in reads] + [1 << 30]
    windows = [(rises[k] + LOST_AFTER_CLOCKS, rises[k + 1]) for k in lost]
    monkeypatch.setattr(jh_frontend, "TimingRecovery", forced_loss(windows))
    _, results, scheduler = jh_read.model_reads(wave, reads, LOCK_LANES)
    for result in results:
        status = result["status"]
        loop = result["sector"]["loop"]
        print(f"[combine] tag {status['tag']}: code {status['code']} reads {status['reads']} held "
              f"{result['held']} timing_lost {status['timing_lost']} most reads at a position "
              f"{int(loop.count.max()) if loop is not None else None}", flush=True)
    return results, scheduler


def column(results, name):
    return [r["status"][name] for r in results]


def test_first_read_that_lost_lock_is_not_held(monkeypatch):
    results, scheduler = run_lost(monkeypatch, [0])
    assert column(results, "timing_lost") == [1, 0, 0]
    assert column(results, "code") == [jh_read.SC_FAILED] * 3
    assert [r["held"] for r in results] == [0, 1, 1]

    # The first retry finds no held slot, so the second is the first merge
    assert column(results, "reads") == [0, 0, 1]
    assert results[1]["sector"]["loop"].count.max() == 1
    assert results[2]["sector"]["loop"].count.max() == 2
    assert scheduler.held is not None


def test_merged_retry_that_lost_lock_releases_the_slot(monkeypatch):
    results, scheduler = run_lost(monkeypatch, [1])
    assert column(results, "timing_lost") == [0, 1, 0]
    assert column(results, "code") == [jh_read.SC_FAILED] * 3
    assert [r["held"] for r in results] == [1, 0, 1]

    # Both retries are decoded from their own samples alone
    assert column(results, "reads") == [0, 0, 0]
    assert all(r["sector"]["loop"].count.max() == 1 for r in results[1:])
    assert results[1]["sector"]["release_clock"] >= results[1]["sector"]["lost_clock"]
    assert scheduler.held is not None


def test_aborted_retry_that_lost_lock_releases_the_slot(monkeypatch):
    results, scheduler = run_lost(monkeypatch, [1], gates={1: jh_scenarios.ABORT_GATE_CLOCKS[8]})
    assert column(results, "timing_lost") == [0, 1, 0]
    assert column(results, "code") == [jh_read.SC_FAILED, jh_read.SC_ABORTED, jh_read.SC_FAILED]
    assert [r["held"] for r in results] == [1, 0, 1]
    assert column(results, "reads") == [0, 0, 0]
    assert results[2]["sector"]["loop"].count.max() == 1
    assert scheduler.held is not None


# Join and release by sector: a read of another sector never joins the held slot, and a combining
# one releases it at its gate rise and is then a first read

def sector_reads(monkeypatch, plan):
    """Reads of several sectors with combine set, one per (lba, data seed, flips, damaged marks,
    SNR), each well after the result of the one before, with lock kept throughout."""
    lanes = LOCK_LANES
    pset = jh_scenarios.combine_pset()
    spacing = 3 * jh_model.gate_period(lanes)
    reads, segments = [], []
    for index, (lba, seed, flips, damaged, snr_db) in enumerate(plan):
        rng = np.random.default_rng(seed)
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        written = jh_write.encode_sector(data, lba, pset)["written"].copy()
        written[rng.permutation(jh_write.CW_BITS)[:flips]] ^= 1
        nrz = jh_write.frame(written, pset)
        if damaged:
            length = int(pset["mark_len"])
            primary = int(pset["preamble_bits"])
            secondary = primary + length + int(pset["secondary_offset"])
            for start in (primary, secondary):
                nrz = jh_scenarios.damage_mark(nrz, start, pset, jh_scenarios.MARK_DAMAGE_BITS)
        rise = jh_model.READ_FIRST_GATE + index * spacing
        gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
        reads.append({"tag": index, "lba": lba, "pset": pset, "pset_id": 3, "rise": rise,
                      "gate": gate, "written": data, "snr_db": snr_db, "combine": 1})
        segments.append((rise * lanes, nrz))
    total_bits = (reads[-1]["rise"] + reads[-1]["gate"] + 300) * lanes
    wave = jh_model.read_waveform(reads, segments, total_bits, lanes, seed=3)
    monkeypatch.setattr(jh_frontend, "TimingRecovery", forced_loss([]))
    _, results, scheduler = jh_read.model_reads(wave, reads, lanes)
    for result in results:
        status = result["status"]
        assert not result["sector"]["notes"], result["sector"]["notes"]
        print(f"[combine] tag {status['tag']} LBA {status['lba']:#x}: code {status['code']} "
              f"reads {status['reads']} held {result['held']} iterations {status['iterations']} "
              f"unsatisfied {status['unsatisfied']}", flush=True)
    return results, scheduler


SECTOR_A = 0xA00
SECTOR_B = 0xB00
HOPELESS = jh_scenarios.HOPELESS_FLIPS


def procedure_left_held():
    """Sector A held and read four times, the fourth finding neither mark."""
    return [(SECTOR_A, 21, HOPELESS, False, 14.0)] * 3 + [(SECTOR_A, 21, HOPELESS, True, 14.0)]


def test_next_sector_is_decoded_from_its_own_samples(monkeypatch):
    results, scheduler = sector_reads(monkeypatch, procedure_left_held() + [(SECTOR_B, 22, 0, False, jh_scenarios.ALONE_SNR)])
    assert column(results, "code") == [jh_read.SC_FAILED] * 3 + [jh_read.SC_SYNC_MISSED,
                                                                  jh_read.SC_OK]
    assert column(results, "reads") == [0, 1, 2, 0, 0]
    assert [r["held"] for r in results] == [1, 1, 1, 0, 0]
    assert results[4]["sector"]["loop"] is None or results[4]["sector"]["loop"].count.max() == 1

    # B's gate rise released A's slot
    assert scheduler.held is None


def test_next_sector_holds_its_own_failed_read(monkeypatch):
    plan = procedure_left_held() + [(SECTOR_B, 23, HOPELESS, False, 14.0)] * 2
    results, scheduler = sector_reads(monkeypatch, plan)
    assert column(results, "code") == [jh_read.SC_FAILED] * 3 + [jh_read.SC_SYNC_MISSED] + \
        [jh_read.SC_FAILED] * 2
    assert column(results, "reads") == [0, 1, 2, 0, 0, 1]
    assert [r["held"] for r in results] == [1, 1, 1, 0, 1, 1]
    assert results[4]["sector"]["loop"].count.max() == 1
    assert results[5]["sector"]["loop"].count.max() == 2
    assert scheduler.held is not None and scheduler.held["lba"] == SECTOR_B
