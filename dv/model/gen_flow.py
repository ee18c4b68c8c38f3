#!/usr/bin/env python3
"""Write the plan, pages and model decodes of one constrained-random job-flow case."""

import argparse
import hashlib
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import channel, ems, schedule  # noqa: E402
from vy_model.encoder import Encoder, symbol_bits  # noqa: E402
from vy_model.profiles import load as load_profile  # noqa: E402
from vy_model.regmap import REG, written_words  # noqa: E402

NUM_TAGS = 32
STEPS = (0, 1, 2)
FIRST_PAGE = {0: 0, 1: 1, 2: 4}

# Slots 0 and 1 carry the jobs, 2 and 3 hold the same shipped profiles and are
# rewritten under traffic
SLOT_PROFILES = {0: "default", 1: "worn", 2: "default", 3: "worn"}

DEFAULT_KNOBS = {
    "arrival_gap_max": 40,
    "arrival_long_percent": 5,
    "arrival_long_max": 3000,
    "beat_gap_percent": 3,
    "serve_delay_max": 200,
    "serve_long_percent": 10,
    "serve_long_max": 2000,
    "rsp_delay_max": 60,
    "err_before_percent": 8,
    "err_after_percent": 8,
    "lost_percent": 8,
    "late_pages_percent": 50,
    "req_ready_percent": 60,
    "req_stall_permille": 2,
    "req_stall_max": 200,
    "req_long_stall_percent": 10,
    "req_long_stall_max": 8000,
    "out_random": 0,
    "watchdog": 200000,
}

READBACK = ["CNT_PAGE_DROP", "CNT_RSP_DROP", "CNT_RSP_LATE", "CNT_DECODE", "CNT_PROTO_ERR",
            "CNT_TIMEOUT", "IRQ_STATUS", "STATUS"]


def seed_of(word):
    return int.from_bytes(hashlib.sha256(word.encode()).digest()[:8], "little")


def pack(values, mask=0xFF):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & mask) << (8 * k)
    return word


