"""Job-flow model: replays a port trace of the block and judges every job against
the interface and the schedule of the specification.

Every beat event (job creation, the end of a read) falls in the cycle in which the
block takes the beat from its input register. The trace shows that cycle as the first
one after the port accepted the beat in which input ready is high.

Every event is an exact cycle: the decode timeline, abort marks and discards, timer
expiries, error responses, page drops and the cycle in which each counter takes its
event. The read timers follow the input stalls and page loads of the Interface
document, which depend on the conversion starts of the replay, so the replay is
repeated until those no longer move.
"""

import bisect
import heapq
from dataclasses import dataclass, field

import numpy as np

from . import gf, schedule
from .profile_slots import (ENTRY_READ_LATENCY, WALK_CYCLES, ProfileSlots, place_executions,
                            profile_register)
from .profiles import Z
from .profiles import load as load_profile
from .regmap import FIELDS, reset_word

SUCCESS, FAIL, ABORTED, TIMEOUT, READ_ERROR, INPUT_ERROR, BAD_PROFILE = range(7)
OUTCOME_NAMES = ["SUCCESS", "FAIL", "ABORTED", "TIMEOUT", "READ_ERROR", "INPUT_ERROR",
                 "BAD_PROFILE"]
PAGES = {0: 1, 1: 3, 2: 7}
NEVER = 1 << 60

# An abort mark is set, and a new CTRL.epoch is in use, two cycles after the later
# handshake of the write
ABORT_MARK = 2
EPOCH_IN_USE = 2

# Replays of the timeline allowed for timer expiries, conversion starts and discards
# to settle
REPLAYS = 200

# A register holds a written value from the cycle after the write executes
HOLDS = 2

# The conversion has read the whole strobe-count memory in C + 143, and the input
# stalls from the cycle after the read is complete up to then
CONV_READ = 143

# A status-only beat is loaded four cycles after its job ends at the earliest, and
# presented in the cycle after its load
STATUS_LOAD = 4

# The run of status-only beats after a decode packet's status handshake ends after
# this many loads, the most beats that can be queued at the handshake plus one
RUN_LOADS = 32

# A queued request enters the queue, and can reach its head, two cycles after Q
QUEUE_ENTRY = 2

COUNTERS = ["page_drop", "rsp_drop", "rsp_late", "decode", "proto_err", "timeout"]

OKAY, DECERR = 0, 3


def mapped(reg, addr):
    """Whether an address holds a register. The two lowest address bits are ignored."""
    addr &= ~3
    named = any(isinstance(value, int) and value == addr for name, value in reg.items()
                if name.startswith("REG_"))
    return named or profile_register(reg, addr) is not None


def executed(access):
    """Execution cycle of a write, as place_executions sets it, or the cycle after its
    acceptance."""
    return access.get("x", max(access["aw"], access["w"]) + 1)


def span(lo, hi=None):
    return (lo, lo if hi is None else hi)


def tmax(a, b):
    return (max(a[0], b[0]), max(a[1], b[1]))


def header_fields(word):
    return dict(tag=word & 0x1F, step=(word >> 5) & 3, strobe=(word >> 7) & 7,
                profile=(word >> 10) & 3, last_step=(word >> 12) & 3, epoch=(word >> 14) & 0xF)


def status_fields(word):
    known = (0x1F | 0x7 << 8 | 0x3 << 12 | 0x3F << 16 | 0xFFF << 32 | 0x3 << 48)
    return dict(tag=word & 0x1F, outcome=(word >> 8) & 7, step=(word >> 12) & 3,
                iterations=(word >> 16) & 0x3F, corrected=(word >> 32) & 0xFFF,
                profile=(word >> 48) & 3, reserved=word & ~known)


@dataclass
class Page:
    """A page as the port accepted it (first, last) and as the block took its first
    and last beats from the input register (taken_first, taken_last). changed is the
    cycle in which the port accepted the first beat whose header differs from the
    beat before it."""

    first: int
    last: int
    beats: int
    hdr: dict
    job: int
    taken_first: int = None
    taken_last: int = None
    convert: int = None
    ready: int = None
    discarded: int = None
    changed: int = None
    error: int = None

    @property
    def dropped(self):
        """Cycle in which a dropped page is counted: the block decides on the page when
        it takes its first beat."""
        return self.taken_first


@dataclass
class Packet:
    presented: int
    accepted: int
    payload: list
    status: dict
    word: int
    job: object = None


@dataclass
class Request:
    cycle: int
    tag: int
    step: int
    epoch: int
    offset: int
    presented: int
    job: object = None


@dataclass
class Job:
    plan: int
    tag: int
    slot: int
    last_step: int
    created: int
    epoch: int
    era: int
    packet: Packet = None
    end: int = NEVER
    pages: dict = field(default_factory=dict)
    requests: dict = field(default_factory=dict)
    responses: list = field(default_factory=list)
    allowed: list = field(default_factory=list)
    notes: list = field(default_factory=list)
    decode_steps: list = field(default_factory=list)
    queued: dict = field(default_factory=dict)
    end_window: tuple = (NEVER, NEVER)
    load_ends: dict = field(default_factory=dict)


class Counter:
    """Events of one counter, each at the cycle in which it happens. An event the model
    can only place in an interval widens the count it allows."""

    def __init__(self):
        self.events = []

    def add(self, when):
        first, last = (when, when) if isinstance(when, int) else when
        self.events.append((first, last))

    def bounds(self, era, accepted):
        """Smallest and largest count of a read accepted in cycle accepted, for events
        from the reset at era on. The counter takes an event in the cycle after it, and
        the read returns the value at its acceptance, so it sees the events of its
        acceptance cycle and earlier."""
        lo = hi = 0
        for first, last in self.events:
            if last < era or first > accepted:
                continue
            hi += 1
            if first >= era and last <= accepted:
                lo += 1
        return lo, hi


