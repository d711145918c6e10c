"""Checks on the generated LDPC code packages."""

import itertools
import pathlib
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import jh_code  # noqa: E402

PACKAGES = {
    "main": ROOT / "rtl" / "jh_code_main_pkg.sv",
    "proof": ROOT / "rtl" / "jh_code_proof_pkg.sv",
}
DEC_PIPE = 12
MIN_PAIR_GAP = 20
PROXIMITY_SPACING = 3


def report(text):
    print(f"code tables: {text}", flush=True)


@pytest.fixture(scope="module", params=sorted(PACKAGES))
def code(request):
    report(f"parsing {PACKAGES[request.param].name}")
    loaded = jh_code.Code.load(PACKAGES[request.param])
    loaded.name = request.param
    return loaded


def parity_check_rows(code, packed, codeword):
    # Multiply bit-packed H by a codeword over GF(2)
    bits = np.zeros(packed.shape[1] * 64, dtype=np.uint8)
    bits[: code.n] = codeword
    words = np.packbits(bits, bitorder="little").view("<u8")
    return (np.bitwise_count(packed & words[None, :]).sum(axis=1) & 1).astype(np.uint8)


def test_sizes(code):
    assert code.n == code.z * code.nb
    assert code.k == code.z * code.kb
    assert code.kb + code.mb == code.nb
    assert 1 << code.shift_w == code.z
    assert code.col_w == max(1, (code.nb - 1).bit_length())
    if code.name == "main":
        assert (code.z, code.mb, code.nb, code.kb, code.dv, code.dc) == (256, 6, 138, 132, 3, 69)
        assert (code.n, code.k) == (35328, 33792)
    else:
        assert (code.z, code.nb) == (8, 4)
    for name in ("LAYER_COL", "LAYER_SHIFT", "LAYER_VALID", "LAYER_FIRST", "LAYER_LAST"):
        assert np.array(code.params[name]).shape == (code.mb, code.dc), name
    assert code.pinv_out.size == code.pinv_in.size == code.pinv_shift.size == code.pinv_terms


def test_weights(code):
    base = code.base_shifts() >= 0
    columns = base.sum(axis=0)
    rows = base.sum(axis=1)
    report(f"{code.name}: column weights {sorted(set(columns.tolist()))}, row weights {rows.tolist()}")
    assert columns.max() == code.dv
    assert columns.min() >= 1
    assert rows.max() == code.dc
    assert np.array_equal(rows, code.layer_valid.sum(axis=1))
    if code.name == "main":
        assert np.all(columns == 3)
        assert np.all(rows == 69)


def test_layer_schedule(code):
    base = code.base_shifts() >= 0
    assert np.all(code.layer_col[code.layer_valid] < code.nb)
    assert np.all(code.layer_shift < code.z)
    seen = np.zeros(code.nb, dtype=np.int64)
    for layer in range(code.mb):
        for col, valid, first, last in zip(
            code.layer_col[layer], code.layer_valid[layer], code.layer_first[layer], code.layer_last[layer]
        ):
            if not valid:
                assert not first and not last
                continue
            layers = np.nonzero(base[:, col])[0]
            assert first == (layer == layers[0]), (layer, col)
            assert last == (layer == layers[-1]), (layer, col)
            seen[col] += 1
    assert np.array_equal(seen, base.sum(axis=0))
    assert code.layer_first.sum() == code.nb
    assert code.layer_last.sum() == code.nb


def test_schedule_gap(code):
    # Recompute the read distance between consecutive touches of every column
    touches = [[] for _ in range(code.nb)]
    for layer in range(code.mb):
        for pos in np.nonzero(code.layer_valid[layer])[0]:
            touches[code.layer_col[layer, pos]].append(layer * code.dc + pos)
    gaps = [b - a for times in touches for a, b in zip(times, times[1:] + [times[0] + code.mb * code.dc])]
    report(f"{code.name}: schedule minimum gap {min(gaps)}")
    assert min(gaps) == code.schedule_min_gap
    if code.name == "main":
        assert code.schedule_min_gap >= DEC_PIPE


def test_no_four_cycles(code):
    # Every two checks share at most one bit
    bits = code.check_bits()
    owner = {}
    for check, row in enumerate(bits):
        for bit in row[row >= 0]:
            owner.setdefault(int(bit), []).append(check)
    shared = {}
    for checks in owner.values():
        for pair in itertools.combinations(sorted(checks), 2):
            shared[pair] = shared.get(pair, 0) + 1
    report(f"{code.name}: {len(shared)} check pairs share a bit")
    assert max(shared.values()) == 1


@pytest.fixture(scope="module")
def main_code():
    return jh_code.Code.load(PACKAGES["main"])


def test_block_differences(main_code):
    # Keep every info column's block-row difference clear of the other shared columns
    code = main_code
    shifts = code.base_shifts()
    for a, b in itertools.combinations(range(code.mb), 2):
        both = np.nonzero((shifts[a] >= 0) & (shifts[b] >= 0))[0]
        diff = (shifts[a, both] - shifts[b, both]) % code.z
        apart = np.abs(diff[:, None] - diff[None, :])
        apart = np.minimum(apart, code.z - apart)
        np.fill_diagonal(apart, code.z)
        info = both < code.kb
        assert apart[info].min() >= PROXIMITY_SPACING, (a, b)
        assert apart.min() >= 1, (a, b)


