"""Bit and symbol packing helpers, MSB first."""

import numpy as np


def bytes_to_bits(data):
    """Bytes to bits, each byte MSB first."""
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8))


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def int_to_bits(value, width):
    """Integer to width bits, bit width-1 first."""
    return np.array([(value >> (width - 1 - i)) & 1 for i in range(width)], dtype=np.uint8)


def bits_to_words(bits, width):
    """Bits to integers of width bits, MSB first."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, width)
    weights = 1 << np.arange(width - 1, -1, -1, dtype=np.int64)
    return (bits * weights).sum(axis=1)


def words_to_bits(words, width):
    words = np.asarray(words, dtype=np.int64).reshape(-1, 1)
    shifts = np.arange(width - 1, -1, -1, dtype=np.int64)
    return ((words >> shifts) & 1).astype(np.uint8).reshape(-1)
