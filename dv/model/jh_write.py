"""Write path model: CRC, mask code, RS, LDPC, parity placement and framing."""

import numpy as np

import jh_crc
import jh_ldpc_code
import jh_mask
import jh_pset
import jh_rs
from jh_bits import bits_to_words, bytes_to_bits, int_to_bits, words_to_bits

DATA_BYTES = 4096
DATA_BITS = DATA_BYTES * 8
SYM_BITS = 12
USER_SYMS = 2734
USER_BITS = USER_SYMS * SYM_BITS
MOD_BITS = 32960
RS_K = 2747
INFO_BITS = 33792
CW_BITS = 35328

# Register reset values of one parameter set
DEFAULT_PSET = jh_pset.defaults()


def pset_defaults(**overrides):
    pset = dict(DEFAULT_PSET)
    pset.update(overrides)
    return pset


def effective_parity(rs_parity):
    return jh_pset.legal_parity(rs_parity)


def two_t_pattern(count, phase=0):
    """The 2T pattern 1,1,0,0,... starting at the given phase."""
    index = np.arange(phase, phase + count)
    return ((index % 4) < 2).astype(np.uint8)


def mark_bits(pattern, length):
    """Mark bits, bit length-1 first."""
    return int_to_bits(int(pattern) & ((1 << length) - 1), length)


def user_bits(data, lba):
    """Data bits, CRC bits and 8 zero bits (32,808 bits)."""
    data = bytes(data)
    assert len(data) == DATA_BYTES
    crc = jh_crc.crc32(data, lba)
    return np.concatenate([bytes_to_bits(data), int_to_bits(crc, 32), np.zeros(8, dtype=np.uint8)])


def rs_message(modulated):
    """32,960 modulated bits plus 4 zero bits as 2,747 symbols."""
    bits = np.concatenate([np.asarray(modulated, dtype=np.uint8), np.zeros(4, dtype=np.uint8)])
    return [int(s) for s in bits_to_words(bits, SYM_BITS)]


def info_field(rs_codeword):
    """RS codeword bits then the alternating pad up to 33,792 bits."""
    bits = words_to_bits(rs_codeword, SYM_BITS)
    pad_index = np.arange(bits.size, INFO_BITS)
    return np.concatenate([bits, (pad_index % 2).astype(np.uint8)])


def encode_sector(data, lba, pset=None):
    """Encode one 4 KiB sector into every intermediate form and its framed NRZ."""
    pset = jh_pset.committed(pset_defaults() if pset is None else pset_defaults(**pset))
    parity = pset["rs_parity"]

    ubits = user_bits(data, lba)
    symbols = [int(s) for s in bits_to_words(ubits, SYM_BITS)]
    modulated = jh_mask.encode(ubits).astype(np.uint8)
    rs = jh_rs.encode(rs_message(modulated), parity)
    info = info_field(rs)
    code = jh_ldpc_code.tables()
    codeword = code.encode(info)
    written = codeword[code.written_to_codeword]
    return {
        "symbols": symbols,
        "modulated": modulated,
        "rs": rs,
        "info": info,
        "codeword": codeword,
        "written": written,
        "nrz": frame(written, pset),
    }


def frame(written, pset, start=0, stop=None, preamble_bits=None):
    """Framed NRZ of written codeword bits start..stop-1 as one gate fragment."""
    stop = CW_BITS if stop is None else stop
    length = int(pset["mark_len"])
    preamble_bits = int(pset["preamble_bits"]) if preamble_bits is None else preamble_bits
    offset = int(pset["secondary_offset"])
    parts = [two_t_pattern(preamble_bits), mark_bits(pset["mark_primary"], length)]
    if start <= offset < stop or (offset == stop == CW_BITS):
        parts += [written[start:offset], mark_bits(pset["mark_secondary"], length), written[offset:stop]]
    else:
        parts.append(written[start:stop])
    if stop == CW_BITS:
        parts.append(two_t_pattern(int(pset["postamble_bits"])))
    return np.concatenate(parts).astype(np.uint8)


def frame_split(written, pset, split_bit):
    """The two fragments of a split sector."""
    first = frame(written, pset, 0, split_bit)
    second = frame(written, pset, split_bit, CW_BITS, int(pset["split_preamble_bits"]))
    return first, second


def first_fragment_bits(pset, split_bit):
    """Bits of a split sector's first gate up to and including codeword bit split_bit-1."""
    length = int(pset["mark_len"])
    bits = int(pset["preamble_bits"]) + length + split_bit
    if int(pset["secondary_offset"]) < split_bit:
        bits += length
    return bits


def first_fragment_complete(pset, split_bit, gate_clocks, lanes):
    """A first gate ends at the split when it writes bit split_bit-1, else it aborts the sector."""
    return gate_clocks * lanes >= first_fragment_bits(pset, split_bit)


# Read-side inverses


def info_to_rs(info, parity):
    """RS codeword symbols from the LDPC info bits."""
    bits = np.asarray(info, dtype=np.uint8)[: (RS_K + parity) * SYM_BITS]
    return [int(s) for s in bits_to_words(bits, SYM_BITS)]


def rs_to_user(rs_message_symbols):
    """Unmask the RS message and split it into data bytes and stored CRC."""
    bits = words_to_bits(rs_message_symbols[:RS_K], SYM_BITS)[:MOD_BITS]
    demod = jh_mask.decode(bits)
    data = np.packbits(demod[:DATA_BITS]).tobytes()
    crc = int(bits_to_words(demod[DATA_BITS:DATA_BITS + 32], 32)[0])
    return data, crc


def decode_info(info, lba, parity, erasures=()):
    """RS-decode an info field and check CRC and LBA; returns a small dict."""
    received = info_to_rs(info, parity)
    result = jh_rs.decode(received, parity, erasures)
    if result is None:
        data, crc = rs_to_user(received)
        return {"ok": False, "cause": "rs", "data": data, "errors": 0, "erasures": len(erasures)}
    corrected, errors, erased = result
    data, crc = rs_to_user(corrected)
    ok = jh_crc.check(data, lba, crc)
    return {"ok": ok, "cause": "none" if ok else "crc", "data": data, "errors": errors,
            "erasures": erased}
