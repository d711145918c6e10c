"""Overrun scenario of the read model"""

import pytest

import jh_model
import jh_read
import jh_scoreboard
import jh_write
import simrun

# Waveform points that the top-level testbench holds
WAVE_POINTS = 1 << 25


def held_entries(sectors, clock):
    """Entries taken by stored sectors at a gate rise, counted from the release timeline."""
    return sum(1 for s in sectors if s["stored"] and s["start"] < clock
               and (s["entry_free"] is None or s["entry_free"] >= clock))


@pytest.mark.parametrize("lanes", [8, 4])
def test_overrun(lanes):
    folder = simrun.BUILD / "scenarios" / f"overrun_{lanes}"
    print(f"[overrun] {lanes} lanes, in {folder}", flush=True)
    case = jh_model.build_case(folder, lanes, "overrun", seed=1)
    assert case["wave"].size <= WAVE_POINTS, "overrun does not fit the testbench waveform"
    first, last = case["settings"]["read_hold"]
    sectors = [read["result"]["sector"] for read in case["reads"]]
    statuses = [read["result"]["status"] for read in case["reads"]]

    # Check each gate rise against the rule, from the entries still held at that clock
    for read, sector, status in zip(case["reads"], sectors, statuses):
        held = held_entries(sectors, sector["start"])
        print(f"[overrun] tag {status['tag']}: gate rise {read['rise']}, {held} entries held, code "
              f"{status['code']}, iterations {status['iterations']}, stream from "
              f"{sector['stream_start']}", flush=True)
        assert not sector["notes"], sector["notes"]
        if status["code"] == jh_read.SC_OVERRUN:
            assert held == jh_read.ENTRIES
            assert first <= read["rise"] < last
            assert read["result"]["data"] == bytes(jh_write.DATA_BYTES)
        else:
            assert held < jh_read.ENTRIES
            assert status["code"] == jh_read.SC_OK
            assert read["result"]["data"] == read["written"]
    overruns = [s["tag"] for s in statuses if s["code"] == jh_read.SC_OVERRUN]
    print(f"[overrun] hold from clock {first} to {last}, overrun tags {overruns}", flush=True)
    assert len(overruns) >= 2

    # The stream must leave every sector once and in order, a stored one after the overruns too
    assert [s["tag"] for s in statuses] == list(range(len(statuses)))
    assert statuses[-1]["code"] == jh_read.SC_OK and case["reads"][-1]["rise"] > last

    # The registers must count the overruns and raise EV_OVERRUN
    counts, events = jh_scoreboard.predict_case(case)
    print(f"[overrun] STAT_OVERRUNS {counts['STAT_OVERRUNS']}, record events 0x{events:04x}")
    assert counts["STAT_OVERRUNS"] == len(overruns)
    assert counts["STAT_FAILED"] == len(overruns)
    assert events >> jh_scoreboard.EV_OVERRUN & 1
