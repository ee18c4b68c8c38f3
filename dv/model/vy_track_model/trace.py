"""Reader and writer of the port trace of vy_track."""

from dataclasses import dataclass, field

IN_NAMES = ("sense_tvalid", "res_valid", "ev_valid", "lk_req_valid", "lk_rsp_ready",
            "awvalid", "wvalid", "bready", "arvalid", "rready")
OUT_NAMES = ("sense_tready", "res_ready", "ev_ready", "lk_req_ready", "lk_rsp_valid",
             "awready", "wready", "bvalid", "arready", "rvalid", "irq")

# Kinds in their order within one sample, with their field count
KINDS = {"RST": 1, "IN": len(IN_NAMES), "OUT": len(OUT_NAMES), "SENSE": 3, "RES": 1, "EV": 1,
         "LKREQ": 1, "LKRSP": 1, "RSPDATA": 1, "AW": 1, "W": 2, "B": 1, "AR": 1, "R": 2,
         "END": 0}
RANK = {kind: rank for rank, kind in enumerate(KINDS)}
BIT_KINDS = {"RST", "IN", "OUT"}


class TraceError(Exception):
    pass


@dataclass
class Trace:
    end: int
    samples: dict = field(default_factory=dict)

    def at(self, n):
        return self.samples.get(n, {})


def _number(token, lineno, bit=False):
    try:
        value = int(token, 16)
    except ValueError:
        raise TraceError(f"line {lineno}: bad number {token!r}") from None
    if token != token.lower() or token.startswith(("+", "-")) or (bit and value > 1):
        raise TraceError(f"line {lineno}: bad field {token!r}")
    return value


def parse_lines(lines):
    samples = {}
    last_n = -1
    last_rank = -1
    end = None
    for lineno, line in enumerate(lines, 1):
        line = line.rstrip("\n")
        if not line.strip():
            continue
        if end is not None:
            raise TraceError(f"line {lineno}: text after END")
        tokens = line.split(" ")
        if len(tokens) < 2 or not tokens[0].isdigit():
            raise TraceError(f"line {lineno}: no sample index")
        n = int(tokens[0])
        kind = tokens[1]
        if kind not in KINDS:
            raise TraceError(f"line {lineno}: unknown kind {kind!r}")
        if len(tokens) - 2 != KINDS[kind]:
            raise TraceError(f"line {lineno}: {kind} takes {KINDS[kind]} fields")
        if n < last_n or (n == last_n and RANK[kind] <= last_rank):
            raise TraceError(f"line {lineno}: out of order")
        if last_n < 0 and n != 0:
            raise TraceError(f"line {lineno}: trace does not start at sample 0")
        last_n, last_rank = n, RANK[kind]
        if kind == "END":
            end = n
            continue
        bits = kind in BIT_KINDS
        values = [_number(token, lineno, bits) for token in tokens[2:]]
        if kind == "SENSE" and values[1] > 1:
            raise TraceError(f"line {lineno}: bad tlast")
        samples.setdefault(n, {})[kind] = values
    if last_n < 0:
        raise TraceError("empty trace")
    if end is None:
        raise TraceError("trace ends without END")
    first = samples.get(0, {})
    if any(kind not in first for kind in BIT_KINDS):
        raise TraceError("sample 0 lacks RST, IN or OUT")
    return Trace(end=end, samples=samples)


def read_trace(path):
    with open(path, encoding="ascii") as handle:
        return parse_lines(handle)


class TraceWriter:
    """Writes a trace sample by sample, in the order and with the change rules of the
    contract. Tests use it to build traces by hand."""

    def __init__(self):
        self.lines = []
        self.n = 0
        self._last = {}
        self._rsp = None

    def sample(self, rst=1, inputs=(0,) * 10, outputs=(0,) * 11, **events):
        n = self.n
        for kind, value in (("RST", (rst,)), ("IN", tuple(inputs)), ("OUT", tuple(outputs))):
            if n == 0 or self._last.get(kind) != value:
                self.lines.append(f"{n} {kind} " + " ".join(str(bit) for bit in value))
            self._last[kind] = value
        rsp_valid = outputs[4]
        for kind in KINDS:
            if kind == "RSPDATA":
                data = events.get("rspdata")
                if rsp_valid and data is not None and (self._rsp != data):
                    self.lines.append(f"{n} RSPDATA {data:x}")
                self._rsp = data if rsp_valid else None
                continue
            if kind.lower() in events and kind not in BIT_KINDS:
                fields = events[kind.lower()]
                fields = fields if isinstance(fields, tuple) else (fields,)
                self.lines.append(f"{n} {kind} " + " ".join(f"{value:x}" for value in fields))
        self.n += 1

    def finish(self):
        self.lines.append(f"{self.n - 1} END")
        return self.lines
