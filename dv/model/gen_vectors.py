#!/usr/bin/env python3
"""Write the test vectors of one case file for the top-level testbench."""

import argparse
import hashlib
import json
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import channel, ems, schedule  # noqa: E402
from vy_model.encoder import Encoder, symbol_bits  # noqa: E402
from vy_model import profiles  # noqa: E402

# Register map
REG_ID = 0x000
REG_CTRL = 0x004
REG_IRQ_STATUS = 0x00C
REG_GAMMA = 0x014
REG_ITER_MAX = 0x018
REG_OFS_STEP1 = 0x028
REG_OFS_STEP2_LO = 0x02C
REG_OFS_STEP2_HI = 0x030
REG_LLR = {0: [0x040], 1: [0x044], 2: [0x048, 0x04C]}
ID_VALUE = 0x5659_0100
IRQ_COMMIT_DONE = 1 << 2

OUT_SUCCESS = 0
OUT_FAIL = 1

NUM_TAGS = 32
SEARCH_BATCH = 32
SEARCH_BATCH_MAX = 256
SEARCH_LIMIT = 4096

CASE_DEFAULTS = {
    "profile": "default",
    "page": "lower",
    "steps": {"max_step": 0},
    "iter_max": [10, 10, 10],
    "gamma": [8, 8],
    "out_ready": "high",
    "in_gap": "none",
    "llr_scale": 4.0,
    "payload_density": 1.0,
    "payload_fill": 0,
}


def prof_rows(p):
    return 0x100 + 0x20 * p


def prof_commit(p):
    return 0x104 + 0x20 * p


def prof_status(p):
    return 0x108 + 0x20 * p


def prof_timing(p):
    return 0x10C + 0x20 * p


def prof_entry(p, r, e):
    return 0x1000 + 0x400 * p + 0x80 * r + 4 * e


def prof_deg(p, r):
    return 0x107C + 0x400 * p + 0x80 * r


def case_profile(given):
    """A shipped profile by name, or a profile written out in the case file.

    A written profile has a name and rows of [column, shift, coefficient] entries, and
    may state the t_iter and stalls that the model must compute for it.
    """
    if isinstance(given, str):
        return profiles.load(given)
    name = given["name"]
    rows = given["rows"]
    code = profiles.validate(len(rows), [len(r) for r in rows], rows)
    if code != profiles.COMMIT_OK:
        raise ValueError(f"profile {name} fails the commit check with code {code}")
    profile = profiles.Profile(name, rows)
    timing = schedule.profile_timing(profile)
    if "t_iter" in given and given["t_iter"] != timing.t_iter:
        raise ValueError(f"profile {name}: model gives T_iter {timing.t_iter}, case states {given['t_iter']}")
    if "stalls" in given and list(given["stalls"]) != list(timing.stalls):
        raise ValueError(f"profile {name}: model gives stalls {list(timing.stalls)}, case states {given['stalls']}")
    return profile


def seed_of(word):
    return int.from_bytes(hashlib.sha256(word.encode()).digest()[:8], "little")


def pack_signed(values, width=6):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & ((1 << width) - 1)) << (8 * k)
    return word


def pack_bytes(values):
    word = 0
    for k, v in enumerate(values):
        word |= (int(v) & 0xFF) << (8 * k)
    return word


@dataclass
class Job:
    snr_db: float
    payload: np.ndarray
    code: np.ndarray
    pages: list
    regions: np.ndarray
    voltage: np.ndarray = None
    kind: str = "random"
    step: int = 0
    reads: list = field(default_factory=list)
    gap: int = 0
    tag: int = 0
    result: dict = field(default_factory=dict)


