"""Stall detection and erasure map of the decoder model against their rules."""

import numpy as np
import pytest

import jh_decoder
import jh_ldpc_code
import jh_pset


@pytest.fixture(scope="module")
def code():
    return jh_ldpc_code.tables("main")


def sets(pattern, size=1536, seed=0):
    """One unsatisfied set per letter, the same letter giving the same set."""
    rng = np.random.default_rng(seed)
    table = {}
    for letter in pattern:
        if letter not in table:
            table[letter] = (rng.random(size) < 0.2).astype(np.uint8)
    return [table[letter].copy() for letter in pattern]


def test_stall_example_of_the_rule():
    flags = jh_decoder.stall_flags(sets("ABBBB"), 3)
    print(f"[stall] A, B, B, B, B at 3: {flags}")
    assert flags == [False, False, False, False, True]


def test_stall_count_restarts_on_a_change_and_saturates():
    flags = jh_decoder.stall_flags(sets("ABBBCBBBB"), 3)
    assert flags == [False] * 8 + [True]
    count, stored = 0, None
    for number, new_set in enumerate(sets("A" * 20)):
        count = jh_decoder.stall_update(count, stored, new_set, number == 0)
        stored = new_set
    assert count == jh_decoder.STALL_COUNT_MAX


def test_stall_off_and_converged():
    assert not any(jh_decoder.stall_flags(sets("AAAAAA"), 0))
    zero = [np.zeros(1536, dtype=np.uint8) for _ in range(6)]
    assert not any(jh_decoder.stall_flags(zero, 1))


def test_same_count_different_sets_do_not_stall():
    first, second = sets("AB")
    second = np.roll(first, 1)
    assert first.sum() == second.sum()
    assert not any(jh_decoder.stall_flags([first, second, first, second], 1))


def test_flag_ranking_example():
    level = np.zeros(2787, dtype=np.int64)
    rng = np.random.default_rng(3)
    picks = rng.permutation(2787)[:55]
    level[picks[:30]] = 3
    level[picks[30:50]] = 2
    level[picks[50:]] = 1
    pset = dict(jh_pset.defaults(), erase_cap=38)
    cap = jh_decoder.erasure_cap(pset)
    flags = jh_decoder.flag_symbols(level, cap)
    want = set(picks[:30].tolist()) | set(sorted(picks[30:50].tolist())[:8])
    print(f"[erasure] cap {cap}, {flags.sum()} flags")
    assert cap == 38
    assert set(np.flatnonzero(flags).tolist()) == want


def brute_levels(code, syndrome, pset, asperity):
    """Levels from the dense H, one symbol at a time."""
    h = code.matrix()
    parity = min(pset["rs_parity"] & ~1, 64)
    length = 2747 + parity
    counts = h[np.asarray(syndrome, dtype=bool)].sum(axis=0)
    levels = []
    for m in range(length):
        bits = range(12 * m, 12 * m + 12)
        u = [int(counts[k]) for k in bits]
        if pset["erase_policy"] & 1 and 3 in u:
            levels.append(3)
        elif pset["erase_policy"] & 1 and 2 in u:
            levels.append(2)
        elif pset["erase_policy"] & 2 and any(asperity[k] for k in bits):
            levels.append(1)
        else:
            levels.append(0)
    return np.array(levels)


@pytest.mark.parametrize("policy,parity,cap", [(3, 40, 38), (1, 64, 70), (2, 16, 38), (3, 0, 38),
                                               (0, 40, 38)])
def test_levels_and_map_against_dense_h(code, policy, parity, cap):
    rng = np.random.default_rng(policy * 100 + parity)
    word = np.zeros(code.n, dtype=np.uint8)
    word[rng.choice(code.n, 40, replace=False)] = 1
    syndrome = code.syndrome_blocks(word).reshape(-1)
    asperity = np.zeros(code.k, dtype=bool)
    asperity[5000:5300] = True
    pset = jh_pset.defaults()
    pset.update(erase_policy=policy, rs_parity=parity, erase_cap=cap)
    levels = jh_decoder.symbol_levels(code, syndrome, pset, asperity)
    want = brute_levels(code, syndrome, pset, asperity)
    flags = jh_decoder.erasure_map(code, syndrome, pset, asperity)
    limit = 0 if parity == 0 else min(cap, parity - 2)
    candidates = int((want > 0).sum())
    print(f"[erasure] policy {policy} 2t {parity}: {candidates} candidates, {flags.sum()} flags")
    assert np.array_equal(levels, want)
    assert flags.size == 2747 + parity
    assert flags.sum() == min(limit, candidates)
    if flags.any():
        assert want[flags].min() >= want[~flags].max()


def test_converged_pass_has_no_map(code):
    syndrome = np.zeros(1536, dtype=np.uint8)
    assert not jh_decoder.erasure_map(code, syndrome, jh_pset.defaults()).any()
