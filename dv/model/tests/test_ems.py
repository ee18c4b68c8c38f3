import numpy as np
import pytest

from vy_model import channel, ems, profiles
from vy_model.encoder import Encoder, symbol_bits

import scalar_ref


def random_list(rng, max_llr=63):
    sym = [int(x) for x in rng.permutation(16)[:6]]
    llr = sorted(int(x) for x in rng.integers(0, max_llr + 1, 6))
    llr[0] = 0
    order = sorted(range(6), key=lambda k: (llr[k], sym[k]))
    return [sym[k] for k in order], [llr[k] for k in order]


def test_select_ties_to_lower_symbol():
    v = [5, 3, 3, 0, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 1]
    assert ems.select(v) == ([3, 15, 1, 2, 0, 4], [0, 1, 3, 3, 5, 9])
    assert ems.select([7] * 16) == ([0, 1, 2, 3, 4, 5], [7] * 6)
    with_absent = [None] * 10 + [4, 4, 2, 2, 1, 0]
    assert ems.select(with_absent) == ([15, 14, 12, 13, 10, 11], [0, 1, 2, 2, 4, 4])


def test_expand_norm_trunc():
    assert ems.expand([3, 1, 0, 2, 4, 5], [0, 2, 4, 6, 8, 60], 8)[6:] == [63] * 10
    v = ems.expand([3, 1, 0, 2, 4, 5], [0, 2, 4, 6, 8, 10], 8)
    assert v[3] == 0 and v[5] == 10 and v[15] == 18
    assert ems.norm([200, 10, 300] + [150] * 13) == [127, 0, 127] + [127] * 13
    assert ems.norm([5, 7] + [9] * 14) == [0, 2] + [4] * 14
    assert ems.trunc([0, 100, 70, 64] + [127] * 12) == ([0, 3, 2, 1, 4, 5], [0, 63, 63, 63, 63, 63])


def test_ecn_invariants():
    rng = np.random.default_rng(11)
    for _ in range(400):
        a = random_list(rng, rng.choice([20, 63]))
        b = random_list(rng, rng.choice([20, 63]))
        sym, llr = ems.ecn(*a, *b)
        assert len(set(sym)) == 6
        assert llr[0] == 0
        assert llr[sym.index(a[0][0] ^ b[0][0])] == 0
        assert all(0 <= x <= 63 for x in llr)
        assert [(l, s) for s, l in zip(sym, llr)] == sorted(zip(llr, sym))
        assert ems.ecn(*b, *a) == (sym, llr)
        assert (sym, llr) == tuple(scalar_ref.ecn(a, b))


def test_ecn_saturated_duplicates():
    a = ([0, 1, 2, 4, 8, 3], [0, 40, 40, 40, 40, 63])
    b = ([0, 1, 2, 4, 8, 5], [0, 40, 40, 40, 40, 63])
    sym, llr = ems.ecn(*a, *b)
    assert sym == [0, 1, 2, 4, 8, 3] and llr == [0, 40, 40, 40, 40, 63]


def test_check_node_matches_scalar_reference():
    rng = np.random.default_rng(12)
    for d in (2, 3, 7, 18):
        for _ in range(10):
            lists = [random_list(rng) for _ in range(d)]
            coefs = [int(x) for x in rng.integers(1, 16, d)]
            got = ems.check_node(lists, coefs)
            scaled = [([int(ems.gf.MUL[h, x]) for x in s], l) for (s, l), h in zip(lists, coefs)]
            ref = scalar_ref.check_node(scaled)
            ref = [([int(ems.gf.MUL[ems.gf.INV[h], x]) for x in s], l) for (s, l), h in zip(ref, coefs)]
            assert [(list(s), list(l)) for s, l in got] == [(list(s), list(l)) for s, l in ref]


def test_check_node_degree_two_swaps():
    a, b = ([1, 0, 2, 3, 4, 5], [0, 1, 2, 3, 4, 5]), ([7, 6, 5, 4, 3, 2], [0, 9, 9, 9, 9, 9])
    out = ems.check_node([a, b], [1, 1])
    assert out[0] == b and out[1] == a


def test_channel_list_from_table():
    t = np.array([-10, 4, 0, 31] * 2304)
    sym, llr, hard = ems.channel_lists(t[None])
    assert hard[0, 0] == 1
    assert list(sym[0, 0]) == [1, 5, 3, 7, 0, 4]
    assert list(llr[0, 0]) == [0, 0, 4, 4, 10, 10]


@pytest.fixture(scope="module")
def default_setup():
    p = profiles.load("default")
    return p, Encoder(p)


@pytest.mark.parametrize("name", ["default", "worn"])
def test_noiseless_decodes_in_one_iteration(name):
    p = profiles.load(name)
    enc = Encoder(p)
    code = enc.encode(enc.random_payload(np.random.default_rng(3), 4))
    bits = symbol_bits(code)
    t = np.where(bits == 1, -16, 16)
    res = ems.LayeredDecoder(p, 8, 8).decode(t, 10)
    assert res.success.all()
    assert (res.iterations == 1).all()
    assert (res.corrected == 0).all()
    assert np.array_equal(res.decisions, code)
    assert np.array_equal(res.payload(p), code[:, :64 * p.k])


def noisy(setup, snr, count, seed):
    p, enc = setup
    rng = np.random.default_rng(seed)
    code = enc.encode(enc.random_payload(rng, count))
    ch = channel.TlcChannel(snr, "lower")
    _, regions = ch.read(ch.write(rng, symbol_bits(code)), (0,))
    return code, regions, ch


def test_decoder_matches_scalar_reference(default_setup):
    p, _ = default_setup
    code, regions, _ = noisy(default_setup, 11.5, 1, 5)
    t = ems.table_values(regions, [14, -14])
    res = ems.LayeredDecoder(p, 8, 8).decode(t, 2)
    ok, iters, dec, hard = scalar_ref.decode(p, [int(x) for x in t[0]], 8, 8, 2)
    assert int(res.iterations[0]) == iters
    assert bool(res.success[0]) == ok
    assert np.array_equal(res.decisions[0], dec)
    assert np.array_equal(res.channel_hard[0], hard)


def test_decoder_corrects_errors(default_setup):
    p, _ = default_setup
    code, regions, ch = noisy(default_setup, 13.0, 8, 6)
    t = ems.table_values(regions, ch.llr_table((0,), 4))
    res = ems.LayeredDecoder(p, 8, 8).decode(t, 10)
    assert res.success.all()
    assert np.array_equal(res.decisions, code)
    assert (res.corrected == (code != res.channel_hard).sum(axis=1)).all()
    assert res.corrected.sum() > 0


def test_iter_max_zero_counts_as_one(default_setup):
    p, _ = default_setup
    _, regions, _ = noisy(default_setup, 11.0, 2, 8)
    t = ems.table_values(regions, [16, -16])
    res = ems.LayeredDecoder(p, 8, 8).decode(t, 0)
    assert (res.iterations == 1).all()


def test_table_minus_32_reads_as_minus_31():
    assert list(ems.table_values([0, 1], [31, -32])) == [31, -31]


def test_float_mode_decodes(default_setup):
    p, _ = default_setup
    code, regions, ch = noisy(default_setup, 12.5, 4, 9)
    llr = ch.region_llr((0,))[regions]
    res = ems.LayeredDecoder(p, 1.0, 1.0, fixed=False).decode(llr, 10)
    assert res.success.all()
    assert np.array_equal(res.decisions, code)
    assert (res.iterations >= 1).all()