class FlowModel:
    def __init__(self, config, decisions, profiles, regs):
        self.cfg = config
        self.decisions = decisions
        self.profiles = profiles
        self.reg = regs
        self.timing = {int(s): schedule.profile_timing(p) for s, p in profiles.items()}
        self.errors = []
        self.notes = []
        self.counters = {name: Counter() for name in COUNTERS}
        self.checked_latency = 0
        self.deviations = 0
        self.counter_reads = 0
        self.replays = 0
        self.inexact_counts = 0
        self.outcomes = {}
        self.checked_beats = 0
        self.checked_decisions = 0
        self.checked_bounds = 0
        self.status_loads = {}
        self.limited_runs = []
        self.decode_packets = []
        self.checked_requests = 0
        self.checked_drops = 0
        self.checked_accesses = 0
        self.register_reads = 0

    def error(self, text):
        self.errors.append(text)

    # Trace parsing

    def load_trace(self, lines):
        self.pages, self.packets, self.requests, self.responses = [], [], [], []
        self.writes, self.reads, self.resets = [], [], []
        self.in_ready, self.out_ready = [], []
        self.fates = {}
        self.end = None
        self.reset_end = []
        presented_job = None
        open_page = None
        payload = []
        presented = None
        shown = {}
        aw, wd, ar = [], [], []
        b_shown = r_shown = None
        for number, line in enumerate(lines, 1):
            f = line.split()
            if not f:
                continue
            kind, cycle = f[0], int(f[1])
            if kind == "P":
                presented_job = int(f[2])
            elif kind == "IB":
                open_page = Page(cycle, None, 0, header_fields(int(f[2], 16)), presented_job)
            elif kind == "IH":
                if open_page is not None and open_page.changed is None:
                    open_page.changed = cycle
            elif kind == "IE":
                if open_page is None:
                    self.error(f"trace line {number}: page end without a first beat")
                    continue
                open_page.last = cycle
                open_page.beats = int(f[3])
                self.pages.append(open_page)
                open_page = None
            elif kind == "OV":
                presented = cycle
            elif kind == "OB":
                payload.append(int(f[2], 16))
            elif kind == "OS":
                word = int(f[2], 16)
                self.packets.append(Packet(presented, cycle, payload, status_fields(word), word))
                payload, presented = [], None
            elif kind == "QV":
                shown[int(f[2])] = cycle
            elif kind == "Q":
                tag = int(f[2])
                self.requests.append(Request(cycle, tag, int(f[3]), int(f[4]), int(f[5], 16),
                                             shown.pop(tag, cycle)))
            elif kind == "A":
                self.responses.append(dict(cycle=cycle, tag=int(f[2]), error=int(f[3]), epoch=int(f[4])))
            elif kind == "F":
                self.fates[(int(f[2]), int(f[3]), cycle)] = int(f[5])
            elif kind == "AW":
                aw.append((cycle, int(f[2], 16)))
            elif kind == "WD":
                wd.append((cycle, int(f[2], 16)))
            elif kind == "BV":
                b_shown = cycle
            elif kind == "B":
                (ca, addr), (cw, data) = aw.pop(0), wd.pop(0)
                self.writes.append(dict(addr=addr, data=data, aw=ca, w=cw, b=cycle, resp=int(f[2])))
                if b_shown is not None:
                    self.writes[-1]["bv"], b_shown = b_shown, None
            elif kind == "AR":
                ar.append((cycle, int(f[2], 16)))
            elif kind == "RV":
                r_shown = cycle
            elif kind == "RD":
                ca, addr = ar.pop(0)
                self.reads.append(dict(addr=addr, ar=ca, r=cycle, data=int(f[2], 16), resp=int(f[3])))
                if r_shown is not None:
                    self.reads[-1]["rv"], r_shown = r_shown, None
            elif kind == "X":
                if int(f[2]) == 0:
                    # Reset drops a register access in progress without its response
                    self.resets.append(cycle)
                    open_page, payload, presented = None, [], None
                    shown.clear()
                    aw, wd, ar = [], [], []
                    b_shown = r_shown = None
            elif kind == "RESET_END":
                self.reset_end.append(cycle)
            elif kind == "IR":
                self.in_ready.append((cycle, int(f[2])))
            elif kind == "OR":
                self.out_ready.append((cycle, int(f[2])))
            elif kind == "END":
                self.end = cycle
        if self.end is None:
            self.error("trace has no END line, the run did not finish")
        self.ready_prefix(self.in_ready, "in")
        self.ready_prefix(self.out_ready, "out")
        self.take_pages()
        place_executions(self.reg, self.writes, self.reads)

    def ready_prefix(self, changes, name):
        """Level of a ready signal per cycle, as a prefix count of high cycles. Before
        the first change the level is the opposite of that change, and a signal that
        never changes is taken as high."""
        last = self.end or (changes[-1][0] + 1 if changes else 1)
        level = np.full(last + 2, 1 - changes[0][1] if changes else 1, dtype=np.int8)
        for (cycle, value), nxt in zip(changes, changes[1:] + [(last + 1, None)]):
            level[cycle:nxt[0]] = value
        setattr(self, f"{name}_level", level)
        setattr(self, f"{name}_high", np.concatenate([[0], np.cumsum(level)]))

    def take_pages(self):
        """A beat waits in the input register until the first cycle in which input
        ready is high, because with the register full, ready is high exactly when its
        beat is taken."""
        level = self.in_level
        cycles = np.arange(len(level))
        self.next_ready = np.minimum.accumulate(np.where(level == 1, cycles, NEVER)[::-1])[::-1]
        for page in self.pages:
            page.taken_first = self.taken(page.first)
            page.taken_last = self.taken(page.last)

    def taken(self, accepted):
        after = accepted + schedule.T_IN
        if after >= len(self.next_ready) or self.next_ready[after] == NEVER:
            return after
        return int(self.next_ready[after])

    def high_cycles(self, name, lo, hi):
        prefix = getattr(self, f"{name}_high")
        lo = max(0, min(lo, len(prefix) - 1))
        hi = max(0, min(hi, len(prefix) - 1))
        return int(prefix[hi] - prefix[lo]) if hi > lo else 0

    # Register side

    def era_of(self, cycle):
        return sum(1 for r in self.resets if r <= cycle)

    def register_events(self):
        reg = self.reg
        self.aborts = []
        self.epochs = [(0, self.cfg["epoch"])]
        for w in self.writes:
            known = mapped(reg, w["addr"])
            if not profile_register(reg, w["addr"]) and w["resp"] != (OKAY if known else DECERR):
                self.error(f"write 0x{w['data']:08x} to 0x{w['addr']:04x} at cycle {w['b']} "
                           f"got response {w['resp']}, expected {'OKAY' if known else 'DECERR'}")
            if not known:
                continue
            if w["addr"] == reg["REG_ABORT"]:
                every = bool(w["data"] & reg["ABORT_ALL"])
                self.aborts.append(dict(mark=max(w["aw"], w["w"]) + ABORT_MARK,
                                        tag=None if every else w["data"] & 0x1F))
            elif w["addr"] == reg["REG_CTRL"]:
                self.epochs.append((max(w["aw"], w["w"]) + EPOCH_IN_USE,
                                    (w["data"] & reg["CTRL_EPOCH_MASK"]) >> reg["CTRL_EPOCH_SHIFT"]))
        self.epochs.sort()

        # Enable and timer limits as the registers hold them in every cycle. Setup
        # leaves the block enabled with the limits of the case, and reset clears them.
        self.enabled = self.register_levels("REG_CTRL", 1, lambda d: d & reg["CTRL_ENABLE_MASK"]).astype(bool)
        self.limits = {"read": self.register_levels("REG_READ_TIMEOUT", self.cfg.get("read_timeout", 0)),
                       "wait": self.register_levels("REG_WAIT_LIMIT", self.cfg.get("wait_limit", 0))}
        self.settings = {name: self.register_levels(f"REG_{name}", word)
                         for name, word in self.setting_words().items()}

    def setting_words(self):
        """Decode settings and offsets of the case, as the setup writes them."""
        cfg, reg = self.cfg, self.reg
        words = {"ITER_MAX": sum(limit << reg["ITER_MAX_SHIFT"](step)
                                 for step, limit in enumerate(cfg["iter_max"]))}
        offsets = cfg["offsets"]
        words["OFS_STEP1"] = byte_word(offsets["1"])
        words["OFS_STEP2_LO"] = byte_word(offsets["2"][:4])
        words["OFS_STEP2_HI"] = byte_word(offsets["2"][4:])
        if "gamma" in cfg:
            words["GAMMA"] = cfg["gamma"][0] << reg["GAMMA_CH_SHIFT"] | cfg["gamma"][1] << reg["GAMMA_C2V_SHIFT"]
        for step, name in ((0, "LLR_STEP0"), (1, "LLR_STEP1")):
            if "llr" in cfg:
                words[name] = byte_word(cfg["llr"][str(step)], 0x3F)
        if "llr" in cfg:
            words["LLR_STEP2_LO"] = byte_word(cfg["llr"]["2"][:4], 0x3F)
            words["LLR_STEP2_HI"] = byte_word(cfg["llr"]["2"][4:], 0x3F)
        return words

    def setting_at(self, name, cycle):
        return int(self.settings[name][min(cycle, len(self.settings[name]) - 1)])

    def check_settings(self, job, step, convert, start):
        """The decodes of the case use its own settings, so every decode must find them
        in the registers: the region table of its step in the cycle after its conversion
        starts, and the iteration limit and GAMMA in the cycle its decode starts."""
        taken = {"ITER_MAX": start, "GAMMA": start}
        for name in ("LLR_STEP0", "LLR_STEP1", "LLR_STEP2_LO", "LLR_STEP2_HI"):
            if name[8] == str(step):
                taken[name] = convert + 1
        for name, cycle in taken.items():
            if name not in self.settings:
                continue
            want = int(self.settings[name][0])
            if name == "ITER_MAX":
                mask = self.reg["ITER_MAX_MASK"](step)
                got, want = self.setting_at(name, cycle) & mask, want & mask
            else:
                got = self.setting_at(name, cycle)
            if got != want:
                self.error(f"job {job.plan} (tag {job.tag}) step {step}: {name} holds 0x{got:08x} in "
                           f"cycle {cycle}, where the decode takes it, but the case decodes with "
                           f"0x{want:08x}")

    def register_levels(self, name, start, value=lambda data: data):
        level = np.full(len(self.in_level), start, dtype=np.int64)
        changes = [(r, value(self.reg.get(f"{name[4:]}_RESET", 0))) for r in self.resets]
        changes += [(max(w["aw"], w["w"]) + HOLDS, value(w["data"])) for w in self.writes
                    if w["addr"] == self.reg[name]]
        for cycle, data in sorted(changes, key=lambda c: c[0]):
            level[min(cycle, len(level)):] = data
        return level

    def epoch_at(self, cycle):
        current = self.epochs[0][1]
        for when, value in self.epochs:
            if when <= cycle:
                current = value
        return current

    # Jobs and packets

    def build_jobs(self):
        plan = self.cfg["jobs"]
        self.jobs = []
        live = {}
        packets = sorted(self.packets, key=lambda p: p.accepted)
        events = [(p.taken_first, 0, p) for p in self.pages] + [(p.accepted, 1, p) for p in packets]
        events += [(r, 2, None) for r in self.resets]
        self.stale_pages = []
        for cycle, kind, item in sorted(events, key=lambda e: (e[0], e[1])):
            if kind == 2:
                live = {}
                continue
            if kind == 1:
                job = live.pop(item.status["tag"], None)
                if job is None:
                    self.error(f"packet with no live job at cycle {cycle}: {self.describe_status(item.status)}")
                    continue
                job.packet = item
                job.end = item.accepted
                item.job = job
                continue
            page = item
            hdr = page.hdr
            epoch = self.epoch_at(page.taken_first)
            if hdr["epoch"] != epoch:
                self.counters["page_drop"].add(page.dropped)
                self.stale_pages.append(page)
                continue
            if hdr["step"] != 0:
                job = live.get(hdr["tag"])
                if job is None:
                    self.counters["page_drop"].add(page.dropped)
                    continue
                job.pages.setdefault(hdr["step"], []).append(page)
                continue
            if hdr["tag"] in live:
                self.counters["proto_err"].add(page.dropped)
                self.notes.append(f"step-0 page for live tag {hdr['tag']} at cycle {page.first}")
                continue
            if page.job is None or page.job < 0 or page.job >= len(plan):
                self.error(f"step-0 page at cycle {page.first} has no job of the plan")
                continue
            p = plan[page.job]
            job = Job(page.job, hdr["tag"], hdr["profile"], hdr["last_step"], page.taken_first, epoch,
                      self.era_of(page.taken_first))
            if (p["tag"], p["slot"], p["last_step"]) != (job.tag, job.slot, job.last_step):
                self.error(f"page header at cycle {page.first} does not match job {page.job} of the plan")
            job.pages[0] = [page]
            live[job.tag] = job
            self.jobs.append(job)
        for tag, job in live.items():
            self.error(f"job {job.plan} (tag {tag}, created at cycle {job.created}) never got a packet")

        # Requests belong to the latest job of their tag created before they were
        # presented, because a presented request is sent even after its job has ended
        by_tag = {}
        for job in self.jobs:
            by_tag.setdefault(job.tag, []).append(job)
        for req in self.requests:
            owner = None
            for job in by_tag.get(req.tag, []):
                if job.created < req.presented and job.era == self.era_of(req.cycle):
                    owner = job
            if owner is None:
                self.error(f"read request for tag {req.tag} step {req.step} at cycle {req.cycle} has no job")
                continue
            if req.step in owner.requests:
                self.error(f"second read request for tag {req.tag} step {req.step} at cycle {req.cycle}")
            owner.requests[req.step] = req
            req.job = owner
            self.check_request_fields(req)

        # Pages of a step that the job has not requested yet are dropped, such as the
        # pages that answer the request of an earlier job on the tag
        for job in self.jobs:
            for step in (1, 2):
                req = job.requests.get(step)
                pages = job.pages.get(step, [])
                for page in pages:
                    if req is None or page.taken_first <= req.cycle:
                        self.counters["page_drop"].add(page.dropped)
                job.pages[step] = [page for page in pages if req is not None and page.taken_first > req.cycle]

    def check_request_fields(self, req):
        """Epoch and offsets are those of the cycle before the request is first presented."""
        sampled = req.presented - 1
        epoch = self.epoch_at(sampled)
        want = 0
        if req.step == 1:
            want = self.setting_at("OFS_STEP1", sampled) & 0xFFFFFF
        elif req.step == 2:
            want = (self.setting_at("OFS_STEP2_LO", sampled)
                    | (self.setting_at("OFS_STEP2_HI", sampled) & 0xFFFFFF) << 32)
        if req.step not in (1, 2):
            self.error(f"read request for tag {req.tag} with step {req.step} at cycle {req.cycle}")
        if req.epoch != epoch:
            self.error(f"read request for tag {req.tag} at cycle {req.cycle} has epoch {req.epoch}, CTRL has {epoch}")
        if req.offset != want:
            self.error(f"read request for tag {req.tag} step {req.step} at cycle {req.cycle}: "
                       f"offsets 0x{req.offset:014x}, expected 0x{want:014x}")

    def describe_status(self, s):
        name = OUTCOME_NAMES[s["outcome"]] if s["outcome"] < len(OUTCOME_NAMES) else str(s["outcome"])
        return (f"tag {s['tag']} {name} step {s['step']} iterations {s['iterations']} "
                f"corrected {s['corrected']} profile {s['profile']}")

    # Responses, seen from the block: an outstanding request closes only on a response
    # of its own epoch, whatever CTRL.epoch is by then

    def response_events(self):
        """A request is outstanding from the cycle after its handshake, so a response in
        the handshake cycle goes ahead of it and finds no request to close."""
        outstanding = {}
        self.closed = {}
        events = [(r.cycle, 1, r) for r in self.requests] + [(a["cycle"], 0, a) for a in self.responses]
        events += [(r, -1, None) for r in self.resets]
        for cycle, kind, item in sorted(events, key=lambda e: (e[0], e[1])):
            if kind == -1:
                outstanding = {}
            elif kind == 1:
                if item.tag in outstanding:
                    self.error(f"read request for tag {item.tag} at cycle {cycle} while the previous one is outstanding")
                outstanding[item.tag] = item
            else:
                req = outstanding.get(item["tag"])
                if req is None or req.epoch != item["epoch"]:
                    self.counters["rsp_drop"].add(cycle)
                    continue
                del outstanding[item["tag"]]
                self.closed[id(req)] = item
                if req.job is not None:
                    req.job.responses.append((req.step, item))

    # Decode timeline

    def run(self):
        self.register_events()
        self.build_jobs()
        self.profile_slots()
        self.response_events()
        self.timeline()
        self.check_packets()
        self.check_order()
        self.check_readback()
        self.check_profile_status()
        self.check_profile_reads()
        self.check_access_timing()
        self.check_aims()
        self.check_reset_ports()
        self.check_status_only()
        self.check_status_order()
        self.check_status_timing()
        self.check_status_bound()
        self.check_decisions()
        self.check_request_timing()
        self.occupancy()
        self.check_limited_runs()

    def marks_for(self, job, after):
        """Cycles from after on in which an abort mark is set on the job. A mark set in
        the creation cycle reaches the new job."""
        found = []
        for a in self.aborts:
            if a["tag"] is not None and a["tag"] != job.tag:
                continue
            mark = a["mark"]
            if mark < after or mark < job.created or mark > job.end:
                continue
            if self.era_of(mark) != job.era:
                continue
            found.append(mark)
        return sorted(found)

    def timeline(self):
        """Decodes in order of read completion, with the core and both channel pages.
        Timers that reach their limit in one cycle expire lowest tag first, the read
        timers depend on the conversion starts and discards of every read, and discards
        take turns, none of which the replay of one job can see. So the replay is
        repeated with the expiry cycles, conversion starts and discard cycles of the
        previous one until they no longer change."""
        errors = len(self.errors)
        events = {name: len(counter.events) for name, counter in self.counters.items()}
        self.slots, self.discard_cycles, self.loads, settled = {}, {}, {}, None
        self.held = {}
        self.stall = np.zeros(len(self.in_level), dtype=bool)
        for self.replays in range(1, REPLAYS + 1):
            del self.errors[errors:]
            for name, counter in self.counters.items():
                del counter.events[events[name]:]
            for job in self.jobs:
                job.allowed, job.end_window, job.queued, job.decode_steps = [], (NEVER, NEVER), {}, []
                job.load_ends = {}
            self.candidates = []
            self.replay()
            state = (self.order_expiries(), self.order_discards(), self.page_loads(),
                     tuple((id(page), page.convert) for page in self.pages), self.place_output())
            if state == settled:
                return
            settled = state
            self.slots, self.discard_cycles, self.loads = state[:3]
            self.held = state[4]
            self.stall = self.input_stalls()
        self.error(f"timer expiries, conversions or discards still move after {REPLAYS} replays")

    def replay(self):
        self.core_free = {}
        self.page_free = {}
        self.last_packet = {}
        self.checked_latency = 0
        self.deviations = 0
        self.pending = []
        self.decode_packets = []
        self.error_cycles = {rsp["cycle"] for rsp in self.closed.values() if rsp["error"]}
        self.discard_requests = []
        self.end_decisions = set()
        self.intrusions = []
        for page in self.pages:
            page.convert = page.ready = page.discarded = page.error = None
        queue = []
        for job in self.jobs:
            page = job.pages[0][0]
            if self.job_profiles.get(id(job)) is None:
                self.end_job(job, BAD_PROFILE, 0, job.created)
                job.load_ends[0] = job.created - 1
                continue
            error = self.page_error(page, 0)
            if error < NEVER:
                self.broken_read(job, error)
                continue
            heapq.heappush(queue, (page.taken_last, job.plan, 0, id(job), job))
        while queue:
            e, _, step, _, job = heapq.heappop(queue)
            after = job.created if step == 0 else job.queued[step][0] + 1
            following = self.decode(job, step, e, after)
            if following is not None:
                heapq.heappush(queue, (following, job.plan, step + 1, id(job), job))

    def page_error(self, page, strobe):
        """Cycle in which the block takes the first beat that shows an input error of the
        page as the given page of its read, or NEVER. A strobe out of order shows on the
        first beat, a header change on the changed beat, and a wrong length on TLAST."""
        if page.hdr["strobe"] != strobe:
            page.error = page.taken_first
        elif page.changed is not None:
            page.error = self.taken(page.changed)
        elif page.beats != 72:
            page.error = page.taken_last
        return NEVER if page.error is None else page.error

    def broken_read(self, job, error):
        """A step-0 page whose job ends INPUT_ERROR in cycle error, unless an abort
        discards the loading read or its WAIT_LIMIT expires first. A mark set up to the
        error cycle holds the error off, and the job ends ABORTED at the discard. A job
        that ends in its creation cycle keeps its outcome."""
        loading = job.created
        marks = [mark for mark in self.marks_for(job, job.created) if mark <= error and error > loading]
        # The error drops the read, which is the discard of a job marked in that cycle
        held = [(mark, self.discard(job, 0, mark, "loading", loading)) for mark in marks if mark < error]
        events = [(gone, 0, ABORTED) for _, gone in held]
        events += [(error, 0, ABORTED) for mark in marks if mark == error]
        if not held_off(error, held):
            events.append((error, 1, INPUT_ERROR))
        reached = self.wait_expiry(job.created + 1)
        if reached < NEVER:
            # A marked job takes no turn after its mark cycle
            live_until = min([cycle for cycle, _, _ in events] + [mark for mark, _ in held])
            expiry = self.expiry_at(job, 0, reached, live_until)
            if not held_off(expiry, held):
                events.append((expiry, 2, TIMEOUT))
        ended, _, outcome = min(events)
        self.end_job(job, outcome, 0, ended)
        job.load_ends[0] = min(ended, error)

    def era_state(self, era):
        if era not in self.core_free:
            self.core_free[era] = -NEVER
            self.page_free[era] = [-NEVER, -NEVER]
            self.last_packet[era] = None
        return era

    def expiry_at(self, job, step, reached, live_until):
        """Cycle in which the job's timer expires, given the cycle in which it reaches its
        limit and the last cycle in which its job still waits. Timers expire one per
        cycle, lowest tag first, and never in a cycle with an error response."""
        key = (job.plan, step)
        self.candidates.append(dict(era=job.era, reached=reached, tag=job.tag, key=key,
                                    live_until=live_until))
        if key in self.slots:
            return self.slots[key]
        cycle = reached
        while cycle in self.error_cycles:
            cycle += 1
        return cycle

    def order_expiries(self):
        """Expiry cycle of every candidate, NEVER for one whose job ends before its turn."""
        slots = {c["key"]: NEVER for c in self.candidates}
        for era in sorted({c["era"] for c in self.candidates}):
            pending = sorted((c for c in self.candidates if c["era"] == era), key=lambda c: c["reached"])
            active, index, cycle = [], 0, -NEVER
            while index < len(pending) or active:
                if not active:
                    cycle = max(cycle, pending[index]["reached"])
                while index < len(pending) and pending[index]["reached"] <= cycle:
                    active.append(pending[index])
                    index += 1
                active = [c for c in active if c["live_until"] >= cycle]
                if active and cycle not in self.error_cycles:
                    first = min(active, key=lambda c: c["tag"])
                    slots[first["key"]] = cycle
                    active.remove(first)
                cycle += 1
        return slots

    def status_only_jobs(self, era):
        """Jobs of the era that end with a status-only packet, in the order of their
        beats."""
        jobs = [job for job in self.jobs if job.era == era and job.allowed
                and job.allowed[0][2] is None and job.end_window[0] < NEVER]
        return sorted(jobs, key=lambda job: (job.end_window[0], job.tag))

    def place_output(self):
        """Load cycle of every status-only beat and end decision of every decode
        packet, by the output rules and the handshakes of the trace. Returns the
        decisions by (job, step) for the next replay."""
        busy = busy_spans((p.presented, p.accepted) for p in self.packets if p.presented is not None)
        self.status_loads, decided = {}, {}
        self.limited_runs = []
        eras = {job.era for job in self.jobs} | {d["era"] for d in self.decode_packets}
        for era in sorted(eras):
            beats = self.status_only_jobs(era)
            packets = sorted((d for d in self.decode_packets if d["era"] == era),
                             key=lambda d: d["natural"])
            loads, ys = place_output([job.end_window[0] for job in beats],
                                     [(d["natural"], d["handshake"]) for d in packets], busy,
                                     self.limited_runs)
            self.status_loads.update((id(job), load) for job, load in zip(beats, loads))
            decided.update((d["key"], y) for d, y in zip(packets, ys))
        return decided

    def end_job(self, job, outcome, step, cycle):
        job.allowed = [(outcome, step, None)]
        job.end_window = span(cycle)

    def decode(self, job, step, e, after):
        """One decode of the job from the read that completed at e. Abort marks from
        cycle after on are not yet accounted. Returns the cycle at which the job's next
        read completes, or None when the job ends."""
        era = self.era_state(job.era)
        t = self.job_timing(job)
        res = self.cfg["jobs"][job.plan]["decodes"].get(str(step))
        if res is None:
            self.error(f"job {job.plan}: decode at step {step}, which the model never reaches")
            return None

        # The conversion takes the channel page freed first
        pages = self.page_free[era]
        which = 0 if pages[0] <= pages[1] else 1
        convert = max(e, pages[which])
        ready = convert + t.t_conv
        last_page = job.pages[step][PAGES[step] - 1]
        last_page.convert, last_page.ready = convert, ready
        start = max(ready, self.core_free[era] + 1)
        base = start + t.t_head + t.t_tail - 2
        iterations = res["iterations"]
        natural = base + iterations * t.t_iter

        # A reset removes the job before its decode starts
        era_end = min((r for r in self.resets if r > job.created), default=NEVER)
        if start >= era_end:
            return None

        if res["success"]:
            finish = SUCCESS
        elif step == job.last_step:
            finish = FAIL
        else:
            finish = None
        marks = [m for m in self.marks_for(job, after) if m <= natural]

        # Step-0 wait limit, counted from the cycle after job creation. A mark on the
        # loading read holds off the expiry, and the job takes no turn after the mark.
        if step == 0:
            reached = self.wait_expiry(job.created + 1)
            if reached < NEVER:
                mark = marks[0] if marks else NEVER
                expiry = self.expiry_at(job, 0, reached, min(e, mark))
                if expiry < e and expiry < mark:
                    self.end_job(job, TIMEOUT, 0, expiry)
                    job.load_ends[0] = expiry
                    return None

        # Abort before the decode starts: the read is discarded. The input discards a
        # loading or converting read, the queue of the core a page that waits for it,
        # and a channel page the read holds is free again in the cycle of its discard.
        if marks and marks[0] < start:
            mark = marks[0]
            kind = "loading" if mark < e else "converting" if mark < ready else "queued"
            gone = self.discard(job, step, mark, kind, convert if kind != "queued" else ready)
            self.end_job(job, ABORTED, step, gone)
            if kind == "loading":
                last_page.convert = last_page.ready = None
                job.load_ends[step] = gone
            else:
                last_page.convert, last_page.ready = convert, ready
                last_page.discarded = gone
            if kind != "loading" and convert <= mark:
                pages[which] = gone
            job.decode_steps.append((step, start, None, False))
            return None
        self.check_settings(job, step, convert, start)

        # Abort in decode: the decode stops at the first iteration end from the mark on
        if marks:
            stop = max(1, -(-(marks[0] - base) // t.t_iter))
            if stop < iterations or finish is None:
                y = base + stop * t.t_iter
                self.counters["decode"].add(start)
                self.release(era, which, y)
                self.end_job(job, ABORTED, step, y)
                job.decode_steps.append((step, start, y, False))
                return None

        if finish is not None:
            self.finish_decode(job, step, res, start, natural, which, finish)
            return None

        # A failed decode below the last step queues a request for the next step
        self.counters["decode"].add(start)
        self.release(era, which, natural)
        job.decode_steps.append((step, start, natural, False))
        return self.wait_read(job, step + 1, natural)

    def release(self, era, which, y):
        """End decision at y: the core and the decode's channel page are free again."""
        self.page_free[era][which] = y
        self.core_free[era] = y
        self.end_decisions.add(y)

    def finish_decode(self, job, step, res, start, natural, which, finish):
        era = job.era
        self.counters["decode"].add(start)
        job.allowed = [(finish, step, res)]
        y = natural
        packet = job.packet
        if packet is not None and packet.status["outcome"] in (SUCCESS, FAIL) and packet.presented is not None:
            seen_y = packet.presented - 2
            if seen_y < natural:
                self.error(f"job {job.plan} (tag {job.tag}) step {step}: first payload beat at cycle "
                           f"{packet.presented}, before the earliest end decision {natural} plus 2")
            previous = self.last_packet[era]
            quiet = ((previous is None or previous < natural)
                     and self.high_cycles("out", start, packet.accepted + 1) == packet.accepted + 1 - start)
            if quiet:
                self.checked_latency += 1
                if seen_y != natural:
                    self.deviations += 1
                    self.error(f"job {job.plan} (tag {job.tag}) step {step}: first output beat at cycle "
                               f"{packet.presented}, the formula gives {natural + 2} (deviation "
                               f"{seen_y - natural}), decode start {start}, {res['iterations']} iterations")
            # An earlier decode packet still in the output buffer, and the status-only
            # beats that waited behind it, move the end decision. The decision comes from
            # the previous replay, and the first replay takes the cycle after the earlier
            # packet's handshake.
            key = (job.plan, step)
            if key in self.held:
                y = self.held[key]
            elif previous is not None and previous >= natural - 1:
                y = previous + 1
            self.decode_packets.append(dict(era=era, natural=natural, handshake=packet.accepted, key=key))
            self.pending.append((y, packet.presented, job))
            self.last_packet[era] = packet.accepted
        self.release(era, which, y)
        job.decode_steps.append((step, start, y, True))

    def wait_read(self, job, step, queued):
        """The job waits for the read of the step, requested at the end decision queued.
        Returns the cycle the read completes, or None when the job ends first."""
        job.queued[step] = span(queued)
        count = PAGES[step]
        pages = job.pages.get(step, [])
        complete = pages[count - 1].taken_last if len(pages) >= count else NEVER
        broken = NEVER
        for k, page in enumerate(pages[:count]):
            broken = self.page_error(page, k)
            if broken < NEVER:
                complete = NEVER
                break
        for extra in pages[count:]:
            self.counters["page_drop"].add(extra.dropped)

        # Events that end the wait, as (cycle, rank, outcome). In one cycle an abort goes
        # first, then an input error, then an error response, then a timer, and a read
        # that completes in a cycle wins over all of them. The read loads from its first
        # beat, unless that beat shows an input error.
        events, held = [], []
        loading = pages[0].taken_first if pages and pages[0].error != pages[0].taken_first else NEVER
        intrusion = self.intrusion(pages[:count], count) if broken == NEVER else NEVER
        for mark in self.marks_for(job, queued + 1):
            # A loading read ends once the input has discarded it. An input error in the
            # mark cycle drops the read there, which is its discard.
            if loading <= mark < complete and mark != min(broken, intrusion):
                held.append((mark, self.discard(job, step, mark, "loading", loading)))
                events.append((held[-1][1], 0, ABORTED))
            else:
                events.append((mark, 0, ABORTED))
        for s, rsp in job.responses:
            if s == step and rsp["error"]:
                events.append((rsp["cycle"], 2, READ_ERROR))
        if min(broken, intrusion) < NEVER:
            events.append((min(broken, intrusion), 1, INPUT_ERROR))
        # A reset removes the job while it waits
        era_end = min((r for r in self.resets if r > job.created), default=NEVER)
        complete = NEVER if complete >= era_end else complete

        # Either timer limit makes the job a candidate for expiry until it ends otherwise
        reached = [self.wait_expiry(queued + 1), self.read_expiry(queued + 1, job)]
        if min(reached) < NEVER:
            live_until = min([cycle for cycle, _, _ in events] + [mark for mark, _ in held] +
                             [complete, era_end - 1])
            expiry = self.expiry_at(job, step, min(reached), live_until)
            events.append((expiry, 3, TIMEOUT))

        # From its mark to its discard a loading read ends ABORTED, whatever else meets it
        events = sorted(ev for ev in events if ev[0] < min(complete, era_end)
                        and (ev[2] == ABORTED or not held_off(ev[0], held)))
        if not events and complete == NEVER:
            if era_end == NEVER:
                self.error(f"job {job.plan} (tag {job.tag}): waits for its step-{step} read, which never "
                           f"completes, and nothing ends the wait")
                job.allowed = []
            return None
        if not events:
            self.late_responses(job, step, complete)
            return complete

        # The first beat of another read stalls the input while the read is incomplete,
        # also when an abort mark holds the input error off
        ended, _, outcome = events[0]
        if intrusion <= ended and (outcome == INPUT_ERROR or intrusion == ended or
                                   held_off(intrusion, held)):
            self.intrusions.append(intrusion)
        job.allowed = [(outcome, step, None)]
        job.end_window = span(ended)
        job.load_ends[step] = min(ended, broken)
        drop_after = ended if outcome != ABORTED else max(m for m in self.marks_for(job, queued + 1)
                                                          if m <= ended)
        for page in pages[:count]:
            if page.taken_first > drop_after:
                self.counters["page_drop"].add(page.dropped)
        return None

    def intrusion(self, pages, count):
        """End of a read that stopped short: the first cycle, with the block enabled, in
        which the first beat of a later page of another read waits in the input register."""
        if not 0 < len(pages) < count:
            return NEVER
        after = pages[-1].last
        first = min((p.first for p in self.pages if p.first > after), default=NEVER)
        if first >= NEVER:
            return NEVER
        waits = np.flatnonzero(self.enabled[first + schedule.T_IN:])
        return first + schedule.T_IN + int(waits[0]) if len(waits) else NEVER

    def late_responses(self, job, step, complete):
        for s, rsp in job.responses:
            if s == step and rsp["error"] and rsp["cycle"] >= complete:
                self.counters["rsp_late"].add(rsp["cycle"])

    # Timers and discards

    def wait_expiry(self, start):
        """Expiry of a WAIT_LIMIT that counts every cycle from start: the first cycle in
        which the count reaches the limit that the register holds in that cycle."""
        limit = self.limits["wait"][start:]
        elapsed = np.arange(len(limit))
        hit = np.flatnonzero((limit > 0) & (elapsed >= limit))
        return start + int(hit[0]) if len(hit) else NEVER

    def read_expiry(self, start, job):
        """Expiry of a READ_TIMEOUT that counts from start the cycles in which the input
        does not stall and loads no page of another job."""
        limit = self.limits["read"][start:]
        if not limit.any():
            return NEVER
        counted = ~self.stall[start:]
        for (plan, _), (lo, hi) in self.loads.items():
            if plan != job.plan and hi >= start:
                counted[max(lo - start, 0):hi + 1 - start] = False
        elapsed = np.concatenate([[0], np.cumsum(counted)[:-1]])
        hit = np.flatnonzero((limit > 0) & (elapsed >= limit))
        return start + int(hit[0]) if len(hit) else NEVER

    def input_stalls(self):
        """Cycles in which the input stalls, with or without a beat waiting: the block
        disabled, from the cycle after a read is complete until its conversion has read
        the strobe-count memory or the read is discarded, and the cycle in which a
        loading read is discarded."""
        stall = ~self.enabled.copy()
        last = len(stall)
        for page in self.pages:
            if page.convert is None:
                continue
            end = page.convert + CONV_READ
            if page.discarded is not None:
                end = min(end, page.discarded)
            stall[page.taken_last + 1:min(end + 1, last)] = True
        for (plan, step), cycle in self.discard_cycles.items():
            if self.discard_kinds.get((plan, step)) == "loading" and cycle < last:
                stall[cycle] = True
        for cycle in self.intrusions:
            if cycle < last:
                stall[cycle] = True
        return stall

    def page_loads(self):
        """Cycles in which the input loads each page of a read, by (job, page): from the
        cycle after its first beat is taken (that cycle too for strobe 0) up to the cycle
        in which its last beat is taken, or in which the read is abandoned or
        discarded. Dropped pages load nothing."""
        loads = {}
        for job in self.jobs:
            for step, pages in job.pages.items():
                end = job.load_ends.get(step, NEVER)
                for page in pages[:PAGES[step]]:
                    if page.taken_first > end or page.error == page.taken_first:
                        continue
                    lo = page.taken_first + (0 if page.hdr["strobe"] == 0 else 1)
                    loads[(job.plan, id(page))] = (lo, min(page.taken_last, end))
        return loads

    def discard(self, job, step, mark, kind, order):
        """Cycle in which the read or waiting page of an aborted job is discarded. The
        replay asks in mark order, and the turns come from the previous replay."""
        key = (job.plan, step)
        self.discard_requests.append(dict(key=key, mark=mark, kind=kind, order=order, era=job.era))
        return self.discard_cycles.get(key, mark + 1)

    def order_discards(self):
        """The input discards one read a cycle, the converting one first, and the queue of
        the core one page a cycle, oldest first and never in the cycle of an end
        decision. Every discard falls in the cycle after its mark at the earliest."""
        cycles = {}
        self.discard_kinds = {}
        for side in ("input", "queue"):
            mine = [d for d in self.discard_requests
                    if (d["kind"] == "queued") == (side == "queue")]
            mine.sort(key=lambda d: (d["era"], d["mark"], d["kind"] != "converting", d["order"]))
            taken = set()
            for d in mine:
                cycle = d["mark"] + 1
                while (d["era"], cycle) in taken or (side == "queue" and cycle in self.end_decisions):
                    cycle += 1
                taken.add((d["era"], cycle))
                cycles[d["key"]] = cycle
                self.discard_kinds[d["key"]] = d["kind"]
        return cycles

    # Checks

    def check_packets(self):
        for job in self.jobs:
            packet = job.packet
            if packet is None:
                continue
            s = packet.status
            self.outcomes[OUTCOME_NAMES[s["outcome"]] if s["outcome"] < 7 else "?"] = \
                self.outcomes.get(OUTCOME_NAMES[s["outcome"]] if s["outcome"] < 7 else "?", 0) + 1
            if s["reserved"]:
                self.error(f"job {job.plan}: status word 0x{packet.word:032x} has reserved bits set")
            if s["profile"] != job.slot:
                self.error(f"job {job.plan}: status names profile {s['profile']}, the job has {job.slot}")
            match = None
            for outcome, step, res in job.allowed:
                if s["outcome"] == outcome and s["step"] == step:
                    match = (outcome, step, res)
                    break
            if match is None:
                allowed = ", ".join(f"{OUTCOME_NAMES[o]} at step {st}" for o, st, _ in job.allowed) or "none"
                self.error(f"job {job.plan} (tag {job.tag}, created at cycle {job.created}): "
                           f"{self.describe_status(s)}, allowed: {allowed}")
                continue
            outcome, step, res = match
            if outcome == TIMEOUT:
                self.counters["timeout"].add(job.end_window)
            if res is None:
                if s["iterations"] or s["corrected"] or packet.payload:
                    self.error(f"job {job.plan}: status-only outcome with payload or counts: "
                               f"{self.describe_status(s)}, {len(packet.payload)} beats")
                continue
            self.check_payload(job, step, res, packet, 2 * self.job_timing(job).k_cols)

    def check_payload(self, job, step, res, packet, beats):
        s = packet.status
        if s["iterations"] != res["iterations"] or s["corrected"] != res["corrected"]:
            self.error(f"job {job.plan} (tag {job.tag}) step {step}: {s['iterations']} iterations and "
                       f"{s['corrected']} corrected, the model gives {res['iterations']} and {res['corrected']}")
        decisions = self.decisions[f"j{job.plan}s{step}"]
        if s["outcome"] == SUCCESS and not self.syndrome_zero(self.job_profiles[id(job)], decisions):
            self.error(f"job {job.plan}: SUCCESS, but the model's decision has a nonzero syndrome")
        if s["outcome"] == SUCCESS and not res["success"]:
            self.error(f"job {job.plan}: SUCCESS where the model's decode fails")
        want = payload_beats(decisions[:beats * 32])
        if len(packet.payload) != beats:
            self.error(f"job {job.plan}: {len(packet.payload)} payload beats, expected {beats}")
            return
        bad = [n for n in range(beats) if packet.payload[n] != want[n]]
        if bad:
            self.error(f"job {job.plan} (tag {job.tag}) step {step}: {len(bad)} payload beats differ, "
                       f"first beat {bad[0]}: 0x{packet.payload[bad[0]]:032x}, expected 0x{want[bad[0]]:032x}")

    def syndrome_zero(self, profile, decisions):
        dec = np.asarray(decisions).reshape(-1, Z)
        for row in profile.rows:
            acc = np.zeros(Z, dtype=np.uint8)
            checks = np.arange(Z)
            for e in row:
                acc ^= gf.MUL[e.coef, dec[e.col, (checks + e.shift) % Z]]
            if acc.any():
                return False
        return True

    def check_order(self):
        """Requests leave oldest first. A request is queued in the first cycle in which
        it can be sent: after its decode, after the response to its tag's previous
        request, and after a cancelled request of its tag has left the queue. A request
        whose job ends while it is queued is cancelled."""
        entries = []
        cancelled = set()
        for job in sorted(self.jobs, key=lambda j: j.created):
            for step, queued in sorted(job.queued.items()):
                req = job.requests.get(step)
                left = req.cycle if req else NEVER
                earlier = [r for r in self.requests if r.tag == job.tag and r is not req
                           and r.cycle < left and self.era_of(r.cycle) == job.era]
                sendable = queued
                if earlier:
                    last = max(earlier, key=lambda r: r.cycle)
                    closing = self.closed.get(id(last))
                    if closing is None:
                        sendable = (NEVER, NEVER)
                    elif closing["cycle"] >= queued[0]:
                        sendable = tmax(queued, (closing["cycle"], closing["cycle"] + 1))
                # A cancelled request of the tag may still hold its place in the queue,
                # so the queuing cycle of a later one is only bounded by its departure
                if (job.tag, job.era) in cancelled:
                    sendable = (sendable[0], max(sendable[1], left))
                if req is None:
                    cancelled.add((job.tag, job.era))
                ended = min(job.end_window[0], job.packet.accepted if job.packet else NEVER)
                entries.append(dict(job=job, step=step, left=left, sendable=sendable, ended=ended))
        for later in entries:
            if later["left"] == NEVER or later["sendable"][0] == NEVER:
                continue
            if later["left"] < later["sendable"][0]:
                self.error(f"read request for tag {later['job'].tag} step {later['step']} left at cycle "
                           f"{later['left']}, before it was queued (cycle {later['sendable'][0]})")
            for other in entries:
                if other is later or other["job"].era != later["job"].era:
                    continue
                if other["sendable"][1] >= later["sendable"][0] or other["left"] <= later["left"]:
                    continue
                if other["left"] == NEVER and other["ended"] <= later["left"]:
                    continue
                self.error(f"read request for tag {later['job'].tag} step {later['step']} left at cycle "
                           f"{later['left']} (sendable from {later['sendable'][0]}), ahead of tag "
                           f"{other['job'].tag} step {other['step']}, sendable from {other['sendable'][1]}"
                           + (f" and sent at {other['left']}" if other["left"] < NEVER else
                              " and never sent"))

    def check_readback(self):
        """Counters, IRQ_STATUS and STATUS against the model wherever the trace reads them."""
        reg = self.reg
        names = {reg[f"REG_CNT_{n.upper()}"]: n for n in COUNTERS}
        for read in self.reads:
            if not self.check_read_response(read):
                continue
            era = self.era_of(read["ar"])
            since = self.resets[era - 1] if era else -NEVER
            name = names.get(read["addr"])
            if name is not None:
                lo, hi = self.counters[name].bounds(since, read["ar"])
                self.counter_reads += 1
                if not lo <= read["data"] <= hi:
                    self.error(f"CNT_{name.upper()} reads {read['data']} at cycle {read['r']}, the model "
                               f"gives {lo}" + (f" to {hi}" if hi != lo else ""))
                elif lo != hi:
                    self.inexact_counts += 1
                continue
            if read["addr"] == reg["REG_STATUS"]:
                self.check_status(read, since)
            if read["addr"] == reg["REG_IRQ_STATUS"]:
                # A W1C write clears the events before its execution cycle
                cleared = [max(w["aw"], w["w"]) + 1 for w in self.writes
                           if w["addr"] == reg["REG_IRQ_STATUS"] and w["data"] & reg["IRQ_PACKET"]
                           and since <= max(w["aw"], w["w"]) < read["ar"]]
                start = max(cleared + [since])
                want = any(start <= p.accepted <= read["ar"] for p in self.packets)
                if bool(read["data"] & reg["IRQ_PACKET"]) != want:
                    self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: PACKET "
                               f"should be {int(want)}")
                lo, hi = self.counters["proto_err"].bounds(since, read["ar"])
                got = bool(read["data"] & reg["IRQ_PROTO_ERR"])
                if (lo and not got) or (got and not hi):
                    self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: PROTO_ERR wrong")
                self.check_commit_bits(read)
            for slot in range(4):
                if read["addr"] == reg["REG_PROF_TIMING"](slot):
                    self.check_timing_read(slot, read)
        self.check_register_values()

    def register_word(self, name, accepted):
        """The word of a read-write register for a read accepted in that cycle: that of
        the last write accepted in an earlier cycle of the same era and answered OKAY,
        else the setup's word, or the reset value after a reset."""
        era = self.era_of(accepted)
        word = reset_word(name) if era else self.cfg.get("registers", {}).get(name)
        latest = -NEVER
        for w in self.writes:
            when = max(w["aw"], w["w"])
            if (w["addr"] & ~3 == self.reg[f"REG_{name}"] and w["resp"] == OKAY and latest < when < accepted
                    and self.era_of(when) == era):
                word, latest = w["data"] & FIELDS[name], when
        return word

    def check_register_values(self):
        """Every read of a read-write register, of ID and of the write-only registers."""
        reg = self.reg
        names = {reg[f"REG_{name}"]: name for name in FIELDS}
        fixed = {reg["REG_ID"]: reg["ID_VALUE"], reg["REG_ABORT"]: 0}
        fixed.update({reg["REG_PROF_COMMIT"](slot): 0 for slot in range(4)})
        for read in self.reads:
            addr = read["addr"] & ~3
            if (addr not in names and addr not in fixed) or read["resp"] != OKAY:
                continue
            want = fixed[addr] if addr in fixed else self.register_word(names[addr], read["ar"])
            shown = names.get(addr) or ("ID" if addr == reg["REG_ID"] else f"write-only 0x{addr:04x}")
            if want is None:
                self.error(f"{shown} read at cycle {read['r']}, but the case gives no setup word for it")
                continue
            self.register_reads += 1
            if read["data"] != want:
                self.error(f"{shown} reads 0x{read['data']:08x} at cycle {read['r']} (accepted at "
                           f"{read['ar']}), expected 0x{want:08x}")

    def check_status(self, read, since):
        """Live jobs count up in the creation cycle and down with the handshake of the
        status beat, and a read sees the events of its acceptance cycle. Busy shows the
        cycle after the acceptance, set from a decode start to its end decision."""
        reg = self.reg
        at = read["ar"]
        live = sum(1 for job in self.jobs if since <= job.created <= at and job.end > at)
        busy = any(start <= at + 1 <= end for job in self.jobs if job.created >= since
                   for _, start, end, _ in job.decode_steps if end is not None)
        got_live = (read["data"] & reg["STATUS_LIVE_MASK"]) >> reg["STATUS_LIVE_SHIFT"]
        got_busy = bool(read["data"] & reg["STATUS_BUSY_MASK"])
        if got_live != live or got_busy != busy:
            self.error(f"STATUS reads 0x{read['data']:08x} at cycle {read['r']} ({got_live} live, busy "
                       f"{int(got_busy)}), the model gives {live} live, busy {int(busy)}")

    def check_read_response(self, read):
        """A read of an unmapped address returns 0 with DECERR, every other read OKAY.
        Returns whether the read holds a register value to check."""
        known = mapped(self.reg, read["addr"])
        if read["resp"] != (OKAY if known else DECERR) or (not known and read["data"]):
            self.error(f"read of 0x{read['addr']:04x} at cycle {read['r']} got 0x{read['data']:08x} with "
                       f"response {read['resp']}, expected " + ("OKAY" if known else "0 with DECERR"))
        return known and read["resp"] == OKAY

    def commit_bit_at(self, bit, cycle):
        """COMMIT_DONE or COMMIT_ERR for a read accepted in cycle, or None when a commit
        that sets it may end on either side of the read or of a W1C clear. A clear
        executed in cycle x clears the ends before x, and the read sees the ends up to
        its acceptance. A commit of a table the trace does not show whole may set
        either bit."""
        reg = self.reg
        era = self.era_of(cycle)
        since = self.resets[era - 1] if era else -NEVER
        start = max([executed(w) for w in self.writes if w["addr"] == reg["REG_IRQ_STATUS"]
                     and w["data"] & bit and since <= executed(w) <= cycle] + [since])
        state = False
        for c in self.book.commits:
            if c.era != era or c.executed > cycle or c.first > cycle or c.last < start:
                continue
            if c.code is not None and (c.code == 0) != (bit == reg["IRQ_COMMIT_DONE"]):
                continue
            if c.code is not None and c.done and start <= c.first and c.last <= cycle:
                return True
            state = None
        return state

    def check_commit_bits(self, read):
        reg = self.reg
        for name in ("COMMIT_DONE", "COMMIT_ERR"):
            want = self.commit_bit_at(reg[f"IRQ_{name}"], read["ar"])
            if want is not None and bool(read["data"] & reg[f"IRQ_{name}"]) != want:
                self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: {name} "
                           f"should be {int(want)}")

    def check_profile_status(self):
        """A table write clears the valid bit of its profile until the next commit.
        Slots that no job names must read no live jobs."""
        reg = self.reg
        table = {}
        for slot in range(4):
            addrs = {reg["REG_PROF_ROWS"](slot)}
            addrs |= {reg["REG_PROF_DEG"](slot, r) for r in range(8)}
            addrs |= {reg["REG_PROF_ENTRY"](slot, r, e) for r in range(8) for e in range(18)}
            table[slot] = addrs
        used = {job.slot for job in self.jobs}
        events = [(executed(w), 0, w) for w in self.writes if w["resp"] == 0]
        events += [(r["ar"], 1, r) for r in self.reads]
        state = {}
        for _, kind, item in sorted(events, key=lambda e: (e[0], e[1])):
            for slot in range(4):
                if kind == 0 and item["addr"] in table[slot]:
                    state[slot] = "written"
                elif kind == 0 and item["addr"] == reg["REG_PROF_COMMIT"](slot):
                    state[slot] = "committing"
                elif kind == 1 and item["addr"] == reg["REG_PROF_STATUS"](slot):
                    valid = item["data"] & reg["PROF_STATUS_VALID"]
                    live = (item["data"] & reg["PROF_STATUS_LIVE_MASK"]) >> reg["PROF_STATUS_LIVE_SHIFT"]
                    if state.get(slot) == "written" and valid:
                        self.error(f"PROF_STATUS({slot}) reads valid at cycle {item['r']} after a table write")
                    if slot not in used and live:
                        self.error(f"PROF_STATUS({slot}) reads {live} live jobs at cycle {item['r']}, "
                                   f"no job names the slot")

    # Profile slots written during traffic

    def profile_slots(self):
        """The profile every job finds in its slot at creation, None for BAD_PROFILE,
        from the setup's commits and the profile writes and commits of the trace."""
        setup = {int(slot): self.profiles[slot] for slot in self.cfg["slots"]}
        self.book = ProfileSlots(self.reg, setup, self.resets, self.writes, self.reads, self.jobs)
        self.errors += self.book.errors
        self.job_profiles, self.job_states = {}, {}
        self.slot_timing = {}
        for job in self.jobs:
            state, profile, _ = self.book.state_at(job.slot, job.created)
            if state == "either":
                # Created while the commit may be ending: the packet picks the side
                bad = job.packet is not None and job.packet.status["outcome"] == BAD_PROFILE
                self.notes.append(f"job {job.plan} (tag {job.tag}) created at cycle {job.created} while "
                                  f"the commit of slot {job.slot} may be ending, taken as "
                                  f"{'invalid' if bad else 'valid'}")
                state = "invalid" if bad else "valid"
            self.job_states[id(job)] = state
            self.job_profiles[id(job)] = profile if state == "valid" else None
            if state == "valid":
                self.check_job_profile(job, profile)

    def check_job_profile(self, job, profile):
        """The case decodes every job with one profile, which must be the one its slot
        holds when the job is created."""
        plan = self.cfg["jobs"][job.plan]
        name = plan.get("profile", self.cfg["slots"].get(str(job.slot)))
        if profile is None:
            self.error(f"job {job.plan} (tag {job.tag}) created at cycle {job.created} in slot {job.slot}, "
                       f"which holds a profile the trace does not show")
        elif name is None:
            self.error(f"job {job.plan} (tag {job.tag}) created at cycle {job.created} finds slot {job.slot} "
                       f"valid, but the case decodes it with no profile")
        elif profile.to_json() != load_profile(name).to_json():
            self.error(f"job {job.plan} (tag {job.tag}) created at cycle {job.created} finds another profile "
                       f"in slot {job.slot} than {name}, which the case decodes it with")

    def job_timing(self, job):
        profile = self.job_profiles[id(job)]
        if id(profile) not in self.slot_timing:
            self.slot_timing[id(profile)] = schedule.profile_timing(profile)
        return self.slot_timing[id(profile)]

    def check_timing_read(self, slot, read):
        """PROF_TIMING shows the last commit done, or the one before while a commit may
        be ending."""
        shown = self.book.timing_profiles(slot, read["ar"])
        if not shown and slot in self.timing:
            shown = [self.profiles[str(slot)]]
        words = {t.t_iter | t.t_fixed << 16 for t in map(schedule.profile_timing, shown)}
        if read["data"] not in words:
            want = " or ".join(f"0x{w:08x}" for w in sorted(words)) or "a committed profile"
            self.error(f"PROF_TIMING({slot}) reads 0x{read['data']:08x} at cycle {read['r']}, expected {want}")

    def check_profile_reads(self):
        """Valid, busy and live jobs of every PROF_STATUS read. A read accepted in A sees
        the writes executed by A, the jobs created by A and the status handshakes up to A."""
        reg = self.reg
        for read in self.reads:
            found = profile_register(reg, read["addr"])
            if not found or read["addr"] != reg["REG_PROF_STATUS"](found[0]):
                continue
            slot, at = found[0], read["ar"]
            era = self.era_of(at)
            state, _, _ = self.book.state_at(slot, at)
            valid = bool(read["data"] & reg["PROF_STATUS_VALID"])
            busy = bool(read["data"] & reg["PROF_STATUS_BUSY"])
            live = (read["data"] & reg["PROF_STATUS_LIVE_MASK"]) >> reg["PROF_STATUS_LIVE_SHIFT"]
            want_live = sum(1 for job in self.jobs if job.slot == slot and job.era == era
                            and job.created <= at < job.end)
            want_busy = self.book.committing_at_read(slot, at)
            code = (read["data"] & reg["PROF_STATUS_ERR_MASK"]) >> reg["PROF_STATUS_ERR_SHIFT"]
            want_code = self.book.error_code_at(slot, at)
            if want_code is not None and code != want_code:
                self.error(f"PROF_STATUS({slot}) reads 0x{read['data']:08x} at cycle {read['r']}: error "
                           f"should be {want_code}")
            if state != "either" and valid != (state == "valid"):
                self.error(f"PROF_STATUS({slot}) reads 0x{read['data']:08x} at cycle {read['r']}: valid "
                           f"should be {int(state == 'valid')}")
            if want_busy is not None and busy != want_busy:
                self.error(f"PROF_STATUS({slot}) reads 0x{read['data']:08x} at cycle {read['r']}: committing "
                           f"should be {int(want_busy)}")
            if live != want_live:
                self.error(f"PROF_STATUS({slot}) reads {live} live jobs at cycle {read['r']}, the model "
                           f"gives {want_live}")

    def check_access_timing(self):
        """BVALID rises in the cycle after a write executes, and RVALID in the cycle after
        a read executes, or two cycles after for PROF_ENTRY. A PROF_ENTRY read waits only
        while a commit may walk the table, and never longer than one walk."""
        for w in self.writes:
            if "bv" not in w:
                continue
            self.checked_accesses += 1
            if w["bv"] != w["x"] + 1:
                self.error(f"write to 0x{w['addr']:04x} accepted at cycle {max(w['aw'], w['w'])} raises "
                           f"BVALID at {w['bv']}, expected {w['x'] + 1}")
        for read in self.reads:
            if "rv" not in read:
                continue
            self.checked_accesses += 1
            found = profile_register(self.reg, read["addr"])
            if not found or found[1] != "entry":
                if read["rv"] != read["x"] + 1:
                    self.error(f"read of 0x{read['addr']:04x} accepted at cycle {read['ar']} raises RVALID "
                               f"at {read['rv']}, expected {read['x'] + 1}")
                continue
            first = read["ar"] + 1
            era = self.era_of(read["ar"])
            walking = any(c.era == era and c.executed < read["x"] and c.last >= first
                          for c in self.book.commits)
            latest = first + ENTRY_READ_LATENCY + (WALK_CYCLES if walking else 0)
            if not first + ENTRY_READ_LATENCY <= read["rv"] <= latest:
                self.error(f"PROF_ENTRY read accepted at cycle {read['ar']} raises RVALID at {read['rv']}, "
                           f"expected {first + ENTRY_READ_LATENCY}"
                           + (f" to {latest} behind a commit" if walking else ""))

    def profile_events(self):
        """Counts of the profile events that a case can aim at."""
        counts = dict(bad_before_commit=0, decode_after_commit=0, refused_live=0, refused_by_bad_profile=0,
                      accepted_after_status=0, refused_committing=0, profile_change=0)
        for job in self.jobs:
            state = self.job_states.get(id(job))
            history = self.book.history[job.slot]
            later = [h for h in history if h[0] == "on" and h[4] is not None and h[4].era == job.era]
            if state == "invalid" and any(h[1] > job.created for h in later):
                counts["bad_before_commit"] += 1
            _, _, record = self.book.state_at(job.slot, job.created)
            if state == "valid" and record is not None:
                counts["decode_after_commit"] += 1
        refused = set()
        for v in self.book.verdicts:
            if v["allowed"] == {2} and v["write"]["resp"] == 2:
                if "live" in v["reasons"]:
                    counts["refused_live"] += 1
                    refused.add(v["slot"])
                    if all(self.job_states.get(id(job)) == "invalid" for job in v["holders"]):
                        counts["refused_by_bad_profile"] += 1
                if "committing" in v["reasons"] or "other" in v["reasons"]:
                    counts["refused_committing"] += 1
            elif v["allowed"] == {0} and v["write"]["resp"] == 0 and v["kind"] != "ro":
                if v["slot"] in refused:
                    counts["accepted_after_status"] += 1
                    refused.discard(v["slot"])
        for slot in range(4):
            decoded = sorted((job.created, job) for job in self.jobs if job.slot == slot
                             and self.job_profiles.get(id(job)) is not None)
            for (_, a), (_, b) in zip(decoded, decoded[1:]):
                if self.job_profiles[id(a)].to_json() != self.job_profiles[id(b)].to_json():
                    counts["profile_change"] += 1
        return counts

    def check_aims(self):
        """A case that aims at profile events names the least count of each."""
        self.profile_counts = self.profile_events()
        for name, least in self.cfg.get("aims", {}).items():
            if name not in self.profile_counts:
                self.error(f"the case aims at {name}, which the model does not count")
            elif self.profile_counts[name] < least:
                self.error(f"the case aims at {least} of {name}, the trace has {self.profile_counts[name]}")

    def check_status_only(self):
        """A status-only packet is presented only while no decode packet is pending."""
        for packet in self.packets:
            if packet.payload or packet.presented is None:
                continue
            for since, presented, job in self.pending:
                if since < packet.presented < presented:
                    self.error(f"status-only packet for tag {packet.status['tag']} presented at cycle "
                               f"{packet.presented} while the decode packet of job {job.plan} was pending "
                               f"(end decision by {since}, presented at {presented})")

    def check_status_order(self):
        """Status-only packets leave in the order in which their jobs ended, and jobs that
        end in one cycle lowest tag first."""
        previous = {}
        for packet in sorted(self.packets, key=lambda p: p.accepted):
            job = packet.job
            if packet.payload or job is None or job.end_window[0] >= NEVER:
                continue
            key = (job.end_window[0], job.tag)
            if packet.presented is not None and packet.presented <= key[0]:
                self.error(f"status-only packet of tag {job.tag} presented at cycle {packet.presented}, "
                           f"before its job ends at {key[0]}")
            last = previous.get(job.era)
            if last is not None and key < last[0]:
                self.error(f"status-only packet of tag {job.tag} (job ended at {key[0]}) left after the one "
                           f"of tag {last[1]} (job ended at {last[0][0]})")
            previous[job.era] = (key, job.tag)

    def era_end(self, era):
        return self.resets[era] if era < len(self.resets) else NEVER

    def check_status_timing(self):
        """Every status-only beat is presented in the cycle after the load cycle that
        the rules of the Interface document give from its job's end, the beats ahead of
        it, the output register and the end decisions of the decode packets."""
        for packet in self.packets:
            job = packet.job
            if packet.payload or packet.presented is None or job is None:
                continue
            load = self.status_loads.get(id(job))
            if load is None or load >= self.era_end(job.era):
                continue
            self.checked_beats += 1
            if packet.presented != load + 1:
                self.error(f"status-only beat of tag {job.tag} ({outcome_name(packet.status['outcome'])}, "
                           f"job ended at {job.end_window[0]}) presented at cycle {packet.presented}, "
                           f"the rule gives {load + 1}")

    def check_status_bound(self):
        """A status-only beat waits behind at most one decode packet: at most one
        decode packet has its status beat accepted from the cycle in which the beat is
        queued, E + 4, up to the cycle before its own handshake."""
        handshakes = sorted(job.packet.accepted for _, _, job in self.pending)
        seen = set()
        for packet in self.packets:
            job = packet.job
            if packet.payload or job is None or job.end_window[0] >= NEVER:
                continue
            queued = job.end_window[0] + STATUS_LOAD
            behind = bisect.bisect_left(handshakes, packet.accepted) - bisect.bisect_left(handshakes, queued)
            self.checked_bounds += 1
            seen.add((job.tag, outcome_name(packet.status["outcome"])))
            if behind > 1:
                self.error(f"status-only beat of tag {job.tag} ({outcome_name(packet.status['outcome'])}, "
                           f"job ended at {job.end_window[0]}) accepted at cycle {packet.accepted} behind "
                           f"{behind} decode packets, at most one is allowed")
        for tag, name in self.cfg.get("status_only_tags", []):
            if (tag, name) not in seen:
                self.error(f"no status-only packet of tag {tag} with outcome {name}, which the case "
                           f"needs for the bound")

    def check_decisions(self):
        """The first payload beat of a decode packet is loaded in the first cycle from
        Y + 1 in which the output register is free, and presented in the next one."""
        spans = [(p.presented, p.accepted, p) for p in self.packets if p.presented is not None]
        for y, presented, job in self.pending:
            if y >= self.era_end(job.era):
                continue
            busy = busy_spans((lo, hi) for lo, hi, p in spans if p is not job.packet)
            want = next_free(busy, y + 1) + 1
            self.checked_decisions += 1
            if presented != want:
                self.error(f"decode packet of tag {job.tag} presented at cycle {presented}, the end "
                           f"decision in {y} gives {want}")

    def check_request_timing(self):
        """Every request queued by a failed decode is presented, or dropped at the head
        of the queue, in the cycle that the queue rule of the Interface document gives
        from its queuing cycle, the requests ahead of it and the request port."""
        entries = []
        for job in self.jobs:
            for step, decided in job.queued.items():
                ended = job.end_window[0]
                entries.append(dict(job=job, step=step, tag=job.tag, era=job.era, decided=decided[0],
                                    ended=ended, req=job.requests.get(step)))
        entries.sort(key=lambda e: (e["era"], e["decided"], e["tag"]))
        sent = {}
        for req in self.requests:
            sent.setdefault((self.era_of(req.cycle), req.tag), []).append(req)
        busy = busy_spans((r.presented, r.cycle) for r in self.requests)
        cancelled = {}
        for _ in range(REPLAYS):
            for entry in entries:
                entry["queued"] = self.queue_cycle(entry, entries, sent, cancelled)
            for era in sorted({e["era"] for e in entries}):
                queue_departures([e for e in entries if e["era"] == era], busy, self.era_end(era))
            left = {id(e): e["left"] for e in entries if e.get("dropped")}
            if left == cancelled:
                break
            cancelled = left
        else:
            self.error(f"request queue still moves after {REPLAYS} passes")

        matched = set()
        for entry in entries:
            req = entry["req"]
            if req is not None:
                matched.add(id(req))
            if entry["queued"] >= NEVER and req is not None:
                self.error(f"read request for tag {entry['tag']} step {entry['step']} (decode failed at "
                           f"{entry['decided']}) presented at cycle {req.presented}, which the rule never queues "
                           f"(its job ended at {entry['ended']})")
                continue
            if entry.get("left") is None:
                continue
            where = f"read request for tag {entry['tag']} step {entry['step']} (decode failed at {entry['decided']}"
            where += f", queued at {entry['queued']})" if entry["queued"] != entry["decided"] else ")"
            if entry["dropped"]:
                self.checked_drops += 1
                if req is not None:
                    self.error(f"{where} presented at cycle {req.presented}, the rule drops it at the head "
                               f"in {entry['left']} because its job ended at {entry['ended']}")
                continue
            self.checked_requests += 1
            if req is None:
                self.error(f"{where} never presented, the rule presents it at cycle {entry['presented']}")
            elif req.presented != entry["presented"]:
                self.error(f"{where} presented at cycle {req.presented}, the rule gives {entry['presented']}")
        for req in self.requests:
            if id(req) not in matched and req.job is not None:
                self.error(f"read request for tag {req.tag} step {req.step} presented at cycle {req.presented} "
                           f"was never queued by the model")

    def queue_cycle(self, entry, entries, sent, cancelled):
        """Q: the failed decode's end decision, the response that closes the tag's
        previous request and the departure of a cancelled request of the tag, whichever
        is latest, or NEVER when the job ends in Q or before."""
        queued = entry["decided"]
        earlier = [r for r in sent.get((entry["era"], entry["tag"]), [])
                   if r is not entry["req"] and r.presented <= entry["decided"]]
        if earlier:
            closing = self.closed.get(id(max(earlier, key=lambda r: r.presented)))
            queued = max(queued, closing["cycle"]) if closing else NEVER
        ahead = [e for e in entries if e is not entry and e["tag"] == entry["tag"] and e["era"] == entry["era"]
                 and e["decided"] < entry["decided"]]
        if ahead:
            last = max(ahead, key=lambda e: e["decided"])
            if id(last) in cancelled:
                queued = max(queued, cancelled[id(last)])
        return queued if queued < entry["ended"] else NEVER

    def check_limited_runs(self):
        """A case that aims at the load limit of the run must reach it."""
        want = self.cfg.get("expect_limited_runs")
        if want and len(self.limited_runs) < want:
            self.error(f"{len(self.limited_runs)} runs of status-only beats ended at the limit of "
                       f"{RUN_LOADS} loads, the case needs {want}")

    def occupancy(self):
        """Most jobs live at once, and most requests queued and not yet sent."""
        live = [(j.created, 1) for j in self.jobs] + [(j.end, -1) for j in self.jobs if j.end < NEVER]
        live += [(r, -NEVER) for r in self.resets]
        queued = []
        for job in self.jobs:
            for step, when in job.queued.items():
                req = job.requests.get(step)
                queued.append((when[1], 1))
                queued.append((min(req.cycle if req else NEVER, job.end), -1))
        result = []
        for events in (live, queued):
            level = most = 0
            for _, delta in sorted(events):
                level = 0 if delta == -NEVER else level + delta
                most = max(most, level)
            result.append(most)
        self.most_live, self.most_queued = result
        want = self.cfg.get("expect_live")
        if want and self.most_live < want:
            self.error(f"at most {self.most_live} jobs were live at once, the case needs {want}")

    def check_reset_ports(self):
        for end in self.reset_end:
            firsts = {
                "AW": min((w["aw"] for w in self.writes if w["aw"] >= end), default=None),
                "W": min((w["w"] for w in self.writes if w["w"] >= end), default=None),
                "AR": min((r["ar"] for r in self.reads if r["ar"] >= end), default=None),
                "response": min((a["cycle"] for a in self.responses if a["cycle"] >= end), default=None),
            }
            enable = next((w for w in self.writes if w["addr"] == self.reg["REG_CTRL"] and w["aw"] >= end
                           and w["data"] & self.reg["CTRL_ENABLE_MASK"]), None)
            first_beat = min((p.first for p in self.pages if p.first >= end), default=None)
            opened = max(enable["aw"], enable["w"]) if enable else NEVER
            if first_beat is not None and first_beat < opened:
                self.error(f"input beat accepted at cycle {first_beat} after reset, before CTRL.enable "
                           f"was written (cycle {opened})")
            for port, cycle in firsts.items():
                if cycle != end:
                    self.error(f"{port} transfer offered in the first cycle after reset (cycle {end}) "
                               f"was taken at cycle {cycle}")


