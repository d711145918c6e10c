"""The model's parameter-set layout against the register table of the specification."""

import re
from pathlib import Path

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
