#!/usr/bin/env python3
"""Writes the stimulus file of one tracker case from its JSON description."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from vy_model.channel import TlcChannel, page_bits  # noqa: E402
from vy_track_model import Handshakes, Tracker  # noqa: E402
from vy_track_model.drift import DriftingTlcChannel  # noqa: E402

BITS = 9216
BEATS = 72
SWEEP = 2048

REG = {
    "ID": 0x000, "CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "IRQ_ENABLE": 0x010,
    "GAIN": 0x014, "ALPHA": 0x018, "ERR_HIGH": 0x01C, "ERR_LOW": 0x020, "OFS_LIMIT": 0x024,
    "DEF_OFS": 0x028, "OFS_STEP0": 0x02C, "OFS_STEP1": 0x030, "OFS_STEP2_LO": 0x034,
    "OFS_STEP2_HI": 0x038, "TBL_BLOCK": 0x040, "TBL_CMD": 0x044, "TBL_W0": 0x050,
    "TBL_W1": 0x054, "TBL_W2": 0x058, "TBL_W3": 0x05C, "ALARM_HEAD": 0x060,
    "ALARM_POP": 0x064, "ALARM_LEVEL": 0x068, "CNT_READS": 0x080, "CNT_DROPS": 0x084,
    "CNT_RESULTS": 0x088, "CNT_EVENTS": 0x08C, "CNT_LOOKUPS": 0x090, "CNT_ALARMS": 0x094,
    "CNT_ALARM_OVF": 0x098, "CNT_BAD": 0x09C,
}
READABLE = [name for name in REG if name not in ("TBL_CMD", "ALARM_POP")]
# Bits that a write uses, from the register table. Every other bit of a write, and every
# bit of a write to a read-only or unmapped address, is unused.
WRITE_USED = {
    "CTRL": 0x103, "IRQ_STATUS": 0xF, "IRQ_ENABLE": 0xF, "GAIN": 0xF, "ALPHA": 0x7,
    "ERR_HIGH": 0xFFF, "ERR_LOW": 0xFFF, "OFS_LIMIT": 0xFFFF, "DEF_OFS": 0xFFFFFFFF,
    "OFS_STEP0": 0xFF, "OFS_STEP1": 0xFFFFFF, "OFS_STEP2_LO": 0xFFFFFFFF,
    "OFS_STEP2_HI": 0xFFFFFF, "TBL_BLOCK": 0xFFFF, "TBL_CMD": 0x3, "TBL_W0": 0xFFFFFFF,
    "TBL_W1": 0xFFFFFFF, "TBL_W2": 0xFFFFFFF, "TBL_W3": 0xFFFFFFF,
}
WRITE_USED_AT = {REG[name]: mask for name, mask in WRITE_USED.items()}
CTRL_ENABLE = 1
CTRL_QLC = 2
CTRL_SWEEP = 0x100
STEP_STROBES = (1, 3, 7)
DEFAULT_STEPS = ((0,), (-12, 0, 12), (-24, -16, -8, 0, 8, 16, 24))


# Port formats
def sense_user(block, ptype, step, strobe, offset):
    return block | ptype << 16 | step << 18 | strobe << 20 | (offset & 0xFF) << 23


def result(block, ptype, corrected=0, failed=0, step=2):
    corrected = max(0, min(corrected, 4095))
    return block | ptype << 16 | step << 18 | failed << 20 | corrected << 21


def event(block, erase=1):
    return block | erase << 16


def lookup(block, ptype, step, ident):
    return ident & 0xFF | block << 8 | ptype << 24 | step << 26


def field(offset=0, level=0, conf=0, armed=1, pending=0):
    return offset & 0xFF | level << 8 | conf << 24 | armed << 26 | pending << 27


def bytes_of(values):
    return sum((v & 0xFF) << (8 * k) for k, v in enumerate(values))


def limits(low, high):
    return (low & 0xFF) | (high & 0xFF) << 8


# Strobe pages
def pages_from_counts(rng, counts):
    """Pages whose adjacent pairs differ in exactly the given number of bits."""
    page = rng.integers(0, 2, BITS, dtype=np.uint8)
    pages = [page]
    for count in counts:
        flip = np.zeros(BITS, dtype=np.uint8)
        flip[rng.choice(BITS, size=count, replace=False)] = 1
        page = page ^ flip
        pages.append(page)
    return pages


def channel_pages(rng, ptype, offsets, retention, snr=22.0, drift=0.02):
    """Strobe pages of one drifted TLC page read at the given offsets."""
    chan = TlcChannel(snr, ("lower", "middle", "upper")[ptype])
    bits = rng.integers(0, 2, BITS, dtype=np.uint8)
    voltage = chan.write(rng, bits)
    state = np.rint(voltage).clip(0, 7)
    voltage = voltage - retention * drift * state / 7
    return [chan.strobe(voltage, o) for o in offsets]


def valley(offsets, counts):
    """The valley of the specification, used only to aim the stimulus."""
    n = len(offsets)
    centre = (n - 2) / 2
    best = min(range(n - 1), key=lambda g: (counts[g], abs(g - centre), g))
    low = high = best
    while low > 0 and counts[low - 1] == counts[best]:
        low -= 1
    while high < n - 2 and counts[high + 1] == counts[best]:
        high += 1
    return (offsets[low] + offsets[high + 1]) // 2


class Segment:
    def __init__(self, reset=4, drain=64, junk=None):
        self.head = f"segment {reset} {drain}"
        self.lines = {name: [] for name in ("sense", "res", "ev", "lk", "rsp", "axil")}
        self.cut = None
        self.junk = junk

    def add(self, thread, *words):
        self.lines[thread].append(" ".join(str(w) for w in words))

    def text(self):
        out = [self.head]
        if self.cut:
            out.append(f"cut {self.cut[0]} {self.cut[1]}")
        for thread, lines in self.lines.items():
            out.extend(f"{thread} {line}" for line in lines)
        return out

    def junk_bits(self, addr, value):
        """The write data with random bits where the register does not use them."""
        if self.junk is None:
            return value & 0xFFFFFFFF
        unused = ~WRITE_USED_AT.get(addr & 0xFFC, 0) & 0xFFFFFFFF
        return (value & ~unused | int(self.junk.integers(0, 1 << 32)) & unused) & 0xFFFFFFFF

    # Threads
    def w(self, name, value):
        self.add("axil", "w", f"{REG[name]:x}", f"{self.junk_bits(REG[name], value):x}")

    def r(self, name):
        self.add("axil", "r", f"{REG[name]:x}")

    def r_addr(self, addr):
        self.add("axil", "r", f"{addr:x}")

    def w_addr(self, addr, value):
        self.add("axil", "w", f"{addr:x}", f"{self.junk_bits(addr, value):x}")

    def wait_sweep(self):
        self.add("axil", "poll", f"{REG['STATUS']:x}", "1", "0", 2000)

    def res(self, value, gap=None):
        self.add("res", "s", f"{value:x}", *(() if gap is None else (gap,)))

    def ev(self, value, gap=None):
        self.add("ev", "s", f"{value:x}", *(() if gap is None else (gap,)))

    def lk(self, value, gap=None):
        self.add("lk", "s", f"{value:x}", *(() if gap is None else (gap,)))

    def page(self, user, page, beats=BEATS, last_at=BEATS - 1, users=None, extra=(), marks=None):
        """One page of beats, with TLAST moved or missing and headers changed on request,
        and marks placed after the beats named in marks."""
        words = page_bits(page)
        self.add("sense", "page")
        for n in range(beats):
            header = users.get(n, user) if users else user
            self.add("sense", "b", f"{header:x}", int(n == last_at), f"{words[n % BEATS]:x}")
            if marks and n in marks:
                self.add("sense", "mark", marks[n])
        for header, last, data in extra:
            self.add("sense", "b", f"{header:x}", last, f"{data:x}")

    def read(self, block, ptype, step, offsets, pages, marks=None):
        """One read, with marks placed in its last page."""
        for strobe, (offset, page) in enumerate(zip(offsets, pages)):
            last = strobe == len(offsets) - 1
            self.page(sense_user(block, ptype, step, strobe, offset), page,
                      marks=marks if last else None)

    def table_write(self, block, fields):
        self.w("TBL_BLOCK", block)
        for p, value in enumerate(fields):
            self.w(f"TBL_W{p}", value)
        self.w("TBL_CMD", 2)

    def table_read(self, block, ptypes=4):
        self.w("TBL_BLOCK", block)
        self.w("TBL_CMD", 1)
        for p in range(ptypes):
            self.r(f"TBL_W{p}")

    def all_registers(self):
        for name in READABLE:
            self.r(name)

    def finish_after(self, threads=("sense", "res", "ev", "lk"), delay=16):
        """The register thread waits for the others before its closing reads."""
        for thread in threads:
            self.add(thread, "mark", f"{thread}_done")
        for thread in threads:
            self.add("axil", "wait", f"{thread}_done", delay)


class Stimulus:
    def __init__(self, seed, watchdog, junk=False):
        self.seed = seed
        self.watchdog = watchdog
        self.segments = []
        # Own generator for the junk, so that the rest of a case stays as it was
        self.junk = np.random.default_rng(seed + 1) if junk else None

    def segment(self, reset=4, drain=64):
        seg = Segment(reset, drain, self.junk)
        self.segments.append(seg)
        return seg

    def write(self, path):
        lines = [f"seed {self.seed}", f"watchdog {self.watchdog}"]
        if self.junk is not None:
            lines.append("junk 1")
        for seg in self.segments:
            lines.extend(seg.text())
        Path(path).write_text("\n".join(lines) + "\n")


def traffic_gaps(seg, case):
    """Random gaps and back-pressure of a case, light traffic unless the case asks."""
    gaps = case.get("gaps", {})
    seg.add("sense", "gaps", *gaps.get("beat", (85, 3, 2, 40)))
    seg.add("sense", "pgaps", *gaps.get("page", (50, 20)))
    for thread in ("res", "ev", "lk"):
        seg.add(thread, "gaps", *gaps.get(thread, (30, 12, 2, 60)))
    seg.add("rsp", "random", *gaps.get("rsp", (70, 3, 20, 80)))


def enable(seg, qlc=False):
    seg.w("CTRL", CTRL_ENABLE | (CTRL_QLC if qlc else 0))


def ptypes_of(qlc):
    return 4 if qlc else 3


# Scenarios
def scenario_page_types(stim, case, rng):
    """Every page type at TLC or QLC, with a page type past the count as well."""
    qlc = case.get("qlc", False)
    count = ptypes_of(qlc)
    seg = stim.segment()
    traffic_gaps(seg, case)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("DEF_OFS", bytes_of((3, -5, 9, -14)))
    # A sweep write is ignored while the sweep of the reset runs
    seg.wait_sweep()
    seg.w("CTRL", CTRL_SWEEP)
    seg.wait_sweep()
    enable(seg, qlc)
    blocks = [int(b) for b in rng.choice(SWEEP, size=6, replace=False)]
    ident = 0
    for block in blocks:
        for ptype in range(4):
            for step in (1, 2):
                n = STEP_STROBES[step]
                base = int(rng.integers(-40, 40))
                offsets = [base + o for o in DEFAULT_STEPS[step]]
                counts = [int(c) for c in rng.integers(50, 3000, n - 1)]
                seg.read(block, ptype, step, offsets, pages_from_counts(rng, counts))
            seg.read(block, ptype, 0, [int(rng.integers(-60, 60))], pages_from_counts(rng, []))
            corrected = int(rng.integers(0, 200))
            seg.res(result(block, ptype, corrected, failed=int(rng.integers(0, 8) == 0)))
            for step in range(4):
                seg.lk(lookup(block, ptype, step, ident))
                ident += 1
    for block in blocks[:2]:
        seg.ev(event(block, 1))
        seg.ev(event(block, 0))
        for ptype in range(4):
            seg.lk(lookup(block, ptype, 2, ident))
            ident += 1
    seg.finish_after()
    for block in blocks:
        seg.table_read(block, count)
    seg.all_registers()
    # Page-type count switched under the stored words
    seg.w("CTRL", CTRL_ENABLE | (0 if qlc else CTRL_QLC))
    seg.add("axil", "mark", "switched")
    seg.add("lk", "wait", "switched", 2)
    for ptype in range(4):
        seg.lk(lookup(blocks[0], ptype, 2, ident), 0)
        ident += 1
    seg.add("lk", "mark", "looked")
    seg.add("axil", "wait", "looked", 8)
    seg.r("CNT_LOOKUPS")
    return stim


def scenario_known_gaps(stim, case, rng):
    """Soft reads whose gap counts place the valley on every gap in turn."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("GAIN", case.get("gain", 8))
    block = 17
    ident = 0
    for step in (1, 2):
        n = STEP_STROBES[step]
        for gap in range(n - 1):
            for base in (0, -7, 9, -33):
                offsets = [base + o for o in DEFAULT_STEPS[step]]
                counts = [int(c) for c in rng.integers(400, 2000, n - 1)]
                counts[gap] = int(rng.integers(0, 390))
                ptype = (gap + base) % 3
                seg.read(block, ptype, step, offsets, pages_from_counts(rng, counts))
                seg.lk(lookup(block, ptype, 2, ident))
                ident += 1
        block += 1
    # Uneven strobe spacing and odd sums around zero
    for offsets in ((-9, -8, 30), (-128, -1, 0), (125, 126, 127), (-3, 2, 5, 6, 40, 41, 127),
                    (-128, -127, -126, -125, -124, -123, -122)):
        step = 1 if len(offsets) == 3 else 2
        counts = [int(c) for c in rng.integers(0, 9216, len(offsets) - 1)]
        seg.read(block, 0, step, offsets, pages_from_counts(rng, counts))
        seg.lk(lookup(block, 0, step, ident))
        ident += 1
    seg.finish_after()
    for b in range(17, block + 1):
        seg.table_read(b, 3)
    seg.all_registers()
    return stim


