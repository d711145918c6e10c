"""SISO detector pass model, integer-exact and floating-point."""

import functools
from pathlib import Path

import numpy as np

import jh_code

ROOT = Path(__file__).resolve().parents[2]
CODEWORD_BITS = 35328
INFO_BITS = 33792
GROUP_BITS = 256
RS_MESSAGE_SYMBOLS = 2747
RS_SYMBOL_BITS = 12
TAIL_BITS = 4
TARGET_TAPS = 5
RETAIN_BEFORE = 6
RETAIN_AFTER = 5
COST_SHIFT = 6
LAMBDA_MAX = 127
EXTRINSIC_MAX = 31
READS_MAX = 4
SHORT_EVENTS = 4
FULL_GROUP_PAIRS = 6

# Event patterns, short bank first
EVENTS = [
    (1,),
    (1, -1),
    (1, -1, 1),
    (1, 0, 1),
    (1, -1, 1, -1),
    (1, -1, 1, -1, 1),
    (1, -1, 1, -1, 1, -1),
    (1, -1, 0, 1, -1),
]

# Bit classes
KNOWN = 0
TAIL = 1
ERASED = 2
FREE = 3

_placement = None


def placement():
    """Info index of every written codeword bit, or -1 for a parity bit."""
    global _placement
    if _placement is None:
        params = jh_code.parse_package((ROOT / "rtl" / "jh_code_main_pkg.sv").read_text())
        offsets = list(params["PAIR_OFFSET"])
        full_groups = params["GROUPS_FULL"]
        info = np.full(CODEWORD_BITS, -1, dtype=np.int64)
        k = 0
        for w in range(CODEWORD_BITS):
            group, offset = divmod(w, GROUP_BITS)
            pairs = offsets[:FULL_GROUP_PAIRS] if group < full_groups else offsets[:FULL_GROUP_PAIRS - 1]
            if any(offset in (p, p + 1) for p in pairs):
                continue
            info[w] = k
            k += 1
        assert k == INFO_BITS, f"placement gives {k} info bits"
        _placement = info
    return _placement


def frame_size(pset):
    """F, the frame positions that one pass covers."""
    return 2 * pset["mark_len"] + CODEWORD_BITS + TAIL_BITS


