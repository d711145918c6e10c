"""Batched read model against single-sector runs"""

import numpy as np
import pytest

import jh_frontend
import jh_ldpc_code
import jh_model
import jh_pset
import jh_read
import jh_write
import test_fe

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


# Read B rising a few clocks after read A's gate falls, as in the front-end testbench. Every case
# is gap, ADC steps added to read A's last two blocks, ta_run and ta_threshold.
#
# Only gap 0 and the burst cases can tell whether read A's late blocks are kept out of read B.
# At gap 1 they are past the FIR step at the start and reach only P and C, which they leave
# cleared unless flagged. At gap 2 the one late block has only its output step left, and gap 3
# leaves none.
SOON_CASES = {"gap0": (0, 0, 2, 24), "gap1": (1, 0, 2, 24), "gap2": (2, 0, 2, 24),
              "gap3": (3, 0, 2, 24), "burst0": (0, 24, 1, 16), "burst1": (1, 24, 1, 16)}
SEED_STEP = 200


def soon_pset(ta_run, threshold):
    pset = jh_pset.defaults()
    pset["target"] = list(test_fe.SOON_TARGET)
    pset["ta_run"] = ta_run
    pset["ta_threshold"] = threshold
    return pset


def lane_values(word, first, count, width):
    values = [(word >> (first + width * k)) & ((1 << width) - 1) for k in range(count)]
    return [v - (1 << width) if v >> (width - 1) else v for v in values]


def decode_drive(word, lanes):
    """rd_start, gate, hold, early_valid, early bits and ADC codes of one script clock."""
    gate = bool(word >> 1 & 1)
    early_valid = bool(word >> 4 & 1)
    bits = [(word >> (8 + k)) & 1 for k in range(lanes)] if early_valid else None
    adc = lane_values(word, 16, lanes, 8) if gate else None
    return bool(word & 1), gate, bool(word >> 3 & 1), early_valid, bits, adc


def decode_state(word, lanes):
    """Output and flag of one script clock, and B, G and the taps before it."""
    out_width = 2 + 8 * lanes
    out = lane_values(word, 2, lanes, 8) if word & 1 else None
    base = lane_values(word, out_width, 1, 16)[0]
    gain = (word >> (out_width + 16)) & 0xFFFF
    taps = lane_values(word, out_width + 32, jh_frontend.FIR_TAPS, test_fe.TAP_BITS)
    return out, bool(word >> 1 & 1), base, gain, taps


def scalar_state(model):
    return {"B": model.base, "G": model.gain, "taps": list(model.taps),
            "history": list(model.history), "P": bool(model.previous_burst), "C": model.tail}


def batch_state(model, row):
    return {"B": int(model.base[row]), "G": int(model.gain[row]),
            "taps": model.taps[row].tolist(), "history": model.history[row].tolist(),
            "P": bool(model.previous_burst[row]), "C": int(model.tail[row])}


def soon_scripts(monkeypatch, lanes, pset, gap, raised):
    """Scripts of the front-end testbench case and of the same case on reseeded reads."""
    scripts = [test_fe.soon_script(lanes, pset, gap, raised)]
    original = test_fe.target_read

    def reseeded(samples, seed, offset, noise):
        return original(samples, seed + SEED_STEP, offset, noise)

    monkeypatch.setattr(test_fe, "target_read", reseeded)
    scripts.append(test_fe.soon_script(lanes, pset, gap, raised))
    monkeypatch.undo()
    return scripts


@pytest.mark.parametrize("lanes", [8, 4])
@pytest.mark.parametrize("name", list(SOON_CASES))
def test_batch_start_with_blocks_in_flight(monkeypatch, lanes, name):
    """A batch of two sectors and a single-sector front end per sector take the clock scripts
    of the front-end testbench's soon-start cases, whose read start finds blocks of the read
    before in flight. Every output, flag, B, G, tap, FIR history, P and C must be equal in
    every clock."""
    gap, raised, ta_run, threshold = SOON_CASES[name]
    pset = soon_pset(ta_run, threshold)
    scripts = soon_scripts(monkeypatch, lanes, pset, gap, raised)
    rows = [[decode_drive(word, lanes) for word in drive] for drive, _, _, _ in scripts]
    states = [state for _, state, _, _ in scripts]
    clocks = len(rows[0])

    # Check that the rows share their control and differ in their data
    for row, (_, _, counts, _) in enumerate(scripts):
        late = counts["late"]
        print(f"[batch] {lanes} lanes {name} row {row}: {late} blocks of read A leave after "
              f"read B starts, {counts['late_flagged']} of them flagged", flush=True)
        assert late == max(test_fe.FE_LATENCY - 1 - gap, 0)
        if raised:
            assert counts["late_flagged"] > 0, f"row {row}: no late block of read A is flagged"
    assert all(len(script) == clocks for script in rows)
    for n in range(clocks):
        controls = {(script[n][0], script[n][1], script[n][3]) for script in rows}
        assert len(controls) == 1, f"clock {n}: the rows differ in rd_start, gate or early_valid"
    assert any(rows[0][n][5] != rows[1][n][5] for n in range(clocks)), "the rows are alike"

    # Run the batch and a front end per row, clock by clock
    batch = jh_frontend.FrontEndBatch(pset, lanes, len(rows))
    singles = [jh_frontend.FrontEnd(pset, lanes) for _ in rows]
    differences = []
    for n in range(clocks):
        steps = [script[n] for script in rows]
        rd_start, gate, _, early_valid, _, _ = steps[0]
        outs, flags = [], []
        for row, single in enumerate(singles):
            _, _, hold, _, bits, adc = steps[row]

            # Replay the script on its own model first, so that the decoding is checked too
            out, flag, base, gain, taps = decode_state(states[row][n], lanes)
            assert (single.base, single.gain, single.taps) == (base, gain, taps), \
                f"row {row} clock {n}: the replayed registers differ from the script"
            outs.append(single.clock(rd_start=rd_start, gate=gate, adc=adc,
                                     early_valid=early_valid, early_bits=bits, hold=hold))
            flags.append(single.asperity)
            assert (outs[-1], flags[-1]) == (out, flag), \
                f"row {row} clock {n}: the replayed output differs from the script"
        batch_out = batch.clock(
            rd_start=rd_start, gate=gate,
            adc=np.array([step[5] for step in steps]) if gate else None,
            early_valid=early_valid,
            early_bits=np.array([step[4] for step in steps]) if early_valid else None,
            hold=np.array([step[2] for step in steps]))

        # Compare every row with its own front end
        for row, single in enumerate(singles):
            got = None if batch_out is None else batch_out[row].tolist()
            if got != outs[row]:
                differences.append((n, row, "output"))
            if bool(batch.asperity[row]) != flags[row]:
                differences.append((n, row, "flag"))
            alone, batched = scalar_state(single), batch_state(batch, row)
            differences += [(n, row, key) for key in alone if alone[key] != batched[key]]

    print(f"[batch] {lanes} lanes {name}: {clocks} clocks of {len(rows)} rows, "
          f"{len(differences)} differences", flush=True)
    assert not differences, (f"{len(differences)} differences, first (clock, row, field) "
                             f"{differences[:5]}")
