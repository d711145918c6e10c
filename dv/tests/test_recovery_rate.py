"""Held slot of the recovery-rate run"""

import sys
from pathlib import Path

import numpy as np
import pytest

import jh_read
import jh_rs
import jh_siso

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "scripts"))

import recovery_rate  # noqa: E402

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
