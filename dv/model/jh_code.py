"""LDPC code tables read from a generated code package."""

import pathlib
import re

import numpy as np

_LOCALPARAM = re.compile(r"localparam\s+(.*?)\s+(\w+)\s*((?:\[[^\]]*\])*)\s*=\s*(.*?);", re.S)
_LITERAL = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)|(\d+)")


def _clog2(value):
    return max(0, (int(value) - 1).bit_length())


def _literal(token):
    match = _LITERAL.fullmatch(token.strip())
    if match is None:
        raise ValueError(f"bad literal {token!r}")
    if match.group(4) is not None:
        return int(match.group(4))
    width, base, digits = match.groups()[:3]
    value = int(digits.replace("_", ""), {"b": 2, "d": 10, "h": 16}[base])
    if value >= 1 << int(width):
        raise ValueError(f"literal {token!r} overflows its width")
    return value


def _pattern(text):
    # Turn a '{...} assignment pattern into nested lists
    python = text.replace("'{", "[").replace("}", "]")
    python = re.sub(r"\d+'[bdh][0-9a-fA-F_]+", lambda m: str(_literal(m.group(0))), python)
    return eval(python, {"__builtins__": {}})


def parse_package(text):
    """Return every localparam of a package as an int or a nested list."""
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    params = {}
    for _, name, dims, value in _LOCALPARAM.findall(text):
        value = value.strip()
        if value.startswith("'{"):
            params[name] = _pattern(value)
        else:
            expr = value.replace("$clog2", "_clog2")
            params[name] = int(eval(expr, {"__builtins__": {}, "_clog2": _clog2}, dict(params)))
    return params


def rotate(block, shift):
    """Apply the circulant P^shift to a Z-bit vector: y[r] = x[(r + shift) mod Z]."""
    block = np.asarray(block)
    shift = int(shift) % block.shape[-1]
    return np.concatenate((block[..., shift:], block[..., :shift]), axis=-1)


