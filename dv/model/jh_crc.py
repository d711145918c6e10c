"""Sector CRC-32 seeded with the logical block address."""

import numpy as np

POLY = 0x04C11DB7
MASK32 = 0xFFFFFFFF


def preset(lba):
    """Return the CRC register preset for a 48-bit LBA."""
    lba &= (1 << 48) - 1
    return ((lba & MASK32) ^ ((lba >> 32) << 16)) & MASK32


def _make_table():
    table = []
    for byte in range(256):
        register = byte << 24
        for _ in range(8):
            if register & 0x80000000:
                register = ((register << 1) ^ POLY) & MASK32
            else:
                register = (register << 1) & MASK32
        table.append(register)
    return table


TABLE = _make_table()


def crc32(data, lba):
    """CRC of the data bytes, MSB first, no final XOR (table driven)."""
    register = preset(lba)
    for byte in bytes(data):
        register = ((register << 8) & MASK32) ^ TABLE[((register >> 24) ^ byte) & 0xFF]
    return register


def crc32_bits(bits, lba):
    """CRC of a bit sequence, one bit at a time (bitwise reference)."""
    register = preset(lba)
    for bit in np.asarray(bits, dtype=np.uint8).tolist():
        feedback = ((register >> 31) & 1) ^ bit
        register = (register << 1) & MASK32
        if feedback:
            register ^= POLY
    return register


def check(data, lba, crc):
    """True when the stored CRC matches the data and LBA."""
    return crc32(data, lba) == (crc & MASK32)