class Case:
    def __init__(self, path):
        spec = dict(CASE_DEFAULTS)
        spec.update(json.loads(Path(path).read_text()))
        self.spec = spec
        self.name = spec["name"]
        self.seed = seed_of(spec["seed"])
        self.profile = case_profile(spec["profile"])
        self.slot = spec.get("profile_slot", 0)
        self.timing = schedule.profile_timing(self.profile)
        self.encoder = Encoder(self.profile)
        self.max_step = spec["steps"]["max_step"]
        if self.max_step not in (0, 1, 2):
            raise ValueError("max_step must be 0, 1 or 2")
        self.iter_max = list(spec["iter_max"])
        self.gamma_ch, self.gamma_c2v = spec["gamma"]
        self.epoch = spec.get("epoch", 1 + self.seed % 15)
        self.offsets = {s: tuple(spec.get("offsets", {}).get(str(s), channel.DEFAULT_OFFSETS[s]))
                        for s in (0, 1, 2)}
        self.tables = self._tables()

    def _tables(self):
        given = self.spec.get("llr_tables", {})
        snrs = self.spec.get("snr_db", [12.0])
        table_snr = self.spec.get("table_snr_db", float(np.median(snrs)))
        ch = channel.TlcChannel(table_snr, self.spec["page"])
        tables = {}
        for step in (0, 1, 2):
            if f"step{step}" in given:
                tables[step] = [int(x) for x in given[f"step{step}"]]
            else:
                tables[step] = ch.llr_table(self.offsets[step], self.spec["llr_scale"])
        return tables

    # Jobs

    def _make(self, rng, snr_db, density, kind):
        return self._make_many([rng], [snr_db], density, kind)[0]

    def _make_many(self, rngs, snrs, density, kind):
        """Jobs from one random stream each, encoded together."""
        payloads = np.stack([self.encoder.random_payload(rng, 1, density, self.spec["payload_fill"])[0]
                             for rng in rngs])
        codes = self.encoder.encode(payloads)
        return [self._written(rng, snr, payload, code, kind)
                for rng, snr, payload, code in zip(rngs, snrs, payloads, codes)]

    def _written(self, rng, snr_db, payload, code, kind):
        ch = channel.TlcChannel(snr_db, self.spec["page"])
        voltage = ch.write(rng, symbol_bits(code))
        pages, regions = ch.read(voltage, self.offsets[0])
        return Job(snr_db=snr_db, payload=payload, code=code, pages=pages, regions=regions,
                   voltage=voltage, kind=kind, reads=[(0, pages)])

    def _decode(self, jobs, step=0):
        t = np.stack([ems.table_values(j.regions, self.tables[step]) for j in jobs])
        return ems.decode(self.profile, t, self.gamma_ch, self.gamma_c2v, self.iter_max[step])

    def _later_steps(self, jobs):
        """Re-read the same cells at the next step while a job fails below its last step."""
        for step in range(1, self.max_step + 1):
            retry = [j for j in jobs if not j.result["success"] and j.step == step - 1]
            if not retry:
                return
            reread = []
            for job in retry:
                ch = channel.TlcChannel(job.snr_db, self.spec["page"])
                pages, regions = ch.read(job.voltage, self.offsets[step])
                job.reads.append((step, pages))
                job.step = step
                reread.append(Job(snr_db=job.snr_db, payload=job.payload, code=job.code,
                                  pages=pages, regions=regions))
            self._store(retry, self._decode(reread, step))

    @staticmethod
    def _store(jobs, results):
        for i, job in enumerate(jobs):
            job.result = dict(
                success=bool(results.success[i]),
                iterations=int(results.iterations[i]),
                corrected=int(results.corrected[i]),
                decisions=results.decisions[i],
                channel_hard=results.channel_hard[i],
            )

    def build_jobs(self):
        spec = self.spec
        plan = spec.get("jobs")
        if plan is None:
            plan = [{"kind": "random"}] * spec["codewords"]
        expanded = []
        for item in plan:
            expanded += [item] * item.get("count", 1)

        jobs = [None] * len(expanded)
        density = spec["payload_density"]
        snrs = spec.get("snr_db", [12.0])
        random_index = 0
        searches = []
        for n, item in enumerate(expanded):
            kind = item.get("kind", "random")
            if kind == "random":
                snr = item.get("snr_db", snrs[random_index % len(snrs)])
                rng = np.random.default_rng([self.seed, 1, n])
                jobs[n] = self._make(rng, snr, item.get("payload_density", density), kind)
                random_index += 1
            else:
                searches.append((n, item))
        self._search(jobs, searches)

        self._store(jobs, self._decode(jobs))
        self._later_steps(jobs)
        self._check_searches(jobs, searches)
        self._assign_traffic(jobs)
        return jobs

    def _wanted(self, item, job, res, i, ends):
        kind = item["kind"]
        success = bool(res.success[i])
        iters = int(res.iterations[i])
        if kind == "step":
            step, ok, last_iters = ends[i]
            if "iterations" in item and item["iterations"] != last_iters:
                return False
            return step == item["step"] and ok == item.get("success", True)
        if kind == "valid":
            return bool(np.all(res.channel_hard[i] == job.code))
        if kind == "iterations":
            target = item["iterations"]
            if target == "last":
                target = max(1, self.iter_max[0])
            return success == item.get("success", True) and iters == target
        if kind == "fail":
            return not success
        raise ValueError(f"unknown job kind {kind}")

    def _search(self, jobs, searches):
        """Fill every searched job from one deterministic stream of candidates."""
        if not searches:
            return
        ladder = self.spec.get("search_snr_db", self.spec.get("snr_db", [12.0]))
        density = self.spec["payload_density"]
        open_items = list(searches)
        index = 0
        size = SEARCH_BATCH

        # A long search gets larger batches, which the decoder runs more efficiently.
        # Candidates are still matched in stream order, so the batch size never
        # changes which candidate a job gets.
        while open_items:
            if index >= SEARCH_LIMIT:
                missing = [item for _, item in open_items]
                raise RuntimeError(f"{self.name}: no candidate found for {missing}")
            numbers = range(index, min(index + size, SEARCH_LIMIT))
            batch = self._make_many([np.random.default_rng([self.seed, 2, n]) for n in numbers],
                                    [ladder[n % len(ladder)] for n in numbers], density, "search")
            index = numbers.stop
            size = min(2 * size, SEARCH_BATCH_MAX)
            res = self._decode(batch)
            ends = None
            if any(item["kind"] == "step" for _, item in open_items):
                ends = self._step_ends(batch, res)
            for i, cand in enumerate(batch):
                for slot, (n, item) in enumerate(open_items):
                    if self._wanted(item, cand, res, i, ends):
                        cand.kind = item["kind"]
                        jobs[n] = cand
                        del open_items[slot]
                        break

    def _step_ends(self, batch, res):
        """(last step, success, iterations) of every candidate, reading later steps as jobs do."""
        ends = [(0, bool(res.success[i]), int(res.iterations[i])) for i in range(len(batch))]
        for step in range(1, self.max_step + 1):
            retry = [i for i, end in enumerate(ends) if not end[1] and end[0] == step - 1]
            if not retry:
                break
            reread = []
            for i in retry:
                ch = channel.TlcChannel(batch[i].snr_db, self.spec["page"])
                _, regions = ch.read(batch[i].voltage, self.offsets[step])
                reread.append(Job(snr_db=batch[i].snr_db, payload=None, code=None, pages=None, regions=regions))
            later = self._decode(reread, step)
            for k, i in enumerate(retry):
                ends[i] = (step, bool(later.success[k]), int(later.iterations[k]))
        return ends

    def _check_searches(self, jobs, searches):
        for n, item in searches:
            j = jobs[n]
            if item["kind"] == "step" and (j.step, j.result["success"]) != (item["step"], item.get("success", True)):
                raise AssertionError(f"{self.name}: job {n} ends at step {j.step} instead of {item['step']}")
            if item["kind"] == "valid" and (j.result["iterations"] != 1 or j.result["corrected"] != 0):
                raise AssertionError(f"{self.name}: job {n} is valid on input but decodes differently")

    def _assign_traffic(self, jobs):
        rng = np.random.default_rng([self.seed, 3])
        for n, job in enumerate(jobs):
            job.tag = n % NUM_TAGS
            if self.spec["in_gap"] == "random":
                pick = rng.random()
                if pick < 0.5:
                    job.gap = 0
                elif pick < 0.8:
                    job.gap = int(rng.integers(1, 40))
                else:
                    job.gap = int(rng.integers(200, 3000))
            else:
                job.gap = 0

    # Files

    def setup_lines(self):
        lines = [f"R {REG_ID:04x} {ID_VALUE:08x} ffffffff"]
        p = self.slot
        rows, degrees, words = self.profile.register_words()
        lines.append(f"W {prof_rows(p):04x} {rows:08x}")
        for r in range(rows):
            lines.append(f"W {prof_deg(p, r):04x} {degrees[r]:08x}")
            for e, w in enumerate(words[r]):
                lines.append(f"W {prof_entry(p, r, e):04x} {w:08x}")
        lines.append(f"W {prof_commit(p):04x} 00000001")
        lines.append(f"P {prof_status(p):04x} 00000001 00000003")
        lines.append(f"R {prof_status(p):04x} 00000001 000000f3")
        t = self.timing
        lines.append(f"R {prof_timing(p):04x} {t.t_iter | (t.t_fixed << 16):08x} ffffffff")
        lines.append(f"R {REG_IRQ_STATUS:04x} {IRQ_COMMIT_DONE:08x} {IRQ_COMMIT_DONE:08x}")
        lines.append(f"W {REG_IRQ_STATUS:04x} {IRQ_COMMIT_DONE:08x}")

        gamma = (self.gamma_ch & 0x3F) | ((self.gamma_c2v & 0x3F) << 8)
        lines.append(f"W {REG_GAMMA:04x} {gamma:08x}")
        im = self.iter_max
        lines.append(f"W {REG_ITER_MAX:04x} {(im[0] & 0x3F) | ((im[1] & 0x3F) << 8) | ((im[2] & 0x3F) << 16):08x}")
        lines.append(f"W {REG_OFS_STEP1:04x} {pack_bytes(self.offsets[1]):08x}")
        lines.append(f"W {REG_OFS_STEP2_LO:04x} {pack_bytes(self.offsets[2][:4]):08x}")
        lines.append(f"W {REG_OFS_STEP2_HI:04x} {pack_bytes(self.offsets[2][4:]):08x}")
        lines.append(f"W {REG_LLR[0][0]:04x} {pack_signed(self.tables[0]):08x}")
        lines.append(f"W {REG_LLR[1][0]:04x} {pack_signed(self.tables[1]):08x}")
        lines.append(f"W {REG_LLR[2][0]:04x} {pack_signed(self.tables[2][:4]):08x}")
        lines.append(f"W {REG_LLR[2][1]:04x} {pack_signed(self.tables[2][4:]):08x}")
        lines.append(f"W {REG_CTRL:04x} {self.epoch << 8:08x}")
        lines.append(f"W {REG_CTRL:04x} {(self.epoch << 8) | 1:08x}")
        return lines

    def timing_lines(self):
        return [self.timing.line(self.slot)]

    def read_lines(self, jobs):
        lines = []
        for job in jobs:
            for step, pages in job.reads:
                gap = job.gap if step == 0 else 0
                lines.append(f"READ {job.tag} {step} {self.slot} {self.max_step} {self.epoch} {len(pages)} {gap}")
                for page in pages:
                    lines += [f"{beat:032x}" for beat in channel.page_bits(page)]
        return lines

    def expect_lines(self, jobs):
        lines = []
        k = self.profile.payload_symbols
        for job in jobs:
            res = job.result
            outcome = OUT_SUCCESS if res["success"] else OUT_FAIL
            beats = payload_beats(res["decisions"][:k])
            lines.append(f"PKT {job.tag} {outcome} {job.step} {res['iterations']} {res['corrected']} {self.slot} {len(beats)}")
            lines += [f"{b:032x}" for b in beats]
        return lines

    def estimate_cycles(self, jobs):
        beats = 2 * self.profile.k + 1
        reads = []
        for j in jobs:
            # a job that moved on to later steps also spent the full limit of each failed step
            spent = sum(max(1, self.iter_max[s]) for s in range(j.step)) + j.result["iterations"]
            reads.append(dict(gap=j.gap, timing=self.timing, iterations=spent, beats=beats))
        return schedule.estimate_traffic(reads)


