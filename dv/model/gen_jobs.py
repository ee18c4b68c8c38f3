#!/usr/bin/env python3
"""Write the directed script of one jobs_*, race_*, flow_kestrel or flow_dipper case for
the top-level testbench."""

import argparse
import hashlib
import json
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import channel, ems, schedule  # noqa: E402
from vy_model.encoder import Encoder, symbol_bits  # noqa: E402
from vy_model.profiles import load as load_profile, validate  # noqa: E402
from vy_model.regmap import REG, written_words  # noqa: E402

# Register map, from the C header so that the scripts follow any change to it
REG_CNT = {name: REG[f"REG_CNT_{name.upper()}"]
           for name in ("page_drop", "rsp_drop", "rsp_late", "decode", "proto_err", "timeout")}
RESET_CHECKED = ("CTRL", "STATUS", "IRQ_STATUS", "IRQ_ENABLE", "GAMMA", "ITER_MAX",
                 "READ_TIMEOUT", "WAIT_LIMIT", "OFS_STEP1", "OFS_STEP2_LO", "OFS_STEP2_HI",
                 "LLR_STEP0", "LLR_STEP1", "LLR_STEP2_LO", "LLR_STEP2_HI")
RESET_VALUES = {REG[f"REG_{name}"]: REG.get(f"{name}_RESET", 0) for name in RESET_CHECKED}

PROF_VALID = REG["PROF_STATUS_VALID"]
PROF_BUSY = REG["PROF_STATUS_BUSY"]
PROF_STATE = PROF_VALID | PROF_BUSY | REG["PROF_STATUS_ERR_MASK"]
PROF_STATE_LIVE = PROF_STATE | REG["PROF_STATUS_LIVE_MASK"]
PROF_FLAGS_LIVE = PROF_VALID | PROF_BUSY | REG["PROF_STATUS_LIVE_MASK"]
IRQ_COMMIT = REG["IRQ_COMMIT_DONE"] | REG["IRQ_COMMIT_ERR"]
ENTRY_MASK = (REG["PROF_ENTRY_COL_MASK"] | REG["PROF_ENTRY_SHIFT_MASK"]
              | REG["PROF_ENTRY_COEF_MASK"])


def field(name, value):
    """Value placed in the named register field."""
    return (value << REG[f"{name}_SHIFT"]) & REG[f"{name}_MASK"]


def ctrl(epoch, enable=0):
    return field("CTRL_EPOCH", epoch) | field("CTRL_ENABLE", enable)


def entry_field(word, name):
    return (word & REG[f"PROF_ENTRY_{name}_MASK"]) >> REG[f"PROF_ENTRY_{name}_SHIFT"]


def with_entry_field(word, name, value):
    return (word & ~REG[f"PROF_ENTRY_{name}_MASK"]) | field(f"PROF_ENTRY_{name}", value)


# Port names that CYCLE and AT take in place of a label
PORTS = ("aw", "w", "b", "ar", "r", "rsp", "tready", "status")

SUCCESS, FAIL, ABORTED, TIMEOUT, READ_ERROR, INPUT_ERROR, BAD_PROFILE = range(7)
BEATS = 72

# Channel quality of the codewords: good ones converge in an iteration or two, bad ones
# never converge within the limits used here
GOOD_SNR = 15.0
BAD_SNR = 8.0
TABLE_SNR = 12.6


def seed_of(word):
    return int.from_bytes(hashlib.sha256(word.encode()).digest()[:8], "little")


def pack(values, name):
    """Byte-lane fields of an offset (OFS) or LLR table (LLR) register."""
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) << REG[f"{name}_SHIFT"](k)) & REG[f"{name}_MASK"](k)
    return word


def header(tag, step, strobe=0, profile=0, last_step=0, epoch=0):
    return tag | step << 5 | strobe << 7 | profile << 10 | last_step << 12 | epoch << 14


def header_fields(hdr):
    return dict(tag=hdr & 0x1F, step=(hdr >> 5) & 3, profile=(hdr >> 10) & 3,
                last_step=(hdr >> 12) & 3)


