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
_SYMBOLS32 = _SYMBOLS.astype(np.int32)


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
        key = np.asarray(v, dtype=np.int32) * Q + _SYMBOLS32
        best = np.sort(key, axis=-1)[..., :NM]
        return (best & (Q - 1)).astype(np.uint8), best >> 4
    order = np.argsort(v, axis=-1, kind="stable")[..., :NM]
    return order.astype(np.uint8), np.take_along_axis(v, order, axis=-1)


def expand_vec(sym, llr, gamma, arith=FIXED):
    rest = arith.sat_llr(llr[..., NM - 1] + gamma)
    out = np.empty(sym.shape[:-1] + (Q,), dtype=arith.dtype)
    out[...] = rest[..., None]
    rows = out.reshape(-1, Q)
    flat = sym.reshape(-1, NM).astype(np.intp) + _row_base(rows.shape[0], Q)
    rows.ravel()[flat] = llr.reshape(-1, NM)
    return out


def norm_vec(u, arith=FIXED):
    return arith.sat_post(u - u.min(axis=-1, keepdims=True))


def trunc_vec(v, arith=FIXED):
    sym, llr = select_vec(v, arith)
    return sym, arith.sat_llr(llr)


def _row_base(rows, width):
    return (np.arange(rows, dtype=np.intp) * width)[:, None]


def ecn_vec(a_sym, a_llr, b_sym, b_llr, arith=FIXED):
    """Elementary check node over a batch of list pairs.

    We merge by symbol directly: row i of the 6 x 6 sums holds 6 distinct symbols, so
    each of the 6 rounds is a plain gather, min and scatter into a 16-entry vector.
    Symbols that no sum reaches stay absent and can never be selected, because the two
    lists always give at least 6 distinct symbols.
    """
    shape = a_sym.shape[:-1]
    a_s = a_sym.reshape(-1, NM).astype(np.intp)
    a_l = a_llr.reshape(-1, NM).astype(arith.dtype, copy=False)
    b_l = b_llr.reshape(-1, NM).astype(arith.dtype, copy=False)
    rows = a_s.shape[0]
    b_flat = b_sym.reshape(-1, NM).astype(np.intp) + _row_base(rows, Q)
    merged = np.full(rows * Q, arith.absent, dtype=arith.dtype)
    for i in range(NM):
        # the row base is a multiple of 16, so the xor only changes the symbol bits
        index = b_flat ^ a_s[:, i:i + 1]
        cand = arith.sat_llr(a_l[:, i:i + 1] + b_l)
        if i:
            np.minimum(cand, merged[index], out=cand)
        merged[index] = cand
    sym, llr = select_vec(merged.reshape(rows, Q), arith)
    return sym.reshape(shape + (NM,)), llr.reshape(shape + (NM,))


