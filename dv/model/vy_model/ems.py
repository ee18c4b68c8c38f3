"""Layered Extended Min-Sum decoder, bit-exact fixed point and floating point.

Lists are kept as a pair of arrays (sym, llr) whose last axis holds the Nm = 6
entries. The fixed-point mode follows the saturations of the specification, the
floating-point mode runs the same steps on real LLRs without any saturation.
"""

import multiprocessing
import os
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from . import gf
from .profiles import NUM_COLS, NUM_SYMS, Z

NM = 6
Q = 16
LLR_MAX = 63
POST_MAX = 127
TBL_MAX = 31

# Absent symbols of an ECN merge, above every real sum
ABSENT = 1 << 12

_SYMBOLS = np.arange(Q, dtype=np.int64)


class Arith:
    """Saturation rules of one decoder mode."""

    def __init__(self, fixed):
        self.fixed = fixed
        self.dtype = np.int32 if fixed else np.float64
        self.absent = ABSENT if fixed else np.inf

    def sat_llr(self, x):
        return np.minimum(x, LLR_MAX) if self.fixed else x

    def sat_post(self, x):
        return np.minimum(x, POST_MAX) if self.fixed else x


FIXED = Arith(True)
FLOAT = Arith(False)


# Vector primitives over a leading batch shape

def select_vec(v, arith=FIXED):
    """The 6 symbols with the smallest (v[x], x), in that order, and their values."""
    if arith.fixed:
        key = np.asarray(v, dtype=np.int32) * Q + _SYMBOLS.astype(np.int32)
        best = np.sort(key, axis=-1)[..., :NM]
        return (best & (Q - 1)).astype(np.uint8), best >> 4
    order = np.argsort(v, axis=-1, kind="stable")[..., :NM]
    return order.astype(np.uint8), np.take_along_axis(v, order, axis=-1)


def expand_vec(sym, llr, gamma, arith=FIXED):
    rest = arith.sat_llr(llr[..., NM - 1] + gamma)
    out = np.repeat(rest[..., None], Q, axis=-1).astype(arith.dtype)
    np.put_along_axis(out, sym.astype(np.intp), llr.astype(arith.dtype), axis=-1)
    return out


def norm_vec(u, arith=FIXED):
    return arith.sat_post(u - u.min(axis=-1, keepdims=True))


def trunc_vec(v, arith=FIXED):
    sym, llr = select_vec(v, arith)
    return sym, arith.sat_llr(llr)


def ecn_vec(a_sym, a_llr, b_sym, b_llr, arith=FIXED):
    """Elementary check node over a batch of list pairs."""
    if not arith.fixed:
        return _ecn_merge(a_sym, a_llr, b_sym, b_llr, arith)

    # Sort the 36 sums by (sum, symbol). The first occurrence of a symbol is its
    # merged value, and the first six distinct symbols are exactly select().
    a_l = a_llr.astype(np.int32, copy=False)
    b_l = b_llr.astype(np.int32, copy=False)
    key = np.minimum(a_l[..., :, None] + b_l[..., None, :], LLR_MAX)
    key *= Q
    key |= a_sym[..., :, None].astype(np.int32) ^ b_sym[..., None, :].astype(np.int32)
    shape = key.shape[:-2]
    # int32 keys take a much faster sort path in NumPy than int16 ones
    key = np.sort(key.reshape(shape + (NM * NM,)), axis=-1)
    onehot = np.left_shift(np.uint16(1), (key & (Q - 1)).astype(np.uint16))
    seen = np.bitwise_or.accumulate(onehot, axis=-1)
    fresh = np.ones(key.shape, dtype=bool)
    fresh[..., 1:] = (seen[..., :-1] & onehot[..., 1:]) == 0
    fresh &= np.cumsum(fresh, axis=-1, dtype=np.int8) <= NM
    best = key[fresh].reshape(shape + (NM,))
    return (best & (Q - 1)).astype(np.uint8), best >> 4


