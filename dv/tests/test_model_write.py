"""Cross-checks of the write path model against independent implementations."""

import os
from pathlib import Path

import numpy as np
import pytest

import jh_crc
import jh_mask
import jh_rs
import jh_write
from jh_bits import bits_to_words, bytes_to_bits, int_to_bits

BUILD = Path(os.environ.get("JH_BUILD", Path(__file__).resolve().parents[2] / "build"))
os.environ.setdefault("NUMBA_CACHE_DIR", str(BUILD / "numba"))


def random_sector(seed):
    rng = np.random.default_rng(seed)
    return rng.integers(0, 256, jh_write.DATA_BYTES, dtype=np.uint8).tobytes(), int(rng.integers(0, 1 << 48))


def crc_by_division(bits, lba):
    """CRC as the remainder of preset x^n + d(x) x^32 over GF(2), using Python integers."""
    n = len(bits)
    dividend = jh_crc.preset(lba) << n
    dividend ^= (int("".join(str(int(b)) for b in bits), 2) if n else 0) << 32
    poly = (1 << 32) | jh_crc.POLY
    for degree in range(dividend.bit_length() - 1, 31, -1):
        if (dividend >> degree) & 1:
            dividend ^= poly << (degree - 32)
    return dividend


@pytest.mark.parametrize("seed", range(3))
def test_crc_three_ways(seed):
    data, lba = random_sector(seed)
    table = jh_crc.crc32(data, lba)
    bitwise = jh_crc.crc32_bits(bytes_to_bits(data), lba)
    division = crc_by_division(bytes_to_bits(data), lba)
    print(f"seed {seed}: crc {table:08x}")
    assert table == bitwise == division


def test_crc_preset_uses_upper_lba():
    assert jh_crc.preset(0x123456789ABC) == (0x56789ABC ^ 0x12340000)
    data = bytes(jh_write.DATA_BYTES)
    assert jh_crc.crc32(data, 1 << 40) != jh_crc.crc32(data, 0)
    assert jh_crc.crc32(data, 0) == 0


def test_crc_detects_flip():
    data, lba = random_sector(7)
    crc = jh_crc.crc32(data, lba)
    flipped = bytearray(data)
    flipped[1000] ^= 0x10
    assert not jh_crc.check(bytes(flipped), lba, crc)
    assert not jh_crc.check(data, lba ^ 1, crc)


@pytest.mark.parametrize("parity", [2, 16, 40, 64])
def test_rs_encoder_against_reedsolo(parity):
    import reedsolo
    rng = np.random.default_rng(parity)
    message = [int(v) for v in rng.integers(0, 4096, jh_rs.K)]
    codec = reedsolo.RSCodec(nsym=parity, nsize=4095, c_exp=12, prim=0x1053, fcr=1, generator=2)
    expected = [int(v) for v in codec.encode(message)]
    print(f"2t={parity}: reedsolo parity tail {expected[-3:]}")
    assert jh_rs.encode(message, parity) == expected


def galois_code(parity):
    import galois
    field = galois.GF(2**12, irreducible_poly=0x1053)
    return field, galois.ReedSolomon(4095, 4095 - parity, field=field, c=1, alpha=field(2))


@pytest.mark.parametrize("parity", [8, 40])
def test_rs_encoder_against_galois(parity):
    field, code = galois_code(parity)
    rng = np.random.default_rng(100 + parity)
    message = rng.integers(0, 4096, jh_rs.K)
    expected = [int(v) for v in code.encode(field(message))]
    assert len(expected) == jh_rs.K + parity
    assert jh_rs.encode(list(message), parity) == expected


def test_rs_zero_parity_is_message():
    message = list(range(jh_rs.K))
    assert jh_rs.encode(message, 0) == message


def test_mask_written_words_hold_zero_and_one():
    data, lba = random_sector(11)
    bits = jh_mask.encode(jh_write.user_bits(data, lba))
    words = bits_to_words(bits, 16)
    assert bits.size == jh_mask.OUTPUT_BITS == 32960
    assert np.all((words != 0) & (words != 0xFFFF))
    assert np.array_equal(jh_mask.decode(bits)[:32808], jh_write.user_bits(data, lba))


def test_mask_constant_data_words():
    for value in (0x0000, 0xFFFF, 0x9600, 0x69FF):
        words = [value] * jh_mask.WORDS
        out = jh_mask.encode_words(words)
        assert all(w not in (0, 0xFFFF) for w in out)
        assert jh_mask.decode_words(out)[0] == words


def test_mask_superblock_excluding_228_candidates():
    """Superblock 0 excludes candidates 0..227 (half of them as complements)."""
    words = [0x1234] * jh_mask.WORDS
    for index in range(228):
        mask = jh_mask.candidate(index)
        words[index] = mask if index % 2 == 0 else mask ^ 0xFFFF
    assert int(jh_mask.excluded(words[:228]).sum()) == 228
    out = jh_mask.encode_words(words)
    assert out[0] == jh_mask.candidate(228)
    assert all(w not in (0, 0xFFFF) for w in out)
    assert jh_mask.decode_words(out)[0] == words


