"""Replay of a vy_track port trace through the model, comparing every output."""

from dataclasses import dataclass, field

from .trace import IN_NAMES, OUT_NAMES, TraceError, read_trace
from .tracker import RSP_DEPTH, Handshakes, Tracker

# Handshake line of each channel, with its valid and ready bits in the IN and OUT lines
CHANNELS = (("SENSE", "sense_tvalid", "sense_tready"), ("RES", "res_valid", "res_ready"),
            ("EV", "ev_valid", "ev_ready"), ("LKREQ", "lk_req_valid", "lk_req_ready"),
            ("LKRSP", "lk_rsp_valid", "lk_rsp_ready"), ("AW", "awvalid", "awready"),
            ("W", "wvalid", "wready"), ("B", "bvalid", "bready"), ("AR", "arvalid", "arready"),
            ("R", "rvalid", "rready"))

COUNT_NAMES = ("lookups", "responses", "reads", "drops", "results", "events", "alarms",
               "alarm_drops", "register_reads", "register_writes", "operations")

# Errors kept in the result, beyond which only the total is counted
KEEP_ERRORS = 10000


@dataclass
class Result:
    ok: bool
    errors: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)
    total_errors: int = 0
    log: list = None


class Checker:
    def __init__(self, blocks=2048, log=False):
        self.model = Tracker(blocks)
        if log:
            self.model.log = []
        self.errors = []
        self.total = 0

    def error(self, n, what, expected, seen):
        self.total += 1
        if len(self.errors) < KEEP_ERRORS:
            self.errors.append(f"sample {n}: {what} expected {expected} seen {seen}")

    def run(self, trace):
        model = self.model
        rst = 0
        signals = {}
        rsp_data = None
        in_reset = True
        reported_rsp = None

        for n in range(trace.end + 1):
            lines = trace.at(n)
            if "RST" in lines:
                rst = lines["RST"][0]
            if "IN" in lines:
                signals.update(zip(IN_NAMES, lines["IN"]))
            if "OUT" in lines:
                signals.update(zip(OUT_NAMES, lines["OUT"]))
            if "RSPDATA" in lines:
                rsp_data = lines["RSPDATA"][0]
            if not rst:
                rsp_data = None
            self._check_handshakes(n, lines, signals)

            if not rst:
                for name in OUT_NAMES:
                    if signals[name]:
                        self.error(n, f"{name} in reset", 0, 1)
                in_reset = True
                model.counts["reset_samples"] += 1
                continue
            if in_reset:
                model.reset()
                model.counts["resets"] += 1
                in_reset = False

            expected = model.outputs(signals["ev_valid"])
            for name in OUT_NAMES:
                if expected[name] != signals[name]:
                    self.error(n, name, expected[name], signals[name])

            # Response content while presented
            head = model.head_response()
            if not signals["lk_rsp_valid"]:
                rsp_data = None
            elif rsp_data is None:
                self.error(n, "trace RSPDATA line", "present", "none")
            elif head is not None and rsp_data != head and reported_rsp != (head, rsp_data):
                self.error(n, "lk_rsp_o", f"{head:x}", _hex(rsp_data))
                reported_rsp = (head, rsp_data)
            if (signals["lk_req_valid"] and not signals["lk_req_ready"] and "LKRSP" in lines
                    and len(model.lookups) == RSP_DEPTH):
                model.note("credit_return_blocked")
            if "LKRSP" in lines:
                seen = lines["LKRSP"][0]
                if not model.lookups:
                    self.error(n, "response handshake", "none", f"{seen:x}")
                elif model.lookups[0].response != seen:
                    self.error(n, "response", _hex(model.lookups[0].response), f"{seen:x}")

            if "B" in lines:
                expected_b = model.pending_b()
                if expected_b is None:
                    self.error(n, "B", "none", f"bresp {lines['B'][0]}")
                elif expected_b != lines["B"][0]:
                    self.error(n, "bresp", expected_b, lines["B"][0])
            if "R" in lines:
                expected_r = model.pending_r()
                seen = f"{lines['R'][0]:x} {lines['R'][1]}"
                if expected_r is None:
                    self.error(n, "R", "none", seen)
                elif expected_r != tuple(lines["R"]):
                    self.error(n, "R", f"{expected_r[0]:x} {expected_r[1]}", seen)

            model.advance(Handshakes(
                sense=tuple(lines["SENSE"]) if "SENSE" in lines else None,
                res=_one(lines, "RES"), ev=_one(lines, "EV"), lkreq=_one(lines, "LKREQ"),
                lkrsp="LKRSP" in lines, aw=_one(lines, "AW"),
                w=lines["W"][0] if "W" in lines else None, b="B" in lines,
                ar=_one(lines, "AR"), r="R" in lines))

        counts = dict.fromkeys(COUNT_NAMES, 0)
        counts.update(model.counts)
        counts["samples"] = trace.end + 1
        return Result(ok=self.total == 0, errors=self.errors, counts=counts,
                      total_errors=self.total, log=model.log)

    def _check_handshakes(self, n, lines, signals):
        for kind, valid, ready in CHANNELS:
            both = bool(signals[valid] and signals[ready])
            if both != (kind in lines):
                self.error(n, f"trace {kind} line with {valid} and {ready}",
                           "both high" if kind in lines else "no line",
                           f"{signals[valid]} {signals[ready]}")


def _one(lines, kind):
    return lines[kind][0] if kind in lines else None


def _hex(value):
    return "none" if value is None else f"{value:x}"


def check_trace(path, blocks=2048, log=False):
    try:
        trace = read_trace(path)
    except (TraceError, OSError, UnicodeDecodeError) as exc:
        return Result(ok=False, errors=[f"trace: {exc}"], total_errors=1)
    return Checker(blocks, log).run(trace)
