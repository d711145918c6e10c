"""Statistics and interrupt predictions from the read model, and the testbench's scoreboard file."""

from collections import defaultdict
from pathlib import Path

import jh_read

SC_OK = jh_read.SC_OK
SC_FLUSHED = jh_read.SC_FLUSHED
SC_OVERRUN = 2
SC_SYNC_MISSED = 3

EV_READ_DONE = 0
EV_READ_FAILED = 1
EV_OVERRUN = 2
EV_SYNC_MISSED = 3
EV_ASPERITY = 4
EV_FORCED_STOP = 12
EV_STALLED = 13
EV_CORRECTED = 14
EV_TIMING_LOST = 16

# Events that only status records raise
RECORD_EVENTS = (1 << EV_READ_DONE | 1 << EV_READ_FAILED | 1 << EV_OVERRUN | 1 << EV_SYNC_MISSED
                 | 1 << EV_ASPERITY | 1 << EV_FORCED_STOP | 1 << EV_STALLED | 1 << EV_CORRECTED
                 | 1 << EV_TIMING_LOST)

EVENT_NAMES = ["EV_READ_DONE", "EV_READ_FAILED", "EV_OVERRUN", "EV_SYNC_MISSED", "EV_ASPERITY",
               "EV_WRITE_DONE", "EV_UNDERRUN", "EV_WRITE_ERROR", "EV_FLUSHED", "EV_SECDED_SINGLE",
               "EV_SECDED_DOUBLE", "EV_GATE_ERROR", "EV_FORCED_STOP", "EV_STALLED", "EV_CORRECTED",
               "EV_COMMIT_DONE", "EV_TIMING_LOST"]

COUNTERS = ["STAT_READS", "STAT_FAILED", "STAT_CORRECTED", "STAT_OVERRUNS", "STAT_SECDED_SINGLE",
            "STAT_SECDED_DOUBLE", "STAT_ITERATIONS", "STAT_TIMING_LOST"]
SATURATED = 0xFFFF_FFFF


def record_events(status):
    """IRQ_STATUS bits that one read status record raises."""
    code = status["code"]
    bits = 1 << EV_READ_DONE
    if code not in (SC_OK, SC_FLUSHED):
        bits |= 1 << EV_READ_FAILED
    if code == SC_OVERRUN:
        bits |= 1 << EV_OVERRUN
    if code == SC_SYNC_MISSED:
        bits |= 1 << EV_SYNC_MISSED
    if status.get("asperity", 0):
        bits |= 1 << EV_ASPERITY
    if status["exit_reason"] == 3:
        bits |= 1 << EV_FORCED_STOP
    if status["exit_reason"] == 2:
        bits |= 1 << EV_STALLED
    if code == SC_OK and status["rs_errors"] > 0:
        bits |= 1 << EV_CORRECTED
    if status.get("timing_lost", 0):
        bits |= 1 << EV_TIMING_LOST
    return bits


def predict(statuses):
    """Counters and record events after the given status records, counted from zero."""
    counts = dict.fromkeys(COUNTERS, 0)
    events = 0
    for status in statuses:
        code = status["code"]
        counts["STAT_READS"] += 1
        counts["STAT_FAILED"] += code not in (SC_OK, SC_FLUSHED)
        counts["STAT_OVERRUNS"] += code == SC_OVERRUN
        counts["STAT_CORRECTED"] += status["rs_errors"]
        counts["STAT_ITERATIONS"] += status["iterations"]
        counts["STAT_TIMING_LOST"] += status.get("timing_lost", 0)
        events |= record_events(status)
    counts = {name: min(value, SATURATED) for name, value in counts.items()}
    return counts, events


def predict_case(case):
    """Counters and record events at the end of a case's read phase."""
    return predict([read["result"]["status"] for read in case["reads"]])


def raced_reads(board):
    """Record events that the testbench cleared one clock after each raced read's transfer."""
    prefix = "races.read."
    return {int(key[len(prefix):]): value for key, value in board.values.items()
            if key.startswith(prefix)}


def predict_raced(case, raced):
    """Record events pending after the reads, where a race clears its own read's events."""
    events = 0
    for index, read in enumerate(case["reads"]):
        events |= record_events(read["result"]["status"])
        events &= ~raced.get(index, 0)
    return events


class Board:
    """Checks and values that the testbench wrote to scoreboard.txt, by group."""

    def __init__(self, folder):
        self.path = Path(folder) / "scoreboard.txt"
        self.checks = defaultdict(list)
        self.values = {}
        if not self.path.exists():
            return
        for line in self.path.read_text().splitlines():
            if line.startswith("value "):
                key, value = line[len("value "):].rsplit(" ", 1)
                self.values[key] = int(value)
                continue
            fields = line.split(" ", 2)
            if len(fields) == 3:
                self.checks[fields[0]].append((fields[1] == "PASS", fields[2]))

    def count(self, group):
        return len(self.checks[group])

    def failures(self, group):
        return [name for passed, name in self.checks[group] if not passed]

    def report(self, group):
        failed = self.failures(group)
        lines = [f"{group}: {self.count(group) - len(failed)} passed, {len(failed)} failed"]
        lines += [f"  FAIL {name}" for name in failed]
        return "\n".join(lines)


def compare_counters(board, when, expected):
    """Differences between the counters the testbench read and a prediction."""
    out = []
    for name, value in expected.items():
        key = f"{when}.{name}"
        if key not in board.values:
            out.append(f"{key} was not read")
        elif board.values[key] != value:
            out.append(f"{key} read {board.values[key]}, model predicts {value}")
    return out


def pending_sources(board):
    """Names of the events seen pending in any IRQ_STATUS read that the testbench recorded."""
    seen = 0
    for key, value in board.values.items():
        if key.endswith(".IRQ_STATUS"):
            seen |= value
    return [name for bit, name in enumerate(EVENT_NAMES) if seen >> bit & 1]