def payload_beats(symbols):
    """Payload beats, symbol 32n+k in bits 4k+3 to 4k of beat n."""
    sym = np.asarray(symbols, dtype=np.uint8).reshape(-1, 32)
    packed = (sym[:, 0::2] | (sym[:, 1::2] << 4)).astype(np.uint8)
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def write(path, lines):
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()

    case = Case(args.case)
    jobs = case.build_jobs()
    args.out.mkdir(parents=True, exist_ok=True)
    write(args.out / "setup.txt", case.setup_lines())
    write(args.out / "timing.txt", case.timing_lines())
    write(args.out / "reads.txt", case.read_lines(jobs))
    write(args.out / "expect.txt", case.expect_lines(jobs))

    cycles = case.estimate_cycles(jobs)
    iters = [j.result["iterations"] for j in jobs]
    ok = sum(j.result["success"] for j in jobs)
    summary = dict(name=case.name, codewords=len(jobs), success=ok, iterations=iters,
                   tables={str(s): t for s, t in case.tables.items()},
                   traffic_cycles_estimate=cycles)
    (args.out / "summary.json").write_text(json.dumps(summary, indent=1) + "\n")
    print(f"{case.name}: {len(jobs)} codewords, {ok} succeed, iterations {min(iters)}..{max(iters)}, "
          f"step-0 table {case.tables[0]}, about {cycles} cycles of traffic")
    return 0


if __name__ == "__main__":
    sys.exit(main())
