"""The model's parameter-set layout against the register table of the specification."""

import re
from pathlib import Path

import numpy as np

import jh_pset

SPEC = Path(__file__).resolve().parents[2] / "doc" / "interface.rst"


def spec_rows():
    """(word, bits, field, reset) rows of the parameter-set word table."""
    text = SPEC.read_text()
    section = text[text.index("Parameter-set words"):text.index("Iteration schedule")]
    cells = re.findall(r"^   \* - (.*)\n     - (.*)\n     - (.*)\n     - (.*)\n", section, re.M)
    return [(w.strip(), b.strip(), f.strip().strip("`"), r.strip()) for w, b, f, r in cells
            if w.strip() != "Word"]


def test_every_scalar_field_matches_the_table():
    fields = {name: (word, low, width, reset) for word, low, width, name, reset in jh_pset.FIELDS
              if isinstance(name, str)}
    rows = [row for row in spec_rows() if row[2] in fields]
    assert len(rows) == len(fields)
    for word, bits, name, reset in rows:
        model_word, low, width, model_reset = fields[name]
        high, _, bottom = bits.partition(":")
        print(f"{name}: word {word} bits {bits} reset {reset}")
        assert int(word) == model_word
        assert (int(high), int(bottom)) == (low + width - 1, low)
        assert int(reset.replace(",", ""), 0) == model_reset


def test_reset_words_are_consistent():
    words = jh_pset.words(jh_pset.defaults())
    assert len(words) == jh_pset.WORDS == 19
    assert words[18] == 512 | 128 << 16 | 8 << 24
    assert words[13] == 128 << 16
    assert words[4] == 16 | 32 << 8 | 16 << 16


def test_commit_makes_rs_parity_legal():
    # Expected values from the rule min(rs_parity with bit 0 cleared, 64)
    for written, legal in ((41, 40), (25, 24), (85, 64), (0, 0), (1, 0), (64, 64), (127, 64)):
        pset = jh_pset.committed(dict(jh_pset.defaults(), rs_parity=written))
        print(f"rs_parity {written} commits as {pset['rs_parity']}")
        assert pset["rs_parity"] == legal


def read_back(written_pset, flips, seed=3):
    """Write one sector with a set, flip some written bits and read it with the same set."""
    import jh_model
    import jh_read
    import jh_write

    lanes = 8
    data = np.random.default_rng(seed).integers(0, 256, jh_write.DATA_BYTES,
                                                dtype=np.uint8).tobytes()
    lba = 0x41
    encoded = jh_write.encode_sector(data, lba, written_pset)
    written = encoded["written"].copy()
    written[np.random.default_rng(seed + 1).permutation(jh_write.CW_BITS)[:flips]] ^= 1
    nrz = jh_write.frame(written, jh_write.pset_defaults(**written_pset))
    rise = jh_model.READ_FIRST_GATE
    gate = -(-nrz.size // lanes) + jh_model.GATE_EXTRA_CLOCKS
    entry = {"tag": 0, "lba": lba, "pset": written_pset, "pset_id": 0, "rise": rise,
             "gate": gate, "written": data, "snr_db": None, "asperities": ()}
    wave = jh_model.read_waveform([entry], [(rise * lanes, nrz)], (rise + gate + 300) * lanes,
                                  lanes, seed)
    _, results, _ = jh_read.model_reads(wave, [entry], lanes)
    return data, encoded, results[0]


def test_odd_rs_parity_writes_and_reads_back_as_the_even_value():
    import jh_read
    import jh_write

    odd = dict(jh_pset.defaults(), rs_parity=41)
    even = dict(jh_pset.defaults(), rs_parity=40)

    # Write with 2t = 40 and read a clean sector back
    data, encoded, result = read_back(odd, 0)
    status = result["status"]
    print(f"rs_parity 41: {len(encoded['rs'])} RS symbols, code {status['code']} "
          f"cause {status['cause']}")
    assert len(encoded["rs"]) == 2747 + 40
    assert status["code"] == jh_read.SC_OK and result["data"] == data
    assert np.array_equal(encoded["written"], jh_write.encode_sector(data, 0x41, even)["written"])

    # A sector that needs the loop sees the pad of 2t = 40 in every pass
    _, _, odd_result = read_back(odd, 16)
    _, _, even_result = read_back(even, 16)
    odd_passes = odd_result["sector"]["loop"].checkpoints[:odd_result["sector"]["iterations"]]
    even_passes = even_result["sector"]["loop"].checkpoints[:even_result["sector"]["iterations"]]
    print(f"rs_parity 41 and 40 with 16 flipped bits: codes {odd_result['status']['code']} "
          f"and {even_result['status']['code']}, {len(odd_passes)} and {len(even_passes)} passes")
    assert odd_result["status"] == dict(even_result["status"])
    assert odd_result["status"]["code"] == jh_read.SC_OK
    assert len(odd_passes) == len(even_passes) > 0
    for odd_pass, even_pass in zip(odd_passes, even_passes):
        assert np.array_equal(odd_pass["siso_extrinsic"], even_pass["siso_extrinsic"])