def _ecn_merge(a_sym, a_llr, b_sym, b_llr, arith):
    """ECN by merging per output symbol, used by the floating-point mode."""
    shape = a_sym.shape[:-1]
    b_full = np.full(shape + (Q,), arith.absent, dtype=arith.dtype)
    np.put_along_axis(b_full, b_sym.astype(np.intp), b_llr.astype(arith.dtype), axis=-1)

    merged = np.full(shape + (Q,), arith.absent, dtype=arith.dtype)
    for i in range(NM):
        partner = _SYMBOLS ^ a_sym[..., i:i + 1].astype(np.int64)
        cand = np.take_along_axis(b_full, partner, axis=-1) + a_llr[..., i:i + 1]
        np.minimum(merged, cand, out=merged)
    if arith.fixed:
        merged = np.where(merged >= ABSENT, ABSENT, np.minimum(merged, LLR_MAX))
    return select_vec(merged, arith)


def check_node_vec(v_sym, v_llr, arith=FIXED):
    """Forward, backward and merge over edges on axis 0, in the check domain."""
    d = v_sym.shape[0]
    f_sym, f_llr = [v_sym[0]], [v_llr[0]]
    for e in range(1, d - 1):
        s, l = ecn_vec(f_sym[-1], f_llr[-1], v_sym[e], v_llr[e], arith)
        f_sym.append(s)
        f_llr.append(l)

    b_sym = [None] * d
    b_llr = [None] * d
    b_sym[d - 1], b_llr[d - 1] = v_sym[d - 1], v_llr[d - 1]
    for e in range(d - 2, 0, -1):
        b_sym[e], b_llr[e] = ecn_vec(b_sym[e + 1], b_llr[e + 1], v_sym[e], v_llr[e], arith)

    c_sym = np.empty_like(v_sym)
    c_llr = np.empty_like(v_llr)
    c_sym[0], c_llr[0] = b_sym[1], b_llr[1]
    c_sym[d - 1], c_llr[d - 1] = f_sym[d - 2], f_llr[d - 2]
    for e in range(1, d - 1):
        c_sym[e], c_llr[e] = ecn_vec(f_sym[e - 1], f_llr[e - 1], b_sym[e + 1], b_llr[e + 1], arith)
    return c_sym, c_llr


# Scalar functions for unit testbenches

def select(vec16):
    """select() of one 16-entry vector; None marks an absent symbol."""
    v = np.array([ABSENT if x is None else int(x) for x in vec16], dtype=np.int64)
    sym, llr = select_vec(v)
    if np.any(llr >= ABSENT):
        raise ValueError("fewer than 6 symbols present")
    return [int(x) for x in sym], [int(x) for x in llr]


def ecn(a_sym, a_llr, b_sym, b_llr):
    """ECN(A, B) of two lists, returning (sym[6], llr[6])."""
    args = [np.array(x, dtype=np.int64) for x in (a_sym, a_llr, b_sym, b_llr)]
    sym, llr = ecn_vec(*args)
    return [int(x) for x in sym], [int(x) for x in llr]


def check_node(lists, coefs):
    """C2V lists of one check from its V2C lists, both in the variable domain.

    lists is a sequence of (sym[6], llr[6]) and coefs the edge coefficients.
    """
    sym = np.array([l[0] for l in lists], dtype=np.int64)
    llr = np.array([l[1] for l in lists], dtype=np.int64)
    h = np.array(coefs, dtype=np.int64)[:, None]
    c_sym, c_llr = check_node_vec(gf.mul(h, sym).astype(np.int64), llr)
    c_sym = gf.div(c_sym, h)
    return [([int(x) for x in s], [int(x) for x in l]) for s, l in zip(c_sym, c_llr)]


def expand(sym, llr, gamma):
    out = expand_vec(np.array(sym), np.array(llr, dtype=np.int64), gamma)
    return [int(x) for x in out]


def norm(u):
    return [int(x) for x in norm_vec(np.array(u, dtype=np.int64))]


def trunc(v):
    sym, llr = trunc_vec(np.array(v, dtype=np.int64))
    return [int(x) for x in sym], [int(x) for x in llr]