class Code:
    """One LDPC code as described by its generated package."""

    def __init__(self, params):
        self.params = params
        for name in ("Z", "MB", "NB", "KB", "DV", "DC", "N", "K", "SHIFT_W", "COL_W", "PINV_TERMS", "SCHEDULE_MIN_GAP"):
            setattr(self, name.lower(), params[name])
        self.layer_col = np.array(params["LAYER_COL"], dtype=np.int64)
        self.layer_shift = np.array(params["LAYER_SHIFT"], dtype=np.int64)
        self.layer_valid = np.array(params["LAYER_VALID"], dtype=bool)
        self.layer_first = np.array(params["LAYER_FIRST"], dtype=bool)
        self.layer_last = np.array(params["LAYER_LAST"], dtype=bool)
        self.pinv_out = np.array(params["PINV_OUT"], dtype=np.int64)
        self.pinv_in = np.array(params["PINV_IN"], dtype=np.int64)
        self.pinv_shift = np.array(params["PINV_SHIFT"], dtype=np.int64)
        self.pair_offset = params.get("PAIR_OFFSET")
        self.pairs_full = params.get("PAIRS_FULL")
        self.groups_full = params.get("GROUPS_FULL")

    @classmethod
    def load(cls, path):
        return cls(parse_package(pathlib.Path(path).read_text()))

    def base_shifts(self):
        """MB x NB shift matrix from the layer schedule, -1 where a block is empty."""
        shifts = np.full((self.mb, self.nb), -1, dtype=np.int64)
        for layer in range(self.mb):
            for col, shift, valid in zip(self.layer_col[layer], self.layer_shift[layer], self.layer_valid[layer]):
                if valid:
                    if shifts[layer, col] >= 0:
                        raise ValueError(f"block ({layer}, {col}) listed twice")
                    shifts[layer, col] = shift
        return shifts

    def check_bits(self):
        """Codeword indices of every check as an (MB*Z, DC) array, -1 for empty entries."""
        rows = np.arange(self.z)[:, None]
        bits = np.full((self.mb, self.z, self.dc), -1, dtype=np.int64)
        for layer in range(self.mb):
            valid = self.layer_valid[layer]
            cols = self.layer_col[layer][valid]
            shifts = self.layer_shift[layer][valid]
            bits[layer][:, valid] = cols[None, :] * self.z + (rows + shifts[None, :]) % self.z
        return bits.reshape(self.mb * self.z, self.dc)

    def syndrome(self, codeword):
        """Check values of a codeword in codeword order."""
        bits = self.check_bits()
        values = np.where(bits >= 0, np.asarray(codeword, dtype=np.uint8)[np.maximum(bits, 0)], 0)
        return np.bitwise_xor.reduce(values, axis=1)

    def info_syndrome(self, info):
        """Syndrome of the info part alone, as MB blocks of Z bits."""
        blocks = np.asarray(info, dtype=np.uint8).reshape(self.kb, self.z)
        shifts = self.base_shifts()
        result = np.zeros((self.mb, self.z), dtype=np.uint8)
        for layer in range(self.mb):
            for col in range(self.kb):
                if shifts[layer, col] >= 0:
                    result[layer] ^= rotate(blocks[col], shifts[layer, col])
        return result

    def parity(self, syndrome, out=None, src=None, shift=None):
        """Parity blocks from an info syndrome by the inverse term table."""
        out = self.pinv_out if out is None else out
        src = self.pinv_in if src is None else src
        shift = self.pinv_shift if shift is None else shift
        blocks = np.zeros((self.mb, self.z), dtype=np.uint8)
        for o, i, s in zip(out, src, shift):
            blocks[o] ^= rotate(syndrome[i], s)
        return blocks

    def encode(self, info):
        """Codeword (info bits then parity bits) for K info bits."""
        info = np.asarray(info, dtype=np.uint8)
        return np.concatenate([info, self.parity(self.info_syndrome(info)).reshape(-1)])

    def written_to_codeword(self):
        """Array w2c with w2c[w] the codeword index of written bit w."""
        if self.pair_offset is None:
            return np.arange(self.n)
        parity = np.zeros((self.nb, self.z), dtype=bool)
        for group in range(self.nb):
            count = self.pairs_full if group < self.groups_full else self.pairs_full - 1
            for offset in self.pair_offset[:count]:
                parity[group, offset:offset + 2] = True
        parity = parity.reshape(-1)
        if parity.sum() != self.n - self.k:
            raise ValueError("placement does not hold every parity bit")
        result = np.empty(self.n, dtype=np.int64)
        result[~parity] = np.arange(self.k)
        result[parity] = self.k + np.arange(self.n - self.k)
        return result

    def codeword_to_written(self):
        """Array c2w with c2w[c] the written position of codeword bit c."""
        forward = self.written_to_codeword()
        inverse = np.empty_like(forward)
        inverse[forward] = np.arange(forward.size)
        return inverse

    def packed_h(self):
        """H as bit-packed rows, MB*Z rows of ceil(N/64) uint64 words."""
        words = (self.n + 63) // 64
        packed = np.zeros((self.mb * self.z, words), dtype=np.uint64)
        bits = self.check_bits()
        rows, cols = np.nonzero(bits >= 0)
        index = bits[rows, cols]
        np.bitwise_xor.at(packed, (rows, index // 64), np.left_shift(np.uint64(1), (index % 64).astype(np.uint64)))
        return packed


def gf2_rank(packed, columns):
    """Rank over GF(2) of bit-packed rows with the given number of columns."""
    work = packed.copy()
    rank = 0
    for col in range(columns):
        if rank == work.shape[0]:
            break
        word = col // 64
        bit = np.uint64(1) << np.uint64(col % 64)
        hits = np.nonzero(work[rank:, word] & bit)[0]
        if hits.size == 0:
            continue
        pivot = rank + hits[0]
        if pivot != rank:
            work[[rank, pivot]] = work[[pivot, rank]]
        below = rank + 1 + np.nonzero(work[rank + 1:, word] & bit)[0]
        work[below] ^= work[rank]
        rank += 1
    return rank
