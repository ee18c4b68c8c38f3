"""Job-flow model of the directed jobs_* and race_* scripts."""

from .jobflow import BAD_PROFILE, NEVER, TIMEOUT, FlowModel, Page, Request, header_fields


DECERR = 3


def label_pages(lines, page_jobs):
    """Trace lines with the plan job of every script page. The testbench names a page
    by its script label and the cycle in which the port accepted its first beat
    (PL), and the job-flow model wants the job ahead of that beat (P)."""
    jobs = {}
    for line in lines:
        fields = line.split()
        if fields and fields[0] == "PL":
            jobs[int(fields[1])] = page_jobs.get(fields[2], -1)
    out = []
    for line in lines:
        fields = line.split()
        if not fields or fields[0] == "PL":
            continue
        if fields[0] == "IB":
            out.append(f"P {fields[1]} {jobs.get(int(fields[1]), -1)}")
        out.append(line)
    return out


class ScriptModel(FlowModel):
    """A script changes decode settings between its jobs, so every decode of the plan
    carries the register words it was decoded with, and the registers must hold those
    words where the decode takes them.

    A script also writes and commits profiles after setup and reloads them after a
    reset. A profile is invalid from a reset or the execution of an accepted table
    write, and valid again only once a read of PROF_STATUS shows it valid after its
    commit. A job created on an invalid profile ends BAD_PROFILE. While a commit may
    still run, the model cannot tell BAD_PROFILE from a decode, so a job created then
    is an error of the case, and so is a profile write whose response it cannot tell."""

    # Profiles

    def profile_of(self, addr):
        """Profile whose table or commit register the address is, or None."""
        reg = self.reg
        for slot in range(4):
            if addr in (reg["REG_PROF_ROWS"](slot), reg["REG_PROF_COMMIT"](slot)):
                return slot
            if any(addr == reg["REG_PROF_DEG"](slot, r) for r in range(8)):
                return slot
            if any(addr == reg["REG_PROF_ENTRY"](slot, r, e) for r in range(8) for e in range(18)):
                return slot
        return None

    def register_events(self):
        """A refused profile write changes nothing, so only its response is judged,
        once the jobs that may reference the profile are known. An access to an
        unmapped address must get DECERR, and a read of one must return 0."""
        self.refused = [w for w in self.writes if w["resp"] != 0 and self.profile_of(w["addr"]) is not None]
        unmapped = [access for access in self.writes + self.reads if not self.mapped(access["addr"])]
        for access in unmapped:
            if "r" in access and (access["resp"] != DECERR or access["data"] != 0):
                self.error(f"read of unmapped 0x{access['addr']:04x} at cycle {access['r']} got response "
                           f"{access['resp']} and 0x{access['data']:08x}, expected DECERR and 0")
            elif "b" in access and access["resp"] != DECERR:
                self.error(f"write to unmapped 0x{access['addr']:04x} at cycle {access['b']} got response "
                           f"{access['resp']}, expected DECERR")
        self.writes = [w for w in self.writes if not any(w is r for r in self.refused + unmapped)]
        self.reads = [r for r in self.reads if self.mapped(r["addr"])]
        super().register_events()

    def mapped(self, addr):
        reg = self.reg
        if not hasattr(self, "addresses"):
            self.addresses = {value for name, value in reg.items()
                              if name.startswith("REG_") and isinstance(value, int)}
            for slot in range(reg["NUM_PROFILES"]):
                self.addresses |= {reg[f"REG_PROF_{name}"](slot) for name in ("ROWS", "COMMIT", "STATUS", "TIMING")}
                for row in range(reg["MAX_ROWS"]):
                    self.addresses.add(reg["REG_PROF_DEG"](slot, row))
                    self.addresses |= {reg["REG_PROF_ENTRY"](slot, row, e) for e in range(reg["MAX_DEG"])}
        return addr & ~3 in self.addresses

    def build_jobs(self):
        super().build_jobs()
        for w in self.writes + self.refused:
            slot = self.profile_of(w["addr"])
            if slot is not None:
                self.check_profile_write(w, slot)
        for job in self.jobs:
            state = self.profile_state(job.slot, job.created)
            if state is None or (state and job.slot not in self.timing):
                self.error(f"job {job.plan} (tag {job.tag}) created at cycle {job.created} on profile "
                           f"{job.slot}, which the model cannot show valid or invalid then")

    def check_profile_write(self, write, slot):
        """A write executed while a live job references its profile gets SLVERR. A job
        references its profile from its creation until its status handshake or a
        reset. A write
        while the profile may be committing, or a commit while any profile may be, has a
        response the model cannot tell."""
        executed = max(write["aw"], write["w"]) + 1
        slots = range(4) if write["addr"] == self.reg["REG_PROF_COMMIT"](slot) else (slot,)
        if any(self.profile_state(other, executed - 1) is None for other in slots):
            self.error(f"write to 0x{write['addr']:04x} at cycle {write['b']} while a profile "
                       f"may be committing, whose response the model cannot tell")
            return
        referenced = any(job.slot == slot and job.created <= executed < min(job.end, self.era_end(job.era))
                         for job in self.jobs)
        want = 2 if referenced else 0
        if write["resp"] != want:
            self.error(f"write to 0x{write['addr']:04x} of profile {slot} executed at cycle {executed} "
                       f"got response {write['resp']}, expected {want}")

    def profile_state(self, slot, cycle):
        """True when the profile is valid in the cycle, False when invalid, and None
        while a commit of it may still run."""
        reg = self.reg
        events = [(r, 0, False) for r in self.resets]
        for w in self.writes:
            if self.profile_of(w["addr"]) == slot:
                commit = w["addr"] == reg["REG_PROF_COMMIT"](slot) and w["data"] & reg["PROF_COMMIT_GO"]
                events.append((max(w["aw"], w["w"]) + 1, 1, None if commit else False))
        for r in self.reads:
            if r["addr"] == reg["REG_PROF_STATUS"](slot) and not r["data"] & reg["PROF_STATUS_BUSY"]:
                events.append((r["ar"], 2, bool(r["data"] & reg["PROF_STATUS_VALID"])))
        state = slot in self.cfg["setup_slots"]
        for when, _, shown in sorted(events, key=lambda e: e[:2]):
            if when > cycle:
                break
            state = shown
        return state

    def check_settings(self, job, step, convert, start):
        res = self.cfg["jobs"][job.plan]["decodes"][str(step)]
        for name, want in res["settings"].items():
            cycle = start if name in ("ITER_MAX", "GAMMA") else convert + 1
            got = self.setting_at(name, cycle)
            if name == "ITER_MAX":
                got &= self.reg["ITER_MAX_MASK"](step)
            if got != want:
                self.error(f"job {job.plan} (tag {job.tag}) step {step}: {name} holds 0x{got:08x} in "
                           f"cycle {cycle}, where the decode takes it, but the script decodes with "
                           f"0x{want:08x}")

    def check_readback(self):
        """Scripts clear PROTO_ERR as well as PACKET with W1C writes, so IRQ_STATUS is
        checked here, and the other registers by the job-flow model."""
        status = self.reg["REG_IRQ_STATUS"]
        reads = self.reads
        self.reads = [read for read in reads if read["addr"] != status]
        try:
            super().check_readback()
        finally:
            self.reads = reads
        for read in reads:
            if read["addr"] == status:
                self.check_irq_status(read)

    def check_irq_status(self, read):
        """A W1C write clears the events before its execution cycle, and a read sees the
        events of its acceptance cycle."""
        reg = self.reg
        era = self.era_of(read["ar"])
        since = self.resets[era - 1] if era else -NEVER
        if read["resp"] != 0:
            self.error(f"read of 0x{read['addr']:04x} at cycle {read['r']} got response {read['resp']}")

        def cleared(bit):
            return max([max(w["aw"], w["w"]) + 1 for w in self.writes
                        if w["addr"] == reg["REG_IRQ_STATUS"] and w["data"] & bit
                        and since <= max(w["aw"], w["w"]) < read["ar"]] + [since])

        start = cleared(reg["IRQ_PACKET"])
        want = any(start <= p.accepted <= read["ar"] for p in self.packets)
        if bool(read["data"] & reg["IRQ_PACKET"]) != want:
            self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: PACKET "
                       f"should be {int(want)}")
        start = cleared(reg["IRQ_PROTO_ERR"])
        lo, hi = self.counters["proto_err"].bounds(start, read["ar"])
        got = bool(read["data"] & reg["IRQ_PROTO_ERR"])
        if (lo and not got) or (got and not hi):
            self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: PROTO_ERR "
                       f"should be {int(not got)}")
        done = self.commit_done_at(read["ar"])
        if done is not None and bool(read["data"] & reg["IRQ_COMMIT_DONE"]) != done:
            self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: COMMIT_DONE "
                       f"should be {int(done)}")
        if read["data"] & reg["IRQ_COMMIT_ERR"]:
            self.error(f"IRQ_STATUS reads 0x{read['data']:08x} at cycle {read['r']}: COMMIT_ERR set")

    def load_trace(self, lines):
        super().load_trace(lines)
        self.held_requests(lines)
        self.pages += self.open_pages(lines)

    def held_requests(self, lines):
        """A request presented and still held at the port when a reset comes is never
        accepted, so the trace shows it by QV alone. It is kept as a request that left
        in the cycle before the reset, without epoch and offsets, so that its
        presentation cycle is checked like any other."""
        shown = {}
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            kind, cycle = fields[0], int(fields[1]) if len(fields) > 1 else 0
            if kind == "QV":
                shown[int(fields[2])] = (cycle, int(fields[3]))
            elif kind == "Q":
                shown.pop(int(fields[2]), None)
            elif kind == "X" and int(fields[2]) == 0:
                for tag, (presented, step) in shown.items():
                    self.requests.append(Request(cycle - 1, tag, step, None, None, presented))
                shown = {}
        self.requests.sort(key=lambda req: req.cycle)

    def check_request_fields(self, req):
        if req.epoch is not None:
            super().check_request_fields(req)

    # Step-0 pages without TLAST

    def open_pages(self, lines):
        """Step-0 pages whose TLAST never came before a reset or the end of the trace.
        Their job waits for a read that never completes."""
        found = []
        job, page = None, None
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "P":
                job = int(fields[2])
            elif kind == "IB":
                page = Page(int(fields[1]), None, 0, header_fields(int(fields[2], 16)), job)
            elif kind == "IE":
                page = None
            elif kind in ("END", "X") and page is not None and (kind == "END" or int(fields[2]) == 0):
                found.append(page)
                page = None
        for page in found:
            page.taken_first = self.taken(page.first)
            page.taken_last = NEVER
        return [page for page in found if page.hdr["step"] == 0]

    def replay(self):
        """The replay of the job-flow model for every job but those on an invalid
        profile, which end BAD_PROFILE in their creation cycle, and those of open step-0
        pages. Such a job ends when its WAIT_LIMIT expires, and a reset removes it."""
        refused = [job for job in self.jobs if self.profile_state(job.slot, job.created) is False]
        waiting = [job for job in self.jobs if job.pages[0][0].last is None and job not in refused]
        jobs = self.jobs
        self.jobs = [job for job in jobs if job not in waiting and job not in refused]
        try:
            super().replay()
        finally:
            self.jobs = jobs
        for job in refused:
            self.end_job(job, BAD_PROFILE, 0, job.created)
            job.load_ends[0] = job.created - 1
        for job in waiting:
            if self.marks_for(job, job.created):
                self.error(f"job {job.plan} (tag {job.tag}): abort of a step-0 page without TLAST, "
                           f"which the model does not follow")
            era_end = min((r for r in self.resets if r > job.created), default=NEVER)
            reached = self.wait_expiry(job.created + 1)
            if reached >= era_end:
                continue
            expiry = self.expiry_at(job, 0, reached, era_end - 1)
            if expiry < era_end:
                self.end_job(job, TIMEOUT, 0, expiry)
                job.load_ends[0] = expiry