def scenario_ties(stim, case, rng):
    """Equal minimum counts on every pair of gaps, runs of equal gaps, and the count limits."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("GAIN", 8)
    ident = 0
    patterns = []
    for a in range(6):
        for b in range(a + 1, 6):
            counts = [3000] * 6
            counts[a] = counts[b] = 120
            patterns.append(counts)
    patterns += [[0] * 6, [9216] * 6, [777] * 6, [0, 0, 9216, 9216, 0, 0], [9216, 0, 0, 0, 0, 9216]]
    # Runs of adjacent equal gaps around the winner, and equal gaps cut off by a larger one
    patterns += [[5, 0, 0, 0, 5, 5], [0, 0, 0, 0, 0, 9], [9, 0, 0, 0, 0, 0], [3, 3, 9, 3, 3, 3],
                 [4, 4, 4, 9, 9, 9], [9, 9, 9, 4, 4, 4], [7, 2, 3, 2, 2, 7], [2, 2, 2, 9, 2, 2],
                 [900, 410, 230, 230, 380, 700], [900, 410, 230, 231, 380, 700]]
    three = [[5, 5], [0, 0], [9216, 9216], [9216, 0], [0, 9216]]
    block = 300
    for counts in patterns:
        ptype = block % 3
        base = int(rng.integers(-20, 20))
        offsets = [base + o for o in DEFAULT_STEPS[2]]
        # Reset the field so every read is measured from a known offset
        seg.ev(event(block))
        seg.add("ev", "mark", f"erase{block}")
        seg.add("sense", "wait", f"erase{block}", 1)
        seg.read(block, ptype, 2, offsets, pages_from_counts(rng, counts))
        seg.add("sense", "mark", f"read{block}")
        seg.add("lk", "wait", f"read{block}", 10)
        seg.lk(lookup(block, ptype, 2, ident), 0)
        ident += 1
        block += 1
    for counts in three:
        offsets = [-5, 0, 7]
        seg.read(block, 1, 1, offsets, pages_from_counts(rng, counts))
        seg.add("sense", "mark", f"read{block}")
        seg.add("lk", "wait", f"read{block}", 10)
        seg.lk(lookup(block, 1, 1, ident), 0)
        ident += 1
        block += 1
    seg.finish_after()
    for b in range(300, block):
        seg.table_read(b, 3)
    seg.all_registers()
    return stim


def scenario_clamp(stim, case, rng):
    """Offsets driven onto, just past and far past OFS_MIN and OFS_MAX, with several gains."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("IRQ_ENABLE", 0xF)
    block = 500
    ident = 0
    settings = [(-64, 64), (-10, 10), (-128, 127), (0, 0), (20, 100), (-100, -20)]
    for low, high in settings:
        seg.w("OFS_LIMIT", limits(low, high))
        for gain in (8, 15, 1, 0, 4):
            seg.w("GAIN", gain)
            for target_raw in (high, high + 1, low, low - 1, high + 60, low - 60):
                # From offset x with gain 8 the new offset is the valley, so put the
                # valley where raw should land, within the 8-bit strobe range
                x = max(-128, min(127, (low + high) // 2))
                v = max(-128, min(126, target_raw if gain == 8 else target_raw + (target_raw - x) // 3))
                offsets = [v - 1, v + 1, v + 2] if v < 125 else [v - 2, v, v + 1]
                offsets = [max(-128, min(127, o)) for o in offsets]
                if len(set(offsets)) != 3 or sorted(offsets) != offsets:
                    offsets = [v, v + 1, v + 2] if v <= 125 else [123, 124, 125]
                ptype = ident % 3
                # Warm fields, so that the update uses GAIN itself
                seg.table_write(block, [field(x, conf=3)] * 4)
                seg.add("axil", "mark", f"set{ident}")
                seg.add("sense", "wait", f"set{ident}", 8)
                seg.read(block, ptype, 1, offsets, pages_from_counts(rng, [10, 500]))
                seg.add("sense", "mark", f"read{ident}")
                seg.add("axil", "wait", f"read{ident}", 10)
                seg.table_read(block, 3)
                seg.add("lk", "wait", f"read{ident}", 10)
                seg.lk(lookup(block, ptype, 2, ident), 0)
                ident += 1
            seg.r("ALARM_LEVEL")
            for _ in range(4):
                seg.r("ALARM_HEAD")
                seg.w("ALARM_POP", 0)
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_saturation(stim, case, rng):
    """Lookups where stored offset plus step offset leaves the signed 8-bit range."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg, qlc=True)
    seg.w("OFS_LIMIT", limits(-128, 127))
    steps = [
        (bytes_of((127,)), bytes_of((-128, 0, 127)), bytes_of((-128, -100, -1, 0)), bytes_of((1, 100, 127))),
        (bytes_of((-128,)), bytes_of((-24, 1, 24)), bytes_of((-24, -16, -8, 0)), bytes_of((8, 16, 24))),
        (bytes_of((5,)), bytes_of((-3, 0, 3)), bytes_of((-127, -64, -32, 0)), bytes_of((32, 64, 126))),
    ]
    stored = (127, 126, 120, 100, 1, 0, -1, -100, -120, -127, -128)
    ident = 0
    for index, (s0, s1, s2lo, s2hi) in enumerate(steps):
        seg.w("OFS_STEP0", s0)
        seg.w("OFS_STEP1", s1)
        seg.w("OFS_STEP2_LO", s2lo)
        seg.w("OFS_STEP2_HI", s2hi)
        for k in range(0, len(stored), 4):
            block = 700 + index * 10 + k
            offsets = list(stored[k:k + 4]) + [0] * (4 - len(stored[k:k + 4]))
            seg.table_write(block, [field(o, conf=k % 4, pending=0) for o in offsets])
        seg.add("axil", "mark", f"steps{index}")
        seg.add("lk", "wait", f"steps{index}", 4)
        for k in range(0, len(stored), 4):
            block = 700 + index * 10 + k
            for ptype in range(4):
                for step in range(4):
                    seg.lk(lookup(block, ptype, step, ident))
                    ident += 1
        seg.add("lk", "mark", f"looked{index}")
        seg.add("axil", "wait", f"looked{index}", 20)
    # Valley updates that reach the 8-bit ends of the offset itself
    seg.w("GAIN", 15)
    for block, v in ((760, 126), (761, -128)):
        offsets = [v, v + 1, v + 2] if v < 0 else [v - 1, v, v + 1]
        seg.read(block, 0, 1, offsets, pages_from_counts(rng, [0, 900] if v < 0 else [900, 0]))
        seg.read(block, 0, 1, offsets, pages_from_counts(rng, [0, 900] if v < 0 else [900, 0]))
        seg.lk(lookup(block, 0, 2, ident), 60)
        ident += 1
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_thresholds(stim, case, rng):
    """ERR_HIGH and ERR_LOW approached one count at a time, with the level shift at each setting."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("IRQ_ENABLE", 0x6)
    block = 900
    for high, low in ((64, 32), (100, 99), (5, 5), (4095, 0), (1, 0), (0, 0), (10, 40)):
        seg.w("ERR_HIGH", high)
        seg.w("ERR_LOW", low)
        seg.w("ALPHA", 0)
        seg.add("axil", "mark", f"cfg{block}")
        seg.add("res", "wait", f"cfg{block}", 4)
        # With a shift of 0 the level follows the count at once
        for corrected in (high - 1, high, high + 1, high, low, low + 1, high, max(low - 1, 0), high,
                          max(low - 1, 0), min(high + 7, 4095), 0):
            seg.res(result(block, block % 3, max(corrected, 0)))
        seg.add("res", "mark", f"done{block}")
        seg.add("axil", "wait", f"done{block}", 8)
        seg.table_read(block, 3)
        seg.r("ALARM_LEVEL")
        for _ in range(5):
            seg.r("ALARM_HEAD")
            seg.w("ALARM_POP", 0)
        block += 1
    # Slow level with a shift of 4 and a steady count, as in the specification's example
    seg.w("ERR_HIGH", 100)
    seg.w("ERR_LOW", 90)
    for alpha in (4, 7, 3):
        seg.w("ALPHA", alpha)
        seg.r("ALPHA")
        seg.add("axil", "mark", f"alpha{alpha}")
        seg.add("res", "wait", f"alpha{alpha}", 4)
        for _ in range(40):
            seg.res(result(block, 0, 114))
        for _ in range(40):
            seg.res(result(block, 0, 80))
        for _ in range(3):
            seg.res(result(block, 0, 4095))
        seg.res(result(block, 0, 0, failed=1))
        seg.res(result(block, 0, 0))
        seg.add("res", "mark", f"ramp{alpha}")
        seg.add("axil", "wait", f"ramp{alpha}", 8)
        seg.table_read(block, 3)
        block += 1
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_config_race(stim, case, rng):
    """Configuration writes that execute 2 and 3 cycles after the entry of a valley
    operation, a result and an erase, and 1 and 2 cycles after a lookup, so each one
    just reaches one operation or lookup and just misses another."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    enable(seg, qlc=True)
    seg.w("GAIN", 1)
    seg.w("OFS_LIMIT", limits(-100, 100))
    seg.wait_sweep()
    seg.add("axil", "delay", 0)
    seg.add("axil", "mark", "ready")
    block = 320
    ident = 0

    def then(label, delay, name, value):
        seg.add("axil", "wait", label, delay)
        seg.w(name, value)
        seg.add("axil", "mark", f"{label}_set")

    # GAIN against valley operations. A read's valley operation enters 10 cycles after
    # beat 66 of its last page, so a write that executes 2 cycles after that reaches it.
    seg.add("sense", "wait", "ready", 2)
    seg.read(block, 0, 1, [-40, -30, -20], valley_pages(rng, 0, 3), marks={66: "gain_up"})
    then("gain_up", 11, "GAIN", 3)
    seg.add("sense", "wait", "gain_up_set", 6)
    seg.read(block + 1, 0, 1, [-40, -30, -20], valley_pages(rng, 0, 3), marks={66: "gain_down"})
    then("gain_down", 12, "GAIN", 1)

    # ALPHA against two results, and DEF_OFS against two erases, in consecutive cycles
    seg.add("res", "wait", "gain_down_set", 6)
    seg.res(result(block + 2, 1, 100), 0)
    seg.add("res", "mark", "alpha")
    seg.res(result(block + 3, 1, 100), 0)
    then("alpha", 2, "ALPHA", 0)
    seg.add("ev", "wait", "alpha_set", 6)
    seg.ev(event(block + 4), 0)
    seg.add("ev", "mark", "def_ofs")
    seg.ev(event(block + 5), 0)
    then("def_ofs", 2, "DEF_OFS", bytes_of((7, -8, 9, -10)))

    # CTRL.qlc cleared against two results of page type 3
    seg.add("res", "wait", "def_ofs_set", 6)
    seg.res(result(block + 6, 3, 10), 0)
    seg.add("res", "mark", "qlc")
    seg.res(result(block + 7, 3, 10), 0)
    then("qlc", 2, "CTRL", CTRL_ENABLE)

    # OFS_STEP1 and CTRL.qlc against lookups in every cycle
    seg.add("lk", "wait", "qlc_set", 6)
    seg.lk(lookup(block, 3, 1, ident), 0)
    seg.add("lk", "mark", "step")
    for ident in range(ident + 1, ident + 8):
        seg.lk(lookup(block, 3, 1, ident), 0)
    then("step", 3, "OFS_STEP1", bytes_of((-30, 1, 30)))
    seg.add("lk", "wait", "step_set", 6)
    seg.lk(lookup(block, 3, 1, ident + 1), 0)
    seg.add("lk", "mark", "qlc_on")
    for ident in range(ident + 2, ident + 9):
        seg.lk(lookup(block, 3, 1, ident), 0)
    then("qlc_on", 3, "CTRL", CTRL_ENABLE | CTRL_QLC)
    seg.finish_after()
    for offset in range(8):
        seg.table_read(block + offset, 4)
    seg.all_registers()
    return stim


def scenario_erase_adjacent(stim, case, rng):
    """Erase, result and valley updates of one block in adjacent cycles, under a lookup a cycle."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.w("DEF_OFS", bytes_of((-7, 11, 23)))
    seg.wait_sweep()
    seg.w("CTRL", CTRL_SWEEP)
    seg.wait_sweep()
    enable(seg)
    seg.w("ALPHA", 0)
    seg.w("GAIN", 8)
    seg.add("axil", "mark", "ready")
    ident = 0
    for shift in range(-3, 5):
        block = 1000 + shift + 3
        ptype = (shift + 3) % 3
        # Valley op, then results and an erase placed around it
        seg.add("sense", "wait", "ready" if shift == -3 else f"round{shift - 1}", 40)
        seg.read(block, ptype, 1, [-30, -20, -10], pages_from_counts(rng, [30, 2000]))
        seg.add("sense", "mark", f"read{shift}")
        seg.add("ev", "wait", f"read{shift}", 5 + shift)
        seg.add("ev", "s", f"{event(block):x}", 0)
        seg.add("ev", "mark", f"round{shift}")
        seg.add("res", "wait", f"read{shift}", 6 + shift)
        seg.res(result(block, ptype, 0, failed=1), 0)
        seg.res(result(block, ptype, 3), 0)
        seg.add("lk", "wait", f"read{shift}", 0)
        for _ in range(16):
            seg.lk(lookup(block, ptype, 1, ident), 0)
            ident += 1
    # Erase between two results, and results in the cycles on either side of an erase
    for offset in range(4):
        block = 1020 + offset
        seg.add("res", "wait", "round4", 60 + offset * 30)
        seg.res(result(block, 0, 0, failed=1), 0)
        seg.res(result(block, 0, 50), 0)
        seg.add("ev", "wait", "round4", 61 + offset * 30 + offset % 2)
        seg.add("ev", "s", f"{event(block):x}", 0)
        seg.add("lk", "wait", "round4", 56 + offset * 30)
        for _ in range(12):
            seg.lk(lookup(block, 0, 0, ident), 0)
            ident += 1
    seg.finish_after()
    for block in list(range(1000, 1008)) + list(range(1020, 1024)):
        seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_table_traffic(stim, case, rng):
    """Table window writes and reads on blocks that the streams update at the same time."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg, qlc=True)
    seg.w("IRQ_ENABLE", 0xF)
    blocks = [1100 + k for k in range(6)]
    ident = 0
    for _ in range(6):
        for block in blocks:
            ptype = int(rng.integers(0, 4))
            base = int(rng.integers(-50, 50))
            offsets = [base + o for o in DEFAULT_STEPS[2]]
            counts = [int(c) for c in rng.integers(10, 4000, 6)]
            seg.read(block, ptype, 2, offsets, pages_from_counts(rng, counts))
            seg.res(result(block, int(rng.integers(0, 4)), int(rng.integers(0, 150)),
                           failed=int(rng.integers(0, 10) == 0)))
            if rng.integers(0, 4) == 0:
                seg.ev(event(block, int(rng.integers(0, 2))))
            for step in range(3):
                seg.lk(lookup(block, int(rng.integers(0, 4)), step, ident))
                ident += 1
    for _ in range(14):
        block = int(rng.choice(blocks))
        fields = [field(int(rng.integers(-128, 128)), int(rng.integers(0, 65536)), int(rng.integers(0, 4)),
                        int(rng.integers(0, 2)), int(rng.integers(0, 2))) for _ in range(4)]
        seg.table_write(block, fields)
        seg.table_read(int(rng.choice(blocks)), 4)
        seg.w("TBL_BLOCK", int(rng.choice(blocks)))
        seg.add("axil", "wr", f"{REG['TBL_CMD']:x}", "1", f"{REG['TBL_W2']:x}")
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)
        seg.w("IRQ_STATUS", 0xF)
    # Window commands that make no operation
    seg.w("TBL_BLOCK", SWEEP)
    seg.w("TBL_CMD", 1)
    seg.w("TBL_BLOCK", 0xFFFF)
    seg.w("TBL_CMD", 2)
    seg.w("TBL_BLOCK", 5)
    seg.w("TBL_CMD", 0)
    seg.w("TBL_CMD", 3)
    seg.finish_after()
    for block in blocks:
        seg.table_read(block, 4)
    seg.all_registers()
    return stim


def scenario_table_race(stim, case, rng):
    """Table window commands that enter next to a valley operation, a result or an erase
    of their own block, lookups and window reads around their update, and a read and a
    write of one register in the same cycle."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    enable(seg)
    seg.w("GAIN", 8)
    seg.wait_sweep()
    block = 200
    seg.w("TBL_BLOCK", block)
    seg.add("axil", "delay", 0)
    seg.add("axil", "mark", "ready")
    ident = 0

    # The lookup thread gives the beat that the other threads count from. Its marks
    # are exact from 2 cycles on, and those of the register thread only once its
    # access has its response.
    def tick(label, after, delay=6):
        nonlocal ident
        seg.add("lk", "wait", after, delay)
        seg.lk(lookup(block + 1, 0, 0, ident), 0)
        seg.add("lk", "mark", label)
        ident += 1

    def soft_read(label, after):
        seg.add("sense", "wait", after, 2)
        # Beats follow without gaps, so the last one comes 5 cycles after beat 66
        seg.read(block, 0, 1, [-20, -9, 4], valley_pages(rng, 1, 3), marks={66: label})

    # A read command that waits one cycle for the valley operation of its own block,
    # and holds off the event offered in the cycle it enters
    soft_read("near_wait", "ready")
    seg.add("axil", "wait", "near_wait", 9)
    seg.w("TBL_CMD", 1)
    seg.add("ev", "wait", "near_wait", 11)
    seg.ev(event(block + 2, 0), 0)
    seg.r("TBL_W0")
    seg.add("axil", "mark", "waited")

    # Read commands 2, 3 and 4 cycles after a result of the block, and one whose
    # result is held off to the next cycle
    previous = "waited"
    for distance in (2, 3, 4):
        tick(f"sees{distance}", previous)
        seg.add("res", "wait", f"sees{distance}", 3)
        seg.res(result(block, 0, 20 + distance), 0)
        seg.add("axil", "wait", f"sees{distance}", 2 + distance)
        seg.w("TBL_CMD", 1)
        seg.r("TBL_W0")
        seg.add("axil", "mark", f"seen{distance}")
        previous = f"seen{distance}"
    tick("misses", previous)
    seg.add("axil", "wait", "misses", 2)
    seg.w("TBL_CMD", 1)
    seg.add("res", "wait", "misses", 3)
    seg.res(result(block, 0, 90), 0)
    seg.r("TBL_W0")
    seg.add("axil", "mark", "missed")

    # Window reads in cycles e+4 and e+5 of a read command, which return the window
    # before and after the load
    seg.w("TBL_W0", field(-50, 1, 2, 0, 1))
    seg.w("TBL_W1", field(-51, 1, 2, 0, 1))
    seg.add("axil", "wr", f"{REG['TBL_CMD']:x}", "1", f"{REG['TBL_W0']:x}", 4)
    seg.add("axil", "wr", f"{REG['TBL_CMD']:x}", "1", f"{REG['TBL_W1']:x}", 5)
    seg.add("axil", "mark", "loaded")

    # A write command one cycle before the valley operation of its block, with a lookup
    # in every cycle around them
    seg.w("TBL_W0", field(31, 5, 1, 1, 0))
    seg.w("TBL_W1", field(-7, 6, 3, 0, 0))
    seg.w("TBL_W2", field(12, 7, 0, 1, 1))
    seg.add("axil", "mark", "window")
    soft_read("near_write", "window")
    seg.add("axil", "wait", "near_write", 8)
    seg.w("TBL_CMD", 2)
    seg.add("lk", "wait", "near_write", 11)
    for _ in range(6):
        seg.lk(lookup(block, 0, 1, ident), 0)
        ident += 1
    seg.add("lk", "mark", "written")

    # Write commands one cycle after a failed result and one cycle before an erase of
    # the block, the erase held off by the command
    tick("before", "written", 8)
    seg.add("res", "wait", "before", 3)
    seg.res(result(block, 0, failed=1), 0)
    seg.add("axil", "wait", "before", 3)
    seg.w("TBL_CMD", 2)
    seg.table_read(block, 3)
    seg.add("axil", "mark", "overwritten")
    tick("erase", "overwritten")
    seg.add("axil", "wait", "erase", 2)
    seg.w("TBL_CMD", 2)
    seg.add("ev", "wait", "erase", 3)
    seg.ev(event(block), 0)
    seg.table_read(block, 3)

    # Reads of a register in the cycle a write changes it
    seg.add("axil", "wr", f"{REG['GAIN']:x}", "5", f"{REG['GAIN']:x}")
    seg.add("axil", "wr", f"{REG['TBL_BLOCK']:x}", f"{block + 1:x}", f"{REG['TBL_BLOCK']:x}")
    seg.finish_after()
    seg.all_registers()
    return stim


def full_load(seg, rng, blocks, items, ident=0, qlc=True):
    """Back-to-back traffic on every stream port."""
    for block in blocks:
        ptype = int(rng.integers(0, 4 if qlc else 3))
        base = int(rng.integers(-60, 60))
        offsets = [base + o for o in DEFAULT_STEPS[2]]
        counts = [int(c) for c in rng.integers(10, 3000, 6)]
        seg.read(block, ptype, 2, offsets, pages_from_counts(rng, counts))
    for _ in range(items):
        block = int(rng.choice(blocks))
        seg.res(result(block, int(rng.integers(0, 4)), int(rng.integers(0, 300)),
                       failed=int(rng.integers(0, 40) == 0)), 0)
        seg.ev(event(int(rng.choice(blocks)), int(rng.integers(0, 4) == 0)), 0)
    for _ in range(items * 2):
        seg.lk(lookup(int(rng.choice(blocks)), int(rng.integers(0, 4)), int(rng.integers(0, 3)), ident), 0)
        ident += 1
    return ident


def scenario_full_load(stim, case, rng):
    """One lookup a cycle while every other port runs back to back."""
    seg = stim.segment()
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    seg.add("rsp", "high")
    enable(seg, qlc=True)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("ERR_HIGH", 40)
    seg.w("ERR_LOW", 20)
    blocks = [int(b) for b in rng.choice(64, size=8, replace=False)]
    full_load(seg, rng, blocks, case.get("items", 1200))
    for _ in range(40):
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)
        block = int(rng.choice(blocks))
        seg.table_read(block, 4)
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_lookup_window(stim, case, rng):
    """A lookup every cycle on the block that each operation kind changes, so every
    lookup falls at a different distance from an entry cycle."""
    seg = stim.segment()
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("rsp", "high")
    enable(seg)
    seg.w("GAIN", 15)
    seg.w("OFS_LIMIT", limits(-128, 127))
    seg.add("axil", "mark", "ready")
    block = 1200
    seg.add("lk", "wait", "ready", 10)
    seg.add("sense", "wait", "ready", 10)
    seg.add("res", "wait", "ready", 10)
    seg.add("ev", "wait", "ready", 10)
    # Valley operations move offset and confidence, failed results set pending, erases
    # clear both, and table writes and pops come from the register side
    for k in range(10):
        offsets = [-40 + 9 * k, -20 + 9 * k, 5 + 9 * k]
        seg.read(block, 0, 1, offsets, pages_from_counts(rng, [k * 10, 2000]))
        seg.res(result(block, 0, 0, failed=1), int(rng.integers(20, 200)))
        seg.ev(event(block), int(rng.integers(100, 500)))
    for k in range(20):
        seg.w("ALARM_POP", 0)
        seg.table_write(block, [field(int(rng.integers(-128, 128)), 0, int(rng.integers(0, 4)), 1,
                                      int(rng.integers(0, 2)))] * 4)
        seg.add("axil", "idle", int(rng.integers(0, 12)))
    for _ in range(case.get("lookups", 6000)):
        seg.lk(lookup(block, 0, 1, 0), 0)
    seg.finish_after(threads=("sense", "res", "ev"))
    seg.add("axil", "wait", "lk_done", 16)
    seg.add("lk", "mark", "lk_done")
    seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_backpressure(stim, case, rng):
    """Long stretches of response ready low while a lookup is offered every cycle."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.add("rsp", "wait", "go", 0)
    for low, high in ((300, 5), (1, 1), (2, 3), (150, 40), (8, 1), (9, 2), (500, 100)):
        seg.add("rsp", "low")
        seg.add("rsp", "idle", low)
        seg.add("rsp", "high")
        seg.add("rsp", "idle", high)
    seg.add("rsp", "random", 50, 30, 20, 200)
    seg.add("axil", "mark", "go")
    seg.add("lk", "wait", "go", 0)
    blocks = [int(b) for b in rng.choice(SWEEP, size=10, replace=False)]
    for block in blocks[:4]:
        base = int(rng.integers(-40, 40))
        offsets = [base + o for o in DEFAULT_STEPS[2]]
        seg.read(block, int(rng.integers(0, 3)), 2, offsets,
                 pages_from_counts(rng, [int(c) for c in rng.integers(10, 3000, 6)]))
    for k in range(case.get("lookups", 4000)):
        step = int(rng.integers(0, 4)) if rng.integers(0, 10) == 0 else int(rng.integers(0, 3))
        seg.lk(lookup(int(rng.choice(blocks)), int(rng.integers(0, 3)), step, k), 0)
    for _ in range(200):
        seg.res(result(int(rng.choice(blocks)), int(rng.integers(0, 3)), int(rng.integers(0, 200))))
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_alarm_overflow(stim, case, rng):
    """More alarms than the queue holds, then pops down to empty and past it."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("ALPHA", 0)
    seg.w("ERR_HIGH", 10)
    seg.w("ERR_LOW", 5)
    seg.add("axil", "mark", "ready")
    seg.add("res", "wait", "ready", 4)
    for k in range(24):
        seg.res(result(1300 + k, k % 3, 0, failed=1), 0)
    # Alarms on a field whose older alarm is still queued
    for k in range(3):
        seg.res(result(1300, 0, 20), 0)
        seg.res(result(1300, 0, 0), 0)
    seg.add("res", "mark", "burst")
    seg.add("axil", "wait", "burst", 10)
    seg.r("ALARM_LEVEL")
    seg.r("CNT_ALARM_OVF")
    seg.r("IRQ_STATUS")
    seg.w("IRQ_STATUS", 0x4)
    seg.r("IRQ_STATUS")
    for p in range(20):
        seg.r("ALARM_HEAD")
        seg.add("axil", "wr", f"{REG['ALARM_POP']:x}", "0", f"{REG['ALARM_LEVEL']:x}")
    # Pops racing new alarms
    seg.add("axil", "mark", "drained")
    seg.add("res", "wait", "drained", 0)
    for k in range(30):
        seg.res(result(1300 + k % 8, 0, 0, failed=1), int(rng.integers(0, 4)))
    for p in range(30):
        seg.w("ALARM_POP", 0)
        seg.r("ALARM_HEAD")
    seg.finish_after()
    for block in range(1300, 1310):
        seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_alarm_race(stim, case, rng):
    """Pops, interrupt clears and register reads placed on the write-back cycles of
    alarms, with the queue full, one short of full, empty, holding one entry, and
    holding an older alarm of the same field. Lookups, head reads and status reads
    after each one show where every alarm went."""
    seg = stim.segment()
    seg.add("rsp", "high")
    enable(seg)
    seg.w("IRQ_ENABLE", 0xF)
    seg.wait_sweep()
    seg.add("axil", "delay", 0)
    seg.add("axil", "mark", "ready")
    state = {"block": 1, "ident": 0}

    # Marks of the streams are exact from 2 cycles on, and those of the register thread
    # only once its access has its response, from about 4 cycles on
    def fail(label=None, block=None, ptype=0, after=None):
        """A failed result, offered at mark + delay or straight on."""
        if after:
            seg.add("res", "wait", *after)
        if block is None:
            block = state["block"]
            state["block"] += 1
        seg.res(result(block, ptype, failed=1), 0)
        if label:
            seg.add("res", "mark", label)
        return block

    def at(label, delay):
        seg.add("axil", "wait", label, delay)

    def look(label, delay, *blocks, ptype=0):
        """Lookups whose pending bits show whether an alarm entered or was cleared."""
        seg.add("lk", "wait", label, delay)
        for block in blocks:
            seg.lk(lookup(block, ptype, 0, state["ident"]), 0)
            state["ident"] += 1

    def status(label):
        for name in ("ALARM_LEVEL", "ALARM_HEAD", "CNT_ALARMS", "CNT_ALARM_OVF", "IRQ_STATUS"):
            seg.r(name)
        seg.w("IRQ_STATUS", 0xF)
        seg.add("axil", "mark", label)

    # Full queue, a pop entering in the write-back cycle of a new alarm
    for _ in range(16):
        fail(after=("ready", 2) if state["block"] == 1 else None)
    dropped = fail("drop_at_pop")
    at("drop_at_pop", 3)
    seg.add("axil", "wr", f"{REG['ALARM_POP']:x}", "0", f"{REG['ALARM_LEVEL']:x}")
    look("drop_at_pop", 8, dropped)
    look("drop_at_pop", 12, 1)
    status("popped")

    # Full again, the pop enters one cycle after the write-back
    fail(after=("popped", 6))
    dropped = fail("drop_before_pop")
    at("drop_before_pop", 4)
    seg.add("axil", "wr", f"{REG['ALARM_POP']:x}", "0", f"{REG['ALARM_HEAD']:x}")
    look("drop_before_pop", 8, dropped)
    status("popped_late")

    # Full again, overflow and counter reads on the write-back cycle of dropped alarms
    fail(after=("popped_late", 6))
    fail("ovf_clear")
    at("ovf_clear", 3)
    seg.w("IRQ_STATUS", 0x4)
    status("cleared")
    fail("ovf_read", after=("cleared", 6))
    at("ovf_read", 3)
    seg.r("CNT_ALARM_OVF")
    seg.add("axil", "mark", "read_ovf")
    fail("alarms_read", after=("read_ovf", 6))
    at("alarms_read", 3)
    seg.r("CNT_ALARMS")
    seg.add("axil", "mark", "read_alarms")

    # The pop enters one cycle before the write-back and makes room
    entered = fail("room", after=("read_alarms", 6))
    at("room", 2)
    seg.w("ALARM_POP", 0)
    look("room", 8, entered)
    status("made_room")

    # Empty the queue, reading the head before each pop
    for _ in range(16):
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)
    seg.r("ALARM_LEVEL")
    seg.add("axil", "mark", "empty")

    # A pop of the empty queue in the write-back cycle of an alarm removes nothing, and
    # a pop of a one-entry queue in that cycle removes only the older alarm
    fail("empty_pop", block=39, after=("empty", 6))
    at("empty_pop", 3)
    seg.add("axil", "wr", f"{REG['ALARM_POP']:x}", "0", f"{REG['ALARM_HEAD']:x}", 1)
    look("empty_pop", 12, 39)
    status("popped_empty")
    fail("at_pop", block=38, after=("popped_empty", 6))
    at("at_pop", 3)
    seg.w("ALARM_POP", 0)
    look("at_pop", 12, 38, 39)
    status("popped_one")

    # ALARM and INPUT_ERR cleared as they are raised, and counters read as they change
    fail("alarm_clear", block=40, after=("popped_one", 6))
    at("alarm_clear", 3)
    seg.w("IRQ_STATUS", 0x2)
    status("cleared_alarm")
    seg.add("res", "wait", "cleared_alarm", 6)
    seg.res(result(SWEEP + 5, 0, 10), 0)
    seg.add("res", "mark", "bad_clear")
    at("bad_clear", 3)
    seg.w("IRQ_STATUS", 0x1)
    status("cleared_bad")
    seg.add("res", "wait", "cleared_bad", 6)
    seg.res(result(1, 3, 10), 0)
    seg.add("res", "mark", "bad_read")
    at("bad_read", 3)
    seg.r("CNT_BAD")
    at("bad_read", 6)
    seg.r("CNT_RESULTS")
    seg.add("res", "wait", "bad_read", 7)
    seg.res(result(41, 1, 7), 0)
    seg.add("res", "mark", "counted")
    at("counted", 8)
    for _ in range(2):
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)

    # An older alarm of the head's field is popped while a newer one waits, so the pop
    # clears pending under the newer alarm. Then a pop of that newer alarm is followed
    # by a third alarm of the field, whose pending bit stays.
    block, ptype = 50, 1
    seg.add("axil", "mark", "field")
    fail("first", block=block, ptype=ptype, after=("field", 6))
    fail("second", block=block, ptype=ptype, after=("first", 12))
    at("second", 2)
    seg.w("ALARM_POP", 0)
    seg.add("axil", "mark", "popped_first")
    look("popped_first", 12, block, ptype=ptype)
    seg.add("lk", "mark", "looked")
    at("looked", 2)
    seg.table_read(block, 3)
    seg.r("ALARM_HEAD")
    seg.add("axil", "mark", "head_read")
    look("head_read", 6, block + 1)
    seg.add("lk", "mark", "tick")
    at("tick", 2)
    seg.w("ALARM_POP", 0)
    fail("third", block=block, ptype=ptype, after=("tick", 4))
    look("third", 8, block, ptype=ptype)
    seg.finish_after()
    seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_sense_errors(stim, case, rng):
    """Every fault of the strobe-page input, each between good reads."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    seg.w("IRQ_ENABLE", 0x1)
    first = 1400

    def good(block, step=2, ptype=0):
        n = STEP_STROBES[step]
        seg.read(block, ptype, step, [o + 3 for o in DEFAULT_STEPS[step]],
                 pages_from_counts(rng, [int(c) for c in rng.integers(10, 2000, n - 1)]))

    def pages(n):
        return pages_from_counts(rng, [int(c) for c in rng.integers(10, 2000, max(n - 1, 0))])

    user = sense_user
    good(first)
    # First page of a read: step 3, block out of range, page type past the count
    seg.page(user(first, 0, 3, 0, -24), pages(1)[0])
    seg.page(user(SWEEP, 0, 2, 0, -24), pages(1)[0])
    seg.page(user(0xFFFF, 0, 1, 0, -24), pages(1)[0])
    seg.page(user(first, 3, 2, 0, -24), pages(1)[0])
    good(first + 1)
    # Strobe index skipped, block, page type or step changed, offset not ascending
    strobes = pages(3)
    seg.page(user(first, 0, 2, 0, -24), strobes[0])
    seg.page(user(first, 0, 2, 2, -8), strobes[1])
    good(first + 2)
    for change in ("block", "ptype", "step", "equal", "lower"):
        strobes = pages(2)
        seg.page(user(first, 1, 2, 0, -24), strobes[0])
        other_block, other_ptype, other_step, other_offset = first, 1, 2, -16
        if change == "block":
            other_block = first + 1
        elif change == "ptype":
            other_ptype = 2
        elif change == "step":
            other_step = 1
        elif change == "equal":
            other_offset = -24
        else:
            other_offset = -30
        seg.page(user(other_block, other_ptype, other_step, 1, other_offset), strobes[1])
        # Later strobes of the dropped read are drained
        seg.page(user(first, 1, 2, 2, -8), pages(1)[0])
        good(first + 3, step=1, ptype=1)
    # TLAST early, TLAST missing, header changed within a page
    strobes = pages(3)
    seg.page(user(first, 2, 1, 0, -12), strobes[0], beats=40, last_at=39)
    good(first + 4, step=1)
    seg.page(user(first, 2, 1, 0, -12), strobes[0], beats=1, last_at=0)
    good(first + 4, step=1)
    seg.page(user(first, 2, 1, 0, -12), strobes[0], last_at=-1,
             extra=[(user(first, 2, 1, 1, 0), 0, 0x1234), (user(first, 2, 1, 1, 0), 1, 0x5678)])
    good(first + 5, step=2)
    seg.page(user(first, 2, 1, 0, -12), strobes[0], last_at=-1)
    seg.page(user(first, 2, 1, 1, 0), strobes[1])
    good(first + 5, step=1)
    seg.page(user(first, 2, 2, 0, -24), strobes[0])
    seg.page(user(first, 2, 2, 1, -16), strobes[1], users={30: user(first, 2, 2, 1, -15)})
    seg.page(user(first, 2, 2, 2, -8), strobes[2])
    good(first + 6)
    seg.page(user(first, 2, 2, 0, -24), strobes[0], users={71: user(first + 1, 2, 2, 0, -24)})
    good(first + 6)
    # A new strobe 0 cuts a read short, and a stray strobe arrives with no read open
    strobes = pages(4)
    seg.page(user(first, 0, 2, 0, -24), strobes[0])
    seg.page(user(first, 0, 2, 1, -16), strobes[1])
    seg.read(first + 7, 0, 1, [-12, 0, 12], pages(3))
    seg.page(user(first, 0, 2, 3, 0), strobes[3])
    seg.page(user(first, 0, 1, 1, 0), strobes[2])
    good(first + 8, step=0)
    seg.page(user(first, 0, 2, 6, 24), strobes[3])
    good(first + 8, step=2)
    # Last page of a read with early TLAST, and a good step-0 read after a drop
    strobes = pages(3)
    seg.page(user(first, 1, 1, 0, -12), strobes[0])
    seg.page(user(first, 1, 1, 1, 0), strobes[1])
    seg.page(user(first, 1, 1, 2, 12), strobes[2], beats=71, last_at=70)
    good(first + 9, step=0, ptype=1)
    # A faulty first page that also cuts a read short drops two reads at once
    strobes = pages(3)
    seg.page(user(first, 0, 2, 0, -24), strobes[0])
    seg.page(user(first, 0, 2, 1, -16), strobes[1])
    seg.page(user(first, 0, 3, 0, -24), strobes[2])
    good(first + 10)
    seg.page(user(first, 0, 1, 0, -12), strobes[0])
    seg.page(user(SWEEP + 1, 0, 1, 0, -12), strobes[1])
    good(first + 10)
    seg.page(user(first, 0, 1, 0, -12), strobes[0])
    seg.page(user(first, 0, 1, 1, 0), strobes[1])
    seg.page(user(first, 3, 1, 0, -12), strobes[2])
    good(first + 10, step=1)
    # Offsets at the ends of the byte, ascending, are fine
    seg.read(first + 9, 2, 1, [-128, 0, 127], pages(3))
    seg.read(first + 9, 2, 1, [127, -128, 0], pages(3))
    good(first + 10)
    seg.finish_after()
    for block in range(first, first + 11):
        seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_count_race(stim, case, rng):
    """Counter reads and INPUT_ERR clears that execute in the cycle their counter or bit
    changes: a read counted, a read dropped, two reads dropped at once, a lookup and an
    event."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    enable(seg)
    seg.w("IRQ_ENABLE", 0x1)
    seg.wait_sweep()
    seg.add("axil", "delay", 0)
    seg.add("axil", "mark", "ready")
    block = 1450
    user = sense_user

    def pages(n):
        return pages_from_counts(rng, [int(c) for c in rng.integers(10, 2000, max(n - 1, 0))])

    def after(label, delay, *lines):
        seg.add("axil", "wait", label, delay)
        for line in lines:
            line()
        seg.add("axil", "mark", f"{label}_done")
        seg.add("sense", "wait", f"{label}_done", 6)

    seg.add("sense", "wait", "ready", 2)
    # Beats follow without gaps. A read is counted, and a drop is seen, in the cycle
    # after the beat that ends it or shows the fault.
    seg.page(user(block, 0, 0, 0, 5), pages(1)[0], marks={60: "counted"})
    after("counted", 11, lambda: seg.r("CNT_READS"))
    seg.page(user(block, 0, 1, 0, -12), pages(1)[0], beats=40, last_at=39, marks={30: "short"})
    after("short", 9, lambda: seg.w("IRQ_STATUS", 0x1))
    seg.page(user(block, 0, 1, 0, -12), pages(1)[0], beats=40, last_at=39, marks={30: "dropped"})
    after("dropped", 9, lambda: seg.r("CNT_DROPS"))
    strobes = pages(2)
    seg.page(user(block, 1, 2, 0, -24), strobes[0])
    seg.page(user(block, 1, 2, 1, -16), strobes[1], marks={66: "cut"})
    seg.page(user(block, 1, 3, 0, -24), pages(1)[0])
    after("cut", 6, lambda: seg.r("CNT_DROPS"), lambda: seg.r("CNT_DROPS"))
    seg.read(block + 1, 2, 1, [-12, 0, 12], pages(3))

    # A lookup and an event in the cycle their counter read executes
    seg.add("lk", "wait", "cut_done", 8)
    seg.lk(lookup(block, 1, 2, 0), 0)
    seg.add("lk", "mark", "looked")
    seg.add("axil", "wait", "looked", 7)
    seg.r("CNT_LOOKUPS")
    seg.add("lk", "wait", "looked", 8)
    seg.lk(lookup(block, 1, 2, 1), 0)
    seg.add("ev", "wait", "looked", 16)
    seg.ev(event(block, 0), 0)
    seg.add("axil", "wait", "looked", 15)
    seg.r("CNT_EVENTS")
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_sense_stalls(stim, case, rng):
    """Reads held up in the middle by a disable, a sweep and a change of the page-type count."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg, qlc=True)
    seg.w("IRQ_ENABLE", 0x9)
    seg.add("axil", "mark", "ready")
    seg.add("sense", "wait", "ready", 0)

    def read_marked(block, ptype, label, step=2):
        n = STEP_STROBES[step]
        offsets = [o - 5 for o in DEFAULT_STEPS[step]]
        counts = [int(c) for c in rng.integers(10, 3000, n - 1)]
        pages = pages_from_counts(rng, counts)
        for strobe in range(n):
            seg.page(sense_user(block, ptype, step, strobe, offsets[strobe]), pages[strobe])
            seg.add("sense", "mark", f"{label}{strobe}")

    # QLC switched off during a read of page type 3, which is not dropped
    read_marked(1600, 3, "qlc")
    seg.add("axil", "wait", "qlc2", 20)
    seg.w("CTRL", CTRL_ENABLE)
    seg.add("axil", "wait", "qlc6", 20)
    seg.w("CTRL", CTRL_ENABLE | CTRL_QLC)

    # Disabled for a while in the middle of a page
    read_marked(1601, 1, "off")
    seg.add("axil", "wait", "off3", 30)
    seg.w("CTRL", CTRL_QLC)
    seg.add("axil", "idle", 60)
    seg.w("CTRL", CTRL_ENABLE | CTRL_QLC)

    # A sweep in the middle of a page
    read_marked(1602, 2, "sweep", step=1)
    seg.add("axil", "wait", "sweep1", 25)
    seg.w("CTRL", CTRL_ENABLE | CTRL_QLC | CTRL_SWEEP)
    seg.wait_sweep()

    # Disabled between two pages and between two reads
    read_marked(1603, 0, "between")
    seg.add("axil", "wait", "between4", 1)
    seg.w("CTRL", CTRL_QLC)
    seg.add("axil", "idle", 30)
    seg.w("CTRL", CTRL_ENABLE | CTRL_QLC)
    read_marked(1604, 0, "next", step=0)
    seg.add("axil", "wait", "next0", 0)
    seg.w("CTRL", CTRL_QLC)
    seg.add("axil", "idle", 10)
    seg.w("CTRL", CTRL_ENABLE | CTRL_QLC)
    read_marked(1605, 1, "last")
    seg.add("sense", "mark", "sense_done")
    seg.add("axil", "wait", "sense_done", 16)
    for block in range(1600, 1606):
        seg.table_read(block, 4)
    seg.all_registers()
    return stim


def every_port_at_once(seg, rng, blocks, ident):
    """Offers on every input from the first cycle, so each is taken as early as it can be."""
    block = blocks[0]
    seg.read(block, 0, 1, [-12, 0, 12], pages_from_counts(rng, [100, 10]))
    seg.res(result(block, 1, 33), 0)
    seg.ev(event(blocks[1]), 0)
    seg.lk(lookup(block, 0, 1, ident), 0)
    seg.lk(lookup(blocks[1], 0, 2, ident + 1), 0)
    return ident + 2


def scenario_reset_traffic(stim, case, rng):
    """Resets cut into full traffic, and every port is offered in the first cycle after
    each reset and after each sweep."""
    ident = 0
    blocks = [int(b) for b in rng.choice(SWEEP, size=8, replace=False)]
    cuts = case.get("cuts", [("sense_mid", 200), ("sweep_mid", 0), ("lookups", 3), ("reads", 6)])
    for label, delay in cuts:
        seg = stim.segment(reset=int(rng.integers(1, 6)))
        seg.add("rsp", "high")
        # The first access of the register port is in cycle 0
        seg.add("axil", "delay", 0)
        seg.add("axil", "at", 0)
        enable(seg)
        seg.w("IRQ_ENABLE", 0xF)
        seg.add("axil", "delay", 3)
        ident = every_port_at_once(seg, rng, blocks, ident)
        if label == "sweep_mid":
            seg.add("axil", "mark", "sweep_mid")
            seg.cut = ("sweep_mid", 700)
            continue
        seg.add("sense", "gaps", 90, 2, 0, 1)
        seg.add("res", "gaps", 60, 4, 0, 1)
        seg.add("ev", "gaps", 60, 4, 0, 1)
        seg.add("lk", "gaps", 80, 2, 0, 1)
        full_load(seg, rng, blocks[:3], 300, ident)
        ident += 600
        seg.add("sense", "mark", "reads")
        seg.add("lk", "mark", "lookups")
        seg.add("axil", "idle", 2100)
        seg.table_write(blocks[2], [field(5, 7, 1, 1, 1)] * 4)
        seg.r("CNT_READS")
        seg.add("axil", "mark", "sense_mid")
        seg.cut = (label, delay)
    # Reset of the last segment, then a firmware sweep with every port offered at its end
    seg = stim.segment(reset=3)
    seg.add("rsp", "high")
    seg.add("axil", "delay", 0)
    seg.add("axil", "at", 0)
    seg.r("CNT_LOOKUPS")
    enable(seg)
    seg.wait_sweep()
    seg.add("axil", "delay", 3)
    seg.table_read(blocks[2], 3)
    seg.w("DEF_OFS", bytes_of((4, -4, 8)))
    seg.add("axil", "mark", "fw")
    seg.w("CTRL", CTRL_ENABLE | CTRL_SWEEP)
    seg.add("sense", "wait", "fw", 2)
    seg.add("res", "wait", "fw", 2)
    seg.add("ev", "wait", "fw", 2)
    seg.add("lk", "wait", "fw", 2)
    every_port_at_once(seg, rng, blocks[2:], ident)
    seg.wait_sweep()
    seg.finish_after()
    seg.table_read(blocks[2], 3)
    seg.table_read(blocks[3], 3)
    seg.all_registers()
    return stim


def scenario_short_resets(stim, case, rng):
    """Resets of one to three cycles, each followed by a read, a result, an event and lookups."""
    for index, reset in enumerate(case.get("resets", (1, 2, 3, 1))):
        seg = stim.segment(reset=reset)
        seg.add("rsp", "high")
        enable(seg)
        seg.r("ID")
        block = 1700 + index
        seg.read(block, 0, 1, [-12, 0, 12], pages_from_counts(rng, [40, 600]))
        seg.res(result(block, 1, 20))
        seg.ev(event(block + 1))
        seg.lk(lookup(block, 0, 1, index))
        seg.finish_after()
        seg.table_read(block, 3)
        seg.r("CNT_READS")
    return stim


def scenario_sweep_valley(stim, case, rng):
    """CTRL.sweep written in the cycles around the valley operation of a read, so the
    valley operation takes the sweep's first slots, and writes of CTRL.sweep while one runs."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    enable(seg)
    seg.w("IRQ_ENABLE", 0x8)
    seg.w("GAIN", 8)
    seg.add("axil", "mark", "start")
    previous = "start"
    for k, delay in enumerate(case.get("delays", [0, 1, 2, 3, 4, 5, 6, 7])):
        block = k * 3 % SWEEP
        seg.w("DEF_OFS", bytes_of((k, -k, 2 * k)))
        seg.add("sense", "wait", previous, 30)
        seg.read(block, k % 3, 2, [10 + o for o in DEFAULT_STEPS[2]],
                 pages_from_counts(rng, [900, 800, 700, 5, 700, 800]))
        seg.add("sense", "mark", f"read{k}")
        seg.add("axil", "delay", 0)
        seg.add("axil", "wait", f"read{k}", delay)
        seg.w("CTRL", CTRL_ENABLE | CTRL_SWEEP)
        seg.add("axil", "delay", 2)
        seg.w("CTRL", CTRL_ENABLE | CTRL_SWEEP)
        seg.r("STATUS")
        seg.lk(lookup(block, k % 3, 2, k))
        seg.wait_sweep()
        seg.w("IRQ_STATUS", 0x8)
        seg.table_read(block, 3)
        seg.add("axil", "mark", f"swept{k}")
        previous = f"swept{k}"
    seg.finish_after()
    seg.all_registers()
    return stim


def scenario_channel_drift(stim, case, rng):
    """Soft reads of drifting TLC pages from the project's channel model, every page type."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    enable(seg)
    ident = 0
    tracked = {p: 0 for p in range(3)}
    for retention in range(1, case.get("steps", 12) + 1):
        for ptype in range(3):
            block = 1500 + ptype
            offsets = [max(-128, min(127, tracked[ptype] + o)) for o in DEFAULT_STEPS[2]]
            pages = channel_pages(rng, ptype, offsets, retention, case.get("snr", 22.0))
            seg.read(block, ptype, 2, offsets, pages)
            counts = [int(np.sum(a ^ b)) for a, b in zip(pages, pages[1:])]
            # Follow the stimulus' own offset roughly, so strobes stay around the valley
            tracked[ptype] += (valley(offsets, counts) - tracked[ptype]) // 2
            seg.lk(lookup(block, ptype, 2, ident))
            ident += 1
            seg.res(result(block, ptype, int(rng.integers(0, 60))))
    seg.finish_after()
    for ptype in range(3):
        seg.table_read(1500 + ptype, 3)
    seg.all_registers()
    return stim


class ModelPort:
    """The tracker model driven through its ports, one transfer at a time."""

    def __init__(self, blocks, ctrl):
        self.model = Tracker(blocks)
        self.responses = []
        self.write(REG["CTRL"], ctrl)
        while not self.model.outputs(0)["sense_tready"]:
            self.cycle()

    def cycle(self, **offers):
        """One cycle with the given offers, returns the names of those taken."""
        model = self.model
        out = model.outputs(0)
        ready = dict(sense=out["sense_tready"], res=out["res_ready"], lkreq=out["lk_req_ready"],
                     aw=out["awready"], w=out["wready"])
        taken = {name: value for name, value in offers.items() if ready[name]}
        rsp = model.head_response()
        if rsp is not None:
            self.responses.append(rsp)
        model.advance(Handshakes(**taken, lkrsp=rsp is not None, b=bool(out["bvalid"]),
                                 r=bool(out["rvalid"])))
        return taken

    def offer(self, name, value):
        while name not in self.cycle(**{name: value}):
            pass

    def idle(self, cycles):
        for _ in range(cycles):
            self.cycle()

    def write(self, address, data):
        offers = dict(aw=address, w=data)
        while offers:
            for name in self.cycle(**offers):
                del offers[name]
        self.idle(4)

    def lookup(self, word):
        self.responses = []
        self.offer("lkreq", word)
        while not self.responses:
            self.cycle()
        return self.responses[0]

    def read(self, users, pages):
        for user, page in zip(users, pages):
            words = page_bits(page)
            for n in range(BEATS):
                self.offer("sense", (user, int(n == BEATS - 1), int(words[n])))

    def result(self, word):
        self.offer("res", word)


def response_offsets(word, step):
    return [(word >> (8 * k + 8) & 0xFF) - ((word >> (8 * k + 15) & 1) << 8)
            for k in range(STEP_STROBES[step])]


def symbol_errors(page, bits):
    return int(np.count_nonzero((page != bits).reshape(-1, 4).any(axis=1)))


def scenario_closed_loop(stim, case, rng):
    """Drifting pages read on the strobe offsets that the tracker's own lookups return.
    Each soft read is followed by a hard read at the tracked offset and by the decode
    result of that hard read."""
    blocks = [int(b) for b in case["track_blocks"]]
    snrs = [float(s) for s in case["snr"]]
    # Step of the soft reads, by retention step in turn
    soft_steps = [int(step) for step in case.get("soft_steps", (2,))]
    ctrl = CTRL_ENABLE | CTRL_QLC
    port = ModelPort(int(case.get("blocks", SWEEP)), ctrl)
    seg = stim.segment()
    traffic_gaps(seg, case)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("CTRL", ctrl)

    # Page type 3 reads an upper page of its own cells, because the channel is TLC
    fields = {}
    for index, block in enumerate(blocks):
        for ptype, name in enumerate(("lower", "middle", "upper", "upper")):
            chan = DriftingTlcChannel(snrs[index % len(snrs)], name)
            bits = rng.integers(0, 2, BITS, dtype=np.uint8)
            states, noise = chan.program(rng, bits)
            fields[block, ptype] = dict(chan=chan, bits=bits, states=states, noise=noise, result=None)
    keys = list(fields)

    # The offsets come from the model port, so each lookup must reach the block after
    # every operation on its field and before the pages it sets. Its response is then
    # the one the model gave, and the checker holds the block to it.
    ident = 0
    k = 0
    for retention in range(1, int(case["steps"]) + 1):
        for position in rng.permutation(len(keys)):
            block, ptype = keys[position]
            cells = fields[block, ptype]
            chan = cells["chan"]
            voltage = chan.voltage(cells["states"], cells["noise"], retention)

            # Soft read
            step = soft_steps[(retention - 1) % len(soft_steps)]
            if cells["result"]:
                seg.add("lk", "wait", cells["result"], 4)
            request = lookup(block, ptype, step, ident)
            offsets = response_offsets(port.lookup(request), step)
            seg.lk(request)
            seg.add("lk", "mark", f"soft_lk{k}")
            pages = [chan.strobe(voltage, o) for o in offsets]
            port.read([sense_user(block, ptype, step, s, o) for s, o in enumerate(offsets)], pages)
            port.idle(9)
            seg.add("sense", "wait", f"soft_lk{k}", 1)
            seg.read(block, ptype, step, offsets, pages)
            seg.add("sense", "mark", f"soft{k}")
            ident += 1

            # Hard read, looked up 9 cycles after the last beat so that it sees the valley
            request = lookup(block, ptype, 0, ident)
            (offset,) = response_offsets(port.lookup(request), 0)
            seg.add("lk", "wait", f"soft{k}", 9)
            seg.lk(request)
            seg.add("lk", "mark", f"hard_lk{k}")
            hard = chan.strobe(voltage, offset)
            port.read([sense_user(block, ptype, 0, 0, offset)], [hard])
            seg.add("sense", "wait", f"hard_lk{k}", 1)
            seg.read(block, ptype, 0, [offset], [hard])
            seg.add("sense", "mark", f"hard{k}")
            ident += 1

            # Decode result
            word = result(block, ptype, symbol_errors(hard, cells["bits"]))
            port.result(word)
            port.idle(4)
            seg.add("res", "wait", f"hard{k}", 1)
            seg.res(word)
            seg.add("res", "mark", f"res{k}")
            cells["result"] = f"res{k}"
            k += 1

    seg.finish_after(threads=("sense", "res", "lk"))
    seg.r("ALARM_LEVEL")
    for _ in range(18):
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)
    for block in blocks:
        seg.table_read(block, 4)
    seg.all_registers()
    return stim


def scenario_registers(stim, case, rng):
    """Every register written and read back, unmapped and read-only addresses, and the
    write-1-to-clear interrupt bits."""
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.all_registers()
    for name in READABLE:
        seg.w(name, 0xFFFFFFFF)
        seg.r(name)
        seg.w(name, 0x5A5AA5A5)
        seg.r(name)
    seg.w("CTRL", 0)
    seg.w("ALPHA", 5)
    seg.r("ALPHA")
    seg.w("ALPHA", 4)
    seg.r("ALPHA")
    for addr in (0x03C, 0x048, 0x04C, 0x06C, 0x070, 0x07C, 0x0A0, 0x100, 0xFFC, 0x800):
        seg.w_addr(addr, 0xFFFFFFFF)
        seg.r_addr(addr)
    # The two low address bits are ignored
    for addr in (0x001, 0x006, 0x083):
        seg.r_addr(addr)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("IRQ_STATUS", 0xF)
    seg.r("IRQ_STATUS")
    seg.w("CTRL", CTRL_ENABLE)
    seg.res(result(SWEEP + 3, 0, 1))
    seg.res(result(4, 3, 1))
    seg.ev(event(SWEEP, 1))
    seg.lk(lookup(SWEEP, 0, 0, 1))
    seg.lk(lookup(3, 3, 0, 2))
    seg.lk(lookup(3, 0, 3, 3))
    seg.finish_after()
    seg.r("IRQ_STATUS")
    seg.w("IRQ_STATUS", 0x1)
    seg.r("IRQ_STATUS")
    seg.w("IRQ_ENABLE", 0x0)
    seg.all_registers()
    return stim


def scenario_mixed(stim, case, rng):
    """Random traffic on every port with random register accesses."""
    seg = stim.segment()
    traffic_gaps(seg, case)
    qlc = bool(case.get("qlc", False))
    enable(seg, qlc)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("ERR_HIGH", 30)
    seg.w("ERR_LOW", 10)
    seg.w("ALPHA", 1)
    count = int(case.get("blocks", SWEEP))
    blocks = [int(b) for b in rng.choice(count, size=min(12, count), replace=False)]
    if case.get("edges", False):
        blocks += edge_blocks(count)
    ident = 0
    for _ in range(case.get("reads", 24)):
        block = int(rng.choice(blocks))
        ptype = int(rng.integers(0, 4))
        step = int(rng.integers(0, 3))
        n = STEP_STROBES[step]
        offsets = sorted(int(o) for o in rng.choice(np.arange(-128, 128), size=n, replace=False))
        seg.read(block, ptype, step, offsets,
                 pages_from_counts(rng, [int(c) for c in rng.integers(0, 9217, n - 1)]))
        for _ in range(int(rng.integers(0, 6))):
            seg.res(result(int(rng.choice(blocks)), int(rng.integers(0, 4)), int(rng.integers(0, 120)),
                           failed=int(rng.integers(0, 12) == 0)))
        for _ in range(int(rng.integers(0, 3))):
            seg.ev(event(int(rng.choice(blocks)), int(rng.integers(0, 2))))
        for _ in range(int(rng.integers(0, 30))):
            seg.lk(lookup(int(rng.choice(blocks)), int(rng.integers(0, 4)), int(rng.integers(0, 4)), ident))
            ident += 1
    for _ in range(40):
        pick = int(rng.integers(0, 6))
        if pick == 0:
            seg.table_write(int(rng.choice(blocks)), [int(rng.integers(0, 1 << 28)) for _ in range(4)])
        elif pick == 1:
            seg.table_read(int(rng.choice(blocks)), 4)
        elif pick == 2:
            seg.r("ALARM_HEAD")
            seg.w("ALARM_POP", 0)
        elif pick == 3:
            seg.w("GAIN", int(rng.integers(0, 16)))
            seg.w("OFS_LIMIT", limits(int(rng.integers(-128, 0)), int(rng.integers(0, 128))))
        elif pick == 4:
            seg.w("OFS_STEP2_LO", int(rng.integers(0, 1 << 32)))
            seg.w("IRQ_STATUS", int(rng.integers(0, 16)))
        else:
            seg.r(str(rng.choice(READABLE)))
    seg.finish_after()
    for block in blocks:
        seg.table_read(block, 4)
    seg.all_registers()
    return stim


# Scenarios at other values of Blocks
def edge_blocks(count):
    """Block numbers at the edges of a table of count blocks: the last block, the first
    one past it, the ends of the table's address range and of the next one up, the top
    bit alone and the largest value of the 16-bit field."""
    width = max(1, (count - 1).bit_length())
    edges = {count - 1, count, (1 << width) - 1, 1 << width, (1 << width) + count - 1,
             0x8000, 0xFFFF}
    return sorted(b for b in edges if b <= 0xFFFF)


def alias(block, count):
    """The block that a number cut to the table's address width would reach."""
    return block & ((1 << max(1, (count - 1).bit_length())) - 1)


def valley_pages(rng, gap, n=7):
    """Strobe pages whose smallest count is on gap. A 3-strobe read takes that gap's
    midpoint, and a 7-strobe read fits its parabola near the gap."""
    counts = [900 - 50 * k for k in range(n - 1)]
    counts[gap] = 5
    return pages_from_counts(rng, counts)


def scenario_block_range(stim, case, rng):
    """Every port and the table window at the edges of the block range, with words
    planted in the blocks that a cut-down block number would reach."""
    count = int(case["blocks"])
    edges = edge_blocks(count)
    planted = sorted({0, count - 1} | {alias(b, count) for b in edges if alias(b, count) < count})
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.w("IRQ_ENABLE", 0xF)
    seg.w("ERR_HIGH", 2)
    seg.w("ERR_LOW", 1)
    seg.w("GAIN", 8)
    enable(seg)
    seg.wait_sweep()
    for k, block in enumerate(planted):
        seg.table_write(block, [field(10 + 3 * k + p, 16 * (k + 1), 1, 1, 0) for p in range(4)])
    seg.add("axil", "mark", "planted")

    # Streams on every edge
    for thread in ("sense", "res", "ev", "lk"):
        seg.add(thread, "wait", "planted", 2)
    ident = 0
    for index, block in enumerate(edges):
        seg.read(block, index % 3, 2, DEFAULT_STEPS[2], valley_pages(rng, 5))
        seg.read(block, (index + 1) % 3, 1, DEFAULT_STEPS[1], valley_pages(rng, 0, 3))
        seg.res(result(block, 1, 40))
        seg.res(result(block, 2, failed=1))
        seg.ev(event(block, 0))
        if block >= count:
            seg.ev(event(block, 1))
        for step in range(4):
            seg.lk(lookup(block, step % 3, step, ident))
            ident += 1
    for thread in ("sense", "res", "ev", "lk"):
        seg.add(thread, "mark", f"{thread}_edges")
        seg.add("axil", "wait", f"{thread}_edges", 16)

    # Table window on every edge, then the planted words again
    seg.r("CNT_BAD")
    seg.r("CNT_DROPS")
    for p in range(4):
        seg.w(f"TBL_W{p}", field(-7 - p, 99, 2, 0, 1))
    for block in edges:
        seg.w("TBL_BLOCK", block)
        seg.w("TBL_CMD", 2)
        seg.w("TBL_CMD", 1)
        seg.r("TBL_W0")
    # Bits above the field are dropped, so this is the last block
    seg.w("TBL_BLOCK", 0x10000 | (count - 1))
    seg.r("TBL_BLOCK")
    seg.w("TBL_CMD", 1)
    seg.r("TBL_W1")
    for block in planted:
        seg.table_read(block, 4)
    seg.add("axil", "mark", "window")
    seg.add("lk", "wait", "window", 2)
    for block in planted:
        for ptype in range(3):
            seg.lk(lookup(block, ptype, 2, ident), 0)
            ident += 1
    seg.add("lk", "mark", "planted_looked")
    seg.add("axil", "wait", "planted_looked", 8)
    seg.all_registers()
    for _ in range(case.get("pops", 12)):
        seg.r("ALARM_HEAD")
        seg.w("ALARM_POP", 0)

    # Firmware sweep with every port offered for the first cycle after it
    seg.w("DEF_OFS", bytes_of((21, -22, 23, -24)))
    seg.w("TBL_BLOCK", count - 1)
    seg.add("axil", "delay", 0)
    seg.w("CTRL", CTRL_ENABLE | CTRL_SWEEP)
    seg.add("axil", "mark", "sweep")
    seg.w("TBL_CMD", 1)
    seg.add("axil", "delay", 3)
    for thread in ("sense", "res", "ev", "lk"):
        seg.add(thread, "wait", "sweep", 1)
    seg.read(count - 1, 0, 1, DEFAULT_STEPS[1], valley_pages(rng, 1, 3))
    seg.res(result(count - 1, 1, 9), 0)
    seg.ev(event(count - 2 if count > 1 else 0, 1), 0)
    for _ in range(12):
        seg.lk(lookup(count - 1, ident % 3, 2, ident), 0)
        ident += 1
    seg.lk(lookup(count, 0, 2, ident), 0)
    seg.wait_sweep()
    seg.finish_after()
    for p in range(4):
        seg.r(f"TBL_W{p}")
    seg.table_read(count - 1, 3)
    seg.table_read(0, 3)
    seg.all_registers()
    return stim


def scenario_sweep_edges(stim, case, rng):
    """One reset per DEF_OFS write around the end of the reset sweep, with every port
    offered from reset, so each is taken in the first cycle after the sweep and the
    lookups read the words swept last."""
    count = int(case["blocks"])
    last = count - 1
    before = max(0, count - 2)
    ident = 0
    first = max(3, count - 6)
    for k, at in enumerate(case.get("def_ofs_at", range(first, max(first + 1, count + 2)))):
        seg = stim.segment(reset=1 + k % 4)
        seg.add("rsp", "high")
        seg.add("sense", "gaps", 100, 1, 0, 1)
        seg.add("axil", "delay", 0)
        seg.add("axil", "at", 0)
        enable(seg)
        seg.add("axil", "at", at)
        seg.w("DEF_OFS", bytes_of((k + 1, -k - 1, 2 * k + 3, -2 * k - 5)))
        seg.w("TBL_BLOCK", last)
        seg.w("TBL_CMD", 1)
        seg.w("IRQ_ENABLE", 0xF)
        seg.r("STATUS")
        seg.r("IRQ_STATUS")
        for p in range(3):
            seg.r(f"TBL_W{p}")
        seg.read(last, 2, 1, DEFAULT_STEPS[1], valley_pages(rng, 1, 3))
        seg.res(result(last, 0, 30), 0)
        seg.res(result(before, 1, 12), 0)
        seg.ev(event(before, 1), 0)
        seg.ev(event(last, 0), 0)
        for block in (last, before, 0, last, count):
            seg.lk(lookup(block, ident % 3, 2, ident), 0)
            ident += 1
        for _ in range(14):
            seg.lk(lookup(last, ident % 3, 1, ident), 0)
            ident += 1
        seg.finish_after()
        seg.table_read(last, 3)
        seg.table_read(before, 3)
        seg.r("CNT_RESULTS")
        seg.r("CNT_EVENTS")
    return stim


def scenario_sweep_def_ofs(stim, case, rng):
    """DEF_OFS written before the enable, one reset for each cycle of acceptance from
    the last cycle of reset on, so the write reaches the reset sweep's last block, then
    just reaches it and then just misses it."""
    count = int(case["blocks"])
    ident = 0
    for k, at in enumerate(case.get("def_ofs_at", (0, 1, 2))):
        seg = stim.segment(reset=1 + k)
        seg.add("rsp", "high")
        seg.add("axil", "delay", 0)
        seg.add("axil", "at", at)
        seg.w("DEF_OFS", bytes_of((k + 3, -k - 4, 2 * k + 5, -2 * k - 6)))
        enable(seg, qlc=True)
        for block in (count - 1, 0):
            for ptype in range(4):
                seg.lk(lookup(block, ptype, 1, ident), 0)
                ident += 1
        seg.finish_after(threads=("lk",))
        seg.table_read(count - 1, 4)
        seg.r("DEF_OFS")
    return stim


def scenario_sweep_command(stim, case, rng):
    """CTRL.sweep written in the cycle of the last beat of a read, a result, an event and
    a lookup, DEF_OFS written in the middle of a sweep, and CTRL.sweep and an interrupt
    clear on and just after the write-back cycle of the last block."""
    count = int(case.get("blocks", SWEEP))
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    enable(seg)
    seg.w("IRQ_ENABLE", 0xF)
    seg.wait_sweep()
    seg.add("axil", "delay", 0)
    seg.add("axil", "mark", "ready")
    sweep = CTRL_ENABLE | CTRL_SWEEP
    # The sweep started by a write that executes in x has its last block in x+Blocks and
    # that block's write-back in x+Blocks+4
    end = count + 4
    middle = count // 2
    ident = 0

    def step0_read(block, label, after):
        seg.add("sense", "wait", after, 2)
        seg.page(sense_user(block, 1, 0, 0, 9), pages_from_counts(rng, [])[0], marks={66: label})

    def offer_at(label, delay, **items):
        nonlocal ident
        for thread, word in items.items():
            seg.add(thread, "wait", label, delay)
            getattr(seg, thread)(word, 0)
        seg.add("lk", "wait", label, delay)
        for block in (0, 0, middle - 1, middle, count - 1):
            seg.lk(lookup(block, 1, 2, ident), 0)
            ident += 1

    # Sweep written in x, the cycle of the last beat, a result and a lookup, and written
    # again in the write-back cycle of its last block, where it is ignored
    step0_read(0, "first", "ready")
    seg.add("axil", "wait", "first", 4)
    seg.w("CTRL", sweep)
    offer_at("first", 5, res=result(0, 1, 33))
    seg.add("axil", "wait", "first", 5 + end - 1)
    seg.add("axil", "wr", f"{REG['CTRL']:x}", f"{sweep:x}", f"{REG['STATUS']:x}")
    seg.add("axil", "mark", "ignored")

    # Sweep written in the cycle of an erase, with DEF_OFS changed half way, so that it
    # reaches block middle and not the one before, which the lookups held during the
    # sweep and the table reads after it show
    step0_read(0, "second", "ignored")
    seg.add("axil", "wait", "second", 4)
    seg.w("CTRL", sweep)
    offer_at("second", 5, ev=event(0))
    seg.add("axil", "wait", "second", 5 + middle + 2)
    seg.w("DEF_OFS", bytes_of((-9, 10, -11, 12)))
    seg.add("axil", "wait", "second", 5 + end + 1)
    for block in (middle - 1, middle):
        seg.table_read(block, 3)

    # A sweep written again one cycle after the write-back of the last block, where it
    # starts a new sweep, and SWEEP_DONE cleared ahead of that sweep's end and again in
    # its write-back cycle
    seg.w("CTRL", sweep)
    seg.add("axil", "mark", "third")
    seg.add("axil", "wait", "third", end + 1)
    seg.w("CTRL", sweep)
    seg.add("axil", "wait", "third", end + 1 + middle)
    seg.w("IRQ_STATUS", 0x8)
    seg.add("axil", "wait", "third", 2 * end + 1)
    seg.w("IRQ_STATUS", 0x8)
    seg.r("IRQ_STATUS")
    seg.finish_after()
    for block in (0, middle - 1, middle, count - 1):
        seg.table_read(block, 3)
    seg.all_registers()
    return stim


def scenario_sweep_end(stim, case, rng):
    """Firmware sweeps started from 5 cycles before to 5 after the last beat of a soft
    read, so that on a small table the read's valley operation enters in every slot of
    the sweep, in its last one, and next to it, with lookups and a table read waiting for
    the end of the sweep."""
    count = int(case["blocks"])
    seg = stim.segment()
    seg.add("rsp", "high")
    seg.add("sense", "gaps", 100, 1, 0, 1)
    seg.add("sense", "pgaps", 100, 1)
    enable(seg)
    seg.w("IRQ_ENABLE", 0x8)
    seg.w("GAIN", 8)
    seg.wait_sweep()
    seg.add("axil", "mark", "start")
    previous = "start"
    ident = 0
    k = 0
    for block in (count - 1, max(0, count - 2)):
        for delay in case.get("delays", range(0, 11)):
            ptype = k % 3
            seg.w("DEF_OFS", bytes_of((k, -k, 2 * k, -2 * k)))
            seg.w("TBL_BLOCK", block)
            seg.add("axil", "mark", f"ready{k}")
            for thread in ("sense", "res", "lk"):
                seg.add(thread, "wait", f"ready{k}", 4)
            # Beats follow without gaps, so the last one comes 5 cycles after beat 66
            seg.read(block, ptype, 2, DEFAULT_STEPS[2], valley_pages(rng, 5), marks={66: f"near{k}"})
            seg.add("sense", "mark", f"read{k}")
            seg.add("res", "wait", f"near{k}", 0)
            seg.res(result(block, ptype, 20 + k), 0)
            seg.add("lk", "wait", f"near{k}", 0)
            for _ in range(24):
                seg.lk(lookup(block, ptype, 2, ident), 0)
                ident += 1
            seg.add("axil", "delay", 0)
            seg.add("axil", "wait", f"near{k}", delay)
            seg.w("CTRL", CTRL_ENABLE | CTRL_SWEEP)
            seg.w("TBL_CMD", 1)
            seg.add("axil", "delay", 2)
            seg.wait_sweep()
            seg.w("IRQ_STATUS", 0x8)
            for p in range(3):
                seg.r(f"TBL_W{p}")
            for thread in ("sense", "res", "lk"):
                seg.add(thread, "mark", f"{thread}{k}")
                seg.add("axil", "wait", f"{thread}{k}", 12)
            seg.table_read(block, 3)
            k += 1
    seg.all_registers()
    return stim


SCENARIOS = {name[len("scenario_"):]: fn for name, fn in globals().items() if name.startswith("scenario_")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = json.loads(Path(args.case).read_text())
    if case.get("scenario") not in SCENARIOS:
        sys.exit(f"unknown scenario {case.get('scenario')!r}")
    rng = np.random.default_rng(int(case["seed"]))
    stim = Stimulus(int(case["seed"]), int(case.get("watchdog", 400000)), bool(case.get("junk", False)))
    SCENARIOS[case["scenario"]](stim, case, rng)
    stim.write(args.out)


if __name__ == "__main__":
    main()
