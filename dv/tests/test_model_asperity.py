"""Asperity detector and loop hold of the front-end model"""

import pytest

import jh_frontend
import jh_pset

LANES = 8


def run_blocks(means, ta_hold=3, gaps=(), ta_run=2):
    """Feed one block a clock at the given sample level; return the flag of every block out."""
    pset = jh_pset.defaults()
    pset["ta_hold"] = ta_hold
    pset["ta_run"] = ta_run
    fe = jh_frontend.FrontEnd(pset, LANES)
    flags = []
    clocks = len(means) + 8
    for n in range(clocks):
        gate = n < len(means) and n not in gaps
        level = means[n] if n < len(means) else 0
        out = fe.clock(rd_start=(n == 0), gate=gate, adc=[level] * LANES)
        if out is not None:
            flags.append(int(fe.asperity))
    return flags


def test_burst_and_tail():
    # A lone block over the threshold, a three-block burst, then a lone block inside the tail
    means = [0, 0, 30, 0, 30, 30, 30, 0, 30, 0, 0, 0, 0]
    expected = [0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 0, 0, 0]
    print(f"[asperity] flags {run_blocks(means)}")
    assert run_blocks(means) == expected


def test_threshold_is_strict_and_signed():
    # A mean of exactly ta_threshold is not over it, one step more is, in either direction
    assert run_blocks([0, 24, 24, 24, 0, 0]) == [0] * 6
    assert run_blocks([0, -25, -25, 0, 0, 0], ta_hold=0) == [0, 1, 1, 0, 0, 0]
    assert run_blocks([0, 25, 25, 0, 0, 0], ta_hold=2) == [0, 1, 1, 1, 1, 0]


@pytest.mark.parametrize("ta_run,expected", [(0, [0, 1, 0, 1, 1, 0, 1, 1, 1, 0]),
                                              (1, [0, 1, 0, 1, 1, 0, 1, 1, 1, 0]),
                                              (2, [0, 0, 0, 1, 1, 0, 1, 1, 1, 0]),
                                              (3, [0, 0, 0, 0, 0, 0, 1, 1, 1, 0])])
def test_run_length(ta_run, expected):
    # Groups of one, two and three blocks over the threshold, with no tail
    means = [0, 30, 0, 30, 30, 0, 30, 30, 30, 0]
    flags = run_blocks(means, ta_hold=0, ta_run=ta_run)
    print(f"[asperity] ta_run {ta_run}: flags {flags}")
    assert flags == expected


def test_gate_gap_breaks_the_run():
    # Two blocks over the threshold with a clock of closed gate between them are no burst
    assert run_blocks([0, 30, 0, 30, 0, 0], gaps=(2,)) == [0, 0, 0, 0, 0]


def test_read_start_clears_the_tail():
    pset = jh_pset.defaults()
    pset["ta_hold"] = 20
    fe = jh_frontend.FrontEnd(pset, LANES)
    flags = []
    for n in range(30):
        level = 30 if n in (1, 2) else 0
        out = fe.clock(rd_start=n in (0, 10), gate=True, adc=[level] * LANES)
        if out is not None:
            flags.append(int(fe.asperity))
    print(f"[asperity] flags across a read start {flags}")

    # Block k reaches the final step in clock k + 3, so the read start in clock 10 ends the tail
    # after block 7
    assert flags[1:3] == [1, 1]
    assert all(flags[3:8])
    assert not any(flags[8:])


@pytest.mark.parametrize("restart", [None, 5, 9, 33])
def test_hold_follows_the_flag(restart):
    lanes = LANES
    tr = jh_frontend.TimingRecovery(jh_pset.defaults(), lanes)
    latency = jh_frontend.EARLY_LATENCY[lanes]
    flagged_clock = jh_frontend.FE_LATENCY + 3
    due = flagged_clock + latency + jh_frontend.HOLD_DELAY
    holds = []
    for n in range(due + 5):
        holds.append(tr.hold(n))
        tr.clock(rd_start=(n == 0 or n == restart), eq_valid=True, eq=[0] * lanes,
                 asperity=(n == flagged_clock))
    seen = [n for n, h in enumerate(holds) if h]
    print(f"[asperity] hold clocks {seen}, read start {restart}")

    # A read start up to FE_LATENCY - 1 clocks before the flagged block drops the block, and one
    # from the flag's clock up to the clock before the hold loses the hold
    lost = restart is not None and flagged_clock - jh_frontend.FE_LATENCY < restart < due
    assert seen == ([] if lost else [due])
