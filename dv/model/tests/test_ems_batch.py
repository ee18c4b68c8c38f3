"""The batched decoder against the plain scalar reference, ties and saturation included."""

import numpy as np
import pytest

from vy_model import channel, ems, profiles
from vy_model.encoder import Encoder, symbol_bits
from vy_model.gf import GF16

import scalar_ref

# llr ranges: many exact ties, ordinary values, sums that saturate at 63
RANGES = {"ties": (0, 3), "wide": (0, 63), "saturate": (30, 63)}


def random_lists(rng, count, low, high, first_zero=True):
    sym = np.argsort(rng.random((count, 16)), axis=1)[:, :ems.NM]
    llr = np.sort(rng.integers(low, high + 1, (count, ems.NM)), axis=1)
    if first_zero:
        llr[:, 0] = 0
    order = np.argsort(llr * 16 + sym, axis=1)
    return np.take_along_axis(sym, order, 1).astype(np.uint8), np.take_along_axis(llr, order, 1)


def as_list(sym, llr):
    return [int(x) for x in sym], [int(x) for x in llr]


@pytest.mark.parametrize("kind", RANGES)
def test_ecn_batch_matches_scalar(kind):
    rng = np.random.default_rng(21)
    a = random_lists(rng, 500, *RANGES[kind], first_zero=kind != "saturate")
    b = random_lists(rng, 500, *RANGES[kind], first_zero=kind != "saturate")
    sym, llr = ems.ecn_vec(*a, *b)
    for n in range(500):
        ref = scalar_ref.ecn(as_list(a[0][n], a[1][n]), as_list(b[0][n], b[1][n]))
        assert as_list(sym[n], llr[n]) == ref, n
    if kind == "saturate":
        assert np.count_nonzero(llr == 63) > 500


def test_ecn_float_matches_fixed_below_saturation():
    rng = np.random.default_rng(22)
    a = random_lists(rng, 400, 0, 20)
    b = random_lists(rng, 400, 0, 20)
    fixed = ems.ecn_vec(*a, *b)
    floating = ems.ecn_vec(a[0], a[1].astype(float), b[0], b[1].astype(float), ems.FLOAT)
    assert np.array_equal(fixed[0], floating[0])
    assert np.array_equal(fixed[1], floating[1])


@pytest.mark.parametrize("degree", [2, 3, 4, 9, 18])
@pytest.mark.parametrize("kind", RANGES)
def test_check_node_batch_matches_scalar(degree, kind):
    rng = np.random.default_rng(100 * degree + len(kind))
    checks = 40
    lists = [random_lists(rng, checks, *RANGES[kind]) for _ in range(degree)]
    v_sym = np.stack([s for s, _ in lists])
    v_llr = np.stack([l for _, l in lists])
    c_sym, c_llr = ems.check_node_vec(v_sym, v_llr)
    assert c_sym.shape == v_sym.shape and c_llr.shape == v_llr.shape
    for n in range(checks):
        ref = scalar_ref.check_node([as_list(v_sym[e, n], v_llr[e, n]) for e in range(degree)])
        got = [as_list(c_sym[e, n], c_llr[e, n]) for e in range(degree)]
        assert got == [(list(s), list(l)) for s, l in ref], n


def test_check_node_keeps_batch_shape():
    rng = np.random.default_rng(23)
    lists = [random_lists(rng, 24, 0, 63) for _ in range(5)]
    v_sym = np.stack([s for s, _ in lists]).reshape(5, 4, 6, ems.NM)
    v_llr = np.stack([l for _, l in lists]).reshape(5, 4, 6, ems.NM)
    c_sym, c_llr = ems.check_node_vec(v_sym, v_llr)
    flat = ems.check_node_vec(v_sym.reshape(5, 24, ems.NM), v_llr.reshape(5, 24, ems.NM))
    assert np.array_equal(c_sym.reshape(5, 24, ems.NM), flat[0])
    assert np.array_equal(c_llr.reshape(5, 24, ems.NM), flat[1])


def reads(name, snr, count, seed, offsets=(0,)):
    p = profiles.load(name)
    enc = Encoder(p)
    rng = np.random.default_rng(seed)
    code = enc.encode(enc.random_payload(rng, count))
    ch = channel.TlcChannel(snr)
    _, regions = ch.read(ch.write(rng, symbol_bits(code)), offsets)
    return p, code, regions


# profile, SNR, offsets, table, gamma_ch, gamma_c2v, ITER_MAX
SETTINGS = {
    "default": ("default", 11.5, (0,), [14, -14], 8, 8, 3),
    "ties": ("default", 12.0, (0,), [10, -10], 0, 0, 3),
    "saturate": ("default", 11.5, (0,), [31, -32], 40, 8, 3),
    "worn_step1": ("worn", 9.6, (-12, 0, 12), [18, 6, -6, -18], 8, 8, 2),
}


@pytest.mark.parametrize("name", SETTINGS)
def test_decoder_matches_scalar_reference(name):
    prof, snr, offsets, table, gamma_ch, gamma_c2v, iter_max = SETTINGS[name]
    p, _, regions = reads(prof, snr, 2, 31, offsets)
    t = ems.table_values(regions, table)
    res = ems.LayeredDecoder(p, gamma_ch, gamma_c2v).decode(t, iter_max)
    for n in range(2):
        ok, iters, dec, hard = scalar_ref.decode(p, [int(x) for x in t[n]], gamma_ch, gamma_c2v, iter_max)
        assert int(res.iterations[n]) == iters
        assert bool(res.success[n]) == ok
        assert np.array_equal(res.decisions[n], dec)
        assert np.array_equal(res.channel_hard[n], hard)
        assert int(res.corrected[n]) == int(np.count_nonzero(np.array(dec) != np.array(hard)))


def test_batch_gives_the_same_results_as_single_codewords():
    p, _, regions = reads("default", 12.0, 6, 32)
    t = ems.table_values(regions, [22, -22])
    decoder = ems.LayeredDecoder(p, 8, 8)
    batch = decoder.decode(t, 6)
    assert len(set(batch.iterations.tolist())) > 1
    for n in range(6):
        one = decoder.decode(t[n:n + 1], 6)
        for field in ("success", "iterations", "corrected", "decisions", "channel_hard"):
            assert np.array_equal(getattr(one, field)[0], getattr(batch, field)[n]), (n, field)


def test_syndrome_matches_parity_check_matrix():
    p, code, _ = reads("worn", 12.0, 4, 33)
    words = code.copy()
    words[1, 100] ^= 3
    words[2, 2303] ^= 1
    words[3, [5, 64 * 20 + 7]] ^= 9
    h = p.parity_check_matrix()
    expected = ~np.any(np.asarray(h @ GF16(words).T), axis=0)
    ok = ems.LayeredDecoder(p, 8, 8).syndrome_ok(words.reshape(4, profiles.NUM_COLS, profiles.Z))
    assert ok.tolist() == expected.tolist() == [True, False, False, False]