def blocks(pset, lanes):
    """B, the blocks of S positions that one pass reads."""
    return -(-frame_size(pset) // lanes)


def layout(pset, size):
    """Known flag, known value and tail flag of frame positions 0 .. size-1."""
    key = tuple(int(pset[name]) for name in ("mark_len", "secondary_offset", "rs_parity",
                                              "mark_primary", "mark_secondary"))
    return tuple(array.copy() for array in _layout(key, int(size)))


@functools.lru_cache(maxsize=32)
def _layout(key, size):
    ml, so, parity, mark_primary, mark_secondary = key
    first_pad = RS_SYMBOL_BITS * (RS_MESSAGE_SYMBOLS + parity)
    info = placement()
    known = np.zeros(size, dtype=bool)
    value = np.zeros(size, dtype=np.int64)
    tail = np.zeros(size, dtype=bool)
    for q in range(size):
        if q < ml:
            known[q] = True
            value[q] = (mark_primary >> (ml - 1 - q)) & 1
        elif q < ml + so:
            k = info[q - ml]
            if k >= first_pad:
                known[q] = True
                value[q] = k % 2
        elif q < 2 * ml + so:
            known[q] = True
            value[q] = (mark_secondary >> (2 * ml + so - 1 - q)) & 1
        elif q < 2 * ml + CODEWORD_BITS:
            k = info[q - 2 * ml]
            if k >= first_pad:
                known[q] = True
                value[q] = k % 2
        else:
            tail[q] = True
    return known, value, tail


def classes(pset, count, asperity):
    """Class of every frame position, in order of precedence."""
    size = len(count)
    known, value, tail = layout(pset, size)
    kind = np.full(size, FREE, dtype=np.int64)
    erased = (np.asarray(asperity) != 0) | (np.asarray(count) == 0)
    kind[erased] = ERASED
    kind[tail] = TAIL
    kind[known] = KNOWN
    return kind, value


def event_energy(target):
    """G of every event: energy of the event filtered by the target."""
    energies = []
    for event in EVENTS:
        total = 0
        for t in range(len(event) + TARGET_TAPS - 1):
            term = sum(event[k] * target[t - k] for k in range(len(event))
                       if 0 <= t - k < TARGET_TAPS)
            total += term * term
        energies.append(total)
    return energies


def enabled_events(pset, iteration):
    """Enable of every event for this pass."""
    return [bool((pset["event_enable"] >> index) & 1)
            and (index < SHORT_EVENTS or iteration < pset["long_filter_off"])
            for index in range(len(EVENTS))]


# Fill on each side of a padded array, at least the longest shift of a pass
PAD = 8


class _Padded:
    """An array with fill values on both sides, so that its shifts are views."""

    def __init__(self, values, fill):
        self.size = values.shape[0]
        self.data = np.full(self.size + 2 * PAD, fill, dtype=values.dtype)
        self.data[PAD:PAD + self.size] = values

    def shift(self, offset):
        """out[q] = values[q + offset], fill outside the array."""
        assert -PAD <= offset <= PAD
        return self.data[PAD + offset:PAD + offset + self.size]


def _pass(frame, pset, iteration, exact):
    """Shared structure of the integer and floating-point passes."""
    number = np.int64 if exact else np.float64
    sample = np.asarray(frame["sample"], dtype=number)
    count = np.asarray(frame["count"], dtype=np.int64)
    asperity = np.asarray(frame["asperity"], dtype=np.int64)
    hard = np.asarray(frame["hard"], dtype=np.int64)
    size = sample.shape[0]
    target = [int(g) for g in pset["target"]]

    # Take the prior as zero on the first pass
    prior = np.asarray(frame["prior"], dtype=number)
    if iteration == 0:
        prior = np.zeros(size, dtype=number)

    # Classify and build the working path
    kind, known_value = classes(pset, count, asperity)
    bit = np.where(kind == KNOWN, known_value, hard)
    x = 2 * bit - 1
    free = kind == FREE

    # Expected signal and residual, x = -1 before the frame
    path = _Padded(x, -1)
    expected = np.zeros(size, dtype=np.int64)
    for i, g in enumerate(target):
        expected += g * path.shift(-i)
    residual = sample - count * expected
    residual[(asperity != 0) | (count == 0)] = 0

    # Matched residual, n = 0 past the frame
    matched = np.zeros(size, dtype=number)
    residuals = _Padded(residual, 0)
    for i, g in enumerate(target):
        matched += g * residuals.shift(i)

    # Cost of every valid event at every start
    energy = event_energy(target)
    enable = enabled_events(pset, iteration)
    transitions = _Padded((x != path.shift(-1)).astype(np.int64), 0)
    frees, filters = _Padded(free, False), _Padded(matched, 0)
    counts, priors = _Padded(count, 0), _Padded(prior, 0)
    biases = [int(b) for b in pset["event_bias"]]
    costs = []
    for index, event in enumerate(EVENTS):
        flipped = [k for k, e in enumerate(event) if e != 0]
        valid = np.full(size, enable[index], dtype=bool)
        valid[size - len(event) + 1:] = False
        for k in flipped:
            valid &= frees.shift(k)
            valid &= path.shift(k) == x * event[k]

        # Filter output, read weight and prior cost
        filter_out = np.zeros(size, dtype=number)
        weight = np.full(size, READS_MAX, dtype=np.int64)
        prior_cost = np.zeros(size, dtype=number)
        for k in flipped:
            filter_out += event[k] * filters.shift(k)
            weight = np.minimum(weight, counts.shift(k))
            prior_cost -= path.shift(k) * priors.shift(k)

        # Transition change over p = j .. j+len
        flip_mask = np.zeros(len(event) + 1, dtype=bool)
        flip_mask[flipped] = True
        change = np.zeros(size, dtype=np.int64)
        for t in range(len(event) + 1):
            # Flipping exactly one side of a pair toggles its transition
            if flip_mask[t] != (t > 0 and flip_mask[t - 1]):
                change += 1 - 2 * transitions.shift(t)
        bias_term = np.where(change > 0, -weight * biases[index],
                             np.where(change < 0, weight * biases[index], 0))

        channel_term = weight * energy[index] + x * filter_out
        if exact:
            channel_term = channel_term // (1 << COST_SHIFT)
        else:
            channel_term = channel_term / (1 << COST_SHIFT)
        cost = channel_term + prior_cost + bias_term
        costs.append((valid, cost))

    # Best flip and retain cost of every position
    infinity = np.iinfo(np.int64).max if exact else np.inf
    flip_best = np.full(size, infinity, dtype=number)
    retain_best = np.zeros(size, dtype=number)
    for index, event in enumerate(EVENTS):
        valid, cost = costs[index]
        masked = _Padded(np.where(valid, cost, infinity), infinity)
        for offset in range(-RETAIN_BEFORE, RETAIN_AFTER + 1):
            # Event at start j = q + offset, so it covers q at k = -offset
            at_q = masked.shift(offset)
            k = -offset
            if 0 <= k < len(event) and event[k] != 0:
                flip_best = np.minimum(flip_best, at_q)
            else:
                retain_best = np.minimum(retain_best, at_q)

    # Bit LLR of the free bits
    empty = flip_best == infinity
    lam = np.where(empty, LAMBDA_MAX, np.where(empty, 0, flip_best) - retain_best)
    if exact:
        lam = np.clip(lam, -LAMBDA_MAX, LAMBDA_MAX)
    llr = np.where(bit == 0, lam, -lam)
    extrinsic = llr - prior
    if exact:
        extrinsic = np.clip(extrinsic, -EXTRINSIC_MAX, EXTRINSIC_MAX)
    new_hard = np.where(lam < 0, 1 - hard, hard)

    # Outputs per class
    erased_hard = np.where(prior < 0, 1, np.where(prior > 0, 0, hard))
    out_hard = np.where(free, new_hard, hard)
    out_hard = np.where(kind == ERASED, erased_hard, out_hard)
    out_hard = np.where(kind == KNOWN, known_value, out_hard)
    out_extrinsic = np.where(free, extrinsic, 0)
    if exact:
        out_extrinsic = out_extrinsic.astype(np.int64)
    return out_hard.astype(np.int64), out_extrinsic


def siso_pass(frame, pset, iteration):
    """One integer-exact pass: new hard bits and L_s over every frame position.

    frame holds the lists sample, count, asperity, hard and prior, indexed by frame
    position from 0 over the B x S positions of the pass.
    """
    return _pass(frame, pset, iteration, exact=True)


def siso_pass_float(frame, pset, iteration):
    """The same pass in floating point, without saturation or the cost quantization."""
    return _pass(frame, pset, iteration, exact=False)
