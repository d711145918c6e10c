"""Layered offset min-sum decoder: bit-exact integer model and floating-point twin."""

import functools

import numpy as np

LS_MIN, LS_MAX = -32, 31
LD_READ_MIN, LD_READ_MAX = -128, 127
MSG_MAX = 31
SAT9 = 255
SAT8 = 127
UNSATISFIED_MAX = 2047
KNOWN_FLOAT = 1.0e6


def sat(values, limit):
    return np.clip(values, -limit, limit)


class Context:
    """Check messages of one LLR context, R[layer][entry][row]."""

    def __init__(self, code, dtype=np.int64):
        self.code = code
        self.messages = np.zeros((code.mb, code.dc, code.z), dtype=dtype)

    def clear(self):
        self.messages[...] = 0


def _gather(code, layer):
    cols = code.layer_col[layer]
    shifts = code.layer_shift[layer]
    valid = code.layer_valid[layer]
    return [(j, int(cols[j]), int(shifts[j])) for j in range(code.dc) if valid[j]]


@functools.lru_cache(maxsize=8)
def _layer_plans(code):
    """Gather indices of every layer, and the bits whose column it touches first and last.

    Row e of bits holds the codeword index of bit r of the layer's edge e rotated by its shift,
    so a gather and a scatter with it stand for the block rotations of the layer.
    """
    first, last = {}, {}
    for layer in range(code.mb):
        for j, col, _ in _gather(code, layer):
            first.setdefault(col, layer)
            last[col] = (layer, j)
    plans = []
    for layer in range(code.mb):
        entries = _gather(code, layer)
        cols = [col for _, col, _ in entries]
        assert len(set(cols)) == len(cols), "a layer touches one column twice"
        bits = code.edge_index(layer)
        first_cols = [col for col in cols if first[col] == layer]
        last_cols = [col for j, col, _ in entries if last[col] == (layer, j)]
        plans.append((np.array([j for j, _, _ in entries]), bits, _block_bits(code, first_cols),
                      _block_bits(code, last_cols)))
    return plans


def _block_bits(code, cols):
    return (np.asarray(cols, dtype=np.int64)[:, None] * code.z
            + np.arange(code.z)[None, :]).reshape(-1)


def hard_decisions(posterior):
    """Bit 1 where the posterior is negative."""
    return (np.asarray(posterior) < 0).astype(np.uint8)


def unsatisfied_count(code, bits):
    return int(code.syndrome_blocks(bits).sum())


def known_bits(code, parity):
    """Known flag and full-confidence posterior of every codeword bit, as (nb, z) arrays.

    Pad bits of the info field are known, with value k mod 2. The float twin
    has no saturation, so it takes KNOWN_FLOAT in place of 255.
    """
    first_pad = SYMBOL_BITS * (RS_K + min(int(parity) & ~1, RS_PARITY_MAX))
    k = np.arange(code.n)
    known = (k >= first_pad) & (k < code.k)
    sign = np.where(k % 2 == 0, 1, -1)
    return known.reshape(code.nb, code.z), sign.reshape(code.nb, code.z)


def decode_pass(code, context, extrinsic, message_sum, first, offset, exact=True, parity=None):
    """Run one layered iteration.

    extrinsic (L_s) and message_sum (L_d) are per codeword bit. Returns a
    dict with the new L_d, the posterior, the hard decisions, the unsatisfied
    count and the convergence flag. With exact=False the float twin runs with
    no saturation and a real-valued offset. parity is the parameter set's
    rs_parity, which places the known pad bits; None leaves every bit unknown.
    """
    z = code.z
    if exact:
        ls = np.asarray(extrinsic, dtype=np.int64).reshape(code.nb, z)
        ld = np.asarray(message_sum, dtype=np.int64).reshape(code.nb, z)
    else:
        ls = np.asarray(extrinsic, dtype=np.float64).reshape(code.nb, z)
        ld = np.asarray(message_sum, dtype=np.float64).reshape(code.nb, z)
    if first:
        context.clear()
        ld = np.zeros_like(ld)
    posterior = np.zeros_like(ls)
    if parity is None:
        known, known_sign = np.zeros(ls.shape, dtype=bool), np.ones(ls.shape, dtype=np.int64)
    else:
        known, known_sign = known_bits(code, parity)
    full = SAT9 if exact else KNOWN_FLOAT
    new_ld = np.array(ld, copy=True)
    posterior = posterior.reshape(-1)
    ls_flat, ld_flat, known, known_sign = (a.reshape(-1) for a in (ls, ld, known, known_sign))
    new_flat = new_ld.reshape(-1)
    for layer, (entries, bits, first_bits, last_bits) in enumerate(_layer_plans(code)):
        # First touch forms the posterior
        posterior[first_bits] = np.where(known[first_bits], full * known_sign[first_bits],
                                         ls_flat[first_bits] + ld_flat[first_bits])
        x = posterior[bits]
        old = context.messages[layer, entries]
        q = x - old
        if exact:
            q = sat(q, SAT9)
        magnitude = np.abs(q)
        first_min = magnitude.argmin(axis=0)
        m1 = magnitude.min(axis=0)
        others = magnitude.copy()
        others[first_min, np.arange(z)] = np.inf if not exact else np.iinfo(np.int64).max
        m2 = others.min(axis=0)
        signs = (q < 0)
        total_sign = np.bitwise_xor.reduce(signs, axis=0)
        if exact:
            big1 = np.minimum(np.maximum(m1 - offset, 0), MSG_MAX)
            big2 = np.minimum(np.maximum(m2 - offset, 0), MSG_MAX)
        else:
            big1 = np.maximum(m1 - offset, 0)
            big2 = np.maximum(m2 - offset, 0)
        rows = np.arange(len(entries))[:, None]
        mags = np.where(rows == first_min[None, :], big2[None, :], big1[None, :])
        negative = signs ^ total_sign[None, :]
        new = np.where(negative, -mags, mags)
        updated = q + new
        if exact:
            updated = sat(updated, SAT9)
        context.messages[layer, entries] = new
        posterior[bits] = updated
        # Last touch writes L_d
        value = posterior[last_bits] - ls_flat[last_bits]
        new_flat[last_bits] = sat(value, SAT8) if exact else value
    posterior = posterior.reshape(code.nb, z)
    hard = hard_decisions(posterior.reshape(-1))
    unsatisfied = unsatisfied_count(code, hard)
    return {
        "message_sum": new_ld.reshape(-1),
        "posterior": posterior.reshape(-1),
        "hard": hard,
        "unsatisfied": min(unsatisfied, UNSATISFIED_MAX),
        "converged": unsatisfied == 0,
    }


