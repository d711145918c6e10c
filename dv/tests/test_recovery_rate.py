"""Held slot of the recovery-rate run"""

import importlib.util
from pathlib import Path

import numpy as np
import pytest

import jh_read
import jh_rs
import jh_siso

# Load the script by its path. Putting scripts/ on sys.path would let its
# coverage.py shadow the coverage package that numba imports for galois.
_SCRIPT = Path(__file__).resolve().parents[2] / "scripts" / "recovery_rate.py"
_SPEC = importlib.util.spec_from_file_location("recovery_rate", _SCRIPT)
recovery_rate = importlib.util.module_from_spec(_SPEC)
_SPEC.loader.exec_module(recovery_rate)

LANES = 8
CLEAN_SNR = 30.0
SEED = 1
NUMBER = 0


@pytest.fixture(scope="module")
def reads():
    recovery_rate.setup(LANES)
    sector = recovery_rate.Sector(NUMBER, SEED, recovery_rate.pset, LANES)
    detections = [sector.detect(recovery_rate.code, CLEAN_SNR, read) for read in range(2)]
    print(f"[recovery] sector {NUMBER} of seed {SEED} at {CLEAN_SNR} dB: "
          f"{[d.kind for d in detections]}, clean {[d.clean for d in detections]}", flush=True)
    return sector, detections


def held_slot(detection):
    """Slot contents of a first read, one sample of every placed position."""
    size = jh_siso.blocks(recovery_rate.pset, jh_read.SISO_LANES[LANES]) * \
        jh_read.SISO_LANES[LANES]
    return tuple(np.asarray(v, dtype=np.int64)
                 for v in detection.frame_sources(np.arange(size)))


def test_retries_have_their_own_noise(reads):
    _, detections = reads
    first, second = detections

    # Both reads are placed alike, so only the noise tells their samples apart
    assert (first.kind, first.origin) == (second.kind, second.origin)
    size = min(first.stream.size, second.stream.size)
    equal = float(np.mean(first.stream[:size] == second.stream[:size]))
    print(f"[recovery] equal samples in two reads: {equal:.1%}", flush=True)
    assert equal < 0.2


def test_merged_clean_read_keeps_the_held_slot(reads):
    sector, detections = reads
    held = held_slot(detections[0])
    retry = detections[1]
    assert retry.clean, "the retry must arrive clean at this SNR"
    source = tuple(np.asarray(v, dtype=np.int64)
                   for v in retry.frame_sources(np.arange(held[0].size)))

    # Free the slot after a clean read that passes RS, merged or not
    result, kept = recovery_rate.decode(recovery_rate.code, sector, retry, None)
    assert result["code"] == jh_read.SC_OK and kept is None
    result, kept = recovery_rate.decode(recovery_rate.code, sector, retry, held)
    assert result["code"] == jh_read.SC_OK and kept is None

    # Break more RS symbols than the parity corrects, so the RS decode fails
    info = retry.info.copy()
    symbols = int(recovery_rate.pset["rs_parity"]) // 2 + 10
    info[np.arange(symbols) * 2 * jh_rs.M] ^= 1
    retry.info = info
    try:
        result, kept = recovery_rate.decode(recovery_rate.code, sector, retry, None)
        print(f"[recovery] alone: code {result['code']} cause {result['cause']}", flush=True)
        assert result["cause"] == jh_read.CAUSE_RS and kept is None
        result, kept = recovery_rate.decode(recovery_rate.code, sector, retry, held)
        print(f"[recovery] merged: code {result['code']} cause {result['cause']}", flush=True)
    finally:
        retry.info = retry.codeword[:len(info)].copy()
    assert result["cause"] == jh_read.CAUSE_RS
    assert kept is not None, "a merged read that arrives clean and fails RS keeps the held slot"

    # Every position that both reads placed holds both samples
    sample, count, hard, flags = (np.asarray(v) for v in kept)
    both = (held[1] > 0) & (source[1] > 0) & (source[3] == 0) & (held[3] == 0)
    print(f"[recovery] positions with both reads: {int(both.sum())}", flush=True)
    assert both.sum() > 35328
    assert np.array_equal(count[both], held[1][both] + 1)
    assert np.array_equal(sample[both], np.clip(held[0][both] + source[0][both],
                                                -jh_read.SAMPLE_SUM_MAX - 1,
                                                jh_read.SAMPLE_SUM_MAX))
    assert np.array_equal(count[~both & (held[3] == 0)], held[1][~both & (held[3] == 0)])
    assert np.array_equal(hard, held[2])


class ScriptedSector:
    """Sector whose reads give set status results, to follow the host's slot handling."""

    seed = 0
    number = 0
    data = b"sector"

    def __init__(self, unsatisfied, last_good):
        self.unsatisfied = unsatisfied
        self.last_good = last_good

    def detect(self, code, snr_db, read):
        return read


