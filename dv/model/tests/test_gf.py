import re
from pathlib import Path

import numpy as np

from vy_model import gf

GF_PKG = Path(__file__).resolve().parents[3] / "rtl" / "pkg" / "vy_gf_pkg.sv"


def sv_table(name):
    text = GF_PKG.read_text()
    body = re.search(name + r"\s*=\s*\{(.*?)\};", text, re.S).group(1)
    values = [int(v, 16) for v in re.findall(r"4'h([0-9a-fA-F])", body)]
    # the first listed element is the highest index of the packed array
    return np.array(values[::-1], dtype=np.uint8)


def test_field_polynomial():
    assert [int(c) for c in gf.GF16.irreducible_poly.coeffs] == [1, 0, 0, 1, 1]
    alpha = gf.GF16.primitive_element
    assert int(alpha) == 2
    assert int(alpha ** 4) == 0b0011


def test_rtl_multiply_table_matches_galois():
    table = sv_table("GfMulTable")
    assert table.size == 256
    field = gf.GF16
    for a in range(16):
        for b in range(16):
            assert table[16 * a + b] == int(field(a) * field(b)), (a, b)


def test_rtl_inverse_table_matches_galois():
    table = sv_table("GfInvTable")
    assert table.size == 16
    for a in range(1, 16):
        assert table[a] == int(gf.GF16(a) ** -1), a


def test_lookup_tables():
    field = gf.GF16
    for a in range(16):
        for b in range(1, 16):
            assert gf.div(gf.mul(a, b), b) == a
            assert gf.MUL[a, b] == int(field(a) * field(b))