class FlowCase:
    def __init__(self, spec):
        self.spec = spec
        self.name = spec["name"]
        self.seed = seed_of(spec["seed"])
        self.rng = np.random.default_rng([self.seed, 11])
        slots = {int(slot): name for slot, name in spec.get("slots", SLOT_PROFILES).items()}
        self.profiles = {slot: load_profile(name) for slot, name in slots.items()}
        self.timing = {slot: schedule.profile_timing(p) for slot, p in self.profiles.items()}
        self.offsets = channel.DEFAULT_OFFSETS
        ch = channel.TlcChannel(spec.get("table_snr_db", 11.0))
        self.tables = {s: ch.llr_table(self.offsets[s], 4.0) for s in STEPS}
        self.iter_max = list(spec["iter_max"])
        self.gamma = tuple(spec.get("gamma", (8, 8)))
        self.read_timeout = spec.get("read_timeout", 0)
        self.wait_limit = spec.get("wait_limit", 0)
        self.epoch = spec.get("epoch", 1 + self.seed % 15)
        self.beats = []
        self.jobs = []

    # Jobs and their model decodes

    def build_jobs(self):
        count = self.spec["jobs"]
        snrs = self.spec["snr_db"]
        worn_share = self.spec.get("worn_share", 0.4)
        tags = self.spec.get("tags", [n % NUM_TAGS for n in range(count)])
        for n in range(count):
            slot = 1 if self.rng.random() < worn_share else 0
            last_step = int(self.rng.choice(3, p=self.spec.get("last_step_mix", [0.2, 0.3, 0.5])))
            snr = float(snrs[int(self.rng.integers(len(snrs)))])
            job = dict(index=n, tag=tags[n], slot=slot, last_step=last_step, snr_db=snr, pages={},
                       decodes={})
            job.update(self.spec.get("tag_overrides", {}).get(str(tags[n]), {}))
            job.update(self.spec.get("overrides", {}).get(str(n), {}))
            self.jobs.append(job)

        # A job that names a slot without a profile, or whose step-0 page is cut short,
        # gets a default codeword and no decode
        for job in self.jobs:
            job["decoded_with"] = None if "first_beats" in job else self.decode_profile(job)
            if job["decoded_with"] is None:
                rng = np.random.default_rng([self.seed, 12, job["index"]])
                encoder = Encoder(load_profile("default"))
                code = encoder.encode(encoder.random_payload(rng, 1))[0]
                voltage = channel.TlcChannel(job["snr_db"]).write(rng, symbol_bits(code))
                pages, _ = channel.TlcChannel(job["snr_db"]).read(voltage, self.offsets[0])
                job["pages"][0] = [self.page(p) for p in pages]
        for slot, name in self.decode_groups():
            mine = [j for j in self.jobs if j["slot"] == slot and j["decoded_with"] == name]
            if not mine:
                continue
            profile = load_profile(name)
            encoder = Encoder(profile)
            voltages = []
            for job in mine:
                rng = np.random.default_rng([self.seed, 12, job["index"]])
                code = encoder.encode(encoder.random_payload(rng, 1))[0]
                voltages.append(channel.TlcChannel(job["snr_db"]).write(rng, symbol_bits(code)))
            live = list(range(len(mine)))
            for step in STEPS:
                values = []
                for i in live:
                    pages, regions = channel.TlcChannel(mine[i]["snr_db"]).read(voltages[i], self.offsets[step])
                    mine[i]["pages"][step] = [self.page(p) for p in pages]
                    values.append(ems.table_values(regions, self.tables[step]))
                res = ems.decode(profile, np.stack(values), self.gamma[0], self.gamma[1],
                                 self.iter_max[step])
                for k, i in enumerate(live):
                    mine[i]["decodes"][step] = dict(success=bool(res.success[k]),
                                                    iterations=int(res.iterations[k]),
                                                    corrected=int(res.corrected[k]),
                                                    decisions=res.decisions[k])
                live = [i for k, i in enumerate(live)
                        if not res.success[k] and mine[i]["last_step"] > step]
                if not live:
                    break

    def decode_profile(self, job):
        """Name of the profile a job decodes with: its own, for a slot written during
        traffic, or that of the slot the setup commits."""
        if "profile" in job:
            return job["profile"]
        return self.profiles[job["slot"]].name if job["slot"] in self.profiles else None

    def decode_groups(self):
        """(slot, profile) of the decodes, in slot order so that the pages of a case
        without profile writes keep their places."""
        groups = {(job["slot"], job["decoded_with"]) for job in self.jobs if job["decoded_with"] is not None}
        groups |= {(slot, profile.name) for slot, profile in self.profiles.items()}
        return sorted(groups)

    def page(self, bits):
        index = len(self.beats) // 72
        self.beats += channel.page_bits(bits)
        return index

    # Register sequences

    def firmware(self, epoch):
        lines = [f"R {REG['REG_ID']:04x} {REG['ID_VALUE']:08x} ffffffff"]
        for slot in sorted(self.profiles):
            lines += self.profile_writes(slot)
            lines += self.commit(slot)
        lines.append(f"W {REG['REG_GAMMA']:04x} {self.gamma[0] | self.gamma[1] << 8:08x}")
        im = self.iter_max
        lines.append(f"W {REG['REG_ITER_MAX']:04x} {im[0] | im[1] << 8 | im[2] << 16:08x}")
        lines.append(f"W {REG['REG_OFS_STEP1']:04x} {pack(self.offsets[1]):08x}")
        lines.append(f"W {REG['REG_OFS_STEP2_LO']:04x} {pack(self.offsets[2][:4]):08x}")
        lines.append(f"W {REG['REG_OFS_STEP2_HI']:04x} {pack(self.offsets[2][4:]):08x}")
        lines.append(f"W {REG['REG_LLR_STEP0']:04x} {pack(self.tables[0], 0x3F):08x}")
        lines.append(f"W {REG['REG_LLR_STEP1']:04x} {pack(self.tables[1], 0x3F):08x}")
        lines.append(f"W {REG['REG_LLR_STEP2_LO']:04x} {pack(self.tables[2][:4], 0x3F):08x}")
        lines.append(f"W {REG['REG_LLR_STEP2_HI']:04x} {pack(self.tables[2][4:], 0x3F):08x}")
        lines.append(f"W {REG['REG_READ_TIMEOUT']:04x} {self.read_timeout:08x}")
        lines.append(f"W {REG['REG_WAIT_LIMIT']:04x} {self.wait_limit:08x}")
        lines.append(f"W {REG['REG_IRQ_ENABLE']:04x} {REG['IRQ_MASK']:08x}")
        lines.append(f"W {REG['REG_CTRL']:04x} {epoch << REG['CTRL_EPOCH_SHIFT']:08x}")
        lines.append(f"W {REG['REG_CTRL']:04x} "
                     f"{epoch << REG['CTRL_EPOCH_SHIFT'] | REG['CTRL_ENABLE_MASK']:08x}")
        return lines

    def profile_writes(self, slot):
        rows, degrees, words = self.profiles[slot].register_words()
        lines = [f"W {REG['REG_PROF_ROWS'](slot):04x} {rows:08x}"]
        for r in range(rows):
            lines.append(f"W {REG['REG_PROF_DEG'](slot, r):04x} {degrees[r]:08x}")
            lines += [f"W {REG['REG_PROF_ENTRY'](slot, r, e):04x} {w:08x}" for e, w in enumerate(words[r])]
        return lines

    def commit(self, slot):
        valid = REG["PROF_STATUS_VALID"]
        busy = REG["PROF_STATUS_BUSY"]
        t = self.timing[slot]
        done = REG["IRQ_COMMIT_DONE"]
        return [
            f"W {REG['REG_PROF_COMMIT'](slot):04x} {REG['PROF_COMMIT_GO']:08x}",
            f"P {REG['REG_PROF_STATUS'](slot):04x} {valid:08x} {valid | busy:08x}",
            f"R {REG['REG_PROF_TIMING'](slot):04x} {t.t_iter | t.t_fixed << 16:08x} ffffffff",
            f"R {REG['REG_IRQ_STATUS']:04x} {done:08x} {done:08x}",
            f"W {REG['REG_IRQ_STATUS']:04x} {done:08x}",
        ]

    # Timed actions

    def actions(self):
        span = self.spec.get("span", 100000)
        events = []
        for _ in range(self.spec.get("aborts", 0)):
            tag = int(self.rng.integers(NUM_TAGS))
            events.append((int(self.rng.integers(2000, span)), [f"W {REG['REG_ABORT']:04x} {tag:08x}"]))
        for _ in range(self.spec.get("abort_all", 0)):
            events.append((int(self.rng.integers(2000, span)),
                           [f"W {REG['REG_ABORT']:04x} {REG['ABORT_ALL']:08x}"]))
        for _ in range(self.spec.get("reprofiles", 0)):
            slot = int(self.rng.choice([2, 3]))
            valid = REG["PROF_STATUS_VALID"]
            busy = REG["PROF_STATUS_BUSY"]
            lines = self.profile_writes(slot)
            lines.append(f"R {REG['REG_PROF_STATUS'](slot):04x}")
            lines.append(f"W {REG['REG_PROF_COMMIT'](slot):04x} {REG['PROF_COMMIT_GO']:08x}")
            lines.append(f"P {REG['REG_PROF_STATUS'](slot):04x} {valid:08x} {valid | busy:08x}")
            lines.append(f"R {REG['REG_PROF_TIMING'](slot):04x}")
            events.append((int(self.rng.integers(2000, span)), lines))
        events += self.profile_actions()
        for due, tag in self.spec.get("abort_at", []):
            events.append((due, [f"W {REG['REG_ABORT']:04x} {tag:08x}"]))
        for due, cycles in self.spec.get("hold_requests", []):
            events.append((due, [f"HOLDREQ {cycles}"]))
        for phase in self.spec.get("out_phases", []):
            events.append((phase[0], [f"OUT {phase[1]}"]))
        reset = self.spec.get("reset")
        if reset:
            events.append((reset["at"], [f"RESET {reset.get('cycles', 5)} {reset['epoch']} reload.txt"]))
        events.sort(key=lambda e: e[0])
        lines = []
        for due, group in events:
            lines += [f"AT {due} {line}" for line in group]
        return lines

    def profile_actions(self):
        """Profile writes and commits at planned cycles, and the waits that place them
        between jobs. LOAD, ROWS, ENTRY, COMMIT, STATUS and POLL name a slot and expand
        to register accesses, the other actions go to the testbench as they are."""
        valid = REG["PROF_STATUS_VALID"]
        busy = REG["PROF_STATUS_BUSY"]
        events = []
        for due, action in self.spec.get("profile_plan", []):
            op, *args = action.split()
            if op == "LOAD":
                slot, name = int(args[0]), args[1]
                lines = self.slot_writes(slot, load_profile(name))
            elif op == "ROWS":
                slot, name = int(args[0]), args[1]
                lines = [f"W {REG['REG_PROF_ROWS'](slot):04x} {load_profile(name).m:08x}"]
            elif op == "ENTRY":
                slot, name = int(args[0]), args[1]
                word = load_profile(name).register_words()[2][0][0]
                lines = [f"W {REG['REG_PROF_ENTRY'](slot, 0, 0):04x} {word:08x}"]
            elif op == "COMMIT":
                lines = [f"W {REG['REG_PROF_COMMIT'](int(args[0])):04x} {REG['PROF_COMMIT_GO']:08x}"]
            elif op == "STATUS":
                lines = [f"R {REG['REG_PROF_STATUS'](int(args[0])):04x}"]
            elif op == "POLL":
                slot = int(args[0])
                lines = [f"P {REG['REG_PROF_STATUS'](slot):04x} {valid:08x} {valid | busy:08x}",
                         f"R {REG['REG_PROF_TIMING'](slot):04x}"]
            else:
                lines = [action]
            events.append((due, lines))
        return events

    def slot_writes(self, slot, profile):
        rows, degrees, words = profile.register_words()
        lines = [f"W {REG['REG_PROF_ROWS'](slot):04x} {rows:08x}"]
        for r in range(rows):
            lines.append(f"W {REG['REG_PROF_DEG'](slot, r):04x} {degrees[r]:08x}")
            lines += [f"W {REG['REG_PROF_ENTRY'](slot, r, e):04x} {w:08x}" for e, w in enumerate(words[r])]
        return lines

    # Files

    def files(self):
        knobs = dict(DEFAULT_KNOBS)
        knobs.update(self.spec.get("knobs", {}))
        if "out_ready_seed" in self.spec:
            knobs["out_ready_seed"] = seed_of(self.spec["out_ready_seed"]) & 0x7FFFFFFF
        knobs["reg_ctrl"] = REG["REG_CTRL"]
        for name in READBACK:
            knobs[f"readback_{name.lower()}"] = REG[f"REG_{name}"]
        plan = [f"KNOB {k} {v}" for k, v in knobs.items()]
        for job in self.jobs:
            pages = [-1] * 11
            for step, listed in job["pages"].items():
                pages[FIRST_PAGE[step]:FIRST_PAGE[step] + len(listed)] = listed
            short = f" {job['first_beats']}" if "first_beats" in job else ""
            plan.append(f"JOB {job['tag']} {job['slot']} {job['last_step']} " + " ".join(map(str, pages)) + short)
        plan += self.actions()
        timing = [t.line(s) for s, t in self.timing.items()]
        files = {
            "setup.txt": self.firmware(self.epoch),
            "flow.txt": plan,
            "pages.txt": [f"{b:032x}" for b in self.beats],
            "timing.txt": timing,
            "expect.txt": [],
            "reads.txt": [],
        }
        if self.spec.get("reset"):
            files["reload.txt"] = self.firmware(self.spec["reset"]["epoch"])
        return files

    def model(self):
        """Everything the trace checker needs besides the trace."""
        return dict(
            name=self.name, epoch=self.epoch, iter_max=self.iter_max,
            read_timeout=self.read_timeout, wait_limit=self.wait_limit,
            registers=written_words(self.firmware(self.epoch)),
            reset_epoch=(self.spec.get("reset") or {}).get("epoch"),
            expect_live=self.spec.get("expect_live", 0),
            status_only_tags=self.spec.get("status_only_tags", []),
            **{key: self.spec[key] for key in ["expect_limited_runs"] if key in self.spec},
            slots={str(s): p.name for s, p in self.profiles.items()},
            offsets={str(s): list(o) for s, o in self.offsets.items()},
            gamma=list(self.gamma),
            llr={str(s): [int(v) for v in t] for s, t in self.tables.items()},
            **({"aims": self.spec["aims"]} if "aims" in self.spec else {}),
            jobs=[dict(tag=j["tag"], slot=j["slot"], last_step=j["last_step"],
                       **({"profile": j["profile"]} if "profile" in j else {}),
                       decodes={str(s): dict(success=d["success"], iterations=d["iterations"],
                                             corrected=d["corrected"])
                                for s, d in j["decodes"].items()})
                  for j in self.jobs],
        )

    def same_end(self):
        """Groups of jobs that the case aims to end in one cycle, for the checker"""
        return {"same_end": self.spec["same_end"]} if "same_end" in self.spec else {}

    def decisions(self):
        return {f"j{j['index']}s{s}": d["decisions"] for j in self.jobs for s, d in j["decodes"].items()}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    case = FlowCase(json.loads(args.case.read_text()))
    case.build_jobs()
    args.out.mkdir(parents=True, exist_ok=True)
    for name, lines in case.files().items():
        (args.out / name).write_text("".join(line + "\n" for line in lines))
    (args.out / "model.json").write_text(json.dumps({**case.model(), **case.same_end()}) + "\n")
    np.savez_compressed(args.out / "decisions.npz", **case.decisions())

    ends = {}
    for job in case.jobs:
        if not job["decodes"]:
            ends["no decode"] = ends.get("no decode", 0) + 1
            continue
        last = max(job["decodes"])
        key = f"step {last} {'ok' if job['decodes'][last]['success'] else 'fail'}"
        ends[key] = ends.get(key, 0) + 1
    print(f"{case.name}: {len(case.jobs)} jobs, {len(case.beats) // 72} pages, "
          f"ends without events: {dict(sorted(ends.items()))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
