"""GF(16) on x^4 + x + 1, with lookup tables taken from galois."""

import galois
import numpy as np

PRIMITIVE_POLY = "x^4 + x + 1"

GF16 = galois.GF(2**4, irreducible_poly=PRIMITIVE_POLY)

if [int(c) for c in GF16.irreducible_poly.coeffs] != [1, 0, 0, 1, 1]:
    raise RuntimeError(f"galois built GF(16) on {GF16.irreducible_poly}")
if not GF16.is_primitive_poly:
    raise RuntimeError("x^4 + x + 1 is not primitive in galois")

_ELEMENTS = GF16(np.arange(16))

# MUL[a, b] = a * b, INV[a] = a^-1 (INV[0] = 0, never used)
MUL = np.asarray(np.multiply.outer(_ELEMENTS, _ELEMENTS), dtype=np.uint8)
INV = np.zeros(16, dtype=np.uint8)
INV[1:] = np.asarray(_ELEMENTS[1:] ** -1, dtype=np.uint8)

# BITS[x, b] = bit b of symbol x
BITS = ((np.arange(16)[:, None] >> np.arange(4)[None, :]) & 1).astype(np.uint8)


def mul(a, b):
    return MUL[np.asarray(a, dtype=np.intp), np.asarray(b, dtype=np.intp)]


def inv(a):
    a = np.asarray(a, dtype=np.intp)
    if np.any(a == 0):
        raise ZeroDivisionError("inverse of 0 in GF(16)")
    return INV[a]


def div(a, b):
    return mul(a, inv(b))