def test_mask_choice_is_smallest_free():
    words = [jh_mask.candidate(0), jh_mask.candidate(2) ^ 0xFFFF] + [0x1111] * 226
    assert jh_mask.choose_mask(words) == jh_mask.candidate(1)


@pytest.fixture(scope="module")
def code():
    import jh_ldpc_code
    return jh_ldpc_code.tables()


@pytest.fixture(scope="module")
def h_matrix(code):
    return code.matrix().astype(np.int32)


@pytest.mark.parametrize("seed,parity", [(0, 40), (1, 0), (2, 64), (3, 2)])
def test_sector_encode_and_h_check(seed, parity, code, h_matrix):
    data, lba = random_sector(seed)
    pset = jh_write.pset_defaults(rs_parity=parity)
    sector = jh_write.encode_sector(data, lba, pset)
    print(f"sector seed {seed} 2t={parity} lba {lba:012x}")

    # Sizes of every intermediate form
    assert len(sector["symbols"]) == 2734
    assert sector["modulated"].size == 32960
    assert len(sector["rs"]) == 2747 + parity
    assert sector["info"].size == 33792
    assert sector["codeword"].size == sector["written"].size == 35328

    # Symbols carry data then CRC then zeros
    bits = np.concatenate([bytes_to_bits(data), int_to_bits(jh_crc.crc32(data, lba), 32),
                           np.zeros(8, dtype=np.uint8)])
    assert list(bits_to_words(bits, 12)) == sector["symbols"]

    # RS codeword is a codeword and the pad alternates
    assert not any(jh_rs.syndromes(sector["rs"], parity))
    start = 12 * (2747 + parity)
    assert np.array_equal(sector["info"][start:], np.arange(start, 33792) % 2)

    # H c = 0 with a plain matrix product
    syndrome = (h_matrix @ sector["codeword"].astype(np.int32)) % 2
    assert not syndrome.any()
    assert np.array_equal(sector["codeword"][:33792], sector["info"])

    # Round trip through the read-side inverses
    result = jh_write.decode_info(sector["codeword"][:33792], lba, parity)
    assert result["ok"] and result["data"] == data


def test_h_check_fails_on_flipped_bit(code, h_matrix):
    data, lba = random_sector(5)
    codeword = jh_write.encode_sector(data, lba)["codeword"].copy()
    codeword[12345] ^= 1
    assert ((h_matrix @ codeword.astype(np.int32)) % 2).sum() == 3
    assert not code.check(codeword)


def test_written_order_places_parity_pairs(code):
    order = code.written_to_codeword
    assert sorted(order.tolist()) == list(range(35328))
    offsets = code.pair_offset
    pair = 0
    for group in range(138):
        pairs = 6 if group < 78 else 5
        for offset in offsets[:pairs]:
            base = group * 256 + offset
            assert order[base] == 33792 + 2 * pair
            assert order[base + 1] == 33792 + 2 * pair + 1
            pair += 1
    assert pair == 768
    info_positions = order[order < 33792]
    assert np.array_equal(info_positions, np.arange(33792))


def test_frame_layout():
    data, lba = random_sector(9)
    pset = jh_write.pset_defaults(preamble_bits=128)
    sector = jh_write.encode_sector(data, lba, pset)
    nrz = sector["nrz"]
    written = sector["written"]
    assert nrz.size == 128 + 16 + 35328 + 16 + 32
    assert nrz[:8].tolist() == [1, 1, 0, 0, 1, 1, 0, 0]
    assert nrz[128:144].tolist() == int_to_bits(0xF791, 16).tolist()
    assert np.array_equal(nrz[144:144 + 17664], written[:17664])
    assert nrz[144 + 17664:160 + 17664].tolist() == int_to_bits(0xF748, 16).tolist()
    assert np.array_equal(nrz[160 + 17664:160 + 35328], written[17664:])
    assert nrz[-32:].tolist() == [1, 1, 0, 0] * 8


def test_frame_split_fragments():
    data, lba = random_sector(10)
    pset = jh_write.pset_defaults(preamble_bits=128)
    written = jh_write.encode_sector(data, lba, pset)["written"]
    first, second = jh_write.frame_split(written, pset, 10000)
    assert first.size == 128 + 16 + 10000
    assert second.size == 64 + 16 + (35328 - 10000) + 16 + 32
    assert np.array_equal(second[80:80 + 7664], written[10000:17664])
    late_first, late_second = jh_write.frame_split(written, pset, 20000)
    assert late_first.size == 128 + 16 + 20000 + 16
    assert late_second.size == 64 + 16 + 15328 + 32


def test_encoder_and_order_agree_with_code_module(code):
    import jh_code
    other = jh_code.Code.load(Path(__file__).resolve().parents[2] / "rtl" / "jh_code_main_pkg.sv")
    info = np.random.default_rng(21).integers(0, 2, 33792).astype(np.uint8)
    assert np.array_equal(code.encode(info), other.encode(info))
    assert np.array_equal(code.written_to_codeword, other.written_to_codeword())