def quantize_llr(values, scale):
    """Channel LLRs to the 6-bit L_s range, rounding half away from zero."""
    scaled = np.asarray(values, dtype=np.float64) * scale
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    return np.clip(rounded, LS_MIN, LS_MAX).astype(np.int64)


def decode(code, extrinsic, offset, max_passes, exact=True, parity=None):
    """Repeat passes on a fixed L_s until convergence; returns (result, passes)."""
    context = Context(code, np.int64 if exact else np.float64)
    message_sum = np.zeros(code.n, dtype=np.int64 if exact else np.float64)
    result = None
    for count in range(1, max_passes + 1):
        result = decode_pass(code, context, extrinsic, message_sum, count == 1, offset, exact,
                             parity)
        message_sum = result["message_sum"]
        if exact:
            message_sum = np.clip(message_sum, LD_READ_MIN, LD_READ_MAX)
        if result["converged"]:
            return result, count
    return result, max_passes


# Stall detection and erasure map

STALL_COUNT_MAX = 15
RS_K = 2747
RS_PARITY_MAX = 64
SYMBOL_BITS = 12


def stall_update(count, stored, new_set, first):
    """Count u of one context after a pass, from its stored set and the pass's set."""
    if first:
        return 0
    if stored is not None and np.array_equal(stored, new_set):
        return min(count + 1, STALL_COUNT_MAX)
    return 0


def stall(count, converged, stall_iterations):
    """The stalled flag of a pass with count u."""
    return (not converged) and stall_iterations != 0 and count >= stall_iterations


def stall_flags(sets, stall_iterations):
    """stalled after each pass of one sector, given its unsatisfied sets from the first pass."""
    flags = []
    count = 0
    stored = None
    for number, new_set in enumerate(sets):
        count = stall_update(count, stored, new_set, number == 0)
        stored = new_set
        flags.append(stall(count, not np.any(new_set), stall_iterations))
    return flags


def check_counts(code, syndrome):
    """u(k) for every info bit: its checks whose syndrome bit is 1."""
    syndrome = np.asarray(syndrome, dtype=np.int64).reshape(-1)
    cols, rows = _check_rows(code)
    counts = np.zeros((code.kb, code.z), dtype=np.int64)
    np.add.at(counts, cols, syndrome[rows])
    return counts.reshape(-1)


@functools.lru_cache(maxsize=8)
def _check_rows(code):
    """Info columns of every edge and the syndrome index of each of their bits."""
    cols, rows = [], []
    z = np.arange(code.z)
    for layer in range(code.mb):
        for col, shift in code.edges[layer]:
            if col < code.kb:
                # Bit z of the column sits in row (z - shift) mod Z
                cols.append(col)
                rows.append(layer * code.z + (z - shift) % code.z)
    return np.array(cols, dtype=np.int64), np.array(rows, dtype=np.int64)


def symbol_levels(code, syndrome, pset, asperity=None):
    """Level 0 to 3 of every RS symbol of the codeword."""
    parity = min(int(pset["rs_parity"]) & ~1, RS_PARITY_MAX)
    length = RS_K + parity
    policy = int(pset["erase_policy"])
    level = np.zeros(length, dtype=np.int64)
    syndrome = np.asarray(syndrome)
    if not syndrome.any():
        return level
    counts = check_counts(code, syndrome)[:SYMBOL_BITS * length].reshape(length, SYMBOL_BITS)
    if asperity is None:
        asperity = np.zeros(code.k, dtype=bool)
    flagged = np.asarray(asperity, dtype=bool)[:SYMBOL_BITS * length].reshape(length, SYMBOL_BITS)
    if policy & 2:
        level[flagged.any(axis=1)] = 1
    if policy & 1:
        level[(counts == 2).any(axis=1)] = 2
        level[(counts == 3).any(axis=1)] = 3
    return level


def erasure_cap(pset):
    """C = min(erase_cap, 2t - 2), or 0 without parity."""
    parity = min(int(pset["rs_parity"]) & ~1, RS_PARITY_MAX)
    return 0 if parity == 0 else max(min(int(pset["erase_cap"]), parity - 2), 0)


def flag_symbols(level, cap):
    """The first cap candidates, highest level first and then lowest index."""
    flags = np.zeros(len(level), dtype=bool)
    level = np.asarray(level)
    candidates = [m for lv in (3, 2, 1) for m in np.flatnonzero(level == lv)]
    flags[candidates[:cap]] = True
    return flags


def erasure_map(code, syndrome, pset, asperity=None):
    """Flags of the RS symbols after a pass, as a bool array over the codeword's symbols."""
    return flag_symbols(symbol_levels(code, syndrome, pset, asperity), erasure_cap(pset))