def test_written_neighbours_never_share_a_check(code):
    order = code.written_to_codeword()
    bits = code.check_bits()
    check_of = np.full((code.n, code.dv), -1, dtype=np.int64)
    fill = np.zeros(code.n, dtype=np.int64)
    for check, row in enumerate(bits):
        for bit in row[row >= 0]:
            check_of[bit, fill[bit]] = check
            fill[bit] += 1
    left = check_of[order[:-1]]
    right = check_of[order[1:]]
    clash = (left[:, :, None] == right[:, None, :]) & (left[:, :, None] >= 0)
    assert not clash.any()


def test_full_rank(code):
    packed = code.packed_h()
    rank = jh_code.gf2_rank(packed, code.n)
    report(f"{code.name}: rank of H {rank} of {code.mb * code.z}")
    assert rank == code.mb * code.z


def test_parity_part_invertible(code):
    shifts = code.base_shifts()[:, code.kb:]
    base = (shifts >= 0).astype(np.uint8)
    packed_base = np.packbits(base, axis=1, bitorder="little").astype(np.uint64)
    assert jh_code.gf2_rank(packed_base, code.mb) == code.mb
    dense = np.zeros((code.mb * code.z, code.mb * code.z), dtype=np.uint8)
    rows = np.arange(code.z)
    for a, p in zip(*np.nonzero(shifts >= 0)):
        dense[a * code.z + rows, p * code.z + (rows + shifts[a, p]) % code.z] = 1
    packed = np.packbits(dense, axis=1, bitorder="little")
    packed = np.pad(packed, ((0, 0), (0, (-packed.shape[1]) % 8))).view("<u8")
    assert jh_code.gf2_rank(packed, code.mb * code.z) == code.mb * code.z


def test_pinv_table_order(code):
    keys = list(zip(code.pinv_out.tolist(), code.pinv_in.tolist()))
    assert keys == sorted(keys)
    assert np.all(code.pinv_out < code.mb) and np.all(code.pinv_in < code.mb)
    assert np.all(code.pinv_shift < code.z)
    report(f"{code.name}: {code.pinv_terms} parity inverse terms")


def test_encoder_identity(code):
    rng = np.random.default_rng(7)
    packed = code.packed_h()
    info_cases = [np.zeros(code.k, dtype=np.uint8), np.ones(code.k, dtype=np.uint8)]
    info_cases += [rng.integers(0, 2, code.k, dtype=np.uint8) for _ in range(3)]
    for index, info in enumerate(info_cases):
        codeword = code.encode(info)
        assert np.array_equal(codeword[: code.k], info)
        assert not parity_check_rows(code, packed, codeword).any(), index
        assert not code.syndrome(codeword).any(), index
        report(f"{code.name}: codeword {index} has zero syndrome")


def test_wrong_term_table_fails(code):
    rng = np.random.default_rng(11)
    packed = code.packed_h()
    info = rng.integers(0, 2, code.k, dtype=np.uint8)
    syndrome = code.info_syndrome(info)
    wrong_shift = code.pinv_shift.copy()
    wrong_shift[0] = (wrong_shift[0] + 1) % code.z
    tables = [
        (code.pinv_out, code.pinv_in, wrong_shift),
        (code.pinv_out[1:], code.pinv_in[1:], code.pinv_shift[1:]),
        (code.pinv_out, (code.pinv_in + 1) % code.mb, code.pinv_shift),
    ]
    for out, src, shift in tables:
        parity = code.parity(syndrome, out, src, shift).reshape(-1)
        codeword = np.concatenate([info, parity])
        assert parity_check_rows(code, packed, codeword).any()


def test_placement(code):
    if code.name != "main":
        assert code.pair_offset is None
        assert np.array_equal(code.written_to_codeword(), np.arange(code.n))
        return
    offsets = np.array(code.pair_offset)
    assert len(offsets) == code.pairs_full == 6
    assert code.groups_full == 78
    assert np.all(np.diff(offsets) > 0)
    assert offsets[0] >= 0 and offsets[-1] + 2 <= code.z
    for used in (code.pairs_full, code.pairs_full - 1):
        starts = offsets[:used]
        gaps = np.diff(np.append(starts, offsets[0] + code.z)) - 2
        assert gaps.min() >= MIN_PAIR_GAP, used
    pairs = code.groups_full * code.pairs_full + (code.nb - code.groups_full) * (code.pairs_full - 1)
    assert pairs == 768 == (code.n - code.k) // 2
    written = code.written_to_codeword()
    back = code.codeword_to_written()
    assert np.array_equal(np.sort(written), np.arange(code.n))
    assert np.array_equal(back[written], np.arange(code.n))
    # Pair j holds parity bits 2j and 2j+1, info bits fill the rest in order
    parity_positions = back[code.k:]
    assert np.all(np.diff(parity_positions) > 0)
    assert np.all(parity_positions[1::2] == parity_positions[0::2] + 1)
    assert np.all(np.diff(back[: code.k]) > 0)
    first_group = parity_positions[parity_positions < code.z]
    assert np.array_equal(first_group[0::2], offsets)
    report("main: placement holds 768 pairs")
