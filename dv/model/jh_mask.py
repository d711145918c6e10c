"""Mask modulation code over 16-bit words in superblocks."""

import numpy as np

from jh_bits import bits_to_words, words_to_bits

WORD_BITS = 16
WORDS = 2051
SUPERBLOCK_WORDS = 228
SUPERBLOCKS = 9
MASK_PREFIX = 0x96
CANDIDATES = 256
INPUT_BITS = 32816
OUTPUT_WORDS = WORDS + SUPERBLOCKS
OUTPUT_BITS = OUTPUT_WORDS * WORD_BITS


def candidate(index):
    return (MASK_PREFIX << 8) | (index & 0xFF)


def superblock_sizes():
    return [SUPERBLOCK_WORDS] * (SUPERBLOCKS - 1) + [WORDS - SUPERBLOCK_WORDS * (SUPERBLOCKS - 1)]


def excluded(words):
    """Exclusion vector of the 256 candidates for one superblock."""
    vector = np.zeros(CANDIDATES, dtype=bool)
    for word in words:
        word = int(word)
        for value in (word, word ^ 0xFFFF):
            if (value >> 8) == MASK_PREFIX:
                vector[value & 0xFF] = True
    return vector


def choose_mask(words):
    """Smallest candidate that no word of the superblock excludes."""
    free = np.flatnonzero(~excluded(words))
    if free.size == 0:
        raise ValueError("every mask candidate excluded")
    return candidate(int(free[0]))


def encode_words(words):
    """2,051 data words to 2,060 written words."""
    words = [int(w) for w in words]
    assert len(words) == WORDS
    out = []
    start = 0
    for size in superblock_sizes():
        block = words[start:start + size]
        mask = choose_mask(block)
        out.append(mask)
        out.extend(w ^ mask for w in block)
        start += size
    return out


def decode_words(written):
    """2,060 written words back to 2,051 data words and the masks used."""
    written = [int(w) for w in written]
    assert len(written) == OUTPUT_WORDS
    out = []
    masks = []
    start = 0
    for size in superblock_sizes():
        mask = written[start]
        masks.append(mask)
        out.extend(w ^ mask for w in written[start + 1:start + 1 + size])
        start += size + 1
    return out, masks


def encode(bits):
    """32,808 user bits (8 zero pad bits are added) to 32,960 modulated bits."""
    bits = np.asarray(bits, dtype=np.uint8)
    if bits.size == INPUT_BITS - 8:
        bits = np.concatenate([bits, np.zeros(8, dtype=np.uint8)])
    assert bits.size == INPUT_BITS
    return words_to_bits(encode_words(bits_to_words(bits, WORD_BITS)), WORD_BITS)


def decode(bits):
    """32,960 modulated bits to 32,816 bits (user bits and pad)."""
    words, _ = decode_words(bits_to_words(np.asarray(bits), WORD_BITS))
    return words_to_bits(words, WORD_BITS)
