"""Merge of a combining retry in the read model"""

import numpy as np

import jh_read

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