# Channel lists

def table_values(regions, table):
    """Signed table value t of every bit, with -32 read as -31."""
    t = np.asarray(table, dtype=np.int64)
    if np.any((t < -32) | (t > 31)):
        raise ValueError("LLR table entry outside 6-bit signed range")
    t = np.maximum(t, -TBL_MAX)
    return t[np.asarray(regions, dtype=np.intp)]


def channel_lists(bit_values, arith=FIXED):
    """Channel lists of every symbol from per-bit values (table values or float LLRs).

    bit_values has shape (..., 9216). A negative value decides the bit to 1.
    Returns (sym, llr) of shape (..., 2304, 6) and the hard-decision symbols.
    """
    t = np.asarray(bit_values)
    t = t.reshape(t.shape[:-1] + (NUM_SYMS, 4))
    hard = (t < 0).astype(np.int64)
    hard_sym = (hard << np.arange(4)).sum(axis=-1)
    cost_bits = np.abs(t).astype(arith.dtype)

    # cost of every difference pattern, then of every candidate
    by_pattern = cost_bits @ gf.BITS.T.astype(arith.dtype)
    partner = _SYMBOLS ^ hard_sym[..., None]
    cost = arith.sat_llr(np.take_along_axis(by_pattern, partner, axis=-1))
    sym, llr = select_vec(cost, arith)
    return sym, llr, hard_sym.astype(np.uint8)


# Decoder

@dataclass
class DecodeResult:
    success: np.ndarray
    iterations: np.ndarray
    corrected: np.ndarray
    decisions: np.ndarray
    channel_hard: np.ndarray

    def payload(self, profile):
        return self.decisions[:, :profile.payload_symbols]