def held_off(cycle, held):
    """Whether an event falls from an abort mark on a loading read up to its discard,
    given the (mark, discard) pairs. Such a job ends ABORTED at the discard."""
    return any(mark <= cycle <= gone for mark, gone in held)


def busy_spans(spans):
    """Start cycles and end cycles of the spans in which a port presents a transfer
    that has not been accepted yet, for next_free."""
    spans = sorted((lo, hi) for lo, hi in spans if hi > lo)
    return [lo for lo, _ in spans], [hi for _, hi in spans]


def next_free(busy, cycle):
    """First cycle from cycle on in which the port's valid is low or its transfer is
    accepted."""
    starts, ends = busy
    k = bisect.bisect_right(starts, cycle) - 1
    while k >= 0 and k < len(starts) and starts[k] <= cycle < ends[k]:
        cycle = ends[k]
        k = bisect.bisect_right(starts, cycle) - 1
    return cycle


def status_load(end, before, busy, pending):
    """Load cycle of a status-only beat whose job ends at end: E + 4 at the earliest,
    after the load of the beat ahead of it (before, or None), with the output register
    free and no decode packet pending. pending holds (from, to) cycles, both included."""
    load = end + STATUS_LOAD if before is None else max(end + STATUS_LOAD, before + 1)
    while True:
        load = next_free(busy, load)
        held = [to for since, to in pending if since <= load <= to]
        if not held:
            return load
        load = max(held) + 1


