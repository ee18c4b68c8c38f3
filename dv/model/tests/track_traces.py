"""Bench that drives the tracker model as the block and writes the trace of the run."""

from collections import deque

from vy_track_model import Handshakes, Tracker, check_trace
from vy_track_model import regs as r
from vy_track_model.arith import make_sense_header, response_fields
from vy_track_model.trace import TraceWriter

STEP2 = (-24, -16, -8, 0, 8, 16, 24)

# Streams come up in cycle 8 with 4 blocks and CTRL written at once
START = 8

CHANNELS = ("sense", "res", "ev", "lkreq", "aw", "w", "ar")


class Bench:
    """Drives the model as if it were the block and writes the trace of the run."""

    def __init__(self, blocks=4, reset_samples=2):
        self.model = Tracker(blocks)
        self.writer = TraceWriter()
        self.offers = {name: deque() for name in CHANNELS}
        self.rsp_ready = lambda t: 1
        self.b_ready = lambda t: 1
        self.r_ready = lambda t: 1
        self.seen = []
        self.taken = []
        self.history = []
        for _ in range(reset_samples):
            self.writer.sample(rst=0)

    def offer(self, channel, payload, at=0):
        self.offers[channel].append((at, payload))

    def write(self, address, data, at=0):
        self.offer("aw", address, at)
        self.offer("w", (data, 0xF), at)

    def read(self, address, at=0):
        self.offer("ar", address, at)

    def page(self, block, ptype, step, strobe, offset, data=(0,) * 72, at=0, beats=72):
        tuser = make_sense_header(block, ptype, step, strobe, offset)
        for k in range(beats):
            self.offer("sense", (tuser, int(k == beats - 1), data[k % len(data)]), at)

    def _valid(self, channel, t):
        queue = self.offers[channel]
        return int(bool(queue) and queue[0][0] <= t)

    def run(self, cycles):
        model = self.model
        for _ in range(cycles):
            t = model.t
            valid = {name: self._valid(name, t) for name in CHANNELS}
            inputs = (valid["sense"], valid["res"], valid["ev"], valid["lkreq"],
                      self.rsp_ready(t), valid["aw"], valid["w"], self.b_ready(t), valid["ar"],
                      self.r_ready(t))
            out = model.outputs(valid["ev"])
            outputs = tuple(out[name] for name in
                            ("sense_tready", "res_ready", "ev_ready", "lk_req_ready",
                             "lk_rsp_valid", "awready", "wready", "bvalid", "arready",
                             "rvalid", "irq"))
            ready = dict(sense=out["sense_tready"], res=out["res_ready"], ev=out["ev_ready"],
                         lkreq=out["lk_req_ready"], aw=out["awready"], w=out["wready"],
                         ar=out["arready"])
            self.history.append((t, out, dict(model.counters)))
            taken = {name: self.offers[name].popleft()[1]
                     for name in CHANNELS if valid[name] and ready[name]}
            events = dict(taken)
            self.taken += [(t, name, payload) for name, payload in taken.items()]
            rsp = model.head_response()
            if rsp is not None:
                events["rspdata"] = rsp
            hs = Handshakes(sense=taken.get("sense"), res=taken.get("res"), ev=taken.get("ev"),
                            lkreq=taken.get("lkreq"), aw=taken.get("aw"),
                            w=taken["w"][0] if "w" in taken else None, ar=taken.get("ar"))
            if rsp is not None and self.rsp_ready(t):
                events["lkrsp"] = rsp
                hs.lkrsp = True
                self.seen.append((t, "rsp", rsp))
            if out["bvalid"] and self.b_ready(t):
                events["b"] = model.pending_b()
                hs.b = True
                self.seen.append((t, "b", model.pending_b()))
            if out["rvalid"] and self.r_ready(t):
                events["r"] = model.pending_r()
                hs.r = True
                self.seen.append((t, "r", model.pending_r()))
            self.writer.sample(1, inputs, outputs, **events)
            model.advance(hs)
        return self

    def outputs_at(self, t):
        return next(out for cycle, out, _ in self.history if cycle == t)

    def counter_steps(self, address):
        """Cycles whose events changed a counter, with the amount."""
        values = [(t, counters[address]) for t, _, counters in self.history]
        return [(t - 1, value - before)
                for (_, before), (t, value) in zip(values, values[1:]) if value != before]

    def cycles_of(self, channel):
        return [t for t, name, _ in self.taken if name == channel]

    def lines(self):
        return self.writer.finish()


def save(tmp_path, lines, name="case.trace"):
    path = tmp_path / name
    path.write_text("\n".join(lines) + "\n")
    return path


def enabled_bench(blocks=4):
    bench = Bench(blocks)
    bench.write(r.CTRL, 1)
    return bench


def read_pages(counts):
    """Strobe pages whose gap k differs in counts[k] bits."""
    pages = [[0] * 72]
    for count in counts:
        page = list(pages[-1])
        page[0] ^= (1 << count) - 1
        pages.append(page)
    return pages


def offer_read(bench, block, ptype, counts, offsets=STEP2, at=0, step=2):
    for strobe, (page, offset) in enumerate(zip(read_pages(counts), offsets)):
        bench.page(block, ptype, step, strobe, offset, page, at=at)


def responses(bench):
    return [response_fields(rsp) for _, kind, rsp in bench.seen if kind == "rsp"]


def checked(bench, tmp_path):
    result = check_trace(save(tmp_path, bench.lines()), blocks=bench.model.blocks)
    assert result.ok, result.errors[:5]
    return result