def check_node_vec(v_sym, v_llr, arith=FIXED):
    """Forward, backward and merge over edges on axis 0, in the check domain.

    The forward and backward recursions run side by side as one ECN batch per step,
    and all merges run as a single batch at the end.
    """
    d = v_sym.shape[0]
    if d == 2:
        return v_sym[::-1].copy(), v_llr[::-1].copy()
    f_sym = np.empty((d - 1,) + v_sym.shape[1:], dtype=np.uint8)
    f_llr = np.empty((d - 1,) + v_llr.shape[1:], dtype=v_llr.dtype)
    b_sym = np.empty_like(v_sym)
    b_llr = np.empty_like(v_llr)
    f_sym[0], f_llr[0] = v_sym[0], v_llr[0]
    b_sym[d - 1], b_llr[d - 1] = v_sym[d - 1], v_llr[d - 1]

    # forward and backward
    for k in range(1, d - 1):
        back = d - 1 - k
        s, l = ecn_vec(np.stack((f_sym[k - 1], b_sym[back + 1])), np.stack((f_llr[k - 1], b_llr[back + 1])),
                       v_sym[[k, back]], v_llr[[k, back]], arith)
        f_sym[k], b_sym[back] = s
        f_llr[k], b_llr[back] = l

    # merge
    c_sym = np.empty_like(v_sym)
    c_llr = np.empty((d,) + v_llr.shape[1:], dtype=f_llr.dtype)
    c_sym[0], c_llr[0] = b_sym[1], b_llr[1]
    c_sym[d - 1], c_llr[d - 1] = f_sym[d - 2], f_llr[d - 2]
    c_sym[1:d - 1], c_llr[1:d - 1] = ecn_vec(f_sym[:d - 2], f_llr[:d - 2], b_sym[2:], b_llr[2:], arith)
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
    """Layered decoder over a batch of codewords.

    Arrays are indexed by codeword symbol first and codeword last, so the edges of a
    layer gather and scatter whole blocks. A symbol's index is 64 col + v.
    """

    def __init__(self, profile, gamma_ch, gamma_c2v, fixed=True):
        self.profile = profile
        self.arith = FIXED if fixed else FLOAT
        self.gamma_ch = gamma_ch
        self.gamma_c2v = gamma_c2v
        checks = np.arange(Z)
        self.layers = []
        for row in profile.rows:
            coef = np.array([e.coef for e in row], dtype=np.intp)
            self.layers.append(dict(
                index=np.array([e.col * Z + (checks + e.shift) % Z for e in row], dtype=np.intp),
                coef=coef[:, None, None, None],
                coef_inv=gf.INV[coef].astype(np.intp)[:, None, None, None],
            ))
        self.check_index = np.concatenate([layer["index"] for layer in self.layers])
        self.check_coef = np.concatenate([layer["coef"][:, :, 0, 0] for layer in self.layers])
        self.layer_start = np.cumsum([0] + profile.degrees[:-1])

    def syndrome_ok(self, dec):
        """True for every codeword whose decisions (B, 36, 64) satisfy every check."""
        return self._syndrome_ok(np.asarray(dec).reshape(dec.shape[0], NUM_SYMS).T)

    def _syndrome_ok(self, dec):
        terms = gf.MUL[self.check_coef[:, :, None], dec[self.check_index]]
        acc = np.bitwise_xor.reduceat(terms, self.layer_start, axis=0)
        return ~acc.reshape(-1, dec.shape[1]).any(axis=0)

    def decode(self, bit_values, iter_max):
        """Decode codewords from per-bit values of shape (B, 9216).

        In fixed-point mode bit_values are the table values t, in floating-point mode
        real LLRs (positive for bit 0). iter_max follows ITER_MAX, where 0 counts as 1.
        """
        ar = self.arith
        limit = max(1, int(iter_max))
        ch_sym, ch_llr, hard = channel_lists(bit_values, ar)
        batch = ch_sym.shape[0]
        hard = hard.reshape(batch, NUM_SYMS)

        success = np.zeros(batch, dtype=bool)
        iterations = np.zeros(batch, dtype=np.int64)
        decisions = np.zeros((batch, NUM_SYMS), dtype=np.uint8)

        # The first read of every column in iteration 1 is its expanded channel list,
        # so the posterior starts out as exactly that.
        post = expand_vec(ch_sym.swapaxes(0, 1), ch_llr.swapaxes(0, 1), self.gamma_ch, ar)
        c2v = [None] * len(self.layers)
        dec = np.zeros((NUM_SYMS, batch), dtype=np.uint8)
        live = np.arange(batch)

        for it in range(1, limit + 1):
            for r, layer in enumerate(self.layers):
                c2v[r] = self._layer(layer, c2v[r], post, dec)

            done = self._syndrome_ok(dec)
            if it == limit:
                done[:] = True
            if done.any():
                idx = live[done]
                success[idx] = self._syndrome_ok(dec[:, done])
                iterations[idx] = it
                decisions[idx] = dec[:, done].T
                keep = ~done
                live = live[keep]
                post, dec = post[:, keep], dec[:, keep]
                c2v = [(s[:, :, keep], l[:, :, keep]) for s, l in c2v]
            if live.size == 0:
                break

        corrected = (decisions != hard).sum(axis=1)
        return DecodeResult(success, iterations, corrected, decisions, hard)

    def _layer(self, layer, c2v, post, dec):
        """One layer on every check and codeword, returning its new C2V lists."""
        ar = self.arith
        index = layer["index"]

        # V2C
        p = post[index]
        if c2v is not None:
            p = p - expand_vec(c2v[0], c2v[1], self.gamma_c2v, ar)
        w = norm_vec(p, ar)
        s, v_llr = trunc_vec(w, ar)
        v_sym = gf.MUL[layer["coef"], s]

        c_sym, c_llr = check_node_vec(v_sym, v_llr, ar)

        # posterior, decision
        s = gf.MUL[layer["coef_inv"], c_sym]
        p_new = norm_vec(w + expand_vec(s, c_llr, self.gamma_c2v, ar), ar)
        post[index] = p_new
        dec[index] = np.argmax(p_new == 0, axis=-1)
        return s, c_llr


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