def place_output(ends, decisions, busy, limited=None):
    """Load cycles of status-only beats and end decisions of decode packets. ends holds
    the cycles in which the jobs of the beats end, in queue order, and decisions holds
    (natural, handshake) of every decode packet in decision order: the cycle of its end
    decision on a free buffer and the cycle in which its status beat is accepted. A beat
    is queued from E + 4 to its load. From the cycle after a handshake, no decision is
    taken as long as a beat is queued in every cycle and fewer than RUN_LOADS were
    loaded since. Returns (loads, decisions). A list given as limited gets the handshake
    of every run that the load limit ended, with a beat still queued and the next
    decision held by the run."""
    loads, decided, pending = [], [], []
    before = after = None
    k = 0

    def load_next():
        nonlocal before, k
        before = status_load(ends[k], before, busy, pending)
        loads.append(before)
        k += 1
        return before + 1

    for natural, handshake in decisions:
        free = natural
        if after is not None:
            # Beats queued behind the previous packet go first, and so do those that
            # join the queue while they go out
            free = after + 1
            run_loads = 0
            while k < len(ends) and run_loads < RUN_LOADS and ends[k] + STATUS_LOAD <= free:
                free = load_next()
                run_loads += 1
            if (limited is not None and run_loads >= RUN_LOADS and k < len(ends)
                    and ends[k] + STATUS_LOAD <= free and natural <= free):
                limited.append(after)
        y = max(natural, free)
        while k < len(ends) and status_load(ends[k], before, busy, pending) < y:
            load_next()
        decided.append(y)
        pending.append((y, handshake))
        after = handshake
    while k < len(ends):
        load_next()
    return loads, decided


