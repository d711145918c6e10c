"""LDPC code view used by the model: encoder, H check and written order."""

import functools
from pathlib import Path

import numpy as np

import jh_code

ROOT = Path(__file__).resolve().parents[2]
PACKAGES = {
    "main": ROOT / "rtl" / "jh_code_main_pkg.sv",
    "proof": ROOT / "rtl" / "jh_code_proof_pkg.sv",
}


def rotate(block, shift):
    """(P^s x)[r] = x[(r + s) mod Z]."""
    block = np.asarray(block)
    shift = int(shift) % block.shape[-1]
    return np.concatenate((block[..., shift:], block[..., :shift]), axis=-1)


class Code:
    """Quasi-cyclic code from the generated table constants."""

    def __init__(self, constants):
        c = constants
        self.z = int(c["Z"])
        self.mb = int(c["MB"])
        self.nb = int(c["NB"])
        self.kb = int(c["KB"])
        self.dc = int(c["DC"])
        self.n = self.z * self.nb
        self.k = self.z * self.kb
        self.layer_col = np.asarray(c["LAYER_COL"], dtype=np.int64).reshape(self.mb, self.dc)
        self.layer_shift = np.asarray(c["LAYER_SHIFT"], dtype=np.int64).reshape(self.mb, self.dc)
        valid = c.get("LAYER_VALID")
        self.layer_valid = (np.ones((self.mb, self.dc), dtype=bool) if valid is None
                            else np.asarray(valid, dtype=bool).reshape(self.mb, self.dc))
        self.pinv_out = np.asarray(c["PINV_OUT"], dtype=np.int64).reshape(-1)
        self.pinv_in = np.asarray(c["PINV_IN"], dtype=np.int64).reshape(-1)
        self.pinv_shift = np.asarray(c["PINV_SHIFT"], dtype=np.int64).reshape(-1)
        self.edges = [
            [(int(col), int(sh)) for col, sh, ok in zip(self.layer_col[b], self.layer_shift[b],
                                                        self.layer_valid[b]) if ok]
            for b in range(self.mb)
        ]
        offsets = c.get("PAIR_OFFSET")
        if offsets is not None:
            self.pair_offset = [int(v) for v in np.asarray(offsets).reshape(-1)]
            self.pairs_full = int(c["PAIRS_FULL"])
            self.groups_full = int(c["GROUPS_FULL"])
            self.written_to_codeword = self._written_order()
            self.codeword_to_written = np.argsort(self.written_to_codeword)

    def _written_order(self):
        """written[i] = codeword[written_to_codeword[i]]."""
        order = np.empty(self.n, dtype=np.int64)
        info = 0
        pair = 0
        for group in range(self.nb):
            pairs = self.pairs_full if group < self.groups_full else self.pairs_full - 1
            first = set(self.pair_offset[:pairs])
            second = {offset + 1 for offset in first}
            for position in range(self.z):
                index = group * self.z + position
                if position in first:
                    order[index] = self.k + 2 * pair
                elif position in second:
                    order[index] = self.k + 2 * pair + 1
                    pair += 1
                else:
                    order[index] = info
                    info += 1
        assert info == self.k and 2 * pair == self.n - self.k
        return order

    def edge_index(self, layer, columns=None):
        """Codeword index of bit r of every rotated block of a layer, as (edges, Z).

        Row e holds the bits of rotate(block, shift) for the layer's edge e, so a gather with it
        rotates every block of the layer at once.
        """
        rows = np.arange(self.z)
        return np.array([col * self.z + (rows + sh) % self.z for col, sh in self.edges[layer]
                         if columns is None or col < columns], dtype=np.int64).reshape(-1, self.z)

    @functools.cached_property
    def _layer_index(self):
        return [self.edge_index(b) for b in range(self.mb)]

    def syndrome_blocks(self, codeword, columns=None):
        """Per layer XOR of rotated blocks (all columns, or those below columns)."""
        bits = np.asarray(codeword, dtype=np.uint8).reshape(-1)
        out = np.zeros((self.mb, self.z), dtype=np.uint8)
        for b in range(self.mb):
            index = self._layer_index[b] if columns is None else self.edge_index(b, columns)
            if index.size:
                out[b] = np.bitwise_xor.reduce(bits[index], axis=0)
        return out

    def encode(self, info):
        """Info bits to a codeword: parity = H_p^-1 times the info syndrome."""
        info = np.asarray(info, dtype=np.uint8)
        assert info.size == self.k
        padded = np.concatenate([info, np.zeros(self.n - self.k, dtype=np.uint8)])
        syndrome = self.syndrome_blocks(padded, self.kb)
        parity = np.zeros((self.nb - self.kb, self.z), dtype=np.uint8)
        for out, src, sh in zip(self.pinv_out, self.pinv_in, self.pinv_shift):
            parity[out] ^= rotate(syndrome[src], sh)
        return np.concatenate([info, parity.reshape(-1)])

    def check(self, codeword):
        """True when every parity check is satisfied."""
        return not self.syndrome_blocks(codeword).any()

    def matrix(self):
        """Dense H over GF(2) as uint8 (for NumPy cross-checks)."""
        h = np.zeros((self.mb * self.z, self.n), dtype=np.uint8)
        rows = np.arange(self.z)
        for b, edges in enumerate(self.edges):
            for col, sh in edges:
                h[b * self.z + rows, col * self.z + (rows + sh) % self.z] = 1
        return h


@functools.lru_cache(maxsize=None)
def tables(name="main"):
    """The Code object of a generated package, parsed by jh_code."""
    return Code(jh_code.parse_package(PACKAGES[name].read_text()))
