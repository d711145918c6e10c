"""Parameter-set register words and their reset values."""

# (word, low bit, width, field, reset); indexed fields carry their index
FIELDS = [
    (0, 0, 12, "preamble_bits", 320),
    (0, 16, 8, "split_preamble_bits", 64),
    (0, 24, 8, "postamble_bits", 32),
    (1, 0, 24, "mark_primary", 0x00F791),
    (1, 24, 5, "mark_len", 16),
    (2, 0, 24, "mark_secondary", 0x00F748),
    (2, 24, 3, "mark_tolerance", 2),
    (3, 0, 16, "secondary_offset", 17664),
    (3, 16, 12, "search_window", 64),
    (4, 0, 7, ("target", 0), 16),
    (4, 8, 7, ("target", 1), 32),
    (4, 16, 7, ("target", 2), 16),
    (4, 24, 7, ("target", 3), 0),
    (5, 0, 7, ("target", 4), 0),
    (5, 8, 4, "lms_shift", 3),
    (5, 12, 4, "gain_shift", 6),
    (5, 16, 4, "baseline_shift", 6),
    (5, 20, 3, "plant_delay", 4),
    (5, 24, 6, "ta_threshold", 24),
    (6, 0, 8, "ta_hold", 64),
    (6, 8, 4, "timing_kp_acq", 2),
    (6, 12, 4, "timing_ki_acq", 7),
    (6, 16, 4, "timing_kp_track", 4),
    (6, 20, 4, "timing_ki_track", 9),
    (6, 24, 2, "ta_run", 2),
    (7, 0, 4, "vit_a", 0),
    (7, 4, 4, "vit_b", 0),
    (7, 12, 4, "long_filter_off", 8),
    (7, 16, 3, "min_sum_offset", 1),
    (7, 20, 4, "max_iterations", 12),
    (7, 24, 4, "stall_iterations", 3),
    (8, 0, 8, "event_enable", 0xFF),
    (8, 8, 7, "rs_parity", 40),
    (8, 16, 2, "erase_policy", 3),
    (8, 24, 7, "erase_cap", 24),
] + [(9, 4 * i, 4, ("event_bias", i), 0) for i in range(8)] + [
    (10 + j, 16 * h, 10, ("fir_init", 2 * j + h), 128 if 2 * j + h == 7 else 0)
    for j in range(8) for h in range(2)
] + [
    (18, 0, 12, "timing_freq_limit", 512),
    (18, 16, 8, "timing_lock_threshold", 128),
    (18, 24, 4, "timing_lock_window", 8),
]

WORDS = 19
RS_PARITY_MAX = 64


def legal_parity(rs_parity):
    """An odd or oversized rs_parity is used as min(rs_parity with bit 0 cleared, 64)."""
    return min(int(rs_parity) & ~1, RS_PARITY_MAX)


def committed(pset):
    """The set as a commit hands it to the datapath, with its legal rs_parity."""
    return dict(pset, rs_parity=legal_parity(pset["rs_parity"]))


def defaults():
    """Reset values as a flat dict; indexed fields become lists."""
    pset = {}
    for _, _, _, name, reset in FIELDS:
        if isinstance(name, tuple):
            pset.setdefault(name[0], [])
            pset[name[0]].append(reset)
        else:
            pset[name] = reset
    return pset


def words(pset):
    """The register words of a parameter set (signed fields two's complement)."""
    out = [0] * WORDS
    for word, low, width, name, _ in FIELDS:
        value = pset[name[0]][name[1]] if isinstance(name, tuple) else pset[name]
        out[word] |= (int(value) & ((1 << width) - 1)) << low
    return out