def queue_departures(entries, busy, era_end=NEVER):
    """Departures from the request queue, in queue order: sorted by Q, lower tags
    first within a cycle. Each entry holds queued (Q, or NEVER when it is never
    queued) and ended (the cycle its job ends), and gets head, left, dropped and
    presented. A request is at the head from Q + 2 or the cycle after the one ahead
    of it leaves, is dropped in a cycle at the head after its job's end, and otherwise
    leaves when the port is free and is presented in the next cycle. Entries that
    would leave at or after era_end are gone with the reset."""
    left = -NEVER
    for entry in sorted(entries, key=lambda e: (e["queued"], e["tag"])):
        entry.update(head=None, left=None, dropped=False, presented=None)
        if entry["queued"] >= NEVER:
            continue
        head = max(entry["queued"] + QUEUE_ENTRY, left + 1)
        free = next_free(busy, head)
        drop = max(head, entry["ended"] + 1)
        out = min(free, drop)
        if out + (drop > free) >= era_end:
            continue
        entry.update(head=head, left=out, dropped=drop <= free, presented=None if drop <= free else out + 1)
        left = out


def outcome_name(outcome):
    return OUTCOME_NAMES[outcome] if outcome < len(OUTCOME_NAMES) else str(outcome)


def byte_word(values, mask=0xFF):
    word = 0
    for k, value in enumerate(values):
        word |= (int(value) & mask) << (8 * k)
    return word


def payload_beats(symbols):
    sym = np.asarray(symbols, dtype=np.uint8).reshape(-1, 32)
    packed = (sym[:, 0::2] | (sym[:, 1::2] << 4)).astype(np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in packed]
