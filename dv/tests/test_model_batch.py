"""Batched read model against single-sector runs"""

import numpy as np
import pytest

import jh_ldpc_code
import jh_model
import jh_read
import jh_write

FRONT_FIELDS = ["eq", "eq_clocks", "blocks", "block_clocks", "block_flags", "early",
                "early_clocks", "asperity", "window_clock", "end_clock", "sync", "sync_clock",
                "loops_end", "dropped_early"]
DETECTION_FIELDS = ["kind", "origin", "complete", "info_words", "clean", "unsatisfied",
                    "window_block", "last_sample_clock", "arrival_clock"]
DETECTION_ARRAYS = ["stream", "flags", "final", "positions", "codeword", "info"]


@pytest.fixture(scope="module")
def code():
    return jh_ldpc_code.tables()


def sector_rows(lanes, seed):
    """Read entries and waveforms of a batch that takes every sync and flag path.

    The rows are a noise-free sector, two noisy ones, one with an asperity, one whose primary
    mark is overwritten (secondary sync) and one with both marks overwritten (missed).
    """
    pset = jh_model.tuned_pset()
    rng = np.random.default_rng(seed)
    rise = jh_model.READ_FIRST_GATE
    preamble, length = int(pset["preamble_bits"]), int(pset["mark_len"])
    secondary = preamble + length + int(pset["secondary_offset"])
    options = [(None, (), ()), (17.4, (), ()), (16.0, (), ()),
               (17.4, ((18000, 300, 2.5),), ()), (20.0, (), (preamble,)),
               (20.0, (), (preamble, secondary))]
    entries, waves = [], []
    for row, (snr_db, asperities, marks) in enumerate(options):
        data = rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes()
        lba = 0x20000 + row
        nrz = jh_write.encode_sector(data, lba, pset)["nrz"].copy()
        for start in marks:
            nrz[start:start + length] = jh_write.two_t_pattern(length)
        gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
        entry = {"tag": 0, "lba": lba, "pset": pset, "pset_id": 2, "rise": rise, "gate": gate,
                 "written": data, "snr_db": snr_db, "asperities": asperities}
        total = (rise + gate + 300) * lanes
        waves.append(jh_model.read_waveform([entry], [(rise * lanes, nrz)], total, lanes,
                                            seed * 100 + row))
        entries.append(entry)
    return entries, waves


def same(a, b):
    if a is None or b is None:
        return a is None and b is None
    return np.array_equal(np.asarray(a), np.asarray(b))


@pytest.mark.parametrize("lanes,seed", [(8, 1), (8, 2), (4, 1), (4, 2)])
def test_batch_equals_single_sector_runs(code, lanes, seed):
    entries, waves = sector_rows(lanes, seed)
    codes, fronts = jh_read.run_front_batch(np.stack(waves), entries, lanes)
    kinds = []
    for row, (entry, wave) in enumerate(zip(entries, waves)):
        single_codes, single = jh_read.run_front(wave, [entry], lanes)
        alone, batched = single[0], fronts[row]

        # Compare the front end, timing loop and early decisions
        assert codes[row].tolist() == single_codes, f"row {row}: PI codes differ"
        for name in FRONT_FIELDS:
            assert getattr(batched, name) == getattr(alone, name), f"row {row}: {name} differs"

        # Compare the final decisions, framing and clean test
        one, other = jh_read.Detection(alone, code), jh_read.Detection(batched, code)
        for name in DETECTION_FIELDS:
            assert getattr(one, name) == getattr(other, name), f"row {row}: {name} differs"
        for name in DETECTION_ARRAYS:
            assert same(getattr(one, name), getattr(other, name)), f"row {row}: {name} differs"

        # Compare the first two outer iterations on the slot contents
        if not one.clean and one.kind != "missed":
            loops = [jh_read.SectorLoop(d, code, lanes) for d in (one, other)]
            for loop in loops:
                loop.upto(2)
            assert len(loops[0].checkpoints) == len(loops[1].checkpoints) == 2
            for first, second in zip(loops[0].checkpoints, loops[1].checkpoints):
                for key, value in first.items():
                    assert same(value, second[key]), f"row {row}: checkpoint {key} differs"
        kinds.append(one.kind)
        print(f"[batch] {lanes} lanes seed {seed} row {row}: {one.kind} sync, clean "
              f"{one.clean}, asperity {alone.asperity}, {len(alone.early)} early decisions "
              f"alike", flush=True)

    # The rows must have taken the paths they were built for
    assert kinds[0] == "primary" and fronts[0].asperity is False
    assert fronts[3].asperity is True
    assert kinds[4] == "secondary" and kinds[5] == "missed"