def payload_beats(symbols):
    sym = np.asarray(symbols, dtype=np.uint8).reshape(-1, 32)
    packed = (sym[:, 0::2] | (sym[:, 1::2] << 4)).astype(np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


@dataclass
class Word:
    index: int
    snr_db: float
    payload: np.ndarray
    voltage: np.ndarray


class Script:
    def __init__(self, name, seed_word):
        self.name = name
        self.seed = seed_of(seed_word)
        self.profile = load_profile("default")
        self.timing = schedule.profile_timing(self.profile)
        self.encoder = Encoder(self.profile)
        self.offsets = channel.DEFAULT_OFFSETS
        ch = channel.TlcChannel(TABLE_SNR)
        self.tables = {s: ch.llr_table(self.offsets[s], 4.0) for s in (0, 1, 2)}
        self.iter_max = [10, 10, 10]
        self.gamma = (8, 8)
        self.epoch = 0
        self.lines = []
        self.setup = None
        self.beats = []
        self.page_index = {}
        self.packets = []
        self.timeline = []
        self.counters = dict.fromkeys(REG_CNT, 0)
        self.words = 0
        self.labels = set()
        self.profiles_timed = {0}
        self.plan = []
        self.page_jobs = {}
        self.configured = None
        self.write_aims = []
        self.mark_aims = []
        self.event_aims = []
        self.same_end = []

    # Codewords

    def word(self, snr_db):
        self.words += 1
        rng = np.random.default_rng([self.seed, 7, self.words])
        payload = self.encoder.random_payload(rng, 1)[0]
        code = self.encoder.encode(payload[None])[0]
        voltage = channel.TlcChannel(snr_db).write(rng, symbol_bits(code))
        return Word(self.words, snr_db, payload, voltage)

    def strobes(self, word, step):
        pages, regions = channel.TlcChannel(word.snr_db).read(word.voltage, self.offsets[step])
        return pages, regions

    def decode(self, word, step, limit=None, gamma=None, table=None):
        _, regions = self.strobes(word, step)
        limit = self.iter_max[step] if limit is None else limit
        gamma = self.gamma if gamma is None else gamma
        table = self.tables[step] if table is None else table
        values = ems.table_values(regions, table)[None]
        res = ems.decode(self.profile, values, gamma[0], gamma[1], limit, workers=1)
        return dict(success=bool(res.success[0]), iterations=int(res.iterations[0]),
                    corrected=int(res.corrected[0]), decisions=res.decisions[0])

    def good(self, most_iterations=2):
        """A codeword that decodes at step 0 within the current limit."""
        while True:
            w = self.word(GOOD_SNR)
            r = self.decode(w, 0)
            if r["success"] and r["iterations"] <= most_iterations:
                return w, r

    def bad(self, iterations):
        """A codeword that is still wrong after the given number of step-0 iterations."""
        while True:
            w = self.word(BAD_SNR)
            if not self.decode(w, 0, iterations)["success"]:
                return w

    def bad_twice(self):
        """A codeword that fails one step-0 iteration and the step-1 decode."""
        while True:
            w = self.bad(1)
            if not self.decode(w, 1)["success"]:
                return w

    # Script lines

    def add(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def background(self, *fields):
        self.add("&", *fields)

    def write(self, addr, data, resp=None, lead=()):
        self.add(*lead, "W", f"{addr:04x}", f"{data:08x}", *([resp] if resp else []))

    def read(self, addr, data, mask=0xFFFFFFFF, resp=None, lead=()):
        self.add(*lead, "R", f"{addr:04x}", f"{data:08x}", f"{mask:08x}",
                 *([resp] if resp else []))

    def poll(self, addr, data, mask):
        self.add("P", f"{addr:04x}", f"{data:08x}", f"{mask:08x}")

    def label(self, name):
        if name in self.labels:
            raise ValueError(f"{self.name}: label {name} used twice")
        if name in PORTS:
            raise ValueError(f"{self.name}: label {name} names a port")
        self.labels.add(name)
        return name

    def page(self, bits):
        beats = channel.page_bits(bits)
        key = tuple(beats)
        if key not in self.page_index:
            self.page_index[key] = len(self.page_index)
            self.beats += beats
        return self.page_index[key]

    def send_read(self, name, word, tag, step, profile=0, last_step=0, epoch=None,
                  strobes=None, lead=(), live_tag=False):
        """Pages of one read, the label names the last page. Leading fields such as
        ("&",) run the pages in the background. A step-0 read with live_tag meets a
        live job on its tag, so it starts no job of the plan."""
        epoch = self.epoch if epoch is None else epoch
        pages, _ = self.strobes(word, step)
        order = range(len(pages)) if strobes is None else strobes
        labels = []
        for n, k in enumerate(order):
            label = name if n == len(order) - 1 else f"{name}.{k}"
            labels.append(label)
            self.add(*lead, "PAGE", self.label(label),
                     f"{header(tag, step, k, profile, last_step, epoch):05x}",
                     self.page(pages[k]), BEATS)
        if not live_tag:
            self.plan_read(labels, word, tag, step, profile, last_step)
        return name

    def raw_page(self, name, word, hdr, beats=BEATS, change=None, last=True, lead=()):
        pages, _ = self.strobes(word, 0)
        fields = [*lead, "PAGE", self.label(name), f"{hdr:05x}", self.page(pages[0]), beats]
        if change:
            fields += [change[0], f"{change[1]:05x}"]
        if not last:
            fields.append("nolast")
        self.add(*fields)
        fields = header_fields(hdr)
        if fields["step"] == 0:
            self.plan_read([name], word, fields["tag"], 0, fields["profile"], fields["last_step"])

    def response(self, tag, error=0, epoch=None, name=None):
        epoch = self.epoch if epoch is None else epoch
        name = name or f"rsp{len(self.lines)}"
        self.add("RSP", self.label(name), tag, error, epoch)

    def request(self, tag, step, name=None, limit=None):
        name = name or f"req{len(self.lines)}"
        self.add("REQ", self.label(name), tag, step, *([limit] if limit else []))
        return name

    def packets_seen(self, limit=None):
        self.add("PKTS", len(self.packets), *([limit] if limit else []))

    # Expected results

    def expect(self, tag, outcome, step=0, profile=0, result=None):
        if result is None:
            self.packets.append(dict(tag=tag, outcome=outcome, step=step, iterations=0,
                                     corrected=0, profile=profile, beats=[]))
        else:
            k = self.profile.payload_symbols
            self.packets.append(dict(tag=tag, outcome=outcome, step=step,
                                     iterations=result["iterations"],
                                     corrected=result["corrected"], profile=profile,
                                     beats=payload_beats(result["decisions"][:k])))
        return len(self.packets) - 1

    def expect_decode(self, tag, result, step=0, profile=0):
        outcome = SUCCESS if result["success"] else FAIL
        return self.expect(tag, outcome, step, profile, result)

    def decoded(self, read, iterations, packet=-1, profile=0, taken=None):
        """A decode of the read. taken gives (label, offset) for a read whose last beat
        waits in the input register and is taken offset cycles after the label."""
        held = f" {taken[0]} {taken[1]}" if taken else ""
        self.timeline.append(f"DEC {read} {profile} {iterations} {packet}{held}")
        self.counters["decode"] += 1

    def dropped(self, read, event, offset):
        """A read aborted before its decode, whose channel page is free again offset
        cycles after the event."""
        self.timeline.append(f"DROP {read} {event} {offset}")

    def timeline_reset(self):
        self.timeline.append("RESET")

    def check_counters(self):
        for name, addr in REG_CNT.items():
            self.read(addr, self.counters[name])

    def live_jobs(self, count):
        self.read(REG["REG_STATUS"], field("STATUS_LIVE", count), REG["STATUS_LIVE_MASK"])

    # Common jobs

    def good_read(self, name, tag, most_iterations=2, profile=0):
        """A step-0 read of a fresh codeword that decodes."""
        w, r = self.good(most_iterations)
        self.send_read(name, w, tag=tag, step=0, profile=profile)
        self.decoded(name, r["iterations"], self.expect_decode(tag, r, profile=profile),
                     profile=profile)

    def failed_step0(self, name, word, tag, iterations=1, last_step=1, limit=None):
        """A step-0 read whose decode fails, and the step-1 request that follows."""
        read = self.send_read(name, word, tag=tag, step=0, last_step=last_step)
        self.decoded(read, iterations)
        self.request(tag, 1, limit=limit)
        return read

    def decoded_step(self, read, word, tag, step):
        """The decode of a read at a later step, which runs to its own end."""
        r = self.decode(word, step)
        self.decoded(read, r["iterations"], self.expect_decode(tag, r, step=step))

    def served_read(self, name, word, tag, step=1, last_step=1):
        """A read at a later step that arrives whole with a good response and decodes."""
        self.send_read(name, word, tag=tag, step=step, last_step=last_step)
        self.response(tag)
        self.decoded_step(name, word, tag=tag, step=step)

    def refused_page(self, name, tag, profile):
        """A step-0 page naming a profile that is not valid."""
        w, _ = self.good(1)
        self.raw_page(name, w, header(tag, 0, profile=profile, epoch=self.epoch))
        self.expect(tag, BAD_PROFILE, step=0, profile=profile)
        self.packets_seen(limit=400)

    # Job-flow plan. Every step-0 page starts a job of the plan, and every later read
    # belongs to the latest job of its tag. Each decode is the model's, with the
    # settings the script has written by then, and the checker confirms that the
    # registers hold them when the decode takes them.

    def plan_read(self, labels, word, tag, step, profile, last_step):
        if step == 0:
            self.plan.append(dict(tag=tag, slot=profile, last_step=last_step, decodes={},
                                  decisions={}))
        jobs = [k for k, job in enumerate(self.plan) if job["tag"] == tag]
        if not jobs:
            return
        job = self.plan[jobs[-1]]
        for label in labels:
            self.page_jobs[label] = jobs[-1]
        if str(step) not in job["decodes"]:
            self.plan_decode(tag, step, self.decode(word, step))

    def plan_decode(self, tag, step, result, limit=None, gamma=None, table=None):
        """The decode of the latest job of the tag at the step, and the settings it was
        decoded with, which default to those the script has written by now."""
        k = max(k for k, job in enumerate(self.plan) if job["tag"] == tag)
        limit = self.iter_max[step] if limit is None else limit
        gamma = self.gamma if gamma is None else gamma
        table = self.tables[step] if table is None else table
        words = {"ITER_MAX": (limit << REG["ITER_MAX_SHIFT"](step)) & REG["ITER_MAX_MASK"](step),
                 "GAMMA": gamma_word(gamma)}
        if step < 2:
            words[f"LLR_STEP{step}"] = pack(table, "LLR")
        else:
            words["LLR_STEP2_LO"] = pack(table[:4], "LLR")
            words["LLR_STEP2_HI"] = pack(table[4:], "LLR")
        self.plan[k]["decodes"][str(step)] = dict(
            success=result["success"], iterations=result["iterations"],
            corrected=result["corrected"], settings=words)
        self.plan[k]["decisions"][step] = result["decisions"]

    def configure(self):
        """Register settings that setup leaves, the starting point of the job-flow
        model."""
        self.configured = dict(
            epoch=self.epoch, iter_max=list(self.iter_max),
            read_timeout=REG.get("READ_TIMEOUT_RESET", 0), wait_limit=REG.get("WAIT_LIMIT_RESET", 0),
            registers=written_words(self.setup),
            slots={str(slot): self.profile.name for slot in sorted(self.profiles_timed)},
            offsets={str(s): [int(v) for v in o] for s, o in self.offsets.items()},
            gamma=list(self.gamma),
            llr={str(s): [int(v) for v in t] for s, t in self.tables.items()})

    def model(self):
        jobs = [dict(tag=j["tag"], slot=j["slot"], last_step=j["last_step"], profile=self.profile.name,
                     decodes=j["decodes"]) for j in self.plan]
        aims = {"write_aims": self.write_aims} if self.write_aims else {}
        if self.mark_aims:
            aims["mark_aims"] = self.mark_aims
        if self.event_aims:
            aims["event_aims"] = self.event_aims
        if self.same_end:
            aims["same_end"] = self.same_end
        return dict(name=self.name, **self.configured, jobs=jobs, page_jobs=self.page_jobs, **aims)

    def decisions(self):
        return {f"j{k}s{step}": decisions for k, job in enumerate(self.plan)
                for step, decisions in job["decisions"].items()}

    # Firmware

    def load_profile(self, slot, rows=None, degrees=None, words=None):
        if rows is None:
            rows, degrees, words = self.profile.register_words()
        self.write(REG["REG_PROF_ROWS"](slot), rows)
        for r in range(len(degrees)):
            self.write(REG["REG_PROF_DEG"](slot, r), degrees[r])
            for e, w in enumerate(words[r]):
                self.write(REG["REG_PROF_ENTRY"](slot, r, e), w)

    def commit_good(self, slot):
        self.write(REG["REG_PROF_COMMIT"](slot), REG["PROF_COMMIT_GO"])
        self.poll(REG["REG_PROF_STATUS"](slot), PROF_VALID, PROF_VALID | PROF_BUSY)
        self.read(REG["REG_PROF_STATUS"](slot), PROF_VALID, PROF_STATE)
        t = self.timing
        self.read(REG["REG_PROF_TIMING"](slot),
                  field("PROF_TIMING_ITER", t.t_iter) | field("PROF_TIMING_FIXED", t.t_fixed))
        self.read(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_DONE"], REG["IRQ_COMMIT_DONE"])
        self.write(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_DONE"])
        self.profiles_timed.add(slot)

    def firmware(self, epoch, iter_max=None):
        """Reload after reset: profile 0, configuration, new epoch, then enable."""
        self.read(REG["REG_ID"], REG["ID_VALUE"])
        self.load_profile(0)
        self.commit_good(0)
        self.write(REG["REG_GAMMA"],
                   field("GAMMA_CH", self.gamma[0]) | field("GAMMA_C2V", self.gamma[1]))
        self.set_iter_max(iter_max or self.iter_max)
        self.write(REG["REG_OFS_STEP1"], pack(self.offsets[1], "OFS"))
        self.write(REG["REG_OFS_STEP2_LO"], pack(self.offsets[2][:4], "OFS"))
        self.write(REG["REG_OFS_STEP2_HI"], pack(self.offsets[2][4:], "OFS"))
        self.write(REG["REG_LLR_STEP0"], pack(self.tables[0], "LLR"))
        self.write(REG["REG_LLR_STEP1"], pack(self.tables[1], "LLR"))
        self.write(REG["REG_LLR_STEP2_LO"], pack(self.tables[2][:4], "LLR"))
        self.write(REG["REG_LLR_STEP2_HI"], pack(self.tables[2][4:], "LLR"))
        self.write(REG["REG_CTRL"], ctrl(epoch))
        self.write(REG["REG_CTRL"], ctrl(epoch, enable=1))
        self.epoch = epoch

    def set_iter_max(self, limits):
        self.iter_max = list(limits)
        word = 0
        for step, limit in enumerate(limits):
            word |= (limit << REG["ITER_MAX_SHIFT"](step)) & REG["ITER_MAX_MASK"](step)
        self.write(REG["REG_ITER_MAX"], word)

    def begin(self, epoch, iter_max=None):
        """The first firmware load goes to setup.txt, the rest of the case to script.txt."""
        self.firmware(epoch, iter_max)
        self.setup, self.lines = self.lines, []
        self.configure()

    # Latency helpers

    def decode_end(self, iterations):
        """Cycles from the port's acceptance of the last beat of an idle read to the end
        decision after the given number of iterations."""
        t = self.timing
        return t.t_in + t.t_conv + t.t_head + iterations * t.t_iter + t.t_tail - 2

    def mid_iteration(self, iterations):
        """Cycles from the port's acceptance of the last beat of an idle read to a point
        inside the given iteration, before the issue of that iteration ends and after
        the end decision of the iteration before it."""
        t = self.timing
        return t.t_in + t.t_conv + t.t_head + iterations * t.t_iter - 120

    # Files

    def files(self):
        timing = [self.timing.line(p) for p in sorted(self.profiles_timed)]
        expect = []
        for p in self.packets:
            expect.append(f"PKT {p['tag']} {p['outcome']} {p['step']} {p['iterations']} "
                          f"{p['corrected']} {p['profile']} {len(p['beats'])}")
            expect += [f"{b:032x}" for b in p["beats"]]
        return {
            "setup.txt": self.setup,
            "script.txt": self.lines,
            "pages.txt": [f"{b:032x}" for b in self.beats],
            "expect.txt": expect,
            "timeline.txt": self.timeline,
            "timing.txt": timing,
            "reads.txt": [],
        }


# Scenarios

def jobs_abort(s):
    s.begin(epoch=5, iter_max=[2, 10, 10])

    # A job waiting for a step-1 read that is never served ends at once
    w = s.bad(2)
    s.failed_step0("a0", w, tag=1, iterations=2)
    s.add("WAIT", 50)
    s.live_jobs(1)
    s.write(REG["REG_ABORT"], 1)
    s.expect(1, ABORTED, step=1)
    s.packets_seen(limit=200)
    s.add("NOREQ")
    s.response(1)
    s.live_jobs(0)
    s.check_counters()

    # A job in decode at step 0 ends at the next iteration end, status only. Its last
    # step is 1, so no read request may follow.
    s.set_iter_max([63, 10, 10])
    abort_in_decode(s, "b", tag=2, last_step=1)

    # An abort after the packet is ignored, and the tag decodes normally again
    s.good_read("c0", tag=3)
    s.packets_seen()
    s.write(REG["REG_ABORT"], 3)
    s.add("WAIT", 100)
    s.good_read("c1", tag=3)
    s.packets_seen()
    s.add("NOREQ")
    s.check_counters()

    # The same abort of a decode at the job's last allowed step
    abort_in_decode(s, "d", tag=4, last_step=0)
    s.good_read("d1", tag=4)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def abort_in_decode(s, name, tag, last_step):
    w = s.bad(5)
    s.timeline_reset()
    s.send_read(f"{name}0", w, tag=tag, step=0, last_step=last_step)
    s.add("AT", f"{name}0", s.mid_iteration(3))
    s.write(REG["REG_ABORT"], tag)
    s.decoded(f"{name}0", 3)
    s.expect(tag, ABORTED, step=0)
    s.packets_seen(limit=2000)
    s.add("NOREQ")


def jobs_abort_all(s):
    s.begin(epoch=6, iter_max=[63, 10, 10])

    # One job in decode, one waiting for the core and one waiting for a channel page.
    # The next two jobs wait for the core and the page of the aborted decode.
    w = s.bad(4)
    s.send_read("d0", w, tag=4, step=0, last_step=1)
    w, _ = s.good()
    s.send_read("d1", w, tag=5, step=0)
    w, _ = s.good()
    s.send_read("d2", w, tag=6, step=0)
    s.live_jobs(3)
    s.add("AT", "d0", s.mid_iteration(2))
    s.write(REG["REG_ABORT"], REG["ABORT_ALL"])
    s.decoded("d0", 2)
    for tag in (4, 5, 6):
        s.expect(tag, ABORTED, step=0)
    for tag, name in ((8, "e0"), (9, "f0")):
        s.good_read(name, tag=tag)
    s.packets_seen(limit=5000)
    s.add("NOREQ")
    s.live_jobs(0)
    s.read(REG["REG_PROF_STATUS"](0), PROF_VALID, PROF_FLAGS_LIVE)
    s.check_counters()

    # Abort of a job whose step-1 read is loading, the rest of the read is drained
    s.set_iter_max([1, 10, 10])
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("g0", w, tag=10)
    s.send_read("g1", w, tag=10, step=1, last_step=1, strobes=[0])
    s.write(REG["REG_ABORT"], 10)
    s.expect(10, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.send_read("g2", w, tag=10, step=1, last_step=1, strobes=[1, 2])
    s.counters["page_drop"] += 2
    s.response(10)
    s.good_read("g3", tag=11, most_iterations=1)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def jobs_read(s):
    s.begin(epoch=9, iter_max=[1, 1, 10])

    # Error response before any page
    w = s.bad(1)
    s.failed_step0("a0", w, tag=1, last_step=2)
    s.response(1, error=1)
    s.expect(1, READ_ERROR, step=1)
    s.packets_seen(limit=300)
    s.check_counters()

    # Error response after a complete read is counted and the job goes on
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("b0", w, tag=2)
    s.send_read("b1", w, tag=2, step=1, last_step=1)
    s.response(2, error=1)
    s.decoded_step("b1", w, tag=2, step=1)
    s.counters["rsp_late"] += 1
    s.packets_seen()
    s.check_counters()

    # Error response inside an incomplete step-2 read, then a step-0 page of another tag
    w = s.bad_twice()
    s.timeline_reset()
    s.failed_step0("c0", w, tag=3, last_step=2)
    s.send_read("c1", w, tag=3, step=1, last_step=2)
    s.response(3)
    s.decoded("c1", 1)
    s.request(3, 2)
    s.send_read("c2", w, tag=3, step=2, last_step=2, strobes=[0, 1, 2, 3])
    s.response(3, error=1)
    s.expect(3, READ_ERROR, step=2)
    s.packets_seen(limit=300)
    s.good_read("d0", tag=4)
    s.packets_seen()
    s.check_counters()

    # Responses for a tag with no outstanding request, and of another epoch
    s.response(20)
    s.counters["rsp_drop"] += 1
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("e0", w, tag=5)
    s.response(5, error=1, epoch=(s.epoch + 1) % 16)
    s.counters["rsp_drop"] += 1
    s.add("WAIT", 20)
    s.live_jobs(1)
    s.served_read("e1", w, tag=5)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def jobs_timer(s):
    s.begin(epoch=12, iter_max=[1, 1, 10])

    # READ_TIMEOUT ends a lost step-1 read. The request stays outstanding, and its late
    # pages and response come after the tag has a new step-0 job.
    s.write(REG["REG_READ_TIMEOUT"], 2000)
    lost = s.bad(1)
    s.failed_step0("a0", lost, tag=6)
    s.expect(6, TIMEOUT, step=1)
    s.packets_seen(limit=2600)
    s.counters["timeout"] += 1
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.timeline_reset()
    s.good_read("a1", tag=6)
    s.send_read("a2", lost, tag=6, step=1, last_step=1)
    s.counters["page_drop"] += 3
    s.response(6)
    s.packets_seen()
    s.add("NOREQ")
    s.check_counters()

    # Long output back-pressure with a short READ_TIMEOUT: the timer is frozen while
    # the input is stalled or carries other reads
    s.write(REG["REG_READ_TIMEOUT"], 600)
    s.add("OUT", 0)
    slow = s.bad(1)
    s.timeline_reset()
    s.send_read("b0", slow, tag=7, step=0, last_step=1)
    s.request(7, 1)
    s.counters["decode"] += 1
    for tag in (8, 9, 10, 11):
        w, r = s.good()
        s.send_read(f"b{tag}", w, tag=tag, step=0)
        s.expect_decode(tag, r)
        s.counters["decode"] += 1
    s.background("AFTER", 5000, "OUT", 1)
    s.send_read("b1", slow, tag=7, step=1, last_step=1)
    s.add("JOIN")
    s.response(7)
    r = s.decode(slow, 1)
    s.expect_decode(7, r, step=1)
    s.counters["decode"] += 1
    s.packets_seen(limit=20000)
    s.add("NOREQ")
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.check_counters()

    # WAIT_LIMIT ends a lost read while the input is kept busy with other jobs
    s.write(REG["REG_WAIT_LIMIT"], 3000)
    lost = s.bad(1)
    s.timeline_reset()
    s.failed_step0("c0", lost, tag=12)
    s.expect(12, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    for tag in range(13, 25):
        s.good_read(f"c{tag}", tag=tag)
    s.packets_seen(limit=20000)
    s.response(12)
    s.write(REG["REG_WAIT_LIMIT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def jobs_input(s):
    s.begin(epoch=3, iter_max=[1, 1, 10])

    # Pages with a stale epoch are drained and counted
    w, _ = s.good(1)
    s.raw_page("x0", w, header(7, 0, epoch=(s.epoch + 15) % 16))
    s.counters["page_drop"] += 1
    s.add("WAIT", 300)
    s.live_jobs(0)
    s.check_counters()

    # Wrong page lengths
    w, _ = s.good(1)
    s.raw_page("a0", w, header(1, 0, epoch=s.epoch), beats=71)
    s.expect(1, INPUT_ERROR, step=0)
    s.packets_seen(limit=400)
    s.raw_page("a1", w, header(2, 0, epoch=s.epoch), beats=73)
    s.expect(2, INPUT_ERROR, step=0)
    s.packets_seen(limit=400)

    # Strobe out of order in a step-1 read
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("b0", w, tag=3)
    s.send_read("b1", w, tag=3, step=1, last_step=1, strobes=[0, 2])
    s.expect(3, INPUT_ERROR, step=1)
    s.response(3)
    s.packets_seen(limit=400)

    # Header change inside a step-0 page
    w, _ = s.good(1)
    hdr = header(4, 0, epoch=s.epoch)
    s.raw_page("c0", w, hdr, change=(40, hdr | 1 << 12))
    s.expect(4, INPUT_ERROR, step=0)
    s.packets_seen(limit=400)
    s.add("NOREQ")

    # A good job after the bad pages
    s.timeline_reset()
    s.good_read("d0", tag=8, most_iterations=1)
    s.packets_seen()
    s.check_counters()

    # A step-0 page for a live tag is dropped with PROTO_ERR, the live job goes on
    s.write(REG["REG_IRQ_STATUS"], REG["IRQ_MASK"])
    s.write(REG["REG_IRQ_ENABLE"], REG["IRQ_PROTO_ERR"])
    s.add("IRQ", 0)
    live = s.bad(1)
    s.timeline_reset()
    s.failed_step0("e0", live, tag=5)
    w, _ = s.good(1)
    s.send_read("e1", w, tag=5, step=0, live_tag=True)
    s.counters["proto_err"] += 1
    s.add("WAIT", 20)
    s.add("IRQ", 1)
    s.read(REG["REG_IRQ_STATUS"], REG["IRQ_PROTO_ERR"], REG["IRQ_PROTO_ERR"])
    s.read(REG_CNT["proto_err"], s.counters["proto_err"])
    s.live_jobs(1)
    s.served_read("e2", live, tag=5)
    s.packets_seen()
    s.write(REG["REG_IRQ_STATUS"], REG["IRQ_PROTO_ERR"])
    s.add("IRQ", 0)
    s.read(REG["REG_IRQ_STATUS"], 0, REG["IRQ_PROTO_ERR"])
    s.write(REG["REG_IRQ_ENABLE"], 0)

    # A page that starts while a read is incomplete ends that job and is a page of its own
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("h0", w, tag=9)
    s.send_read("h1", w, tag=9, step=1, last_step=1, strobes=[0])
    s.expect(9, INPUT_ERROR, step=1)
    s.good_read("h2", tag=10, most_iterations=1)
    s.response(9)
    s.packets_seen()
    s.add("NOREQ")

    # A step-0 page naming a profile that is not valid
    s.refused_page("f0", tag=6, profile=2)
    s.add("NOREQ")
    s.live_jobs(0)
    s.read(REG_CNT["proto_err"], s.counters["proto_err"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.read(REG_CNT["timeout"], 0)


def bad_variants(profile):
    """Profiles that break one commit rule each: (rows, degrees, words)."""
    rows, degrees, words = profile.register_words()
    variants = []
    variants.append((1, degrees[:1], words[:1]))
    d = list(degrees)
    d[1] = 1
    variants.append((rows, d, words))
    w = [list(r) for r in words]
    w[0][0] = with_entry_field(w[0][0], "COL", 40)
    variants.append((rows, degrees, w))
    w = [list(r) for r in words]
    w[0][1] = with_entry_field(w[0][1], "COL", entry_field(w[0][0], "COL"))
    variants.append((rows, degrees, w))
    base = words[0][0]
    w = [[with_entry_field(base, "COL", c) for c in range(18)],
         [with_entry_field(base, "COL", c) for c in range(17, 35)]]
    variants.append((2, [18, 18], w))
    w = [list(r) for r in words]
    w[2][5] = with_entry_field(w[2][5], "COEF", 0)
    variants.append((rows, degrees, w))
    return variants


def expected_code(rows, degrees, words):
    entries = [[tuple(entry_field(x, name) for name in ("COL", "SHIFT", "COEF")) for x in row]
               for row in words]
    return validate(rows, list(degrees) + [0] * (rows - len(degrees)), entries)


def jobs_profile(s):
    s.begin(epoch=7, iter_max=[1, 1, 10])

    # Writes and a commit to a profile that a live job references get SLVERR
    live = s.bad(1)
    s.failed_step0("a0", live, tag=1)
    rows, degrees, words = s.profile.register_words()
    s.write(REG["REG_PROF_ROWS"](0), 5, "SLVERR")
    s.write(REG["REG_PROF_DEG"](0, 0), 3, "SLVERR")
    s.write(REG["REG_PROF_ENTRY"](0, 1, 2), words[1][2] ^ field("PROF_ENTRY_COEF", 1), "SLVERR")
    s.write(REG["REG_PROF_COMMIT"](0), REG["PROF_COMMIT_GO"], "SLVERR")
    s.read(REG["REG_PROF_STATUS"](0), PROF_VALID | field("PROF_STATUS_LIVE", 1), PROF_STATE_LIVE)
    s.read(REG["REG_PROF_ROWS"](0), rows, REG["PROF_ROWS_MASK"])
    s.read(REG["REG_PROF_DEG"](0, 0), degrees[0], REG["PROF_DEG_MASK"])
    s.read(REG["REG_PROF_ENTRY"](0, 1, 2), words[1][2], ENTRY_MASK)
    s.served_read("a1", live, tag=1)
    s.packets_seen()
    s.read(REG["REG_PROF_STATUS"](0), PROF_VALID, PROF_STATE_LIVE)

    # A second copy in slot 1 decodes, then loses its valid bit on a table write
    s.load_profile(1)
    s.commit_good(1)
    s.timeline_reset()
    s.good_read("b0", tag=2, most_iterations=1, profile=1)
    s.packets_seen()
    s.write(REG["REG_PROF_DEG"](1, 0), degrees[0])
    s.read(REG["REG_PROF_STATUS"](1), 0, PROF_FLAGS_LIVE)
    s.refused_page("b1", tag=3, profile=1)
    s.read(REG["REG_PROF_STATUS"](0), PROF_VALID, PROF_FLAGS_LIVE)

    # Commit errors, one rule at a time, in slot 2
    for rows_bad, degrees_bad, words_bad in bad_variants(s.profile):
        code = expected_code(rows_bad, degrees_bad, words_bad)
        s.load_profile(2, rows_bad, degrees_bad, words_bad)
        s.write(REG["REG_PROF_COMMIT"](2), REG["PROF_COMMIT_GO"])
        s.poll(REG["REG_PROF_STATUS"](2), 0, PROF_BUSY)
        s.read(REG["REG_PROF_STATUS"](2), field("PROF_STATUS_ERR", code), PROF_STATE)
        s.read(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_ERR"], IRQ_COMMIT)
        s.write(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_ERR"])
    s.refused_page("c0", tag=4, profile=2)
    s.add("NOREQ")
    s.live_jobs(0)
    s.read(REG_CNT["decode"], s.counters["decode"])


def check_reset_values(s):
    for addr, value in RESET_VALUES.items():
        s.read(addr, value)
    for name in REG_CNT:
        s.read(REG_CNT[name], 0)
        s.counters[name] = 0
    for slot in range(4):
        s.read(REG["REG_PROF_STATUS"](slot), 0, PROF_STATE_LIVE)


def jobs_reset(s):
    s.begin(epoch=3, iter_max=[10, 10, 10])
    s.good_read("a0", tag=1)
    s.packets_seen()

    # Reset in mid-page, then old-epoch traffic after the reload is dropped
    w, _ = s.good()
    s.raw_page("a1", w, header(2, 0, epoch=s.epoch), beats=30, last=False)
    old = s.epoch
    s.add("RESET", 5)
    s.timeline_reset()
    check_reset_values(s)
    s.firmware(epoch=4)
    s.raw_page("a2", w, header(2, 0, epoch=old))
    s.response(2, epoch=old)
    s.counters["page_drop"] += 1
    s.counters["rsp_drop"] += 1
    s.good_read("a3", tag=2)
    s.packets_seen()
    s.check_counters()

    # Reset in mid-decode
    w = s.bad(4)
    s.send_read("b0", w, tag=3, step=0)
    s.add("AT", "b0", s.mid_iteration(2))
    s.add("RESET", 3)
    s.timeline_reset()
    check_reset_values(s)
    s.firmware(epoch=5)
    s.good_read("b1", tag=3)
    s.packets_seen()

    # Reset in mid-packet, with an access on every port in the first cycle after it.
    # The read of CTRL meets the write of the new epoch and returns the old value.
    w, r = s.good()
    s.send_read("c0", w, tag=4, step=0)
    s.add("AT", "c0", s.decode_end(r["iterations"]) + 2 + 20)
    old = s.epoch
    s.add("AXIDELAY", 0)
    s.add("RESET", 4)
    s.timeline_reset()
    s.background("W", f"{REG['REG_CTRL']:04x}", f"{ctrl(6):08x}")
    s.background("R", f"{REG['REG_CTRL']:04x}", f"{0:08x}", "ffffffff")
    s.background("RSP", s.label("c.rsp"), 4, 0, old)
    w, _ = s.good()
    s.background("PAGE", s.label("c.page"), f"{header(4, 0, epoch=old):05x}",
                 s.page(s.strobes(w, 0)[0][0]), BEATS)
    s.add("WAIT", 20)
    for port in ("aw", "w", "ar", "rsp"):
        s.add("CYCLE", port, "reset_end", 0)
    s.add("AXIDELAY", 3)
    s.read(REG["REG_CTRL"], ctrl(6))
    s.read(REG_CNT["rsp_drop"], 1)
    s.read(REG_CNT["page_drop"], 0)
    s.firmware(epoch=6)
    s.add("JOIN")
    s.add("WAIT", 10)
    s.counters = dict.fromkeys(REG_CNT, 0)
    s.counters["page_drop"] = 1
    s.counters["rsp_drop"] = 1
    for tag, name in ((5, "d0"), (6, "d1"), (7, "d2")):
        s.good_read(name, tag=tag)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# Same-cycle races. Every aimed event falls in the cycle that the "Event cycles" table of
# interface.rst gives it, and every aimed transfer is checked with a CYCLE line, so that
# a change of the schedule cannot turn a race into an ordinary case unnoticed.

# Default channel delay of the AXI4-Lite master
AXI_DELAY = 3

# A register write executes in the cycle after its acceptance, and an abort mark is set
# in the cycle after the ABORT write executes. The register holds a written value from
# the cycle after the execution, and a job that takes a setting in that cycle or later
# sees it.
EXECUTE = 1
ABORT_MARK = 2
HOLDS = 2

# The block takes a beat from its input register, and so creates a job, in the cycle
# after the port accepted it while the input does not stall
TAKE = schedule.T_IN

# A read timer expires in the cycle after it has counted READ_TIMEOUT cycles
EXPIRY = 1

# Idle cycles before a page sent in the background, so that an access can be aimed
# at its first beat
PAGE_LEAD = 20

# The abort of a queued job falls this many cycles before the end decision of the
# decode ahead of it, after the next read has completed
QUEUED_ABORT_LEAD = 30


def aimed(s, label, offset, ports=("aw", "w")):
    for port in ports:
        s.add("CYCLE", port, label, offset)


def write_aimed(s, label, offset, addr, data, join=False, resp=None):
    """A register write accepted offset cycles after the label. With join, the
    background actions started before it are joined ahead of the handshake checks."""
    s.add("AXIDELAY", 0)
    s.add("AT", label, offset)
    s.write(addr, data, resp)
    if join:
        s.add("AXIDELAY", AXI_DELAY)
        s.add("JOIN")
        aimed(s, label, offset)
    else:
        aimed(s, label, offset)
        s.add("AXIDELAY", AXI_DELAY)


def delayed(cycles):
    """Leading fields of a background action started the given cycles after now."""
    return ("&",) if cycles == 0 else ("&", "AFTER", cycles)


def access_pair(s, name, addr, seen, written, read_after, mask=0xFFFFFFFF, wait=4):
    """A write of one address and a read of it accepted read_after cycles later (before
    the write when negative). The read must return seen."""
    if wait:
        s.add("WAIT", wait)
    s.add("AXIDELAY", 0)
    s.add("MARK", s.label(name))
    write_at, read_at = max(0, -read_after), max(0, read_after)
    s.write(addr, written, lead=delayed(write_at))
    s.read(addr, seen, mask, lead=delayed(read_at))
    s.add("JOIN")
    aimed(s, name, write_at)
    aimed(s, name, read_at, ("ar",))
    s.add("AXIDELAY", AXI_DELAY)


def access_sweep(s, name, addr, values, mask=0xFFFFFFFF):
    """Read and write of one address in the same cycle, the read one cycle after the
    write, and the read one cycle before it. Only the second sees the written value."""
    current = values[0]
    for n, read_after in enumerate((0, 1, -1)):
        written = values[n + 1]
        seen = written if read_after > 0 else current
        access_pair(s, f"{name}{n}", addr, seen, written, read_after, mask)
        current = written
    s.read(addr, current, mask)


def commit_done(s, slot):
    s.write(REG["REG_PROF_COMMIT"](slot), REG["PROF_COMMIT_GO"])
    s.poll(REG["REG_PROF_STATUS"](slot), PROF_VALID, PROF_VALID | PROF_BUSY)


def race_axil(s):
    s.begin(epoch=2)
    _, _, words = s.profile.register_words()

    # A plain register
    timeout = REG["REG_READ_TIMEOUT"]
    access_sweep(s, "timeout", timeout, (0, 1234, 2345, 3456))
    s.write(timeout, 0)

    # A profile table entry, in a slot with no committed profile
    entry = REG["REG_PROF_ENTRY"](3, 4, 9)
    old = words[1][9]
    values = [with_entry_field(old, "SHIFT", (entry_field(old, "SHIFT") + 17 * n) % 64)
              for n in range(4)]
    s.write(entry, old)
    access_sweep(s, "entry", entry, values, ENTRY_MASK)

    # A W1C write meets a read of the bit it clears
    done = REG["IRQ_COMMIT_DONE"]
    irq = REG["REG_IRQ_STATUS"]
    s.load_profile(1)
    for n, read_after in enumerate((0, 1, -1)):
        commit_done(s, 1)
        seen = 0 if read_after > 0 else done
        access_pair(s, f"irq{n}", irq, seen, done, read_after, REG["IRQ_MASK"])
        s.read(irq, 0, done)
    s.live_jobs(0)
    s.check_counters()


def profile_race_entry(s):
    _, _, words = s.profile.register_words()
    old = words[2][5]
    new = with_entry_field(old, "SHIFT", (entry_field(old, "SHIFT") + 1) % 64)
    return REG["REG_PROF_ENTRY"](0, 2, 5), old, new


def profile_write_race(s, name, tag, word, write_after, resp=None):
    """A step-0 page naming profile 0 and a write to one of its entries accepted
    write_after cycles after the job creation (before it when negative). The job is
    created TAKE cycles after the port accepts the page's first beat."""
    entry, _, new = profile_race_entry(s)
    s.add("WAIT", 4)
    s.add("AXIDELAY", 0)
    s.add("MARK", s.label(name))
    after_beat = TAKE + write_after
    page_at, write_at = max(0, -after_beat), max(0, after_beat)
    read = s.send_read(f"{name}0", word, tag=tag, step=0, lead=delayed(page_at))
    s.write(entry, new, resp, lead=delayed(write_at))
    s.add("JOIN")
    aimed(s, name, write_at)
    s.add("CYCLE", f"{read}.first", name, page_at)
    s.add("AXIDELAY", AXI_DELAY)
    return read


def race_profile(s):
    """A write executed in the cycle of a job creation naming its profile gets SLVERR
    and the job decodes with the old table, and so does one accepted in that cycle."""
    s.begin(epoch=4)
    entry, old, _ = profile_race_entry(s)
    live = PROF_VALID | field("PROF_STATUS_LIVE", 1)
    for n, write_after in enumerate((-EXECUTE, 0)):
        name = f"p{n}"
        w, r = s.good()
        read = profile_write_race(s, name, tag=1 + n, word=w, write_after=write_after,
                                  resp="SLVERR")
        s.read(REG["REG_PROF_STATUS"](0), live, PROF_STATE_LIVE)
        s.read(entry, old, ENTRY_MASK)
        s.decoded(read, r["iterations"], s.expect_decode(1 + n, r))
        s.packets_seen()
        s.read(REG["REG_PROF_STATUS"](0), PROF_VALID, PROF_STATE_LIVE)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_profile_before(s):
    """A write executed one cycle before a job creation naming the profile comes first:
    it clears the valid bit, so the page is refused with BAD_PROFILE."""
    s.begin(epoch=4)
    entry, old, new = profile_race_entry(s)
    w, _ = s.good()
    profile_write_race(s, "p0", tag=3, word=w, write_after=-EXECUTE - 1)
    s.expect(3, BAD_PROFILE, step=0, profile=0)
    s.packets_seen(limit=400)
    s.read(REG["REG_PROF_STATUS"](0), 0, PROF_STATE_LIVE)
    s.read(entry, new, ENTRY_MASK)

    # Restore the profile and decode once more
    s.write(entry, old)
    s.commit_good(0)
    s.good_read("b0", tag=4)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def abort_aimed(s, label, mark_at, tag=None):
    """ABORT of a tag, or of every job without one, with the mark set mark_at cycles
    after the label."""
    data = REG["ABORT_ALL"] if tag is None else field("ABORT_TAG", tag)
    write_aimed(s, label, mark_at - ABORT_MARK, REG["REG_ABORT"], data)


def abort_at_iteration(s, name, tag, word, last_step, iteration, offset=0):
    """Step-0 read of an idle block, with the abort mark set offset cycles after the
    syndrome result of the given iteration is taken (Y_i)."""
    read = s.send_read(f"{name}0", word, tag=tag, step=0, last_step=last_step)
    abort_aimed(s, read, s.decode_end(iteration) + offset, tag)
    return read


def race_abort_finish(s):
    s.begin(epoch=6, iter_max=[10, 10, 10])

    # A success at the Y of the abort mark finishes the job with its full packet
    w, r = s.good()
    read = abort_at_iteration(s, "a", tag=1, word=w, last_step=1, iteration=r["iterations"])
    s.decoded(read, r["iterations"], s.expect_decode(1, r))
    s.packets_seen()

    # So does a failure at the job's last allowed step
    s.set_iter_max([2, 10, 10])
    w = s.bad(2)
    read = abort_at_iteration(s, "b", tag=2, word=w, last_step=0, iteration=2)
    s.decoded(read, 2, s.expect_decode(2, s.decode(w, 0)))
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_iteration(s):
    """An abort mark set at Y_1 of a decode that may run two iterations, or one cycle
    before it, stops the decode there, and the job ends ABORTED with a status-only
    packet. One cycle later the decode runs on to its own end at Y_2 and fails with its
    full packet."""
    s.begin(epoch=6, iter_max=[2, 10, 10])
    for name, tag, offset in (("c", 3, -1), ("d", 4, 0), ("e", 5, 1)):
        w = s.bad(2)
        read = abort_at_iteration(s, name, tag=tag, word=w, last_step=0, iteration=1,
                                  offset=offset)
        if offset <= 0:
            s.decoded(read, 1)
            s.expect(tag, ABORTED, step=0)
        else:
            s.decoded(read, 2, s.expect_decode(tag, s.decode(w, 0)))
        s.packets_seen(limit=2000)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_request(s):
    """A failure that would request step 1 keeps an abort mark set at its Y or before,
    and ends ABORTED at step 0 without a request. A mark one cycle after Y finds the
    job waiting for its read and cancels the queued request."""
    s.begin(epoch=6, iter_max=[2, 10, 10])
    for name, tag, offset in (("a", 4, 0), ("b", 5, -1)):
        w = s.bad(2)
        read = abort_at_iteration(s, name, tag=tag, word=w, last_step=1, iteration=2,
                                  offset=offset)
        s.decoded(read, 2)
        s.expect(tag, ABORTED, step=0)
        s.packets_seen(limit=2000)
        s.add("WAIT", 200)
        s.add("NOREQ")
        s.live_jobs(0)

    # The request of tag 9 is presented and held, so the one of tag 6 stays queued
    # behind it until the abort cancels it
    s.add("REQREADY", 0)
    w = s.bad(2)
    s.send_read("q0", w, tag=9, step=0, last_step=1)
    s.decoded("q0", 2)
    s.add("AT", "q0", s.decode_end(2) + 50)
    w = s.bad(2)
    read = abort_at_iteration(s, "c", tag=6, word=w, last_step=1, iteration=2, offset=1)
    s.decoded(read, 2)
    s.expect(6, ABORTED, step=1)
    s.packets_seen(limit=2000)
    s.add("REQREADY", 1)
    s.request(9, 1)
    s.add("WAIT", 200)
    s.add("NOREQ")
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 9))
    s.expect(9, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.response(9)
    s.live_jobs(0)
    s.check_counters()


def race_output(s):
    s.begin(epoch=8, iter_max=[1, 10, 10])

    # Output held while a decode packet streams. Its end decision makes the next decode
    # packet wait for the buffer, and an abort ends a job that waits for a read. Both
    # are pending when the output frees, and the status-only beat queued at the first
    # packet's status handshake goes ahead of the waiting decode packet.
    w = s.bad(1)
    s.failed_step0("h0", w, tag=22)
    s.add("OUT", 0)
    w, r = s.good(1)
    s.send_read("h1", w, tag=21, step=0)
    held = s.expect_decode(21, r)
    w, r = s.good(1)
    s.send_read("h2", w, tag=23, step=0)
    waiting = s.expect_decode(23, r)
    s.counters["decode"] += 2
    s.add("AT", "h1", 2 * s.decode_end(1) + 100)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 22))
    status = s.expect(22, ABORTED, step=1)
    s.add("WAIT", 20)
    s.add("OUT", 1)
    s.packets_seen()
    s.add("ORDER", held, status, waiting)
    s.response(22)
    s.live_jobs(0)
    s.timeline_reset()

    # Output ready held high. A waiting job gets its abort mark from 3 cycles before to
    # 1 cycle after a decode's end decision. From the end decision on, the decode packet
    # is pending and goes first, and at every offset the status-only packet never delays
    # it (the timeline checks the decode packet's first beat).
    for name, offset in (("a", -3), ("b", -2), ("c", -1), ("d", 0), ("e", 1)):
        waiting = len(s.packets) + 1
        decoding = waiting + 10
        w = s.bad(1)
        s.failed_step0(f"{name}0", w, tag=waiting)
        w, r = s.good(1)
        read = s.send_read(f"{name}1", w, tag=decoding, step=0)
        decode_packet = s.expect_decode(decoding, r)
        s.decoded(read, r["iterations"], decode_packet)
        abort_aimed(s, read, s.decode_end(r["iterations"]) + offset, waiting)
        status_packet = s.expect(waiting, ABORTED, step=1)
        s.packets_seen()
        if offset >= 0:
            s.add("ORDER", decode_packet, status_packet)
        s.response(waiting)
        s.live_jobs(0)
    s.add("NOREQ")
    s.check_counters()


def timer_race(s, name, tag, error, limit, late=0):
    """A failed step-0 decode requests step 1, which is never served, and the request's
    response arrives late cycles after the read timer's expiry at Y + READ_TIMEOUT + 1."""
    w = s.bad(1)
    read = s.failed_step0(f"{name}0", w, tag=tag)
    expiry = s.decode_end(1) + limit + EXPIRY + late
    s.add("AT", read, expiry)
    s.response(tag, error=error, name=f"{name}.rsp")
    s.add("CYCLE", "rsp", read, expiry)


def race_timer(s):
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)

    # An error response in the cycle of the expiry wins: READ_ERROR, no timeout
    timer_race(s, "a", tag=1, error=1, limit=limit)
    s.expect(1, READ_ERROR, step=1)
    s.packets_seen(limit=400)
    s.check_counters()

    # A good response in that cycle only closes the request, and the timer ends the
    # job. The response is not dropped, so the tag's next request goes out at once.
    timer_race(s, "b", tag=2, error=0, limit=limit)
    s.expect(2, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.check_counters()
    w = s.bad(1)
    s.failed_step0("b2", w, tag=2, limit=s.decode_end(1) + 50)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.served_read("b3", w, tag=2)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_timer_late(s):
    """One cycle after the expiry an error response comes too late: TIMEOUT. With
    race_timer this pins the expiry cycle. Only CNT_TIMEOUT and CNT_DECODE are read here,
    and race_late_incomplete reads the response counters after such a response."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    timer_race(s, "a", tag=3, error=1, limit=limit, late=1)
    s.expect(3, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.read(REG_CNT["timeout"], s.counters["timeout"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)


def timer_page_race(s, name, tag, limit, delta):
    """A step-1 read whose last beat the port accepts delta cycles after the read
    timer's expiry at Y + READ_TIMEOUT + 1. The timer stops only when the block takes
    that beat, TAKE cycles later."""
    w = s.bad(1)
    read = s.failed_step0(f"{name}0", w, tag=tag)
    expiry = s.decode_end(1) + limit + EXPIRY
    s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0, 1])
    s.add("AT", read, expiry + delta - (BEATS - 1))
    last = s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[2])
    s.add("CYCLE", last, read, expiry + delta)
    return w, last


def race_timer_page(s):
    """The port accepts the last beat of a read in the cycle of the read timer's
    expiry: the read is not complete yet, so the job ends TIMEOUT. With the beat
    accepted two cycles earlier the read completes one cycle before the expiry and the
    job decodes. race_timer_complete runs the completion in the expiry cycle itself."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    timer_page_race(s, "a", tag=1, limit=limit, delta=0)
    s.expect(1, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.response(1)
    s.read(REG_CNT["timeout"], s.counters["timeout"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.live_jobs(0)

    s.timeline_reset()
    w, last = timer_page_race(s, "b", tag=2, limit=limit, delta=-TAKE - 1)
    s.decoded_step(last, w, tag=2, step=1)
    s.packets_seen()
    s.response(2)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.read(REG_CNT["timeout"], s.counters["timeout"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.add("NOREQ")
    s.live_jobs(0)


def timer_pair(s, name, older, younger, limit, error_next):
    """Two jobs fail at step 0 one decode apart and their step-1 reads are never served.
    The input is disabled from before the first end decision until after the second,
    which freezes both read timers, so both reach READ_TIMEOUT in the same cycle X,
    limit cycles after input ready rises again. With error_next, an error response for
    the older job's read arrives in X + 1. The older job has the higher tag."""
    t = s.timing
    first, second = s.bad(1), s.bad(1)
    read = s.send_read(f"{name}0", first, tag=older, step=0, last_step=1)
    s.send_read(f"{name}1", second, tag=younger, step=0, last_step=1)
    s.decoded(read, 1)
    s.decoded(f"{name}1", 1)
    first_end = s.decode_end(1)
    second_end = first_end + t.t_head + t.t_iter + t.t_tail - 1
    s.write(REG["REG_READ_TIMEOUT"], limit)
    s.add("AT", read, first_end - 100)
    s.write(REG["REG_CTRL"], ctrl(s.epoch))
    s.add("AT", read, second_end + 100)
    s.write(REG["REG_CTRL"], ctrl(s.epoch, enable=1))
    s.add("WAIT", 20)
    s.request(older, 1)
    s.request(younger, 1)
    # Counting resumes in the first cycle with input ready high, so X is that cycle
    # plus READ_TIMEOUT
    if error_next:
        s.add("AT", "tready", limit + 1)
        s.response(older, error=1, name=f"{name}.rsp")
        s.add("CYCLE", "rsp", "tready", limit + 1)


def read_error_race(s, name, tag, offset):
    """A step-1 read whose error response arrives offset cycles after the port accepts
    the last beat of the read. The read is complete TAKE cycles after that beat."""
    w = s.bad(1)
    read = s.failed_step0(f"{name}0", w, tag=tag)
    s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0, 1])
    s.add("MARK", s.label(f"{name}.mark"))
    last = s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[2], lead=("&",))
    s.add(*delayed(BEATS - 1 + offset), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    s.add("JOIN")
    s.add("CYCLE", last, f"{name}.mark", BEATS - 1)
    s.add("CYCLE", "rsp", last, offset)
    return w, last


def race_read_error(s):
    """An error response in the cycle in which the port accepts the last beat of a read
    comes before the read is complete: READ_ERROR. One cycle after the read is complete
    it is counted as late and the job goes on. race_error_complete runs the cycle of
    the read completion itself."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    w, _ = read_error_race(s, "a", tag=1, offset=0)
    s.expect(1, READ_ERROR, step=1)
    s.packets_seen(limit=400)
    s.read(REG_CNT["rsp_late"], s.counters["rsp_late"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.live_jobs(0)

    s.timeline_reset()
    w, last = read_error_race(s, "b", tag=2, offset=TAKE + 1)
    s.decoded_step(last, w, tag=2, step=1)
    s.counters["rsp_late"] += 1
    s.packets_seen()
    s.read(REG_CNT["rsp_late"], s.counters["rsp_late"])
    s.read(REG_CNT["decode"], s.counters["decode"])
    s.add("NOREQ")
    s.live_jobs(0)


def race_timer_complete(s):
    """The block takes the last beat of a read in the cycle of the read timer's expiry.
    The read wins and the job decodes."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    w, last = timer_page_race(s, "a", tag=3, limit=limit, delta=-TAKE)
    s.decoded_step(last, w, tag=3, step=1)
    s.packets_seen()
    s.response(3)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_error_complete(s):
    """An error response in the cycle in which the read completes counts as a late one.
    The job decodes, and CNT_RSP_LATE counts the response."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    w, last = read_error_race(s, "a", tag=3, offset=TAKE)
    s.decoded_step(last, w, tag=3, step=1)
    s.counters["rsp_late"] += 1
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# The abort mark of race_late_abort falls this many cycles after the block takes the
# last beat of the step-1 read, while the complete read converts
LATE_MARK = 5

# Cycles from the status handshake of race_late_decode to its error response
LATE_GAP = 20


def late_abort_run(s, name, tag, delay):
    """A complete step-1 read whose abort mark M falls LATE_MARK cycles after the block
    takes its last beat, and an error response delay cycles after M."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    last_beat = 3 * BEATS - 1
    at = last_beat + TAKE + LATE_MARK
    s.add(*delayed(at + delay), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    last = s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1)
    abort_aimed(s, last, TAKE + LATE_MARK, tag)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1.0.first", mark, 0)
    s.add("CYCLE", last, mark, last_beat)
    s.add("CYCLE", "rsp", last, TAKE + LATE_MARK + delay)
    s.dropped(last, last, TAKE + LATE_MARK + 1)
    s.expect(tag, ABORTED, step=1)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="mark", delta=delay,
                             loading=False, end=1))
    s.counters["rsp_late"] += 1
    s.packets_seen(limit=400)
    s.check_counters()


def race_late_abort(s):
    """A request stays outstanding after its job has ended, so an error response after
    the read is complete counts as late also once an abort has ended the job. The mark
    falls in M = T + 5 for the cycle T in which the block takes the last beat, the
    complete read is discarded in M + 1 and the response comes in M to M + 3."""
    s.begin(epoch=5, iter_max=[1, 1, 1])
    for delay in range(4):
        late_abort_run(s, "abcd"[delay], tag=6, delay=delay)
        s.timeline_reset()
    s.add("NOREQ")
    s.live_jobs(0)


def race_late_decode(s):
    """The step-1 decode ends the job FAIL with its payload, and an error response comes
    LATE_GAP cycles after the status handshake, the first response of the request. It
    counts as late."""
    s.begin(epoch=5, iter_max=[1, 1, 1])
    w = s.bad_twice()
    s.failed_step0("a0", w, tag=6)
    last = s.send_read("a1", w, tag=6, step=1, last_step=1)
    s.decoded_step(last, w, tag=6, step=1)
    s.packets_seen()
    s.read(REG_CNT["rsp_late"], s.counters["rsp_late"])
    s.add("AT", "status", LATE_GAP)
    s.response(6, error=1, name="a.rsp")
    s.add("CYCLE", "rsp", "status", LATE_GAP)
    s.counters["rsp_late"] += 1
    s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


def race_wait_create(s):
    """WAIT_LIMIT on a step-0 read counts from the cycle after job creation. The block
    takes the 72 beats of a page on consecutive cycles, so with a limit of 70 the expiry
    falls in the cycle in which the read completes and the read wins. With 69 the job
    ends TIMEOUT one cycle earlier, and its last beat is drained without being counted
    as a dropped page."""
    s.begin(epoch=7)
    s.write(REG["REG_WAIT_LIMIT"], BEATS - 2)
    w, r = s.good()
    s.send_read("a0", w, tag=1, step=0)
    s.add("CYCLE", "a0", "a0.first", BEATS - 1)
    s.decoded("a0", r["iterations"], s.expect_decode(1, r))
    s.packets_seen()

    s.write(REG["REG_WAIT_LIMIT"], BEATS - 3)
    s.timeline_reset()
    w, _ = s.good()
    s.send_read("b0", w, tag=2, step=0)
    s.add("CYCLE", "b0", "b0.first", BEATS - 1)
    s.expect(2, TIMEOUT, step=0)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.write(REG["REG_WAIT_LIMIT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_page(s):
    """A step-1 read is aborted next to the first beat of its second page. With the
    mark set one cycle before the block takes that beat, the second and third pages are
    dropped. With the mark set in that cycle the second page is already part of the read
    and is drained without being counted, and only the third page is dropped."""
    s.begin(epoch=4, iter_max=[1, 10, 10])
    for name, tag, offset, dropped in (("a", 1, -1, 2), ("b", 2, 0, 1)):
        w = s.bad(1)
        s.timeline_reset()
        s.failed_step0(f"{name}0", w, tag=tag)
        s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0])
        s.add("MARK", s.label(f"{name}.mark"))
        second = s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[1],
                             lead=delayed(PAGE_LEAD))
        abort_aimed(s, f"{name}.mark", PAGE_LEAD + TAKE + offset, tag)
        s.add("JOIN")
        s.add("CYCLE", f"{second}.first", f"{name}.mark", PAGE_LEAD)
        s.send_read(f"{name}3", w, tag=tag, step=1, last_step=1, strobes=[2])
        s.expect(tag, ABORTED, step=1)
        s.counters["page_drop"] += dropped
        s.packets_seen(limit=400)
        s.response(tag)
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


def race_abort_create(s):
    """ABORT marks set next to the creation of a job on their tag, the cycle in which the
    block takes the first beat of the step-0 page. A mark one cycle before finds the tag
    free and the job decodes. A mark in the creation cycle or one cycle after reaches
    the new job, which ends ABORTED at step 0 while the rest of its page is drained
    without being counted. The last run uses an abort of all jobs in the creation cycle."""
    s.begin(epoch=11, iter_max=[10, 10, 10])
    runs = (("a", 1, -1, field("ABORT_TAG", 1)), ("b", 2, 0, field("ABORT_TAG", 2)),
            ("c", 3, 1, field("ABORT_TAG", 3)), ("d", 4, 0, REG["ABORT_ALL"]))
    for name, tag, offset, data in runs:
        w, r = s.good()
        s.timeline_reset()
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        read = s.send_read(f"{name}0", w, tag=tag, step=0, lead=delayed(PAGE_LEAD))
        write_aimed(s, mark, PAGE_LEAD + TAKE + offset - ABORT_MARK, REG["REG_ABORT"], data,
                    join=True)
        s.add("CYCLE", f"{read}.first", mark, PAGE_LEAD)
        if offset < 0:
            s.decoded(read, r["iterations"], s.expect_decode(tag, r))
        else:
            s.expect(tag, ABORTED, step=0)
        s.packets_seen(limit=2000)
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


def race_abort_start(s):
    """An abort mark set in the cycle before a decode would start ends the job without a
    decode. Set in the start cycle itself, it finds the job in decode, and the decode
    stops at its first iteration end. CNT_DECODE tells the two apart."""
    s.begin(epoch=5, iter_max=[2, 10, 10])
    t = s.timing
    for name, tag, offset in (("a", 1, -1), ("b", 2, 0)):
        w = s.bad(2)
        s.timeline_reset()
        read = s.send_read(f"{name}0", w, tag=tag, step=0)
        abort_aimed(s, read, t.t_in + t.t_conv + offset, tag)
        if offset == 0:
            s.decoded(read, 1)
        s.expect(tag, ABORTED, step=0)
        s.packets_seen(limit=800)
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


def race_abort_queued(s):
    """Job 2 waits for the core while job 1 decodes, and the read of job 3 waits for a
    channel page. Aborting job 2 frees its page in the cycle after the mark, well before
    job 1's end decision frees the other one, so job 3 converts from there. Job 2 gets
    no decode."""
    s.begin(epoch=3, iter_max=[1, 10, 10])
    first = s.bad(1)
    s.send_read("q1", first, tag=1, step=0)
    s.decoded("q1", 1, s.expect_decode(1, s.decode(first, 0)))
    w, _ = s.good()
    s.send_read("q2", w, tag=2, step=0)
    w, r = s.good()
    s.send_read("q3", w, tag=3, step=0)
    mark_at = s.decode_end(1) - QUEUED_ABORT_LEAD
    abort_aimed(s, "q1", mark_at, tag=2)
    s.expect(2, ABORTED, step=0)
    s.dropped("q2", "q1", mark_at + 1)
    s.decoded("q3", r["iterations"], s.expect_decode(3, r))
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_timer_together(s):
    """Read timers of tags 2 and 9 reach their limit in the same cycle X, and an error
    response for tag 9 arrives in X + 1. Tag 2 expires in X, and tag 9 cannot expire in
    X + 1 because of the error response, which ends it READ_ERROR."""
    s.begin(epoch=12, iter_max=[1, 1, 10])
    timer_pair(s, "a", older=9, younger=2, limit=300, error_next=True)
    low = s.expect(2, TIMEOUT, step=1)
    high = s.expect(9, READ_ERROR, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("ORDER", low, high)
    s.response(2)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_counter(s):
    """Timer expiries of two jobs fall together, and CNT_TIMEOUT counts both. First two
    read timers reach their limit in the same cycle and expire in consecutive cycles,
    lowest tag first. Then WAIT_LIMIT ends a job waiting for a step-1 read queued at an
    end decision Y and a job created by a step-0 page that never ends. The interval of a
    step-0 job has no start cycle in the event table, so the job is created from one
    cycle before Y to two cycles after it, and both jobs must be counted every time. A
    reset clears the unfinished page."""
    s.begin(epoch=13, iter_max=[1, 1, 10])
    timer_pair(s, "p", older=7, younger=4, limit=300, error_next=False)
    low = s.expect(4, TIMEOUT, step=1)
    high = s.expect(7, TIMEOUT, step=1)
    s.counters["timeout"] += 2
    s.packets_seen(limit=400)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("ORDER", low, high)
    s.read(REG_CNT["timeout"], s.counters["timeout"])
    s.response(4)
    s.response(7)
    s.live_jobs(0)
    s.timeline_reset()

    limit = 500
    for n, offset in enumerate((0, -1, 1, 2)):
        name = "abcd"[n]
        s.write(REG["REG_WAIT_LIMIT"], limit)
        w = s.bad(1)
        read = s.send_read(f"{name}0", w, tag=2, step=0, last_step=1)
        s.decoded(read, 1)
        due = s.decode_end(1) + offset - TAKE
        s.add("AT", read, due)
        w, _ = s.good(1)
        s.raw_page(f"{name}1", w, header(3, 0, epoch=s.epoch), beats=40, last=False)
        s.add("CYCLE", f"{name}1.first", read, due)
        s.request(2, 1)
        s.expect(2, TIMEOUT, step=1)
        s.expect(3, TIMEOUT, step=0)
        s.counters["timeout"] += 2
        s.packets_seen(limit=limit + 400)
        s.read(REG_CNT["timeout"], s.counters["timeout"])
        s.read(REG_CNT["decode"], s.counters["decode"])
        s.response(2)
        s.add("RESET", 4)
        s.timeline_reset()
        check_reset_values(s)
        s.firmware(epoch=14 + n)

    s.good_read("e0", tag=3)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_commit_read(s):
    """A read of a table entry waits while another profile commits, and a write to the
    same entry is accepted in the same cycle or one cycle later. The write is held until
    the read executes, and the read returns the old value. A read accepted one cycle
    after the write returns the written value."""
    s.begin(epoch=9)
    _, _, words = s.profile.register_words()
    s.load_profile(1)
    entry = REG["REG_PROF_ENTRY"](2, 3, 7)
    old = words[3][7]
    values = [with_entry_field(old, "SHIFT", (entry_field(old, "SHIFT") + n) % 64)
              for n in range(4)]
    s.write(entry, old)
    current = old
    for n, read_after in enumerate((0, -1, 1)):
        written = values[n + 1]
        seen = written if read_after > 0 else current
        s.add("AXIDELAY", 0)
        s.write(REG["REG_PROF_COMMIT"](1), REG["PROF_COMMIT_GO"])
        access_pair(s, f"read{n}", entry, seen, written, read_after, ENTRY_MASK, wait=0)
        if read_after == 0:
            s.add("CYCLE", "r", "b", 1)
        s.read(REG["REG_PROF_STATUS"](1), PROF_BUSY, PROF_BUSY)
        s.poll(REG["REG_PROF_STATUS"](1), PROF_VALID, PROF_VALID | PROF_BUSY)
        s.read(entry, written, ENTRY_MASK)
        current = written
    s.read(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_DONE"], IRQ_COMMIT)
    s.live_jobs(0)


def requests_held(s, tags, label, release):
    """Jobs that fail at step 0 while the request port is held. The port is ready again
    release cycles after the label, and the first request must leave in that cycle."""
    s.add("REQREADY", 0)
    for tag in tags:
        w = s.bad(1)
        s.send_read(f"q{tag}", w, tag=tag, step=0, last_step=1)
        s.decoded(f"q{tag}", 1)
    s.add("AT", label, release)
    s.add("MARK", s.label("release"))
    s.add("REQREADY", 1)
    for tag in tags:
        s.request(tag, 1, name=f"r{tag}")
    s.add("CYCLE", f"r{tags[0]}", "release", 0)


def jobs_request_age(s):
    """With the request port held, tag 3 fails at step 0 and then tag 1. When the port
    is ready again the request of tag 3 leaves first, in age order."""
    s.begin(epoch=11, iter_max=[1, 1, 10])
    tags = (3, 1)
    requests_held(s, tags, f"q{tags[0]}", 2 * s.decode_end(1))
    for tag in tags:
        s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
        s.expect(tag, ABORTED, step=1)
        s.packets_seen(limit=300)
        s.response(tag)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def jobs_request_order(s):
    """Read requests and status-only packets leave in age order. Requests are held at
    the port while three jobs fail at step 0 with tags 12, 20 and 3. Later five waiting
    jobs are aborted in descending tag order while the output is held."""
    s.begin(epoch=11, iter_max=[1, 1, 10])
    tags = (12, 20, 3)
    requests_held(s, tags, f"q{tags[-1]}", 3 * s.decode_end(1))
    for tag in (9, 6):
        w = s.bad(1)
        s.send_read(f"q{tag}", w, tag=tag, step=0, last_step=1)
        s.decoded(f"q{tag}", 1)
        s.request(tag, 1, name=f"r{tag}")

    # Tag 20's packet is presented first and held, the others queue behind it
    s.add("OUT", 0)
    aborted = (20, 12, 9, 6, 3)
    packets = []
    for tag in aborted:
        s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
        packets.append(s.expect(tag, ABORTED, step=1))
        s.add("WAIT", 20)
    s.add("OUT", 1)
    s.packets_seen(limit=300)
    s.add("ORDER", *packets)
    for tag in aborted:
        s.response(tag)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# Cycles the block stays disabled with a beat in its input register
HOLD = 300


def set_enable(s, enable, lead=()):
    s.write(REG["REG_CTRL"], ctrl(s.epoch, enable), lead=lead)


def enable_aimed(s, name):
    """Enables the block with a write accepted in a known cycle. The enable reaches the
    input when the register holds it, and input ready rises in that cycle."""
    s.add("AXIDELAY", 0)
    s.add("MARK", s.label(name))
    set_enable(s, 1)
    s.add("AXIDELAY", AXI_DELAY)
    aimed(s, name, 0)
    s.add("WAIT", 4)
    s.add("CYCLE", "tready", name, HOLDS)


def jobs_disable(s):
    """The block is disabled through CTRL while a beat waits in its input register, kept
    disabled with the next beat offered, and enabled again. The waiting beat must be
    taken once, after the enable, and every packet is bit-exact."""
    s.begin(epoch=7)

    # Mid-page: the job exists and the rest of its page waits on the port
    w, r = s.good()
    s.add("MARK", s.label("a"))
    read = s.send_read("a0", w, tag=1, step=0, lead=("&",))
    s.add("AT", "a", 30)
    set_enable(s, 0)
    s.add("WAIT", HOLD)
    s.live_jobs(1)
    enable_aimed(s, "a.on")
    s.add("JOIN")
    s.decoded(read, r["iterations"], s.expect_decode(1, r))
    s.packets_seen()

    # Disabled with an empty register while a page is offered
    w, r = s.good()
    set_enable(s, 0)
    s.add("WAIT", 20)
    read = s.send_read("b0", w, tag=2, step=0, lead=("&",))
    s.add("WAIT", HOLD)
    s.live_jobs(0)
    enable_aimed(s, "b.on")
    s.add("JOIN")
    s.decoded(read, r["iterations"], s.expect_decode(2, r))
    s.packets_seen()

    # The first beat of the next read waits through the conversion of the previous one,
    # and the block is disabled during that stall. The previous job finishes, and the
    # new job is created only after the enable.
    first, first_result = s.good()
    second, second_result = s.good()
    s.send_read("c0", first, tag=3, step=0)
    read = s.send_read("c1", second, tag=4, step=0, lead=("&",))
    s.add("AT", "c0", 20)
    set_enable(s, 0)
    s.decoded("c0", first_result["iterations"], s.expect_decode(3, first_result))
    s.packets_seen()
    s.live_jobs(0)
    enable_aimed(s, "c.on")
    s.add("JOIN")
    s.decoded(read, second_result["iterations"], s.expect_decode(4, second_result))
    s.packets_seen()

    # The last beat of a read, with the disable accepted two cycles before the port
    # accepts that beat, one cycle before and in the same cycle. The cleared enable
    # arrives two cycles after the acceptance. In the first run it finds the beat before
    # the last one in the input register, so the port accepts the last beat as the set
    # enable arrives. In the second it finds the last beat there, so the read completes
    # only when the set enable arrives, and that wait counts in the latency. In the third
    # the read is complete before the enable clears.
    for n, offset in enumerate((-2, -1, 0)):
        name = f"d{n}"
        w, r = s.good()
        s.add("AXIDELAY", 0)
        s.add("MARK", s.label(name))
        read = s.send_read(f"{name}0", w, tag=5 + n, step=0, lead=("&",))
        set_enable(s, 0, lead=delayed(BEATS - 1 + offset))
        s.add("WAIT", BEATS + 20)
        aimed(s, name, BEATS - 1 + offset)
        s.add("AXIDELAY", AXI_DELAY)
        s.add("WAIT", HOLD)
        enable_aimed(s, f"{name}.on")
        s.add("JOIN")
        s.add("CYCLE", f"{read}.first", name, 0)
        packet = s.expect_decode(5 + n, r)
        if offset + HOLDS < TAKE:
            s.add("CYCLE", read, f"{name}.on", HOLDS)
            s.decoded(read, r["iterations"], packet)
        elif offset + HOLDS == TAKE:
            s.add("CYCLE", read, name, BEATS - 1)
            s.decoded(read, r["iterations"], packet, taken=(f"{name}.on", HOLDS))
        else:
            s.add("CYCLE", read, name, BEATS - 1)
            s.decoded(read, r["iterations"], packet)
        s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def disabled_during(s, start, cycles):
    """Background writes that clear CTRL.enable start cycles from now and set it again
    cycles later, so that whatever the script does next meets a disabled block."""
    s.background("AFTER", start, "W", f"{REG['REG_CTRL']:04x}", f"{ctrl(s.epoch):08x}")
    s.background("AFTER", start + cycles, "W", f"{REG['REG_CTRL']:04x}",
                 f"{ctrl(s.epoch, enable=1):08x}")


def jobs_disable_busy(s):
    s.begin(epoch=7, iter_max=[2, 10, 10])

    # Disabled in mid-page: the beat in the input register is taken after the enable
    w, r = s.good()
    disabled_during(s, 30, 400)
    s.send_read("a0", w, tag=1, step=0)
    s.add("JOIN")
    s.decoded("a0", r["iterations"], s.expect_decode(1, r))
    s.packets_seen()
    s.check_counters()

    # Disabled in decode: only the input stops, so the packet leaves while disabled
    w = s.bad(2)
    s.send_read("b0", w, tag=2, step=0)
    s.add("AT", "b0", 40)
    s.write(REG["REG_CTRL"], ctrl(s.epoch))
    s.decoded("b0", 2, s.expect_decode(2, s.decode(w, 0)))
    s.packets_seen(limit=2000)
    s.live_jobs(0)
    s.write(REG["REG_CTRL"], ctrl(s.epoch, enable=1))

    # Disabled in mid-read at step 1 for longer than READ_TIMEOUT. The timer is frozen
    # while the input stalls, so the read completes and the job decodes.
    s.write(REG["REG_READ_TIMEOUT"], 600)
    w = s.bad(2)
    s.timeline_reset()
    s.failed_step0("c0", w, tag=3, iterations=2)
    disabled_during(s, 100, 1500)
    s.send_read("c1", w, tag=3, step=1, last_step=1)
    s.add("JOIN")
    s.response(3)
    s.decoded_step("c1", w, tag=3, step=1)
    s.packets_seen()
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.check_counters()

    # Rewrites of the decode settings with their own values, and a commit of an unused
    # slot, while a decode runs to its iteration limit
    s.set_iter_max([10, 10, 10])
    w = s.bad(10)
    s.timeline_reset()
    s.send_read("d0", w, tag=4, step=0)
    s.add("AT", "d0", 200)
    s.write(REG["REG_GAMMA"], field("GAMMA_CH", s.gamma[0]) | field("GAMMA_C2V", s.gamma[1]))
    s.set_iter_max([10, 10, 10])
    s.write(REG["REG_LLR_STEP0"], pack(s.tables[0], "LLR"))
    s.write(REG["REG_LLR_STEP1"], pack(s.tables[1], "LLR"))
    s.write(REG["REG_OFS_STEP1"], pack(s.offsets[1], "OFS"))
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.write(REG["REG_WAIT_LIMIT"], 0)
    s.write(REG["REG_IRQ_ENABLE"], 0)
    s.load_profile(2)
    s.commit_good(2)
    s.decoded("d0", 10, s.expect_decode(4, s.decode(w, 0)))
    s.packets_seen(limit=6000)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_start_sweep(s):
    """Abort marks set in mid-conversion and from two cycles before to two cycles after
    the start of a decode on an idle block. On either side of the start the job ends
    ABORTED at step 0 with a status-only packet and no request, and the next job on the
    tag decodes normally. Whether the decode counts in CNT_DECODE is left open, so the
    counters are not read."""
    s.begin(epoch=10, iter_max=[4, 10, 10])
    start = s.timing.t_in + s.timing.t_conv
    for k, offset in enumerate((-100, -2, -1, 0, 1, 2)):
        tag = 3 + k
        w = s.bad(4)
        s.timeline_reset()
        read = s.send_read(f"s{k}", w, tag=tag, step=0, last_step=1)
        abort_aimed(s, read, start + offset, tag)
        s.expect(tag, ABORTED, step=0)
        s.packets_seen(limit=3000)
        s.add("NOREQ")
        s.timeline_reset()
        s.good_read(f"g{k}", tag=tag)
        s.packets_seen()

    # A job whose converted page waits for the core behind a decode of 4 iterations is
    # aborted there. It ends at once, and the decode in progress is not disturbed.
    busy, waiting = s.bad(4), s.bad(4)
    s.timeline_reset()
    s.send_read("w0", busy, tag=20, step=0)
    s.send_read("w1", waiting, tag=21, step=0, last_step=1)
    s.add("AT", "w1", start + 400)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 21))
    s.expect(21, ABORTED, step=0)
    s.decoded("w0", 4, s.expect_decode(20, s.decode(busy, 0)))
    s.packets_seen(limit=3000)
    s.add("NOREQ")
    s.live_jobs(0)


def jobs_reset_read(s):
    s.begin(epoch=2, iter_max=[1, 1, 10])

    # Reset after three of the seven pages of a step-2 read. The rest of the read and
    # its response arrive with the old epoch and are dropped.
    w = s.bad_twice()
    s.failed_step0("a0", w, tag=1, last_step=2)
    s.send_read("a1", w, tag=1, step=1, last_step=2)
    s.response(1)
    s.decoded("a1", 1)
    s.request(1, 2)
    s.send_read("a2", w, tag=1, step=2, last_step=2, strobes=[0, 1, 2])
    old = s.epoch
    s.add("RESET", 4)
    s.timeline_reset()
    check_reset_values(s)
    s.firmware(epoch=3)
    s.send_read("a3", w, tag=1, step=2, last_step=2, epoch=old, strobes=[3, 4, 5, 6])
    s.response(1, epoch=old)
    s.counters["page_drop"] += 4
    s.counters["rsp_drop"] += 1
    s.good_read("a4", tag=1)
    s.packets_seen()
    s.add("NOREQ")
    s.check_counters()

    # Reset while a read request is presented and held at the port. It is never
    # presented again, and the tag takes a new job.
    s.add("REQREADY", 0)
    w = s.bad(1)
    s.timeline_reset()
    s.send_read("b0", w, tag=2, step=0, last_step=1)
    s.decoded("b0", 1)
    s.add("WAIT", 600)
    s.add("RESET", 3)
    s.timeline_reset()
    s.add("REQREADY", 1)
    check_reset_values(s)
    s.firmware(epoch=4)
    s.add("WAIT", 100)
    s.add("NOREQ")
    s.good_read("b1", tag=2)
    s.packets_seen()
    s.add("NOREQ")
    s.check_counters()

    # Reset while slot 1 commits. The slot comes back invalid and idle, and a second
    # commit after the reload works and serves a job.
    s.load_profile(1)
    s.write(REG["REG_PROF_COMMIT"](1), REG["PROF_COMMIT_GO"])
    s.add("RESET", 2)
    s.timeline_reset()
    check_reset_values(s)
    s.firmware(epoch=5)
    s.load_profile(1)
    s.commit_good(1)
    s.good_read("c0", tag=3, profile=1)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# Word addresses between the registers, entries 18 and 30 of a profile row, addresses
# past the four profiles and the top of the address space
UNMAPPED = (0x034, 0x038, 0x03C, 0x050, 0x05C, 0x078, 0x0FC, 0x110, 0x11C, 0x17C, 0x180,
            0x200, 0xFFC, 0x1048, 0x1078, 0x14C8, 0x2000, 0x8000, 0xFFFC)


def jobs_unmapped(s):
    s.begin(epoch=8, iter_max=[10, 10, 10])

    # Every unmapped address reads 0 with DECERR and ignores a write of all ones
    for addr in UNMAPPED:
        s.read(addr, 0, resp="DECERR")
        s.write(addr, 0xFFFFFFFF, resp="DECERR")
        s.read(addr, 0, resp="DECERR")

    # The registers around them keep their values and no interrupt is raised
    s.read(REG["REG_CTRL"], ctrl(s.epoch, enable=1))
    s.read(REG["REG_GAMMA"], field("GAMMA_CH", s.gamma[0]) | field("GAMMA_C2V", s.gamma[1]))
    s.read(REG["REG_OFS_STEP2_HI"], pack(s.offsets[2][4:], "OFS"))
    s.read(REG["REG_LLR_STEP2_HI"], pack(s.tables[2][4:], "LLR"))
    s.read(REG["REG_READ_TIMEOUT"], 0)
    s.read(REG["REG_WAIT_LIMIT"], 0)
    s.read(REG["REG_IRQ_STATUS"], 0)
    rows, degrees, words = s.profile.register_words()
    s.read(REG["REG_PROF_ENTRY"](0, 0, 17), words[0][17], ENTRY_MASK)
    s.read(REG["REG_PROF_DEG"](0, 0), degrees[0], REG["PROF_DEG_MASK"])

    # A job decodes as usual afterwards
    s.good_read("a0", tag=6)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def jobs_epoch(s):
    """CTRL.epoch changes without a reset while a step-1 request is outstanding. The
    controller answers with the request's epoch: its pages no longer match CTRL and
    are dropped, while its response matches the request and closes it, so the job ends
    TIMEOUT and the tag's next request leaves at once. After a second change, pages of
    the new epoch serve the old request, and only the response of the old epoch lets
    the next request of the tag leave."""
    s.begin(epoch=6, iter_max=[1, 10, 10])
    s.write(REG["REG_READ_TIMEOUT"], 2000)
    w = s.bad(1)
    s.failed_step0("a0", w, tag=5)
    old = s.epoch
    s.epoch = 7
    s.write(REG["REG_CTRL"], ctrl(s.epoch, enable=1))
    s.send_read("a1", w, tag=5, step=1, last_step=1, epoch=old)
    s.response(5, epoch=old)
    s.counters["page_drop"] += 3
    s.expect(5, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=6000)
    s.add("NOREQ")
    s.write(REG["REG_READ_TIMEOUT"], 0)

    # A step-0 page of the old epoch is dropped, and a new job on the tag requests
    # step 1 with the new epoch and decodes it
    s.raw_page("b0", w, header(5, 0, epoch=old))
    s.counters["page_drop"] += 1
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("c0", w, tag=5, limit=2000)
    s.served_read("c1", w, tag=5)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()

    # The epoch moves from 7 to 8 while a step-1 request of epoch 7 is outstanding.
    # Pages of epoch 8 complete the read, and a response of epoch 8 is dropped and
    # leaves the request outstanding, so the step-2 request of the failed decode waits
    # for the response of epoch 7.
    s.set_iter_max([1, 1, 10])
    w = s.bad_twice()
    s.timeline_reset()
    s.failed_step0("d0", w, tag=5, last_step=2, limit=2000)
    old = s.epoch
    s.epoch = 8
    s.write(REG["REG_CTRL"], ctrl(s.epoch, enable=1))
    s.send_read("d1", w, tag=5, step=1, last_step=2)
    s.decoded("d1", 1)
    s.add("AT", "d1", s.decode_end(1) + 100)
    s.response(5)
    s.counters["rsp_drop"] += 1
    s.add("WAIT", 100)
    s.add("NOREQ")
    s.response(5, epoch=old)
    s.request(5, 2, limit=200)
    s.served_read("d2", w, tag=5, step=2, last_step=2)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def irq_level(s, level):
    s.add("WAIT", 4)
    s.add("IRQ", level)


def jobs_irq(s):
    """irq_o follows IRQ_STATUS & IRQ_ENABLE for the PACKET, COMMIT_DONE and COMMIT_ERR
    bits, which no other case checks at the pin."""
    s.begin(epoch=9, iter_max=[1, 10, 10])
    packet, done, error = REG["IRQ_PACKET"], REG["IRQ_COMMIT_DONE"], REG["IRQ_COMMIT_ERR"]
    status, enable, every = REG["REG_IRQ_STATUS"], REG["REG_IRQ_ENABLE"], REG["IRQ_MASK"]

    # PACKET from a decode packet, held until it is cleared, masked by the enable
    s.write(enable, packet)
    irq_level(s, 0)
    s.good_read("a0", tag=1, most_iterations=1)
    s.packets_seen()
    irq_level(s, 1)
    s.read(status, packet, every)
    s.write(status, 0)
    s.write(status, every & ~packet)
    irq_level(s, 1)
    s.read(status, packet, every)
    s.write(enable, 0)
    irq_level(s, 0)
    s.read(status, packet, every)
    s.write(enable, packet)
    irq_level(s, 1)
    s.write(status, packet)
    irq_level(s, 0)
    s.read(status, 0, every)

    # PACKET from a status-only packet
    w = s.bad(1)
    s.timeline_reset()
    s.failed_step0("b0", w, tag=2)
    irq_level(s, 0)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 2))
    s.expect(2, ABORTED, step=1)
    s.packets_seen(limit=300)
    irq_level(s, 1)
    s.response(2)
    s.write(status, packet)
    irq_level(s, 0)

    # COMMIT_DONE from a good commit of slot 2
    s.write(enable, done)
    s.load_profile(2)
    s.write(REG["REG_PROF_COMMIT"](2), REG["PROF_COMMIT_GO"])
    s.poll(REG["REG_PROF_STATUS"](2), PROF_VALID, PROF_VALID | PROF_BUSY)
    irq_level(s, 1)
    s.read(status, done, every)
    s.write(status, done)
    irq_level(s, 0)

    # COMMIT_ERR from a commit of slot 3 with one row, and no COMMIT_DONE
    s.write(enable, error | done)
    rows, degrees, words = bad_variants(s.profile)[0]
    s.load_profile(3, rows, degrees, words)
    s.write(REG["REG_PROF_COMMIT"](3), REG["PROF_COMMIT_GO"])
    s.poll(REG["REG_PROF_STATUS"](3), 0, PROF_BUSY)
    s.read(REG["REG_PROF_STATUS"](3), field("PROF_STATUS_ERR", expected_code(rows, degrees, words)),
           PROF_STATE)
    irq_level(s, 1)
    s.read(status, error, every)
    s.write(status, error)
    irq_level(s, 0)

    # Every bit enabled with nothing pending
    s.write(enable, every)
    irq_level(s, 0)
    s.write(enable, 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# Configuration writes aimed at the cycle in which a job takes the setting. A write
# accepted HOLDS cycles before that cycle is used, one accepted a cycle later is not.

def packet_of(result, profile):
    k = profile.payload_symbols
    return (result["success"], result["iterations"], result["corrected"],
            tuple(payload_beats(result["decisions"][:k])))


def telling(s, snr_db, old, new, step=0, limit=None):
    """A codeword whose step-0 packet differs between two decode settings, given as
    keyword arguments of Script.decode. Its step-0 decode must fail within limit
    iterations when the setting is for a later step."""
    while True:
        w = s.word(snr_db)
        if step and s.decode(w, 0, limit)["success"]:
            continue
        a, b = s.decode(w, step, **old), s.decode(w, step, **new)
        if packet_of(a, s.profile) != packet_of(b, s.profile):
            return w, a, b


def iter_word(limits):
    word = 0
    for step, limit in enumerate(limits):
        word |= (limit << REG["ITER_MAX_SHIFT"](step)) & REG["ITER_MAX_MASK"](step)
    return word


def gamma_word(gamma):
    return field("GAMMA_CH", gamma[0]) | field("GAMMA_C2V", gamma[1])


def decode_start_race(s, name, tag, word, addr, data, late):
    """Step-0 read of an idle block and a write that the register holds from late
    cycles after the decode start."""
    t = s.timing
    read = s.send_read(f"{name}0", word, tag=tag, step=0)
    write_aimed(s, read, t.t_in + t.t_conv + late - HOLDS, addr, data)
    return read


def race_cfg_itermax(s):
    """ITER_MAX rises from 1 to 4 with a write that the register holds from the cycle
    of a decode start, then from one cycle later, then from inside the first iteration.
    Only the first decode runs on under the new limit, the others fail after one
    iteration, because a decode keeps its limit."""
    old, new = [1, 10, 10], [4, 10, 10]
    s.begin(epoch=3, iter_max=old)
    for n, late in enumerate((0, 1, s.timing.t_iter // 2)):
        w, at_old, at_new = telling(s, 12.0, dict(limit=1), dict(limit=4))
        read = decode_start_race(s, f"i{n}", 1 + n, w, REG["REG_ITER_MAX"], iter_word(new), late)
        r = at_new if late == 0 else at_old
        s.plan_decode(1 + n, 0, r, limit=(new if late == 0 else old)[0])
        s.decoded(read, r["iterations"], s.expect_decode(1 + n, r))
        s.packets_seen()
        s.set_iter_max(old)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_cfg_gamma(s):
    """GAMMA changes with a write that the register holds from the cycle of a decode
    start, then from one cycle later, then from inside the second iteration. Only the
    first decode uses the new offsets, because a decode keeps its offsets."""
    old, new = (8, 8), (20, 2)
    s.begin(epoch=3, iter_max=[3, 10, 10])
    for n, late in enumerate((0, 1, s.timing.t_iter * 3 // 2)):
        w, at_old, at_new = telling(s, 11.5, dict(gamma=old), dict(gamma=new))
        read = decode_start_race(s, f"g{n}", 1 + n, w, REG["REG_GAMMA"], gamma_word(new), late)
        r = at_new if late == 0 else at_old
        s.plan_decode(1 + n, 0, r, gamma=new if late == 0 else old)
        s.decoded(read, r["iterations"], s.expect_decode(1 + n, r))
        s.packets_seen()
        s.write(REG["REG_GAMMA"], gamma_word(old))
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def conversion_race(s, name, tag, word, step, addr, data, late):
    """The last page of a read sent in the background, and a write that the register
    holds from late cycles after the cycle in which the conversion takes its table, one
    cycle after the conversion start. The block is idle, so the conversion starts as
    the read completes."""
    mark = s.label(f"{name}.mark")
    strobes = list(range(len(s.strobes(word, step)[0])))
    if len(strobes) > 1:
        s.send_read(f"{name}.head", word, tag=tag, step=step, last_step=step,
                    strobes=strobes[:-1])
    s.add("MARK", mark)
    read = s.send_read(name, word, tag=tag, step=step, last_step=step, strobes=strobes[-1:],
                       lead=delayed(PAGE_LEAD))
    last = PAGE_LEAD + BEATS - 1
    write_aimed(s, mark, last + TAKE + 1 + late - HOLDS, addr, data, join=True)
    s.add("CYCLE", read, mark, last)
    return read


def race_cfg_llr(s):
    """LLR_STEP0 and LLR_STEP1 change with a write that the register holds from the
    cycle after a conversion start, then from one cycle later. Only the first read of
    each pair is converted with the new table."""
    s.begin(epoch=5, iter_max=[3, 10, 10])

    # Step 0
    old = list(s.tables[0])
    new = [v // 2 for v in old]
    for n, late in enumerate((0, 1)):
        w, at_old, at_new = telling(s, 12.0, dict(table=old), dict(table=new))
        read = conversion_race(s, f"a{n}", 1 + n, w, 0, REG["REG_LLR_STEP0"], pack(new, "LLR"), late)
        r = at_new if late == 0 else at_old
        s.plan_decode(1 + n, 0, r, table=new if late == 0 else old)
        s.decoded(read, r["iterations"], s.expect_decode(1 + n, r))
        s.packets_seen()
        s.write(REG["REG_LLR_STEP0"], pack(old, "LLR"))

    # Step 1, after a step-0 decode that fails
    s.set_iter_max([1, 10, 10])
    old = list(s.tables[1])
    new = [old[3], old[2], old[1], old[0]]
    for n, late in enumerate((0, 1)):
        tag = 3 + n
        w, at_old, at_new = telling(s, BAD_SNR, dict(table=old), dict(table=new), step=1, limit=1)
        s.timeline_reset()
        s.failed_step0(f"b{n}.0", w, tag=tag)
        read = conversion_race(s, f"b{n}", tag, w, 1, REG["REG_LLR_STEP1"], pack(new, "LLR"), late)
        r = at_new if late == 0 else at_old
        s.plan_decode(tag, 1, r, table=new if late == 0 else old)
        s.decoded(read, r["iterations"], s.expect_decode(tag, r, step=1))
        s.response(tag)
        s.packets_seen()
        s.write(REG["REG_LLR_STEP1"], pack(old, "LLR"))
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# A request queued in Q on an idle queue is presented in Q + 3 with ready high, and
# the block takes its offsets in the cycle before, Q + 2. The runs write the register
# so that it holds the new value from the cycle before that one, from that cycle and
# from the cycle after it.
REQ_PRESENTED = 3
OFS_SAMPLED = REQ_PRESENTED - 1
OFS_SWEEP = tuple(OFS_SAMPLED - HOLDS + k for k in (-1, 0, 1))


def race_cfg_ofs(s):
    """OFS_STEP1 and OFS_STEP2_LO are rewritten once per run so that the register holds
    the new value from one cycle before the cycle in which the block takes the offsets
    of a request of that step, from that cycle, and from one cycle later. Each request
    must be presented three cycles after the end decision that queues it, and the
    channel model checks it against the registers as they were in the cycle before, so
    only the last run of each step sends the old offsets."""
    s.begin(epoch=6, iter_max=[1, 1, 10])
    y = s.decode_end(1)
    step1 = [pack(s.offsets[1], "OFS"), pack([-20, 4, 28], "OFS")]
    step2 = [pack(s.offsets[2][:4], "OFS"), pack([-30, -2, 6, 9], "OFS")]
    w = s.bad(1)
    runs = [(lead, step) for lead in OFS_SWEEP for step in (1, 2)]
    for k, (lead, step) in enumerate(runs):
        addr, values = (REG["REG_OFS_STEP1"], step1) if step == 1 else (REG["REG_OFS_STEP2_LO"], step2)
        tag = k % 32
        name = f"o{k}"
        if step == 2:
            s.failed_step0(f"{name}.zero", w, tag=tag, last_step=2)
            read = s.send_read(name, w, tag=tag, step=1, last_step=2)
            s.response(tag)
        else:
            read = s.send_read(name, w, tag=tag, step=0, last_step=1)
        s.decoded(read, 1)
        write_aimed(s, read, y + lead, addr, values[(k // 2 + 1) % 2])
        request = s.request(tag, step, name=f"{name}.req")
        s.add("CYCLE", request, read, y + REQ_PRESENTED)
        s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
        s.expect(tag, ABORTED, step=step)
        s.packets_seen(limit=400)
        s.response(tag)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_cfg_ctrl(s):
    """CTRL.epoch changes with a write that the register holds from the cycle in which
    the block takes the first beat of a step-0 page carrying the new epoch, then from
    one cycle later. The first page creates its job, the second is dropped and counted.
    A page sent later with the new epoch decodes."""
    s.begin(epoch=4)
    for n, late in enumerate((0, 1)):
        tag = 1 + n
        epoch = s.epoch + 1
        name = f"e{n}"
        w, r = s.good()
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        read = s.send_read(f"{name}0", w, tag=tag, step=0, epoch=epoch, lead=delayed(PAGE_LEAD))
        write_aimed(s, mark, PAGE_LEAD + TAKE + late - HOLDS, REG["REG_CTRL"],
                    ctrl(epoch, enable=1), join=True)
        s.add("CYCLE", f"{read}.first", mark, PAGE_LEAD)
        s.epoch = epoch
        if late == 0:
            s.decoded(read, r["iterations"], s.expect_decode(tag, r))
        else:
            s.counters["page_drop"] += 1
            s.add("WAIT", 100)
            s.timeline_reset()
            s.send_read(f"{name}1", w, tag=tag, step=0)
            s.decoded(f"{name}1", r["iterations"], s.expect_decode(tag, r))
        s.packets_seen()
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


# The conversion has read the whole strobe-count memory in C + 143, and the input
# stalls from the cycle after the read is complete up to then
CONV_READ = schedule.CONV_CYCLES - 1


def race_timer_freeze(s):
    """The read timer of tag 7 counts while tag 2's step-1 read is loaded and converted.
    The three pages, taken back to back from cycle f, freeze it in f to f + 71, f + 73
    to f + 143 and f + 145 to f + 215, and the stall after the read until C + 143 with C
    = f + 216 freezes 143 more cycles, so it expires 357 cycles after Y + READ_TIMEOUT
    + 1. An error response in that cycle ends the job READ_ERROR, and one cycle later
    the job has ended TIMEOUT."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    limit = 600
    frozen = BEATS + 2 * (BEATS - 1) + CONV_READ
    for n, late in enumerate((0, 1)):
        waiting, loaded = 7 + n, 2 + n
        s.timeline_reset()
        s.write(REG["REG_READ_TIMEOUT"], limit)
        first, second = s.bad(1), s.bad(1)
        read = s.send_read(f"t{n}", first, tag=waiting, step=0, last_step=1)
        s.send_read(f"l{n}.0", second, tag=loaded, step=0, last_step=1)
        s.decoded(read, 1)
        s.decoded(f"l{n}.0", 1)
        s.request(waiting, 1)
        s.request(loaded, 1)
        step1 = s.send_read(f"l{n}.1", second, tag=loaded, step=1, last_step=1)
        s.add("CYCLE", step1, f"l{n}.1.0.first", 3 * BEATS - 1)
        s.response(loaded)
        s.decoded_step(step1, second, tag=loaded, step=1)
        expiry = s.decode_end(1) + limit + 1 + frozen + late
        s.add("AT", read, expiry)
        s.response(waiting, error=1, name=f"t{n}.rsp")
        s.add("CYCLE", "rsp", read, expiry)
        if late == 0:
            s.expect(waiting, READ_ERROR, step=1)
        else:
            s.expect(waiting, TIMEOUT, step=1)
            s.counters["timeout"] += 1
        s.packets_seen(limit=3000)
        s.write(REG["REG_READ_TIMEOUT"], 0)
        s.read(REG_CNT["timeout"], s.counters["timeout"])
        s.read(REG_CNT["decode"], s.counters["decode"])
        s.live_jobs(0)
    s.add("NOREQ")



# Reads aimed one cycle before an event, at it and one cycle after. A register takes an
# event in the cycle after it happens, and a read sees the value at its AR handshake,
# so only the first of the three reads misses the event.
AROUND = (-1, 0, 1)

# The next read's first beat is taken CONV_CYCLES cycles after a read completes on an
# idle block, in C + 144
NEXT_READ = TAKE + schedule.CONV_CYCLES


def read_aimed(s, label, offset, addr, data, mask=0xFFFFFFFF):
    """A register read whose AR handshake falls offset cycles after the label."""
    s.add("AXIDELAY", 0)
    s.add("AT", label, offset)
    s.read(addr, data, mask)
    s.add("CYCLE", "ar", label, offset)
    s.add("AXIDELAY", AXI_DELAY)


def read_at_first_beat(s, name, word, tag, offset, addr, data, mask=0xFFFFFFFF, epoch=None):
    """A step-0 page sent in the background, and a read aimed offset cycles after the
    block takes its first beat. Returns the page's label."""
    mark = s.label(name)
    s.add("MARK", mark)
    page = s.send_read(f"{name}.page", word, tag=tag, step=0, epoch=epoch, lead=delayed(PAGE_LEAD))
    read_aimed(s, mark, PAGE_LEAD + TAKE + offset, addr, data, mask)
    s.add("JOIN")
    s.add("CYCLE", f"{page}.first", mark, PAGE_LEAD)
    return page


def race_counter_read(s):
    """Every counter, STATUS and the PROTO_ERR bit of IRQ_STATUS read one cycle before
    its event, in the event cycle and one cycle after, so a register that takes the
    event a cycle early or late fails. The drop of a page, the creation of a job and a
    step-0 page with a live tag happen when the block takes the first beat, a dropped
    response at its handshake, a decode start at s, a timer expiry at Y + READ_TIMEOUT
    + 1. Busy reads 1 from the read accepted at s - 1 to the one accepted at Y - 1."""
    s.begin(epoch=3, iter_max=[1, 10, 10])
    t = s.timing
    start = t.t_in + t.t_conv
    live, busy = REG["STATUS_LIVE_MASK"], REG["STATUS_BUSY_MASK"]

    # Pages of a stale epoch
    stale = s.word(GOOD_SNR)
    for n, offset in enumerate(AROUND):
        seen = s.counters["page_drop"] + (offset >= 0)
        read_at_first_beat(s, f"drop{n}", stale, 5, offset, REG_CNT["page_drop"], seen,
                           epoch=(s.epoch + 1) % 16)
        s.counters["page_drop"] += 1

    # Responses for a tag with no request
    for n, offset in enumerate(AROUND):
        mark = s.label(f"orphan{n}")
        s.add("MARK", mark)
        s.add(*delayed(PAGE_LEAD), "RSP", s.label(f"orphan{n}.rsp"), 9, 0, s.epoch)
        read_aimed(s, mark, PAGE_LEAD + offset, REG_CNT["rsp_drop"],
                   s.counters["rsp_drop"] + (offset >= 0))
        s.add("JOIN")
        s.add("CYCLE", f"orphan{n}.rsp", mark, PAGE_LEAD)
        s.counters["rsp_drop"] += 1

    # Live jobs at creation, CNT_DECODE at the decode start, busy at the end decision
    for n, offset in enumerate(AROUND):
        tag = 1 + n
        w, r = s.good(1)
        seen = field("STATUS_LIVE", 1) if offset >= 0 else 0
        read = read_at_first_beat(s, f"dec{n}", w, tag, offset, REG["REG_STATUS"], seen, live)
        s.decoded(read, r["iterations"], s.expect_decode(tag, r))
        read_aimed(s, read, start + offset, REG_CNT["decode"],
                   s.counters["decode"] - (offset < 0))
        read_aimed(s, read, s.decode_end(r["iterations"]) + offset, REG["REG_STATUS"],
                   busy if offset < 0 else 0, busy)
        s.packets_seen()

    # Busy from the read accepted one cycle before the decode start
    for n, offset in enumerate(AROUND):
        tag = 4 + n
        w, r = s.good(1)
        read = s.send_read(f"busy{n}", w, tag=tag, step=0)
        s.decoded(read, r["iterations"], s.expect_decode(tag, r))
        read_aimed(s, read, start - 1 + offset, REG["REG_STATUS"], busy if offset >= 0 else 0,
                   busy)
        s.packets_seen()

    # Step-0 pages for tag 7 while its job waits for a step-1 read
    w = s.bad(1)
    s.failed_step0("live0", w, tag=7)
    other = s.word(GOOD_SNR)
    for n, offset in enumerate(AROUND):
        read_at_first_beat(s, f"proto{n}", other, 7, offset, REG_CNT["proto_err"],
                           s.counters["proto_err"] + (offset >= 0))
        s.counters["proto_err"] += 1
    proto = REG["IRQ_PROTO_ERR"]
    for n, offset in enumerate(AROUND):
        s.write(REG["REG_IRQ_STATUS"], proto)
        s.read(REG["REG_IRQ_STATUS"], 0, proto)
        read_at_first_beat(s, f"irq{n}", other, 7, offset, REG["REG_IRQ_STATUS"],
                           proto if offset >= 0 else 0, proto)
        s.counters["proto_err"] += 1
    s.write(REG["REG_IRQ_STATUS"], proto)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 7))
    s.expect(7, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.response(7)

    # Read timer expiries
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    for n, offset in enumerate(AROUND):
        tag = 10 + n
        read = s.failed_step0(f"timer{n}", w, tag=tag)
        read_aimed(s, read, s.decode_end(1) + limit + EXPIRY + offset, REG_CNT["timeout"],
                   s.counters["timeout"] + (offset >= 0))
        s.expect(tag, TIMEOUT, step=1)
        s.counters["timeout"] += 1
        s.packets_seen(limit=400)
        s.response(tag)
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def expiries(reached):
    """Expiry cycle of every tag whose timer reaches its limit in the given cycle. They
    expire one per cycle, lowest tag first."""
    left, cycle, result = dict(reached), min(reached.values()), {}
    while left:
        due = [tag for tag, at in left.items() if at <= cycle]
        if due:
            result[min(due)] = cycle
            del left[min(due)]
        cycle += 1
    return result


def race_counter_wait(s):
    """The WAIT_LIMIT part of race_counter, checked to the cycle. Tag 2 waits for a
    step-1 read queued at Y and reaches WAIT_LIMIT at Y + WAIT_LIMIT + 1. Tag 3 is
    created from one cycle before Y to two cycles after it by a step-0 page that never
    ends, and its count starts in the cycle after the creation. When both reach the
    limit together, tag 2 expires first and tag 3 one cycle later. Each run aims one
    CNT_TIMEOUT read at a cycle from the cycle before the first expiry to the second
    expiry, and the status packets must leave in the order of the expiries. A reset
    clears the unfinished page after every run."""
    s.begin(epoch=13, iter_max=[1, 1, 10])
    limit = 500
    waiting, created = s.bad(1), s.word(GOOD_SNR)
    reached = s.decode_end(1) + limit + EXPIRY
    run = 0
    for offset in (-1, 0, 1, 2):
        expiry = expiries({2: reached, 3: reached + offset})
        first, second = sorted(expiry, key=expiry.get)
        for at in range(expiry[first] - 1, expiry[second] + 1):
            name = f"w{run}"
            run += 1
            s.write(REG["REG_WAIT_LIMIT"], limit)
            read = s.send_read(f"{name}.0", waiting, tag=2, step=0, last_step=1)
            s.decoded(read, 1)
            due = s.decode_end(1) + offset - TAKE
            s.add("AT", read, due)
            s.raw_page(f"{name}.1", created, header(3, 0, epoch=s.epoch), beats=40, last=False)
            s.add("CYCLE", f"{name}.1.first", read, due)
            s.request(2, 1)
            seen = sum(cycle <= at for cycle in expiry.values())
            read_aimed(s, read, at, REG_CNT["timeout"], s.counters["timeout"] + seen)
            packet = {tag: s.expect(tag, TIMEOUT, step=1 if tag == 2 else 0) for tag in (2, 3)}
            s.counters["timeout"] += 2
            s.packets_seen(limit=limit + 400)
            s.add("ORDER", packet[first], packet[second])
            s.read(REG_CNT["timeout"], s.counters["timeout"])
            s.response(2)
            s.add("RESET", 4)
            s.timeline_reset()
            check_reset_values(s)
            s.firmware(epoch=(s.epoch + 1) % 16)

    s.good_read("last", tag=3)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_discard(s):
    """An abort of every job meets reads held by the input. In the first two runs tag 2
    has a complete read that converts and tag 1 loads the next read, created C + 144
    after the first read completes. The mark falls in the creation cycle or five
    cycles later. The input discards the complete read in M + 1 and the loading one in
    M + 2, which is an input stall, so input ready rises again in M + 3, and the status
    packet of tag 2 leaves first although its tag is higher.

    In the third run tag 1 decodes, tag 5 waits for the core and the read of tag 6 is
    complete and waits for a channel page, with the first beat of tag 7 in the input
    register. The mark falls nine cycles after Y_1, so the decode stops at Y_2. Tags 5
    and 6 are discarded in M + 1, which ends the input stall there, so the beat is taken
    in M + 2 and creates tag 7 after the mark. Tag 7 converts into the channel page of
    tag 5 once its read completes, before Y_2, and decodes from Y_2 + 1."""
    s.begin(epoch=7, iter_max=[4, 10, 10])
    for name, after in (("a", 0), ("b", 5)):
        s.timeline_reset()
        first = s.send_read(f"{name}0", s.word(GOOD_SNR), tag=2, step=0)
        s.send_read(f"{name}1", s.word(GOOD_SNR), tag=1, step=0, lead=("&",))
        mark = NEXT_READ + after
        abort_aimed(s, first, mark)
        s.add("JOIN")
        s.add("CYCLE", "tready", first, mark + 3)
        s.dropped(first, first, mark + 1)
        complete = s.expect(2, ABORTED, step=0)
        loading = s.expect(1, ABORTED, step=0)
        s.packets_seen(limit=400)
        s.add("ORDER", complete, loading)
        s.live_jobs(0)
        s.check_counters()

    s.timeline_reset()
    busy = s.bad(4)
    w, r = s.good()
    first = s.send_read("c0", busy, tag=1, step=0)
    s.send_read("c1", s.word(GOOD_SNR), tag=5, step=0)
    s.send_read("c2", s.word(GOOD_SNR), tag=6, step=0)
    s.send_read("c3", w, tag=7, step=0, lead=("&",))
    mark = s.decode_end(1) + 9
    abort_aimed(s, first, mark)
    s.add("JOIN")
    s.add("CYCLE", "tready", first, mark + 2)
    s.add("CYCLE", "c3.first", "c2", 1, 2)
    s.decoded(first, 2)
    s.dropped("c1", first, mark + 1)
    queued = s.expect(5, ABORTED, step=0)
    complete = s.expect(6, ABORTED, step=0)
    decoding = s.expect(1, ABORTED, step=0)
    s.decoded("c3", r["iterations"], s.expect_decode(7, r))
    s.packets_seen(limit=3000)
    s.add("ORDER", queued, complete, decoding)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_core(s):
    """An abort of every job meets a decode and a converted page that waits for the
    core. The mark falls two cycles before Y_1 of the decode, one cycle before it and
    in it, so the decode stops at Y_1. STATUS.busy is read at Y_1 - 1 in the first run
    and at Y_1 in the others, where the discarded page must not start a decode. The
    queue discards the waiting page in M + 1, except when that is the end decision
    Y_1, and then in Y_1 + 1. The status packet of the waiting job (tag 3) leaves first
    only in the first run, although its tag is the lower one. Two pages never wait for
    the core together, because the decode holds the other channel page up to its end
    decision, so the rule is met with one page."""
    s.begin(epoch=9, iter_max=[4, 10, 10])
    y = s.decode_end(1)
    for name, offset in (("a", -2), ("b", -1), ("c", 0)):
        s.timeline_reset()
        first = s.send_read(f"{name}0", s.bad(4), tag=4, step=0)
        s.send_read(f"{name}1", s.word(GOOD_SNR), tag=3, step=0)
        mark = y + offset
        accepted = mark - ABORT_MARK
        seen = REG["STATUS_BUSY_MASK"] if offset < -1 else 0
        read_at = y - 1 if seen else y
        s.add("AXIDELAY", 0)
        s.add("AT", first, accepted)
        s.write(REG["REG_ABORT"], REG["ABORT_ALL"], lead=delayed(0))
        s.read(REG["REG_STATUS"], seen, REG["STATUS_BUSY_MASK"],
               lead=delayed(read_at - accepted))
        s.add("JOIN")
        aimed(s, first, accepted)
        s.add("CYCLE", "ar", first, read_at)
        s.add("AXIDELAY", AXI_DELAY)
        gone = mark + 1 if mark + 1 != y else mark + 2
        s.decoded(first, 1)
        s.dropped(f"{name}1", first, gone)
        decoding = s.expect(4, ABORTED, step=0)
        queued = s.expect(3, ABORTED, step=0)
        s.packets_seen(limit=2000)
        s.add("ORDER", *((queued, decoding) if gone < y else (decoding, queued)))
        s.live_jobs(0)
        s.check_counters()

    s.timeline_reset()
    s.good_read("last", tag=3)
    s.packets_seen()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# The last page of the read starts this many cycles before the expiry, so the read
# loads from well before the mark to well after it
LOAD_LEAD = 30


def load_at_expiry(s, name, tag, limit):
    """Tag fails step 0 and its step-1 read loads, with strobes 0 and 1 sent at once and
    strobe 2 from LOAD_LEAD cycles before the read timer's expiry X = Y + READ_TIMEOUT
    + 1. The request pins Y. Gives the step-0 read, the last page and X."""
    w = s.bad(1)
    read = s.send_read(f"{name}0", w, tag=tag, step=0, last_step=1)
    s.decoded(read, 1)
    y = s.decode_end(1)
    request = s.request(tag, 1, name=f"{name}.req")
    s.add("CYCLE", request, read, y + REQ_PRESENTED)
    expiry = y + limit + EXPIRY
    s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0, 1])
    s.add("AT", read, expiry - LOAD_LEAD)
    last = s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[2], lead=("&",))
    return read, last, expiry


def abort_load_race(s, name, tag, limit, delta):
    """An ABORT of a tag whose read loads at its expiry X (load_at_expiry) sets its mark
    in X + delta. The checker pins the mark against the model's expiry and the loading
    read."""
    read, last, expiry = load_at_expiry(s, name, tag, limit)
    abort_aimed(s, read, expiry + delta, tag)
    s.add("JOIN")
    s.add("CYCLE", f"{last}.first", read, expiry - LOAD_LEAD)
    s.mark_aims.append(dict(job=len(s.plan) - 1, step=1, delta=delta))


def abort_load_run(s, name, tag, limit, delta):
    """A mark in the expiry cycle or before it ends the job ABORTED without a timeout,
    and one after the expiry is too late (TIMEOUT)."""
    abort_load_race(s, name, tag, limit, delta)
    if delta <= 0:
        s.expect(tag, ABORTED, step=1)
    else:
        s.expect(tag, TIMEOUT, step=1)
        s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.response(tag)
    s.read(REG_CNT["timeout"], s.counters["timeout"])


def race_abort_expiry(s):
    """The abort mark of a job whose step-1 read loads, set in the cycle of its read
    timer's expiry: ABORTED at the discard in the next cycle, and CNT_TIMEOUT unchanged."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    abort_load_run(s, "a", tag=1, limit=limit, delta=0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_abort_expiry_near(s):
    """The same race with the mark one cycle before the expiry, where the discard
    falls in the expiry cycle (ABORTED), and one cycle after it (TIMEOUT)."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    abort_load_run(s, "a", tag=1, limit=limit, delta=-1)
    abort_load_run(s, "b", tag=2, limit=limit, delta=1)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# The abort of every job in race_abort_turn falls this many cycles after the creation of
# the loading job
TURN_MARK = 5


def discard_turn_run(s, name, delta):
    """Tag 2's read is complete and converts while tag 1's step-0 page loads, created
    C + 144 after the first read completes. An abort of every job marks both in M, five
    cycles after the creation, and tag 1 reaches WAIT_LIMIT in M - delta. The input
    discards the complete read in M + 1 and the loading one in M + 2, so input ready
    rises in M + 3 and the status beat of tag 1 is presented in M + 7."""
    first = s.send_read(f"{name}0", s.word(GOOD_SNR), tag=2, step=0)
    s.send_read(f"{name}1", s.word(GOOD_SNR), tag=1, step=0, lead=("&",))
    s.mark_aims.append(dict(job=len(s.plan) - 1, step=0, delta=delta))

    # Written once the first read is complete, so that only tag 1 meets the limit
    s.write(REG["REG_WAIT_LIMIT"], TURN_MARK - 1 - delta)
    mark = NEXT_READ + TURN_MARK
    abort_aimed(s, first, mark)
    s.add("JOIN")
    s.add("CYCLE", "tready", first, mark + 3)
    s.dropped(first, first, mark + 1)
    complete = s.expect(2, ABORTED, step=0)
    loading = s.expect(1, ABORTED, step=0)
    s.packets_seen(limit=400)
    s.add("CYCLE", "status", first, mark + 2 + STATUS_ONLY)
    s.add("ORDER", complete, loading)
    s.write(REG["REG_WAIT_LIMIT"], 0)
    s.check_counters()


# WAIT_LIMIT of race_abort_turn, far below the 72 beats of a page
TURN_LIMIT = 30


def expiry_turn_run(s, name, delta):
    """Tag 9 fails step 0 at Y and waits for a step-1 read that never comes, and tag 1
    is created in Y by a step-0 page, so both reach WAIT_LIMIT in X = Y + WAIT_LIMIT + 1
    while tag 1 still loads. An abort of tag 1 sets its mark in X + delta and the page
    is discarded in the cycle after. Marked in X - 1, tag 1 takes no turn in X and tag
    9 expires there. Marked in X, tag 1 takes the turn of X and tag 9 expires in X + 1.
    Either way both jobs end in the cycle of the discard, and a CNT_TIMEOUT read accepted
    in X sees tag 9 only in the first run."""
    read = s.send_read(f"{name}0", s.bad(1), tag=9, step=0, last_step=1)
    waiting = len(s.plan) - 1
    s.decoded(read, 1)
    s.write(REG["REG_WAIT_LIMIT"], TURN_LIMIT)
    y = s.decode_end(1)
    s.add("AT", read, y - TAKE)
    s.send_read(f"{name}1", s.word(GOOD_SNR), tag=1, step=0, lead=("&",))
    loading = len(s.plan) - 1
    s.mark_aims.append(dict(job=loading, step=0, delta=delta))
    s.same_end.append([[loading, "ABORTED"], [waiting, "TIMEOUT"]])
    reached = y + TURN_LIMIT + EXPIRY
    mark = reached + delta
    seen = s.counters["timeout"] + int(delta < 0)
    s.add("AXIDELAY", 0)
    s.add("AT", read, mark - ABORT_MARK)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 1), lead=delayed(0))
    s.read(REG_CNT["timeout"], seen, lead=delayed(reached - mark + ABORT_MARK))
    s.add("JOIN")
    aimed(s, read, mark - ABORT_MARK)
    s.add("CYCLE", "ar", read, reached)
    s.add("CYCLE", f"{name}1.first", read, y - TAKE)
    s.add("AXIDELAY", AXI_DELAY)
    s.request(9, 1)
    low = s.expect(1, ABORTED, step=0)
    high = s.expect(9, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.add("ORDER", low, high)
    s.write(REG["REG_WAIT_LIMIT"], 0)
    s.response(9)
    s.check_counters()


def race_abort_turn(s):
    """Timer turns of jobs marked for abort while their reads load. First an abort of
    every job marks a loading job in the cycle in which it reaches WAIT_LIMIT, one
    cycle before and two cycles before, while a complete read is discarded first: it
    ends ABORTED at its discard two cycles after the mark. Then a marked loading job
    and a waiting job with a higher tag reach WAIT_LIMIT together, and the waiting job
    expires in the turn that the marked one does not take."""
    s.begin(epoch=10, iter_max=[1, 1, 10])
    for name, delta in (("a", 0), ("b", -1), ("c", -2)):
        s.timeline_reset()
        discard_turn_run(s, name, delta)
    for name, delta in (("d", -1), ("e", 0)):
        s.timeline_reset()
        expiry_turn_run(s, name, delta)
    s.add("NOREQ")
    s.live_jobs(0)


# A step-0 page of 40 beats, which ends its job INPUT_ERROR when the block takes its TLAST
SHORT_STEP0 = 40

# Cycles from the start of the background actions of a same_end_abort_* run to the
# cycle they aim at, enough for a 40-beat page
MEETING_LEAD = 50


def meeting_page(s, name, label, at, tag, input_error):
    """A step-0 page sent in the background that ends its job in the cycle at after the
    label: a 40-beat page whose TLAST is taken then (INPUT_ERROR), or a page naming the
    empty slot 3 whose first beat is taken then (BAD_PROFILE). Returns the plan job and
    the CYCLE line that checks the page after a JOIN."""
    w = s.word(GOOD_SNR)
    if input_error:
        s.raw_page(name, w, header(tag, 0, epoch=s.epoch), beats=SHORT_STEP0,
                   lead=delayed(at - SHORT_STEP0))
        shown = name
    else:
        s.raw_page(name, w, header(tag, 0, profile=3, epoch=s.epoch), lead=delayed(at - TAKE))
        shown = f"{name}.first"
    return len(s.plan) - 1, ("CYCLE", shown, label, at - TAKE)


def stopped_decode_run(s, name, waiting, decoding, created, timer):
    """Tag waiting fails step 0 and waits for its step-1 read. Tag decoding then decodes
    with two iterations allowed and is marked 100 cycles before Y_1, so it ends ABORTED
    at Y_1. In that cycle the waiting job ends READ_ERROR by an error response and a
    40-beat step-0 page of tag created ends INPUT_ERROR at its TLAST, or with timer the
    waiting job reaches WAIT_LIMIT and a page of tag created names the empty slot 3."""
    lead = s.decode_end(2) + 50
    if timer:
        s.write(REG["REG_WAIT_LIMIT"], lead + BEATS - 2 + s.decode_end(1) - s.decode_end(2))
    read = s.failed_step0(f"{name}.w", s.bad(2), tag=waiting, iterations=2)
    jobs = [len(s.plan) - 1]
    s.add("AT", read, lead)
    read = s.send_read(f"{name}.d", s.bad(2), tag=decoding, step=0)
    jobs.append(len(s.plan) - 1)
    s.decoded(read, 1)
    y = s.decode_end(1)
    abort_aimed(s, read, y - 100, tag=decoding)
    s.add("AT", read, y - MEETING_LEAD)
    s.add("MARK", s.label(f"{name}.mark"))
    job, check = meeting_page(s, f"{name}.c", f"{name}.mark", MEETING_LEAD, created,
                              input_error=not timer)
    jobs.append(job)
    if not timer:
        s.add(*delayed(MEETING_LEAD), "RSP", s.label(f"{name}.rsp"), waiting, 1, s.epoch)
    s.add("JOIN")
    s.add(*check)
    if not timer:
        s.add("CYCLE", "rsp", read, y)
    causes = ("TIMEOUT", "BAD_PROFILE") if timer else ("READ_ERROR", "INPUT_ERROR")
    s.same_end.append([[jobs[0], causes[0]], [jobs[1], "ABORTED"], [jobs[2], causes[1]]])
    packets = [s.expect(waiting, TIMEOUT if timer else READ_ERROR, step=1),
               s.expect(decoding, ABORTED, step=0),
               s.expect(created, BAD_PROFILE if timer else INPUT_ERROR, step=0,
                        profile=3 if timer else 0)]
    s.counters["timeout"] += int(timer)
    s.packets_seen(limit=400)
    s.add("ORDER", *packets)
    s.add("CYCLE", "status", read, y + STATUS_ONLY + 2)
    if timer:
        s.write(REG["REG_WAIT_LIMIT"], 0)
        s.response(waiting)
    s.add("NOREQ")
    s.check_counters()


def same_end_abort_decode(s):
    """An abort that stops a decode meets the other causes of a job's end in its cycle
    Y_1: an error response and an input error, then a WAIT_LIMIT expiry and a job
    created on an invalid profile. The three status beats of each run follow in tag
    order."""
    s.begin(epoch=11, iter_max=[2, 1, 10])
    stopped_decode_run(s, "a", waiting=3, decoding=12, created=25, timer=False)
    stopped_decode_run(s, "b", waiting=5, decoding=14, created=27, timer=True)
    s.live_jobs(0)


def discarded_page_run(s, name, waiting, decoding, queued, created, timer):
    """Tag waiting fails step 0 and waits for its step-1 read. Tag decoding then decodes
    while the converted page of tag queued waits for the core, and tag queued is marked
    in M, 30 cycles before the end decision, so its page is discarded in M + 1. In that
    cycle the waiting job reaches WAIT_LIMIT and a page of tag created names the empty
    slot 3, or without timer the waiting job gets an error response and a 40-beat
    step-0 page of tag created ends INPUT_ERROR at its TLAST. The decode fails with
    its full packet 29 cycles later."""
    lead = s.decode_end(1) + 50
    mark = s.decode_end(1) - QUEUED_ABORT_LEAD

    # Counted from the cycle after the waiting job's end decision
    if timer:
        s.write(REG["REG_WAIT_LIMIT"], lead + BEATS - 1 + mark - s.decode_end(1))
    read = s.failed_step0(f"{name}.w", s.bad(1), tag=waiting)
    jobs = [len(s.plan) - 1]
    s.add("AT", read, lead)
    busy = s.bad(1)
    read = s.send_read(f"{name}.d", busy, tag=decoding, step=0)
    s.send_read(f"{name}.q", s.word(GOOD_SNR), tag=queued, step=0)
    jobs.append(len(s.plan) - 1)
    s.add("AT", read, mark - MEETING_LEAD)
    s.add("MARK", s.label(f"{name}.mark"))
    job, check = meeting_page(s, f"{name}.c", f"{name}.mark", MEETING_LEAD + 1, created,
                              input_error=not timer)
    jobs.append(job)
    if not timer:
        s.add(*delayed(MEETING_LEAD + 1), "RSP", s.label(f"{name}.rsp"), waiting, 1, s.epoch)
    abort_aimed(s, f"{name}.mark", MEETING_LEAD, tag=queued)
    s.add("JOIN")
    s.add(*check)
    if not timer:
        s.add("CYCLE", "rsp", read, mark + 1)
    causes = ("TIMEOUT", "BAD_PROFILE") if timer else ("READ_ERROR", "INPUT_ERROR")
    s.same_end.append([[jobs[0], causes[0]], [jobs[1], "ABORTED"], [jobs[2], causes[1]]])
    packets = [s.expect(waiting, TIMEOUT if timer else READ_ERROR, step=1),
               s.expect(queued, ABORTED, step=0),
               s.expect(created, BAD_PROFILE if timer else INPUT_ERROR, step=0,
                        profile=3 if timer else 0)]
    s.counters["timeout"] += int(timer)
    s.dropped(f"{name}.q", read, mark + 1)
    s.decoded(read, 1, s.expect_decode(decoding, s.decode(busy, 0)))
    s.packets_seen(limit=1000)
    s.add("ORDER", *packets, len(s.packets) - 1)
    if timer:
        s.write(REG["REG_WAIT_LIMIT"], 0)
        s.response(waiting)
    s.add("NOREQ")
    s.check_counters()


def same_end_abort_queued(s):
    """An abort that discards a page waiting for the core meets the other causes of a
    job's end in the cycle of the discard: a WAIT_LIMIT expiry and a job created on an
    invalid profile, then an error response and an input error."""
    s.begin(epoch=12, iter_max=[1, 1, 10])
    discarded_page_run(s, "a", waiting=2, decoding=20, queued=13, created=29, timer=True)
    discarded_page_run(s, "b", waiting=4, decoding=21, queued=15, created=30, timer=False)
    s.live_jobs(0)


# Status beats held at the output and let through one at a time. OUT runs are started
# this many cycles ahead of the aimed handshake, so that reads and checks can be aimed
# at the cycles before it.
PULSE_LEAD = 8

# A status-only beat of a job that ends in E is presented from E + 5 on an idle output,
# and the beat behind it from the cycle after that beat's handshake. The jobs of a run
# wait for their reads, so they end where the abort mark is set, ABORT_MARK cycles
# after the ABORT write that is accepted ABORT_LEAD cycles after the run's mark.
STATUS_ONLY = 5
ABORT_LEAD = 10
STATUS_END = ABORT_LEAD + ABORT_MARK

# Handshakes of held status-only beats, far enough apart for a read around each
STATUS_GAP = 12


def pulse(s, label, at, hold=0, checks=(), valid=()):
    """Output ready high in the one cycle at cycles after the label and held with hold
    from the next cycle. checks and valid hold (offset, level) pairs of irq_o and of
    m_axis_tvalid_o, checked in the cycles at + offset."""
    s.add("AT", label, at - PULSE_LEAD)
    s.add(*delayed(PULSE_LEAD), "OUT", 1)
    s.add(*delayed(PULSE_LEAD + 1), "OUT", hold)
    for offset, level in checks:
        s.add(*delayed(PULSE_LEAD + offset), "IRQ", int(level))
    for offset, level in valid:
        s.add(*delayed(PULSE_LEAD + offset), "VALID", int(level))


def race_irq_packet(s):
    """The PACKET bit of IRQ_STATUS takes the handshake of a status beat, which the
    output moves by holding ready low. In the first runs a decode packet leaves its
    payload and its status beat is accepted by a one-cycle pulse of ready in the first
    cycle it is presented, Y + 2 + 2K, with a read of IRQ_STATUS accepted one cycle
    before the handshake, in it and one cycle after. irq_o rises in the cycle after the
    handshake.

    Then two waiting jobs are aborted together. The first status-only beat is accepted
    in the first cycle it is presented, E + 5, and read as above, and the second one must
    be presented from the next cycle and waits. A W1C write of PACKET accepted in cycle
    a executes in a + 1 and clears the events before it, and the second handshake falls
    in a - 1 to a + 2. It is kept from a + 1 on, so irq_o is low in a + 2 unless the
    handshake falls in a + 1, and high again in a + 3 for one in a + 2."""
    s.begin(epoch=5, iter_max=[1, 10, 10])
    packet, status = REG["IRQ_PACKET"], REG["REG_IRQ_STATUS"]
    s.write(REG["REG_IRQ_ENABLE"], packet)
    beats = s.profile.payload_symbols // 32

    # Status beat of a decode packet
    for n, offset in enumerate(AROUND):
        tag = 1 + n
        s.timeline_reset()
        s.write(status, packet)
        s.read(status, 0, packet)
        s.add("OUT", "last")
        w, r = s.good(1)
        read = s.send_read(f"d{n}", w, tag=tag, step=0)
        s.decoded(read, r["iterations"], s.expect_decode(tag, r))
        at = s.decode_end(r["iterations"]) + 2 + beats
        pulse(s, read, at, "last", ((0, 0), (1, 1)))
        read_aimed(s, read, at + offset, status, packet if offset >= 0 else 0, packet)
        s.add("JOIN")
        s.add("CYCLE", "status", read, at)
        s.add("OUT", 1)
        s.packets_seen()
        s.read(status, packet, packet)

    # Status-only packets, the second one racing a W1C write
    runs = ((-1, -1), (0, 0), (1, -1), (2, 0))
    for n, (late, offset) in enumerate(runs):
        tags = (4 + n, 20 - n)
        s.timeline_reset()
        s.write(status, packet)
        s.read(status, 0, packet)
        for tag in tags:
            read = s.send_read(f"w{n}.{tag}", s.bad(1), tag=tag, step=0, last_step=1)
            s.decoded(read, 1)
        for tag in tags:
            s.request(tag, 1)
        s.add("OUT", 0)
        packets = [s.expect(tag, ABORTED, step=1) for tag in sorted(tags)]
        mark = s.label(f"w{n}")
        s.add("MARK", mark)

        # The pulse goes first, because its start lies before the abort's acceptance
        first = STATUS_END + STATUS_ONLY
        pulse(s, mark, first, 0, ((0, 0), (1, 1)), ((-1, 0), (0, 1), (1, 1)))
        write_aimed(s, mark, ABORT_LEAD, REG["REG_ABORT"], REG["ABORT_ALL"])
        read_aimed(s, mark, first + offset, status, packet if offset >= 0 else 0, packet)
        s.add("JOIN")
        s.add("CYCLE", "status", mark, first)

        cleared = first + STATUS_GAP
        kept = late >= EXECUTE
        pulse(s, mark, cleared + late, 0,
              ((1 - late, 1), (2 - late, late == EXECUTE), (3 - late, kept)))
        s.add("AXIDELAY", 0)
        s.add("AT", mark, cleared)
        s.write(status, packet)
        aimed(s, mark, cleared)
        s.add("JOIN")
        s.add("AXIDELAY", AXI_DELAY)
        s.add("CYCLE", "status", mark, cleared + late)
        s.read(status, packet if kept else 0, packet)

        s.add("OUT", 1)
        s.packets_seen()
        s.add("ORDER", *packets)
        for tag in tags:
            s.response(tag)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def live_reads(spans, at, profile=None):
    """Live jobs that a read accepted in cycle at sees, of one profile or of all. A job
    counts from its creation cycle to the cycle before its status handshake."""
    return sum(1 for created, ended, slot in spans
               if created <= at < ended and profile in (None, slot))


def race_live_release(s):
    """The live jobs of STATUS and PROF_STATUS drop in the cycle of the handshake of a
    job's status beat, and its tag is free from the next cycle. Four jobs on profiles 0
    and 1 wait for step-1 reads and are aborted together, and their status-only packets
    are let through one at a time, lowest tag first. The first beat must be presented
    from E + 5 and every later one from the cycle after the handshake of the beat ahead
    of it. Every handshake gets one read per run, STATUS and PROF_STATUS in turn, in the
    cycle before it or in it.

    In each run a step-0 page for the tag of one released job has its first beat taken
    in the cycle of that job's handshake, where the tag is still live (a step-0 page
    with a live tag, counted in CNT_PROTO_ERR), or one cycle later, where it creates a
    new job that decodes."""
    s.begin(epoch=10, iter_max=[1, 10, 10])
    s.load_profile(1)
    s.commit_good(1)
    jobs = ((3, 0), (6, 1), (11, 0), (14, 1))
    live = REG["STATUS_LIVE_MASK"]
    runs = ((-1, 0, 0), (0, 0, 0), (-1, 1, 1), (0, 1, 1))
    for n, (offset, turn, reused) in enumerate(runs):
        s.timeline_reset()
        for tag, slot in jobs:
            read = s.send_read(f"l{n}.{tag}", s.bad(1), tag=tag, step=0, profile=slot,
                               last_step=1)
            s.decoded(read, 1, profile=slot)
        for tag, _ in jobs:
            s.request(tag, 1)
        s.live_jobs(len(jobs))
        s.add("OUT", 0)
        packets = [s.expect(tag, ABORTED, step=1, profile=slot) for tag, slot in jobs]
        mark = s.label(f"l{n}")
        s.add("MARK", mark)

        # Page for a released tag, which gets a new job from the cycle after the handshake
        handshakes = [STATUS_END + STATUS_ONLY + STATUS_GAP * k for k in range(len(jobs))]
        tag, slot = jobs[reused]
        taken = handshakes[reused] + offset + 1
        spans = [(-1, at, profile) for at, (_, profile) in zip(handshakes, jobs)]
        page = f"l{n}.new"
        w, r = s.good(1)
        s.send_read(page, w, tag=tag, step=0, profile=slot, lead=delayed(taken - TAKE))
        if offset == 0:
            spans.append((taken, float("inf"), slot))
            s.decoded(page, r["iterations"], s.expect_decode(tag, r, profile=slot),
                      profile=slot)
        else:
            s.counters["proto_err"] += 1

        # One read per handshake, STATUS and PROF_STATUS in turn
        for k, at in enumerate(handshakes):
            valid = ((-1, 0),) if k == 0 else ()
            pulse(s, mark, at, valid=valid + ((0, 1), (1, int(k + 1 < len(jobs)))))
            if k == 0:
                write_aimed(s, mark, ABORT_LEAD, REG["REG_ABORT"], REG["ABORT_ALL"])
            read_at = at + offset
            if (k + turn) % 2 == 0:
                read_aimed(s, mark, read_at, REG["REG_STATUS"],
                           field("STATUS_LIVE", live_reads(spans, read_at)), live)
            else:
                profile = jobs[k][1]
                read_aimed(s, mark, read_at, REG["REG_PROF_STATUS"](profile),
                           PROF_VALID | field("PROF_STATUS_LIVE",
                                              live_reads(spans, read_at, profile)),
                           PROF_FLAGS_LIVE)
            s.add("CYCLE", "status", mark, at)
        s.add("JOIN")
        s.add("CYCLE", f"{page}.first", mark, taken - TAKE)

        s.add("OUT", 1)
        s.packets_seen()
        s.add("ORDER", *packets)
        for tag, _ in jobs:
            s.response(tag)
        proto = REG["IRQ_PROTO_ERR"]
        s.read(REG["REG_IRQ_STATUS"], proto if offset < 0 else 0, proto)
        s.write(REG["REG_IRQ_STATUS"], proto)
        s.live_jobs(0)
        s.check_counters()
    s.add("NOREQ")


def written_before(s, addr):
    """Writes to the address that the script has made so far. The trace shows them in
    the same order."""
    key = f"{addr:04x}"
    count = 0
    for line in s.lines:
        tokens = line.split()
        if "W" in tokens and tokens[tokens.index("W") + 1] == key:
            count += 1
    return count


def aim_write(s, addr, resp, reason, job=None, offset=0):
    """Names the next write to the address for the checker, which fails the case unless
    the model allows it the one response given, for the reason given: live, committing,
    other or idle, or handshake with the status handshake H of plan job job, executed
    in H + offset."""
    s.write_aims.append(dict(addr=addr, nth=written_before(s, addr), resp=resp, reason=reason,
                             job=job, offset=offset))


def flow_kestrel(s):
    """Profile writes aimed at the edges of a job's reference to slot 1 and at a commit
    of slot 1. A job on slot 1 decodes while status beats are held at the output, and
    its status beat is accepted by a one-cycle pulse of ready in the first cycle it is
    presented, Y + 2 + 2K, which is H. A write of PROF_ROWS or PROF_ENTRY of slot 1
    executed in H is refused, because the job references its slot up to and including
    H, and one executed in H + 1 is taken and clears the valid bit.

    While the first job decodes, PROF_COMMIT of slot 1 with bit 0 clear is refused and
    writes of PROF_STATUS and PROF_TIMING are answered OKAY. The recommit after the
    accepted PROF_ROWS write meets PROF_COMMIT of slots 1 and 2 with bit 0 clear, both
    refused, and PROF_STATUS and PROF_TIMING writes, answered OKAY, before a read shows
    the commit still busy. With nothing committing, PROF_COMMIT with bit 0 clear is
    answered OKAY and starts no commit."""
    s.begin(epoch=9, iter_max=[1, 10, 10])
    s.load_profile(1)
    s.commit_good(1)
    beats = s.profile.payload_symbols // 32
    rows, _, words = s.profile.register_words()
    commit = {slot: REG["REG_PROF_COMMIT"](slot) for slot in (1, 2)}
    status = {slot: REG["REG_PROF_STATUS"](slot) for slot in (1, 2)}
    timing = REG["REG_PROF_TIMING"](1)
    timing_word = field("PROF_TIMING_ITER", s.timing.t_iter) | field("PROF_TIMING_FIXED", s.timing.t_fixed)
    ones = 0xFFFFFFFF

    runs = ((REG["REG_PROF_ROWS"](1), rows, 0), (REG["REG_PROF_ROWS"](1), rows, 1),
            (REG["REG_PROF_ENTRY"](1, 0, 0), words[0][0], 0),
            (REG["REG_PROF_ENTRY"](1, 0, 0), words[0][0], 1))
    for n, (addr, data, late) in enumerate(runs):
        tag = 1 + n
        s.timeline_reset()
        s.add("OUT", "last")
        w, r = s.good(1)
        read = s.send_read(f"k{n}", w, tag=tag, step=0, profile=1)
        s.decoded(read, r["iterations"], s.expect_decode(tag, r, profile=1), profile=1)
        job = len(s.plan) - 1

        # Writes that meet the job's reference while it decodes
        if n == 0:
            aim_write(s, commit[1], "SLVERR", "live")
            s.write(commit[1], 0, "SLVERR")
            aim_write(s, status[1], "OKAY", "live")
            s.write(status[1], ones)
            aim_write(s, timing, "OKAY", "live")
            s.write(timing, ones)
            s.read(status[1], PROF_VALID | field("PROF_STATUS_LIVE", 1), PROF_FLAGS_LIVE)
            s.read(timing, timing_word)

        at = s.decode_end(r["iterations"]) + 2 + beats
        pulse(s, read, at, "last")
        resp = "OKAY" if late else "SLVERR"
        aim_write(s, addr, resp, "handshake", job, late)
        write_aimed(s, read, at + late - EXECUTE, addr, data, resp=resp)
        s.add("JOIN")
        s.add("CYCLE", "status", read, at)
        s.add("OUT", 1)
        s.packets_seen()
        if not late:
            s.read(status[1], PROF_VALID, PROF_FLAGS_LIVE)
            continue

        # The accepted write cleared the valid bit, and slot 1 commits again
        s.read(status[1], 0, PROF_FLAGS_LIVE)
        s.write(commit[1], REG["PROF_COMMIT_GO"])
        if n == 1:
            s.add("AXIDELAY", 0)
            aim_write(s, commit[1], "SLVERR", "committing")
            s.write(commit[1], 0, "SLVERR")
            aim_write(s, commit[2], "SLVERR", "other")
            s.write(commit[2], 0, "SLVERR")
            aim_write(s, status[1], "OKAY", "committing")
            s.write(status[1], ones)
            aim_write(s, timing, "OKAY", "committing")
            s.write(timing, ones)
            s.add("AXIDELAY", AXI_DELAY)
            # The commit's end is judged from the trace, so the model needs a busy read
            # after the aimed writes
            s.read(status[1], PROF_BUSY, 0)
        s.poll(status[1], PROF_VALID, PROF_VALID | PROF_BUSY)
        s.read(status[1], PROF_VALID, PROF_STATE)
        s.read(timing, timing_word)
        s.read(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_DONE"], REG["IRQ_COMMIT_DONE"])
        s.write(REG["REG_IRQ_STATUS"], REG["IRQ_COMMIT_DONE"])

    # Nothing commits and no job is live: bit 0 clear starts no commit
    for slot, valid in ((2, 0), (1, PROF_VALID)):
        aim_write(s, commit[slot], "OKAY", "idle")
        s.write(commit[slot], 0)
        s.read(status[slot], valid, PROF_STATE_LIVE)
    s.read(REG["REG_IRQ_STATUS"], 0, IRQ_COMMIT)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def flow_dipper(s):
    """Profile table writes aimed at the status handshake H of status-only packets. Two
    jobs on slot 1 wait for their step-1 reads and are aborted, and two step-0 pages name
    slot 2, which holds no valid profile, so their jobs end BAD_PROFILE at creation.
    Each status-only beat is held at the output and accepted by a one-cycle pulse of
    ready in the first cycle it is presented, E + 5, which is H. A table write of the
    job's slot executed in H is refused, because the job references its slot up to and
    including H, whatever its outcome, and one executed in H + 1 is taken. The writes are
    PROF_DEG, except the last, a PROF_ENTRY write of slot 2."""
    s.begin(epoch=11, iter_max=[1, 10, 10])
    s.load_profile(1)
    s.commit_good(1)
    _, degrees, words = s.profile.register_words()
    deg_mask = REG["PROF_DEG_MASK"]
    status = {slot: REG["REG_PROF_STATUS"](slot) for slot in (1, 2)}
    first = STATUS_END + STATUS_ONLY

    # Aborted jobs on slot 1: PROF_DEG in H, refused, and in H + 1, taken
    degree = REG["REG_PROF_DEG"](1, 3)
    for n, late in enumerate((0, 1)):
        tag = 2 + n
        s.timeline_reset()
        read = s.send_read(f"a{n}", s.bad(1), tag=tag, step=0, profile=1, last_step=1)
        s.decoded(read, 1, profile=1)
        job = len(s.plan) - 1
        s.request(tag, 1)
        s.add("OUT", 0)
        s.expect(tag, ABORTED, step=1, profile=1)
        mark = s.label(f"abort{n}")
        s.add("MARK", mark)
        pulse(s, mark, first, 0)
        write_aimed(s, mark, ABORT_LEAD, REG["REG_ABORT"], tag)
        resp = "OKAY" if late else "SLVERR"
        data = degrees[3] if late else degrees[3] ^ 1
        aim_write(s, degree, resp, "handshake", job, late)
        write_aimed(s, mark, first + late - EXECUTE, degree, data, resp=resp)
        s.add("JOIN")
        s.add("CYCLE", "status", mark, first)
        s.add("OUT", 1)
        s.packets_seen()
        s.response(tag)
        s.read(degree, degrees[3], deg_mask)
        s.read(status[1], 0 if late else PROF_VALID, PROF_FLAGS_LIVE)
    s.commit_good(1)

    # BAD_PROFILE jobs on slot 2: PROF_DEG in H, refused, and PROF_ENTRY in H + 1, taken
    degree, entry = REG["REG_PROF_DEG"](2, 0), REG["REG_PROF_ENTRY"](2, 0, 0)
    s.write(degree, degrees[0])
    taken = PAGE_LEAD + TAKE
    runs = ((degree, degrees[0] ^ 1, 0), (entry, words[0][0], 1))
    for n, (addr, data, late) in enumerate(runs):
        tag = 6 + n
        s.timeline_reset()
        s.add("OUT", 0)
        mark = s.label(f"b{n}")
        s.add("MARK", mark)
        page = s.send_read(f"b{n}.page", s.good(1)[0], tag=tag, step=0, profile=2, lead=delayed(PAGE_LEAD))
        job = len(s.plan) - 1
        s.expect(tag, BAD_PROFILE, step=0, profile=2)
        pulse(s, mark, taken + STATUS_ONLY, 0)
        resp = "OKAY" if late else "SLVERR"
        aim_write(s, addr, resp, "handshake", job, late)
        write_aimed(s, mark, taken + STATUS_ONLY + late - EXECUTE, addr, data, resp=resp)
        s.add("JOIN")
        s.add("CYCLE", f"{page}.first", mark, PAGE_LEAD)
        s.add("CYCLE", "status", mark, taken + STATUS_ONLY)
        s.add("OUT", 1)
        s.packets_seen()
        s.read(addr, degrees[0] if addr == degree else data, deg_mask if addr == degree else ENTRY_MASK)
        s.read(status[2], 0, PROF_FLAGS_LIVE)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def queue_end_run(s, name, waiting, other, late):
    """The job of tag waiting fails step 0 while the tag's previous request is still
    outstanding, and the response that closes that request comes in the end decision Y
    of a failed decode of tag other, a higher tag. An abort mark on the waiting job set
    late cycles after Y ends it."""
    w = s.bad(1)
    s.failed_step0(f"{name}.lost", w, tag=waiting)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", waiting))
    s.expect(waiting, ABORTED, step=1)
    s.packets_seen(limit=400)

    w = s.bad(1)
    held = s.send_read(f"{name}.held", w, tag=waiting, step=0, last_step=1)
    s.decoded(held, 1)
    s.add("AT", held, s.decode_end(1) + 50)
    s.add("NOREQ")

    w = s.bad(1)
    read = s.send_read(f"{name}.other", w, tag=other, step=0, last_step=1)
    s.decoded(read, 1)
    y = s.decode_end(1)
    s.add("AT", read, y - 10)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add(*delayed(10), "RSP", s.label(f"{name}.rsp"), waiting, 0, s.epoch)
    abort_aimed(s, mark, 10 + late, tag=waiting)
    s.add("JOIN")
    s.add("CYCLE", "rsp", read, y)
    s.expect(waiting, ABORTED, step=1)
    request = s.request(other, 1, name=f"{name}.req")
    s.add("CYCLE", request, read, y + REQ_PRESENTED + late)

    s.write(REG["REG_ABORT"], field("ABORT_TAG", other))
    s.expect(other, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.response(other)
    s.add("NOREQ")


def race_queue_end(s):
    """A request whose job ends in its queuing cycle Q is not queued. Tag 4 waits for
    the response to its tag's previous request, and that response and tag 4's abort
    mark both fall in the end decision of a failed decode of tag 6, so both requests
    would be queued in that cycle Y. Tag 6 must be presented in Y + 3, not behind a
    dropped request of tag 4. With the mark one cycle later (tags 8 and 10), tag 8's
    request is queued and dropped at the head in Y + 2, and tag 10 follows in Y + 4."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    queue_end_run(s, "a", waiting=4, other=6, late=0)
    queue_end_run(s, "b", waiting=8, other=10, late=1)
    s.live_jobs(0)
    s.check_counters()


def queue_timer_run(s, name, waiting, other, late, timer="WAIT_LIMIT"):
    """Tag waiting loses a step-1 read to the timer, and its next job fails while that
    request is still outstanding. The response that closes the request comes in the
    end decision Y of a failed decode of tag other, a higher tag, and the next job
    reaches its limit late cycles after Y. Its status beat pins the expiry. A
    READ_TIMEOUT is frozen while the page of tag other loads and up to C + 143 of its
    conversion."""
    lead = s.decode_end(1) + 50
    frozen = BEATS + CONV_READ if timer == "READ_TIMEOUT" else 0
    limit = lead + BEATS - 2 + late - frozen
    s.write(REG[f"REG_{timer}"], limit)
    w = s.bad(1)
    s.failed_step0(f"{name}.lost", w, tag=waiting)
    s.expect(waiting, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=limit + 400)

    w = s.bad(1)
    held = s.send_read(f"{name}.held", w, tag=waiting, step=0, last_step=1)
    s.decoded(held, 1)
    s.add("AT", held, lead)
    s.add("NOREQ")
    w = s.bad(1)
    read = s.send_read(f"{name}.other", w, tag=other, step=0, last_step=1)
    s.add("CYCLE", f"{read}.first", held, lead)
    s.decoded(read, 1)
    y = s.decode_end(1)
    s.add("AT", read, y)
    s.response(waiting, name=f"{name}.rsp")
    s.add("CYCLE", "rsp", read, y)
    s.expect(waiting, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    request = s.request(other, 1, name=f"{name}.req")
    s.add("CYCLE", request, read, y + REQ_PRESENTED + late)
    s.packets_seen(limit=400)
    s.add("CYCLE", "status", read, y + late + STATUS_ONLY)

    s.expect(other, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=limit + 400)
    s.response(other)
    s.write(REG[f"REG_{timer}"], 0)
    s.add("NOREQ")


def race_queue_timer(s):
    """race_queue_end with a timer in place of the abort. Tag 4 reaches WAIT_LIMIT in
    the cycle Y in which the response that closes its tag's previous request comes and
    tag 6 fails, so tag 4 queues nothing and tag 6 is presented in Y + 3. Tag 8 reaches
    it in Y + 1, so its request is queued and dropped at the head in Y + 2, and tag 10
    is presented in Y + 4. Tags 12 and 14 repeat the first run with READ_TIMEOUT."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    queue_timer_run(s, "a", waiting=4, other=6, late=0)
    queue_timer_run(s, "b", waiting=8, other=10, late=1)
    queue_timer_run(s, "c", waiting=12, other=14, late=0, timer="READ_TIMEOUT")
    s.live_jobs(0)
    s.check_counters()


def queue_cancel_run(s, name, holder, ahead, waiting, other, late):
    """The request port is held with the request of tag holder presented, the one of tag
    ahead at the head and the one of tag waiting behind it. An abort cancels the last,
    and the tag's next job fails. The port is ready again in cycle R = Y - 1 for the
    end decision Y of a failed decode of tag other, so ahead leaves in R and the
    cancelled request leaves the head in Y, which is Q of the next job on tag waiting.
    That job's abort mark is set late cycles after Y."""
    gap = s.decode_end(1) + 20
    s.add("REQREADY", 0)
    for n, tag in enumerate((holder, ahead, waiting)):
        read = s.send_read(f"{name}{n}", s.bad(1), tag=tag, step=0, last_step=1)
        s.decoded(read, 1)
        s.add("AT", read, gap)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", waiting))
    s.expect(waiting, ABORTED, step=1)
    s.packets_seen(limit=400)

    held = s.send_read(f"{name}.held", s.bad(1), tag=waiting, step=0, last_step=1)
    s.decoded(held, 1)
    s.add("AT", held, gap)
    read = s.send_read(f"{name}.other", s.bad(1), tag=other, step=0, last_step=1)
    s.decoded(read, 1)
    y = s.decode_end(1)
    s.add("AT", read, y - 10)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add(*delayed(9), "REQREADY", 1)
    abort_aimed(s, mark, 10 + late, tag=waiting)
    s.add("JOIN")
    s.add("CYCLE", s.request(holder, 1, name=f"{name}.holder"), read, y - 1)
    s.add("CYCLE", s.request(ahead, 1, name=f"{name}.ahead"), read, y)
    s.expect(waiting, ABORTED, step=1)
    s.add("CYCLE", s.request(other, 1, name=f"{name}.req"), read, y + REQ_PRESENTED + late)
    s.packets_seen(limit=400)

    s.write(REG["REG_ABORT"], REG["ABORT_ALL"])
    for tag in sorted((holder, ahead, other)):
        s.expect(tag, ABORTED, step=1)
    s.packets_seen(limit=400)
    for tag in (holder, ahead, other):
        s.response(tag)
    s.add("NOREQ")


def race_queue_cancel(s):
    """Q set by a cancelled request that leaves the queue. Tag 3's first job is aborted
    with its request queued behind tag 2, and the request of its next job waits for the
    cancelled one to leave the head in Y. With that job's mark in Y, it queues nothing
    and tag 5 is presented in Y + 3. With the mark in Y + 1 (tags 13 and 15) the request
    is queued and dropped at the head, and tag 15 is presented in Y + 4."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    queue_cancel_run(s, "a", holder=1, ahead=2, waiting=3, other=5, late=0)
    queue_cancel_run(s, "b", holder=11, ahead=12, waiting=13, other=15, late=1)
    s.live_jobs(0)
    s.check_counters()


def held_request(s, name, tag):
    """A step-0 read of the tag that fails and leaves its step-1 request presented and
    held at the port. Returns the codeword."""
    s.add("REQREADY", 0)
    w = s.bad(1)
    read = s.send_read(name, w, tag=tag, step=0, last_step=1)
    s.decoded(read, 1)
    s.add("AT", read, s.decode_end(1) + 100)
    return w


def race_rsp_handshake(s):
    """A request is outstanding from the cycle after its handshake. An error response of
    tag 4 in the handshake cycle of tag 4's request is dropped and counted, the job
    keeps waiting until an abort ends it, and the request stays outstanding, so the
    tag's next request is held back until a good response closes it. One cycle after
    the handshake, an error response of tag 5 closes its request and ends the job
    READ_ERROR."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    for name, tag, delay in (("a", 4, 0), ("b", 5, 1)):
        held_request(s, f"{name}0", tag)
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        s.add(*delayed(delay), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
        s.add("REQREADY", 1)
        s.add("JOIN")
        request = s.request(tag, 1, name=f"{name}.req")
        s.add("CYCLE", request, mark, 0)
        s.add("CYCLE", "rsp", mark, delay)
        if delay == 0:
            s.counters["rsp_drop"] += 1
            s.add("WAIT", 100)
            s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
            s.expect(tag, ABORTED, step=1)
        else:
            s.expect(tag, READ_ERROR, step=1)
        s.packets_seen(limit=400)
        s.check_counters()

    # The first request of tag 4 is still outstanding
    w = s.bad(1)
    read = s.send_read("c0", w, tag=4, step=0, last_step=1)
    s.decoded(read, 1)
    s.add("AT", read, s.decode_end(1) + 100)
    s.add("NOREQ")
    s.response(4, name="c.close")
    s.request(4, 1, name="c.req")
    s.add("CYCLE", "c.req", "c.close", REQ_PRESENTED)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", 4))
    s.expect(4, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.response(4)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_rsp_good(s):
    """A good response of tag 4 in the handshake cycle of its request is dropped and
    counted. The request stays outstanding, so the read still arrives and decodes, and
    the tag's next request waits for a second response, then leaves three cycles after
    it. One cycle after the handshake, a good response of tag 5 closes its request, and
    the tag's next request leaves three cycles after its end decision."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    for name, tag, delay in (("a", 4, 0), ("b", 5, 1)):
        w = held_request(s, f"{name}0", tag)
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        s.add(*delayed(delay), "RSP", s.label(f"{name}.rsp"), tag, 0, s.epoch)
        s.add("REQREADY", 1)
        s.add("JOIN")
        request = s.request(tag, 1, name=f"{name}.req")
        s.add("CYCLE", request, mark, 0)
        s.add("CYCLE", "rsp", mark, delay)
        s.counters["rsp_drop"] += int(delay == 0)
        s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1)
        s.decoded_step(f"{name}1", w, tag=tag, step=1)
        s.packets_seen()
        s.check_counters()

        # The tag's next job
        read = s.send_read(f"{name}2", s.bad(1), tag=tag, step=0, last_step=1)
        s.decoded(read, 1)
        if delay == 0:
            s.add("AT", read, s.decode_end(1) + 100)
            s.add("NOREQ")
            s.response(tag, name=f"{name}.close")
            s.add("CYCLE", s.request(tag, 1, name=f"{name}.next"), f"{name}.close", REQ_PRESENTED)
        else:
            s.add("CYCLE", s.request(tag, 1, name=f"{name}.next"), read,
                  s.decode_end(1) + REQ_PRESENTED)
        s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
        s.expect(tag, ABORTED, step=1)
        s.packets_seen(limit=400)
        s.response(tag)
        s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# A short page of a step-1 read, whose TLAST shows the input error
SHORT_PAGE = 40


def input_error_response(s, name, tag, delay):
    """A step-1 read of the tag whose first page ends with TLAST on beat 40, and an error
    response delay cycles after the cycle in which the block takes that beat."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add("&", "PAGE", s.label(f"{name}1"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
          s.page(s.strobes(w, 1)[0][0]), SHORT_PAGE)
    shown = SHORT_PAGE - 1 + TAKE
    s.add(*delayed(shown + delay), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1", mark, SHORT_PAGE - 1)
    s.add("CYCLE", "rsp", mark, shown + delay)
    s.expect(tag, INPUT_ERROR if delay >= 0 else READ_ERROR, step=1)
    s.packets_seen(limit=400)


def intrusion_response(s, name, tag, other, delay):
    """A step-1 read of the tag stops after strobe 0, and a step-0 page of another tag
    starts. Its first beat waits in the input register in the cycle in which the stopped
    read ends INPUT_ERROR, and an error response of the tag comes delay cycles after
    that cycle."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0])
    s.add("WAIT", 10)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    good, result = s.good()
    read = s.send_read(f"{name}.other", good, tag=other, step=0, lead=delayed(PAGE_LEAD))
    s.add(*delayed(PAGE_LEAD + TAKE + delay), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    s.add("JOIN")
    s.add("CYCLE", f"{read}.first", mark, PAGE_LEAD)
    s.add("CYCLE", "rsp", mark, PAGE_LEAD + TAKE + delay)
    s.expect(tag, INPUT_ERROR if delay >= 0 else READ_ERROR, step=1)
    s.decoded(read, result["iterations"], s.expect_decode(other, result))
    s.packets_seen(limit=3000)


def input_error_timer(s, name, tag, limit, late):
    """A step-1 read whose first page ends with TLAST on beat 40, taken late cycles
    after the read timer's expiry."""
    w = s.bad(1)
    read = s.failed_step0(f"{name}0", w, tag=tag)
    expiry = s.decode_end(1) + limit + EXPIRY
    s.add("AT", read, expiry + late - TAKE - (SHORT_PAGE - 1))
    s.add("PAGE", s.label(f"{name}1"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
          s.page(s.strobes(w, 1)[0][0]), SHORT_PAGE)
    s.add("CYCLE", f"{name}1", read, expiry + late - TAKE)
    if late <= 0:
        s.expect(tag, INPUT_ERROR, step=1)
    else:
        s.expect(tag, TIMEOUT, step=1)
        s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.response(tag)


def race_input_error(s):
    """An input error of a step-1 read meets an error response or the read timer of its
    job in one cycle, and the job ends INPUT_ERROR. The error shows at TLAST of a
    40-beat page, and at the first beat of a page of another read while the read is
    incomplete. An error response one cycle earlier ends the job READ_ERROR, and a
    TLAST taken one cycle after the expiry finds it ended TIMEOUT."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    for name, tag, delay in (("a", 1, 0), ("b", 2, -1)):
        input_error_response(s, name, tag, delay)
        s.timeline_reset()
    for name, tag, other, delay in (("c", 3, 5, 0), ("d", 4, 6, -1)):
        intrusion_response(s, name, tag, other, delay)
        s.timeline_reset()
    limit = 300
    s.write(REG["REG_READ_TIMEOUT"], limit)
    for name, tag, late in (("e", 7, 0), ("f", 8, 1)):
        input_error_timer(s, name, tag, limit, late)
        s.timeline_reset()
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# Beat of a step-1 page whose header changes from there on, and the beat of each kind
# of input error that shows it
HEADER_CHANGE = 40
ERROR_BEAT = {"short": SHORT_PAGE - 1, "header": HEADER_CHANGE, "strobe": 0, "first": 0}


def step1_error_setup(s, name, tag, kind):
    """Tag fails step 0 and requests step 1, and for a strobe out of order the strobe-0
    page goes first, whole. Returns the codeword and the label of a mark set after
    that."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    if kind == "strobe":
        s.add("PAGE", s.label(f"{name}1.0"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
              s.page(s.strobes(w, 1)[0][0]), BEATS)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    return w, mark


def broken_page(s, name, word, tag, kind, lead=()):
    """The step-1 page that shows an input error of the kind: TLAST of a 40-beat page
    (short), a header change at beat 40 (header), strobe 2 in the place of strobe 1
    (strobe) or strobe 1 in the place of strobe 0 (first). Returns the beat that shows
    the error."""
    strobe = {"strobe": 2, "first": 1}.get(kind, 0)
    hdr = header(tag, 1, strobe, epoch=s.epoch)
    fields = [*lead, "PAGE", s.label(f"{name}1"), f"{hdr:05x}", s.page(s.strobes(word, 1)[0][strobe]),
              SHORT_PAGE if kind == "short" else BEATS]
    if kind == "header":
        fields += [HEADER_CHANGE, f"{hdr ^ 1 << 10:05x}"]
    s.add(*fields)
    return ERROR_BEAT[kind]


def error_meets_response(s, name, tag, kind):
    """A step-1 read whose input error of the kind meets an error response in the cycle
    in which the block takes the beat that shows it."""
    w, mark = step1_error_setup(s, name, tag, kind)
    shown = PAGE_LEAD + broken_page(s, name, w, tag, kind, delayed(PAGE_LEAD)) + TAKE
    s.add(*delayed(shown), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD)
    s.add("CYCLE", "rsp", mark, shown)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="input_error", delta=0))
    s.expect(tag, INPUT_ERROR, step=1)
    s.packets_seen(limit=400)


def error_meets_timer(s, name, tag, kind, limit):
    """A step-1 read whose input error of the kind meets its read timer's expiry."""
    w, _ = step1_error_setup(s, name, tag, kind)
    expiry = s.decode_end(1) + limit + EXPIRY
    beat = ERROR_BEAT[kind]
    s.add("AT", f"{name}0", expiry - TAKE - beat)
    broken_page(s, name, w, tag, kind)
    s.add("CYCLE", f"{name}1.first", f"{name}0", expiry - TAKE - beat)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="expiry", base="input_error", delta=0))
    s.expect(tag, INPUT_ERROR, step=1)
    s.packets_seen(limit=400)
    s.response(tag)


def race_input_error_kinds(s):
    """race_input_error with a strobe out of order and a header change: each meets an
    error response and the read timer of its job in the cycle in which the block takes
    the beat that shows it, and the job ends INPUT_ERROR."""
    s.begin(epoch=11, iter_max=[1, 1, 10])
    for name, tag, kind in (("a", 1, "strobe"), ("b", 2, "header")):
        error_meets_response(s, name, tag, kind)
        s.timeline_reset()
    limit = 400
    s.write(REG["REG_READ_TIMEOUT"], limit)
    for name, tag, kind in (("c", 3, "strobe"), ("d", 4, "header")):
        error_meets_timer(s, name, tag, kind, limit)
        s.timeline_reset()
    s.write(REG["REG_READ_TIMEOUT"], 0)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def abort_meets_error(s, name, tag, kind, delta):
    """An abort mark set delta cycles after the block takes the beat of a step-1 read
    that shows an input error of the kind. A mark in that cycle ends the job ABORTED
    there, a loading read because the error drops it and a read whose first beat shows
    the error, which still waits, at once. A mark one cycle later finds the job ended
    INPUT_ERROR."""
    w, mark = step1_error_setup(s, name, tag, kind)
    shown = PAGE_LEAD + broken_page(s, name, w, tag, kind, delayed(PAGE_LEAD)) + TAKE
    abort_aimed(s, mark, shown + delta, tag)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD)
    waits = kind == "first"
    if delta > 0:
        s.expect(tag, INPUT_ERROR, step=1)
        end = 0
    else:
        s.expect(tag, ABORTED, step=1)
        end = delta + (0 if waits or delta == 0 else 1)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="mark", base="input_error",
                             delta=delta, loading=not waits, end=end))
    s.packets_seen(limit=400)
    s.response(tag)


def race_abort_input_error(s):
    """An abort mark in the cycle in which the block takes the beat that shows an input
    error of the job's step-1 read: TLAST of a short page, a header change and a strobe
    out of order while the read loads, and a strobe out of order on the first page while
    the job still waits. The job ends ABORTED in the mark cycle. With the mark a cycle
    later it ends INPUT_ERROR."""
    s.begin(epoch=12, iter_max=[1, 1, 10])
    for name, tag, kind, delta in (("a", 1, "short", 0), ("b", 2, "header", 0), ("c", 3, "strobe", 0),
                                   ("d", 4, "first", 0), ("e", 5, "header", 1), ("f", 6, "first", 1)):
        abort_meets_error(s, name, tag, kind, delta)
        s.timeline_reset()
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


# The abort mark of race_mark_read_error falls where the block takes this beat of the
# first step-1 page
MARK_BEAT = 40


def response_meets_mark(s, name, tag, delta):
    """An error response delta cycles after the abort mark of a job whose step-1 read
    loads. From the mark up to the discard in the next cycle the job ends ABORTED at the
    discard, and a response a cycle before the mark ends it READ_ERROR."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add(*delayed(PAGE_LEAD), "PAGE", s.label(f"{name}1"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
          s.page(s.strobes(w, 1)[0][0]), BEATS)
    at = PAGE_LEAD + MARK_BEAT + TAKE
    s.add(*delayed(at + delta), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    abort_aimed(s, mark, at, tag)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD)
    s.add("CYCLE", "rsp", mark, at + delta)
    outcome, end = (READ_ERROR, -1) if delta < 0 else (ABORTED, 1)
    s.expect(tag, outcome, step=1)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="mark", delta=delta,
                             loading=True, end=end))
    s.packets_seen(limit=400)


def response_meets_discard(s, name, tag, other):
    """An abort of every job marks a loading step-1 read of the tag and a complete
    step-0 read of the other tag in M. The input discards the complete read in M + 1 and
    the loading one in M + 2, and an error response of the tag in M + 1 meets the job
    while it waits for its discard."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    first = s.send_read(f"{name}.other", s.word(GOOD_SNR), tag=other, step=0)
    s.add("&", "PAGE", s.label(f"{name}1"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
          s.page(s.strobes(w, 1)[0][0]), BEATS)
    mark = NEXT_READ + 5
    s.add("AT", first, mark - PAGE_LEAD)
    s.add(*delayed(PAGE_LEAD + 1), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    abort_aimed(s, first, mark)
    s.add("JOIN")
    s.add("CYCLE", "rsp", first, mark + 1)
    s.dropped(first, first, mark + 1)
    complete = s.expect(other, ABORTED, step=0)
    loading = s.expect(tag, ABORTED, step=1)
    s.event_aims.append(dict(job=len(s.plan) - 2, step=1, event="response", base="mark", delta=1,
                             loading=True, end=2))
    s.packets_seen(limit=400)
    s.add("ORDER", complete, loading)


def race_mark_read_error(s):
    """An error response of a job whose step-1 read loads, in the cycle of its abort
    mark, in the discard cycle after it and a cycle before the mark, and one that comes
    while the discard waits behind that of a complete read."""
    s.begin(epoch=13, iter_max=[1, 1, 10])
    for name, tag, delta in (("a", 1, 0), ("b", 2, 1), ("c", 3, -1)):
        response_meets_mark(s, name, tag, delta)
        s.timeline_reset()
    response_meets_discard(s, "d", tag=4, other=5)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_page_request(s):
    """A read counts as requested from the cycle after its request's handshake. A step-1
    page whose first beat the block takes in the handshake cycle is dropped and counted,
    and the job is aborted while it waits. Taken one cycle later, the page starts the
    read, which decodes."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    for name, tag, delay in (("a", 3, 0), ("b", 4, 1)):
        w = held_request(s, f"{name}0", tag)
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        s.add(*delayed(PAGE_LEAD), "REQREADY", 1)
        s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0],
                    lead=delayed(PAGE_LEAD + delay - TAKE))
        s.add("JOIN")
        request = s.request(tag, 1, name=f"{name}.req")
        s.add("CYCLE", request, mark, PAGE_LEAD)
        s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD + delay - TAKE)
        if delay == 0:
            s.counters["page_drop"] += 1
            s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
            s.expect(tag, ABORTED, step=1)
        else:
            s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[1, 2])
            s.decoded_step(f"{name}2", w, tag=tag, step=1)
        s.packets_seen(limit=3000)
        s.response(tag)
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


def race_page_early(s):
    """A step-1 page whose first beat the block takes two cycles or one cycle before the
    handshake of its request is dropped and counted. The job still waits for its read:
    the whole read sent after the handshake, strobe 0 again first, decodes."""
    s.begin(epoch=9, iter_max=[1, 1, 10])
    for name, tag, delay in (("a", 3, -2), ("b", 4, -1)):
        w = held_request(s, f"{name}0", tag)
        mark = s.label(f"{name}.mark")
        s.add("MARK", mark)
        s.add(*delayed(PAGE_LEAD), "REQREADY", 1)
        s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1, strobes=[0],
                    lead=delayed(PAGE_LEAD + delay - TAKE))
        s.add("JOIN")
        request = s.request(tag, 1, name=f"{name}.req")
        s.add("CYCLE", request, mark, PAGE_LEAD)
        s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD + delay - TAKE)
        s.counters["page_drop"] += 1
        s.served_read(f"{name}2", w, tag=tag)
        s.packets_seen(limit=3000)
        s.check_counters()
    s.add("NOREQ")
    s.live_jobs(0)


# Error responses after the end of a job whose read is incomplete. Each one closes the
# outstanding request and is counted in neither CNT_RSP_LATE nor CNT_RSP_DROP, because
# the read never completed.

def timeout_load_response(s, name, tag, limit, late):
    """READ_TIMEOUT expires at X while the last page of the step-1 read loads, and an
    error response comes late cycles after X. The rest of the page is drained from X
    up to about X + 42."""
    read, last, expiry = load_at_expiry(s, name, tag, limit)
    s.add("AT", read, expiry + late)
    s.response(tag, error=1, name=f"{name}.rsp")
    s.add("JOIN")
    s.add("CYCLE", f"{last}.first", read, expiry - LOAD_LEAD)
    s.add("CYCLE", "rsp", read, expiry + late)
    job = len(s.plan) - 1

    # The expiry measured from itself checks only that the read loads then
    s.event_aims.append(dict(job=job, step=1, event="expiry", base="expiry", delta=0, loading=True))
    s.event_aims.append(dict(job=job, step=1, event="response", base="expiry", delta=late, end=0))
    s.expect(tag, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)


def timeout_wait_response(s, name, tag, limit, late):
    """WAIT_LIMIT ends a job that waits for its step-1 read, and an error response comes
    late cycles after the expiry."""
    timer_race(s, name, tag, error=1, limit=limit, late=late)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="expiry",
                             delta=late, loading=False, end=0))
    s.expect(tag, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)


def timeout_lost_read(s, name, tag):
    """WAIT_LIMIT ends a job that waits for its step-1 read. The whole read comes after
    that, and every page is dropped, so the error response that follows still finds an
    incomplete read."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    s.expect(tag, TIMEOUT, step=1)
    s.counters["timeout"] += 1
    s.packets_seen(limit=400)
    s.send_read(f"{name}1", w, tag=tag, step=1, last_step=1)
    s.counters["page_drop"] += 3
    s.add("WAIT", 10)
    s.response(tag, error=1, name=f"{name}.rsp")


def next_request(s, name, tag):
    """A new job on the tag fails step 0, and its request is presented three cycles
    after the end decision, which shows that the tag's previous request was closed."""
    read = s.send_read(f"{name}0", s.bad(1), tag=tag, step=0, last_step=1)
    s.decoded(read, 1)
    s.add("CYCLE", s.request(tag, 1, name=f"{name}.req"), read, s.decode_end(1) + REQ_PRESENTED)
    s.write(REG["REG_ABORT"], field("ABORT_TAG", tag))
    s.expect(tag, ABORTED, step=1)
    s.packets_seen(limit=400)
    s.response(tag)


def next_requests(s, names_tags):
    """next_request on each tag in turn, then no request is left and no job is live."""
    for name, tag in names_tags:
        s.timeline_reset()
        next_request(s, name, tag)
    s.add("NOREQ")
    s.live_jobs(0)
    s.check_counters()


def race_late_incomplete(s):
    """Error responses that come after a job has ended TIMEOUT or INPUT_ERROR with its
    step-1 read incomplete: READ_TIMEOUT while the read loads, WAIT_LIMIT while the job
    waits, WAIT_LIMIT followed by the whole read, a short page and a page of another
    read. Neither response counter moves, and the tag's next request is not held back."""
    s.begin(epoch=14, iter_max=[1, 1, 10])
    limit = 300

    s.write(REG["REG_READ_TIMEOUT"], limit)
    for name, tag, late in (("a", 1, 1), ("b", 2, 10), ("c", 3, 60)):
        s.timeline_reset()
        timeout_load_response(s, name, tag, limit, late)
        s.check_counters()
    s.write(REG["REG_READ_TIMEOUT"], 0)

    s.write(REG["REG_WAIT_LIMIT"], limit)
    for name, tag, late in (("d", 4, 1), ("e", 5, 10)):
        s.timeline_reset()
        timeout_wait_response(s, name, tag, limit, late)
        s.check_counters()
    s.timeline_reset()
    timeout_lost_read(s, "f", tag=6)
    s.check_counters()
    s.write(REG["REG_WAIT_LIMIT"], 0)

    for name, tag, delay in (("g", 7, 1), ("h", 8, 2), ("i", 9, 10)):
        s.timeline_reset()
        input_error_response(s, name, tag, delay)
        s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="input_error",
                                 delta=delay, end=0))
        s.check_counters()
    s.timeline_reset()
    intrusion_response(s, "j", tag=10, other=11, delay=2)
    s.check_counters()

    next_requests(s, (("k", 1), ("l", 4), ("m", 6), ("n", 7), ("o", 10)))


def discard_response(s, name, tag, late, pages=False):
    """An abort marks the job in M while the first page of its step-1 read loads, the
    read is discarded in M + 1, and an error response comes late cycles after the
    discard. With pages, strobes 1 and 2 of the read come between the discard and the
    response and are dropped."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add(*delayed(PAGE_LEAD), "PAGE", s.label(f"{name}1"), f"{header(tag, 1, 0, epoch=s.epoch):05x}",
          s.page(s.strobes(w, 1)[0][0]), BEATS)
    at = PAGE_LEAD + MARK_BEAT + TAKE
    if not pages:
        s.add(*delayed(at + 1 + late), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    abort_aimed(s, mark, at, tag)
    s.add("JOIN")
    s.add("CYCLE", f"{name}1.first", mark, PAGE_LEAD)
    if pages:
        s.send_read(f"{name}2", w, tag=tag, step=1, last_step=1, strobes=[1, 2])
        s.counters["page_drop"] += 2
        s.add("AT", mark, at + 1 + late)
        s.response(tag, error=1, name=f"{name}.rsp")
    s.add("CYCLE", "rsp", mark, at + 1 + late)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="mark",
                             delta=1 + late, end=1))
    s.expect(tag, ABORTED, step=1)
    s.packets_seen(limit=400)


def waiting_abort_response(s, name, tag, late):
    """An abort ends the job in its mark cycle M while it waits for its step-1 read, and
    an error response comes late cycles after M."""
    w = s.bad(1)
    s.failed_step0(f"{name}0", w, tag=tag)
    mark = s.label(f"{name}.mark")
    s.add("MARK", mark)
    s.add(*delayed(PAGE_LEAD + late), "RSP", s.label(f"{name}.rsp"), tag, 1, s.epoch)
    abort_aimed(s, mark, PAGE_LEAD, tag)
    s.add("JOIN")
    s.add("CYCLE", "rsp", mark, PAGE_LEAD + late)
    s.event_aims.append(dict(job=len(s.plan) - 1, step=1, event="response", base="mark",
                             delta=late, loading=False, end=0))
    s.expect(tag, ABORTED, step=1)
    s.packets_seen(limit=400)


def race_late_unread(s):
    """Error responses that come after an abort has ended the job with its step-1 read
    incomplete: 1, 2 and 10 cycles after the discard of a loading read, 150 cycles
    after it with the rest of the read dropped in between, and 1, 2 and 10 cycles after
    the mark of a job that waits. Neither response counter moves, and the tag's next
    request is not held back."""
    s.begin(epoch=2, iter_max=[1, 1, 10])
    for name, tag, late in (("a", 1, 1), ("b", 2, 2), ("c", 3, 10)):
        s.timeline_reset()
        discard_response(s, name, tag, late)
        s.check_counters()
    s.timeline_reset()
    discard_response(s, "d", tag=4, late=150 + 2 * BEATS, pages=True)
    s.check_counters()

    for name, tag, late in (("e", 5, 1), ("f", 6, 2), ("g", 7, 10)):
        s.timeline_reset()
        waiting_abort_response(s, name, tag, late)
        s.check_counters()

    next_requests(s, (("h", 1), ("i", 3), ("j", 4), ("k", 5), ("l", 7)))


SCENARIOS = {f.__name__: f for f in (jobs_abort, jobs_abort_all, jobs_read, jobs_timer, jobs_input,
                                     jobs_profile, jobs_reset, jobs_request_order,
                                     jobs_request_age, race_axil, race_profile,
                                     race_profile_before, race_abort_finish,
                                     race_abort_iteration, race_abort_request, race_output,
                                     race_timer, race_timer_late, race_timer_together,
                                     race_counter, race_commit_read, race_read_error,
                                     race_timer_page, race_timer_complete,
                                     race_error_complete, race_wait_create,
                                     race_abort_page, race_abort_queued,
                                     race_abort_start, race_abort_create, jobs_disable,
                                     jobs_disable_busy,
                                     race_abort_start_sweep, jobs_reset_read, jobs_unmapped,
                                     jobs_epoch, jobs_irq, race_cfg_itermax, race_cfg_gamma,
                                     race_cfg_llr, race_cfg_ofs, race_cfg_ctrl,
                                     race_timer_freeze, race_counter_read, race_counter_wait,
                                     race_abort_discard, race_abort_core,
                                     race_irq_packet, race_live_release, flow_kestrel, flow_dipper,
                                     race_abort_expiry, race_abort_expiry_near,
                                     race_queue_end, race_rsp_handshake,
                                     race_input_error, race_input_error_kinds,
                                     race_abort_input_error, race_mark_read_error,
                                     race_page_request, race_queue_timer,
                                     race_queue_cancel, race_rsp_good, race_page_early,
                                     race_abort_turn, same_end_abort_decode,
                                     same_end_abort_queued, race_late_abort, race_late_decode,
                                     race_late_incomplete, race_late_unread)}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    spec = json.loads(args.case.read_text())
    script = Script(spec["name"], spec["seed"])
    SCENARIOS[spec["scenario"]](script)
    args.out.mkdir(parents=True, exist_ok=True)
    for name, lines in script.files().items():
        (args.out / name).write_text("".join(line + "\n" for line in lines))

    # The job-flow checker takes a plan of the jobs and the model's decisions
    (args.out / "model.json").unlink(missing_ok=True)
    (args.out / "decisions.npz").unlink(missing_ok=True)
    if spec.get("checker") == "check_flow":
        (args.out / "model.json").write_text(json.dumps(script.model()) + "\n")
        np.savez_compressed(args.out / "decisions.npz", **script.decisions())
    print(f"{script.name}: {len(script.lines)} script lines, {len(script.packets)} packets, "
          f"{len(script.page_index)} pages, {script.words} codewords drawn")
    return 0


if __name__ == "__main__":
    sys.exit(main())
