"""Cross-checks of the RS errors-and-erasures decoder model."""

import os
from pathlib import Path

import numpy as np
import pytest

import jh_rs

BUILD = Path(os.environ.get("JH_BUILD", Path(__file__).resolve().parents[2] / "build"))
os.environ.setdefault("NUMBA_CACHE_DIR", str(BUILD / "numba"))


def corrupt(codeword, rng, errors, erasures):
    """Flip symbols at distinct random positions; erasure positions may hold any value."""
    word = list(codeword)
    positions = rng.choice(len(word), errors + erasures, replace=False)
    for p in positions[:errors]:
        word[p] ^= int(rng.integers(1, 4096))
    for p in positions[errors:]:
        word[p] = int(rng.integers(0, 4096))
    return word, sorted(int(p) for p in positions[errors:])


@pytest.mark.parametrize("parity,errors,erasures", [
    (40, 20, 0), (40, 0, 40), (40, 10, 20), (40, 19, 1), (64, 31, 2), (16, 3, 10), (2, 1, 0)])
def test_corrects_within_bound(parity, errors, erasures):
    rng = np.random.default_rng(parity * 100 + errors)
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codeword = jh_rs.encode(message, parity)
    received, erased = corrupt(codeword, rng, errors, erasures)
    result = jh_rs.decode(received, parity, erased)
    assert result is not None
    corrected, found, count = result
    print(f"2t={parity}: {found} errors and {count} erasures corrected")
    assert corrected == codeword
    assert found == errors and count == erasures


def test_beyond_bound_is_not_miscorrected_silently():
    rng = np.random.default_rng(5)
    parity = 16
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codeword = jh_rs.encode(message, parity)
    failures = 0
    for trial in range(20):
        received, _ = corrupt(codeword, rng, 9, 0)
        result = jh_rs.decode(received, parity)
        if result is None:
            failures += 1
        else:
            # A decoded word is always a codeword within distance t of the input
            assert not any(jh_rs.syndromes(result[0], parity))
            assert sum(a != b for a, b in zip(result[0], received)) <= parity // 2
    assert failures >= 18


def test_matches_reedsolo_decoder():
    import reedsolo
    rng = np.random.default_rng(8)
    parity = 40
    codec = reedsolo.RSCodec(nsym=parity, nsize=4095, c_exp=12, prim=0x1053, fcr=1, generator=2)
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codeword = jh_rs.encode(message, parity)
    received, erased = corrupt(codeword, rng, 12, 10)
    theirs = codec.decode(received, erase_pos=erased)[1]
    ours = jh_rs.decode(received, parity, erased)[0]
    assert [int(v) for v in theirs] == ours


def test_matches_galois_decoder():
    import galois
    field = galois.GF(2**12, irreducible_poly=0x1053)
    parity = 40
    code = galois.ReedSolomon(4095, 4095 - parity, field=field, c=1, alpha=field(2))
    rng = np.random.default_rng(9)
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codeword = jh_rs.encode(message, parity)
    received, _ = corrupt(codeword, rng, 20, 0)
    theirs, found = code.decode(field(received), output="codeword", errors=True)
    ours, ours_found, _ = jh_rs.decode(received, parity)
    assert [int(v) for v in theirs] == ours
    assert int(found) == ours_found == 20


def test_counts_located_errors_and_every_erasure():
    rng = np.random.default_rng(77)
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codeword = jh_rs.encode(message, 40)

    # Erase five symbols that are right and add three errors elsewhere
    received = list(codeword)
    positions = [int(p) for p in rng.choice(len(received), 8, replace=False)]
    for p in positions[5:]:
        received[p] ^= 0x5A5
    corrected, errors, erasures = jh_rs.decode(received, 40, positions[:5])
    print(f"{errors} errors located outside 5 right erasures, {erasures} erasures")
    assert corrected == codeword
    assert (errors, erasures) == (3, 5)
