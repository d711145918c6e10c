"""Merge of a combining retry in the read model"""

import numpy as np
import pytest

import jh_pset
import jh_read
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
