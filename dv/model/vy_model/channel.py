"""Gaussian TLC channel: cell voltages, strobe pages and LLR tables.

State s of a cell sits at voltage s and carries the Gray value s ^ (s >> 1), whose
bits 2, 1 and 0 are the lower, middle and upper page. Every cell adds Gaussian noise
of deviation sigma, and the SNR is 20 log10(1 / sigma) dB.
"""

import math

import numpy as np

STATES = 8
PAGE_BIT = {"lower": 2, "middle": 1, "upper": 0}
PAGE_REFS = {"lower": (3.5,), "middle": (1.5, 5.5), "upper": (0.5, 2.5, 4.5, 6.5)}

# Strobe offset index k moves every reference of the page by k / 64 level spacings
OFFSET_UNIT = 1.0 / 64
DEFAULT_OFFSETS = {0: (0,), 1: (-12, 0, 12), 2: (-24, -16, -8, 0, 8, 16, 24)}

TBL_MAX = 31
FLOAT_LLR_MAX = 60.0

GRAY = np.array([s ^ (s >> 1) for s in range(STATES)], dtype=np.uint8)
GRAY_INV = np.argsort(GRAY).astype(np.uint8)


def sigma_of(snr_db):
    return 10.0 ** (-snr_db / 20.0)


def _phi(x):
    return 0.5 * (1.0 + math.erf(x / math.sqrt(2.0)))


class TlcChannel:
    def __init__(self, snr_db, page="lower"):
        if page not in PAGE_BIT:
            raise ValueError(f"unknown page type {page}")
        self.snr_db = snr_db
        self.sigma = sigma_of(snr_db)
        self.page = page

    def write(self, rng, bits):
        """Cell voltages for codeword bits (..., 9216) written in this page type.

        The other two pages of the word line carry random data.
        """
        bits = np.asarray(bits, dtype=np.uint8)
        others = rng.integers(0, 2, size=bits.shape + (3,), dtype=np.uint8)
        others[..., PAGE_BIT[self.page]] = bits
        gray = (others << np.arange(3, dtype=np.uint8)).sum(axis=-1)
        state = GRAY_INV[gray]
        return state + self.sigma * rng.standard_normal(bits.shape)

    def strobe(self, voltage, offset):
        """One sense strobe of the page, every reference moved by an offset index."""
        refs = np.array(PAGE_REFS[self.page]) + offset * OFFSET_UNIT
        above = (voltage[..., None] > refs).sum(axis=-1)
        return (above & 1).astype(np.uint8)

    def read(self, voltage, offsets):
        """Strobe pages of one read and the region index of every bit."""
        pages = [self.strobe(voltage, o) for o in offsets]
        return pages, np.sum(pages, axis=0).astype(np.uint8)

    def region_llr(self, offsets):
        """Float LLR ln P(bit 0) / P(bit 1) of every region index."""
        n = len(offsets)
        cuts = sorted(t + o * OFFSET_UNIT for t in PAGE_REFS[self.page] for o in offsets)
        edges = [-math.inf] + cuts + [math.inf]
        prob = np.zeros((2, n + 1))
        for lo, hi in zip(edges[:-1], edges[1:]):
            mid = _interval_point(lo, hi)
            region = sum(int(self.strobe(np.array(mid), o)) for o in offsets)
            for s in range(STATES):
                bit = (GRAY[s] >> PAGE_BIT[self.page]) & 1
                p_lo = 0.0 if lo == -math.inf else _phi((lo - s) / self.sigma)
                p_hi = 1.0 if hi == math.inf else _phi((hi - s) / self.sigma)
                prob[bit, region] += (p_hi - p_lo) / STATES
        with np.errstate(divide="ignore"):
            llr = np.log(np.maximum(prob[0], 1e-300)) - np.log(np.maximum(prob[1], 1e-300))
        return np.clip(llr, -FLOAT_LLR_MAX, FLOAT_LLR_MAX)

    def llr_table(self, offsets, scale):
        """Signed 6-bit table of the read step, scale table units per nat."""
        return [int(x) for x in np.clip(np.rint(scale * self.region_llr(offsets)), -TBL_MAX, TBL_MAX)]


def _interval_point(lo, hi):
    if lo == -math.inf:
        return hi - 1.0
    if hi == math.inf:
        return lo + 1.0
    return 0.5 * (lo + hi)


def page_bits(strobe):
    """Strobe page (9216 bits) as 72 beats of 128-bit integers, bit k of beat n is bit 128n+k."""
    beats = np.asarray(strobe, dtype=np.uint8).reshape(72, 128)
    packed = np.packbits(beats, axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]
