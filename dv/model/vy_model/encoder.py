"""Systematic encoder: random payload and parity solved over GF(16) with galois."""

import numpy as np

from .gf import GF16
from .profiles import NUM_SYMS, Z


_GENERATORS = {}


class Encoder:
    def __init__(self, profile):
        self.profile = profile
        self.h = profile.parity_check_matrix()
        key = tuple(tuple(row) for row in profile.rows)
        if key not in _GENERATORS:
            k = Z * profile.k
            # parity = Hp^-1 Hs u, the minus sign vanishes in characteristic 2
            _GENERATORS[key] = np.linalg.inv(self.h[:, k:]) @ self.h[:, :k]
        self.generator = _GENERATORS[key]

    def encode(self, payload):
        """Codewords (B, 2304) for payload symbols (B, 64K)."""
        u = GF16(np.atleast_2d(np.asarray(payload, dtype=np.uint8)))
        parity = (self.generator @ u.T).T
        code = np.concatenate([np.asarray(u), np.asarray(parity)], axis=1).astype(np.uint8)
        if np.any(np.asarray(self.h @ GF16(code).T)):
            raise AssertionError("encoded word fails H c = 0")
        return code

    def random_payload(self, rng, count, density=1.0, fill=0):
        """Uniform payload symbols, where a fraction 1 - density is set to fill instead."""
        shape = (count, Z * self.profile.k)
        sym = rng.integers(0, 16, size=shape, dtype=np.uint8)
        if density < 1.0:
            sym[rng.random(shape) >= density] = fill
        return sym


def symbol_bits(code):
    """Codeword bits (B, 9216), bit 4j+b is bit b of symbol j."""
    code = np.asarray(code, dtype=np.uint8)
    return ((code[..., None] >> np.arange(4, dtype=np.uint8)) & 1).reshape(code.shape[:-1] + (NUM_SYMS * 4,))
