"""Layered offset min-sum decoder: bit-exact integer model and floating-point twin."""

import numpy as np

LS_MIN, LS_MAX = -32, 31
LD_READ_MIN, LD_READ_MAX = -128, 127
MSG_MAX = 31
SAT9 = 255
SAT8 = 127
UNSATISFIED_MAX = 2047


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


def hard_decisions(posterior):
    """Bit 1 where the posterior is negative."""
    return (np.asarray(posterior) < 0).astype(np.uint8)


def unsatisfied_count(code, bits):
    return int(code.syndrome_blocks(bits).sum())


def decode_pass(code, context, extrinsic, message_sum, first, offset, exact=True):
    """Run one layered iteration.

    extrinsic (L_s) and message_sum (L_d) are per codeword bit. Returns a
    dict with the new L_d, the posterior, the hard decisions, the unsatisfied
    count and the convergence flag. With exact=False the float twin runs with
    no saturation and a real-valued offset.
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
    touched = np.zeros(code.nb, dtype=bool)
    new_ld = np.array(ld, copy=True)
    last_touch = {}
    for layer in range(code.mb):
        for j, col, _ in _gather(code, layer):
            last_touch[col] = (layer, j)
    for layer in range(code.mb):
        entries = _gather(code, layer)
        # First touch forms the posterior
        for j, col, _ in entries:
            if not touched[col]:
                posterior[col] = ls[col] + ld[col]
                touched[col] = True
        index = np.array([j for j, _, _ in entries])
        x = np.stack([np.roll(posterior[col], -sh) for _, col, sh in entries])
        old = context.messages[layer, index]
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
        context.messages[layer, index] = new
        for row, (_, col, sh) in enumerate(entries):
            posterior[col] = np.roll(updated[row], sh)
        # Last touch writes L_d
        for j, col, _ in entries:
            if last_touch[col] == (layer, j):
                value = posterior[col] - ls[col]
                new_ld[col] = sat(value, SAT8) if exact else value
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


def decode(code, extrinsic, offset, max_passes, exact=True):
    """Repeat passes on a fixed L_s until convergence; returns (result, passes)."""
    context = Context(code, np.int64 if exact else np.float64)
    message_sum = np.zeros(code.n, dtype=np.int64 if exact else np.float64)
    result = None
    for count in range(1, max_passes + 1):
        result = decode_pass(code, context, extrinsic, message_sum, count == 1, offset, exact)
        message_sum = result["message_sum"]
        if exact:
            message_sum = np.clip(message_sum, LD_READ_MIN, LD_READ_MAX)
        if result["converged"]:
            return result, count
    return result, max_passes