def scripted_decode(sector, seen):
    """Decode that logs the held slot each read meets.

    A failed read alone holds its own slot, and a failed combined read keeps the held one.
    """

    def decode(code, _, read, held):
        seen.append(held)
        if read == sector.last_good:
            return {"code": jh_read.SC_OK, "cause": 0, "data": sector.data}, None
        return {"code": jh_read.SC_FAILED, "cause": jh_read.CAUSE_RS,
                "unsatisfied": sector.unsatisfied[read]}, held or f"slot of read {read + 1}"

    return decode


@pytest.mark.parametrize("unsatisfied, last_good, release_above, merged, reads, released", [
    # Release after a first read that lost lock, then combine the next two
    ((620, 150, 90, 0), 3, 400, [None, "slot of read 2", "slot of read 2"], 4, [2]),
    ((620, 150, 90, 0), 3, None, ["slot of read 1"] * 3, 4, []),

    # Keep a read at the limit and release one just above it
    ((400, 300, 0, 0), 2, 400, ["slot of read 1"] * 2, 3, []),
    ((401, 300, 0, 0), 2, 400, [None, "slot of read 2"], 3, [2]),

    # Release after a merged read that carries a read that lost lock
    ((200, 700, 80, 0), 3, 400, ["slot of read 1", None, "slot of read 3"], 4, [3]),

    # Release before every retry when every read stays above the limit
    ((900, 800, 700, 600), None, 400, [None, None, None], None, [2, 3, 4]),
])
def test_release_before_a_retry(monkeypatch, unsatisfied, last_good, release_above, merged, reads,
                                released):
    sector = ScriptedSector(unsatisfied, last_good)
    seen = []
    monkeypatch.setattr(recovery_rate, "decode", scripted_decode(sector, seen))
    first = {"code": jh_read.SC_FAILED, "cause": jh_read.CAUSE_RS, "unsatisfied": unsatisfied[0]}
    result = recovery_rate.combine(None, sector, 0.0, first, "slot of read 1", release_above)
    print(f"[recovery] unsatisfied {unsatisfied}, limit {release_above}: slots met {seen}, "
          f"result {result}", flush=True)
    assert seen == merged
    assert result == (reads, released)


def test_release_without_a_held_slot():
    # Write RELEASE_HELD after a read that left no slot held, which frees nothing
    failed = {"code": jh_read.SC_FAILED, "cause": jh_read.CAUSE_RS, "unsatisfied": 900}
    assert recovery_rate.release(failed, None, 400) == (None, False)

    # Keep the slot after a read without an unsatisfied count, such as a missed mark
    missed = {"code": jh_read.SC_SYNC_MISSED, "cause": 0}
    assert recovery_rate.release(missed, "slot", 400) == ("slot", False)


def test_plain_procedure_is_the_default(monkeypatch):
    recovery_rate.setup(LANES)
    assert recovery_rate.release_limit is None

    # Merge every retry, however many checks the reads leave unsatisfied
    sector = ScriptedSector((900, 800, 700, 0), 3)
    seen = []
    monkeypatch.setattr(recovery_rate, "decode", scripted_decode(sector, seen))
    first = {"code": jh_read.SC_FAILED, "cause": jh_read.CAUSE_RS, "unsatisfied": 900}
    result = recovery_rate.combine(None, sector, 0.0, first, "slot of read 1")
    print(f"[recovery] default procedure: slots met {seen}, result {result}", flush=True)
    assert seen == ["slot of read 1"] * 3
    assert result == (4, [])


def test_read_that_lost_lock_is_never_held(reads):
    sector, detections = reads
    held = held_slot(detections[0])
    retry = detections[1]
    assert retry.clean, "the retry must arrive clean at this SNR"
    retry.front.timing_lost = True

    # Break more RS symbols than the parity corrects, which keeps the slot of a locked read
    info = retry.info.copy()
    symbols = int(recovery_rate.pset["rs_parity"]) // 2 + 10
    info[np.arange(symbols) * 2 * jh_rs.M] ^= 1
    retry.info = info
    try:
        result, kept = recovery_rate.decode(recovery_rate.code, sector, retry, held)
        print(f"[recovery] merged read that lost lock: code {result['code']} cause "
              f"{result['cause']}, slot {'held' if kept is not None else 'free'}", flush=True)
    finally:
        retry.info = retry.codeword[:len(info)].copy()
        retry.front.timing_lost = False
    assert result["cause"] == jh_read.CAUSE_RS and result["timing_lost"] == 1
    assert kept is None, "a read that lost lock released the held slot"