class LayeredDecoder:
    def __init__(self, profile, gamma_ch, gamma_c2v, fixed=True):
        self.profile = profile
        self.arith = FIXED if fixed else FLOAT
        self.gamma_ch = gamma_ch
        self.gamma_c2v = gamma_c2v
        checks = np.arange(Z)
        self.layers = []
        for r, row in enumerate(profile.rows):
            edges = []
            for e in row:
                edges.append(dict(
                    col=e.col,
                    sym=(checks + e.shift) % Z,
                    coef=e.coef,
                    coef_inv=int(gf.INV[e.coef]),
                    first=profile.first_touch[e.col] == r,
                    last=profile.last_touch[e.col] == r,
                ))
            self.layers.append(edges)

    def syndrome_ok(self, dec):
        """True for every codeword whose decisions satisfy every check."""
        ok = np.ones(dec.shape[0], dtype=bool)
        for edges in self.layers:
            acc = np.zeros((dec.shape[0], Z), dtype=np.uint8)
            for e in edges:
                acc ^= gf.MUL[e["coef"], dec[:, e["col"], e["sym"]]]
            ok &= ~acc.any(axis=1)
        return ok

    def decode(self, bit_values, iter_max):
        """Decode codewords from per-bit values of shape (B, 9216).

        In fixed-point mode bit_values are the table values t, in floating-point mode
        real LLRs (positive for bit 0). iter_max follows ITER_MAX, where 0 counts as 1.
        """
        ar = self.arith
        limit = max(1, int(iter_max))
        ch_sym, ch_llr, hard = channel_lists(bit_values, ar)
        batch = ch_sym.shape[0]
        ch_sym = ch_sym.reshape(batch, NUM_COLS, Z, NM)
        ch_llr = ch_llr.reshape(batch, NUM_COLS, Z, NM)
        hard = hard.reshape(batch, NUM_SYMS)

        success = np.zeros(batch, dtype=bool)
        iterations = np.zeros(batch, dtype=np.int64)
        decisions = np.zeros((batch, NUM_SYMS), dtype=np.uint8)

        m = self.profile.m
        dmax = max(self.profile.degrees)
        post = np.zeros((batch, NUM_COLS, Z, Q), dtype=ar.dtype)
        c2v_sym = np.zeros((batch, m, dmax, Z, NM), dtype=np.uint8)
        c2v_llr = np.zeros((batch, m, dmax, Z, NM), dtype=ar.dtype)
        dec = np.zeros((batch, NUM_COLS, Z), dtype=np.uint8)
        live = np.arange(batch)

        for it in range(1, limit + 1):
            for r, edges in enumerate(self.layers):
                self._layer(r, edges, it == 1, post, c2v_sym, c2v_llr, dec, ch_sym, ch_llr)

            done = self.syndrome_ok(dec)
            if it == limit:
                done[:] = True
            if done.any():
                idx = live[done]
                success[idx] = self.syndrome_ok(dec[done])
                iterations[idx] = it
                decisions[idx] = dec[done].reshape(-1, NUM_SYMS)
                keep = ~done
                live = live[keep]
                post, c2v_sym, c2v_llr, dec = post[keep], c2v_sym[keep], c2v_llr[keep], dec[keep]
                ch_sym, ch_llr = ch_sym[keep], ch_llr[keep]
            if live.size == 0:
                break

        corrected = (decisions != hard).sum(axis=1)
        return DecodeResult(success, iterations, corrected, decisions, hard)

    def _layer(self, r, edges, first_iter, post, c2v_sym, c2v_llr, dec, ch_sym, ch_llr):
        ar = self.arith
        d = len(edges)
        batch = post.shape[0]
        w_all = []
        v_sym = np.empty((d, batch, Z, NM), dtype=np.uint8)
        v_llr = np.empty((d, batch, Z, NM), dtype=ar.dtype)

        # V2C of every edge
        for e, edge in enumerate(edges):
            c, v = edge["col"], edge["sym"]
            if first_iter and edge["first"]:
                p = expand_vec(ch_sym[:, c, v], ch_llr[:, c, v], self.gamma_ch, ar)
            else:
                p = post[:, c, v]
            if first_iter:
                w = norm_vec(p, ar)
            else:
                w = norm_vec(p - expand_vec(c2v_sym[:, r, e], c2v_llr[:, r, e], self.gamma_c2v, ar), ar)
            w_all.append(w)
            s, l = trunc_vec(w, ar)
            v_sym[e] = gf.MUL[edge["coef"], s]
            v_llr[e] = l

        c_sym, c_llr = check_node_vec(v_sym, v_llr, ar)

        # posterior, C2V and decision of every edge
        for e, edge in enumerate(edges):
            c, v = edge["col"], edge["sym"]
            s = gf.MUL[edge["coef_inv"], c_sym[e]]
            p_new = norm_vec(w_all[e] + expand_vec(s, c_llr[e], self.gamma_c2v, ar), ar)
            post[:, c, v] = p_new
            c2v_sym[:, r, e] = s
            c2v_llr[:, r, e] = c_llr[e]
            dec[:, c, v] = np.argmax(p_new == 0, axis=-1).astype(np.uint8)


def _decode_chunk(args):
    decoder, bit_values, iter_max = args
    return decoder.decode(bit_values, iter_max)


def decode(profile, bit_values, gamma_ch, gamma_c2v, iter_max, fixed=True, workers=None):
    """Decode a batch of codewords, split over worker processes when it is large."""
    decoder = LayeredDecoder(profile, gamma_ch, gamma_c2v, fixed)
    bit_values = np.asarray(bit_values)
    batch = bit_values.shape[0]
    if workers is None:
        workers = min(os.cpu_count() or 1, 8)
    chunks = min(workers, batch // 8)
    if chunks <= 1:
        return decoder.decode(bit_values, iter_max)

    parts = np.array_split(np.arange(batch), chunks)
    ctx = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=chunks, mp_context=ctx) as pool:
        results = list(pool.map(_decode_chunk, [(decoder, bit_values[p], iter_max) for p in parts]))
    return DecodeResult(*(np.concatenate([getattr(r, f) for r in results])
                          for f in ("success", "iterations", "corrected", "decisions", "channel_hard")))
