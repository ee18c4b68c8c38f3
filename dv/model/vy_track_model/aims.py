"""Cycle coincidences that a case aims at, counted on the model's event log of a trace."""

from collections import defaultdict

from . import regs as r

REGISTER_NAMES = {address: name for name, address in vars(r).items()
                  if isinstance(address, int) and address in r.MAPPED and not name.startswith("IRQ_")}
REGISTER_NAMES.update({r.IRQ_STATUS: "IRQ_STATUS", r.IRQ_ENABLE: "IRQ_ENABLE"})
REGISTER_NAMES.update({address: f"TBL_W{p}" for p, address in enumerate(r.TBL_W)})
IRQ_NAMES = {r.IRQ_INPUT_ERR: "input_err", r.IRQ_ALARM: "alarm", r.IRQ_ALARM_OVF: "alarm_ovf",
             r.IRQ_SWEEP_DONE: "sweep_done"}
FIELD_OPS = ("valley", "result", "erase", "table_write", "pop")
OPERATIONS = FIELD_OPS + ("event", "table_read")


class Log:
    """Events of one trace by reset and cycle."""

    def __init__(self, log, blocks):
        self.blocks = blocks
        self.at = defaultdict(list)
        self.kinds = defaultdict(list)
        for segment, t, kind, fields in log:
            self.at[segment, t].append((kind, fields))
            self.kinds[kind].append((segment, t, fields))

    def find(self, segment, t, kind, **match):
        return [fields for k, fields in self.at[segment, t]
                if k == kind and all(fields.get(key) == value for key, value in match.items())]

    def entries(self, segment, t, ops=FIELD_OPS, block=None):
        return [fields for fields in self.find(segment, t, "entry")
                if fields["op"] in ops and (block is None or fields["block"] == block)]

    def pops(self, segment, t):
        return [fields for fields in self.find(segment, t, "entry", op="pop") if fields["block"] is not None]

    def last_sweep_entries(self):
        return [(segment, t) for segment, t, fields in self.kinds["entry"]
                if fields["op"] == "sweep" and fields["block"] == self.blocks - 1]


# Alarm queue
def alarm_dropped_at_pop(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"]
               if not alarm["entered"] and log.pops(segment, t))


def alarm_dropped_before_pop(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"]
               if not alarm["entered"] and log.pops(segment, t + 1))


def alarm_enters_at_pop(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"] if alarm["entered"] and log.pops(segment, t))


def empty_pop_meets_alarm(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"]
               if alarm["entered"] and alarm["level"] == 0
               and log.find(segment, t, "entry", op="pop", block=None))


def alarm_enters_after_pop(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"]
               if alarm["entered"] and alarm["level"] == 15 and log.pops(segment, t - 1))


def pop_clears_newer_alarm(log):
    return sum(1 for _, _, fields in log.kinds["pop_clear"] if fields["queued"])


def alarm_after_pop_clear(log):
    return sum(1 for segment, t, alarm in log.kinds["alarm"]
               if alarm["entered"] and log.find(segment, t - 1, "pop_clear", block=alarm["block"],
                                                ptype=alarm["ptype"]))


# Table window against the operations of its block
def table_read_sees(log, distance):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] == "table_read" and log.entries(segment, t - distance, block=entry["block"]))


def table_read_misses_next(log):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] == "table_read" and log.entries(segment, t + 1, block=entry["block"]))


def table_write_then_op(log):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] == "table_write" and log.entries(segment, t + 1, block=entry["block"]))


def op_then_table_write(log):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] == "table_write" and log.entries(segment, t - 1, block=entry["block"]))


# Lookups and operations next to each other on one block
def lookup_after(log, ops, distance):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] in ops and entry["block"] is not None
               and log.find(segment, t + distance, "lookup", block=entry["block"]))


def op_then_op(log, first, second):
    return sum(1 for segment, t, entry in log.kinds["entry"]
               if entry["op"] == first and log.entries(segment, t + 1, ops=(second,), block=entry["block"]))


def firmware_after_valley(log):
    return sum(1 for segment, t, fields in log.kinds["firmware"]
               if t == fields["accepted"] + 2 and log.entries(segment, t - 1, ops=("valley",)))


# Configuration writes against the operations and lookups in flight
def write_meets(log, address, kind, distance):
    hits = 0
    for segment, t, fields in log.kinds["write"]:
        if fields["address"] != address:
            continue
        if kind == "lookup":
            hits += bool(log.find(segment, t - distance, "lookup"))
        else:
            hits += bool(log.entries(segment, t - distance, ops=OPERATIONS))
    return hits


# Sweeps
def def_ofs_at_sweep_end(log, distance):
    ends = set(log.last_sweep_entries())
    return sum(1 for segment, t, fields in log.kinds["write"]
               if fields["address"] == r.DEF_OFS and (segment, t - distance) in ends)


def def_ofs_splits_sweep(log):
    """DEF_OFS writes that reach one sweep block and miss the one before it."""
    sweeps = {(segment, t) for segment, t, fields in log.kinds["entry"] if fields["op"] == "sweep"}
    return sum(1 for segment, t, fields in log.kinds["write"]
               if fields["address"] == r.DEF_OFS and (segment, t - 2) in sweeps
               and (segment, t - 3) in sweeps)


def sweep_write_at_end(log, distance):
    ends = set(log.last_sweep_entries())
    return sum(1 for segment, t, fields in log.kinds["write"]
               if fields["address"] == r.CTRL and fields["data"] >> 8 & 1
               and (segment, t - distance) in ends)


def sweep_start_with(log, name):
    return sum(1 for _, _, fields in log.kinds["sweep_start"] if name in fields["taken"])


def irq_clear_meets(log, bit):
    return sum(1 for _, _, fields in log.kinds["irq_clear_meets_set"] if fields["bits"] & bit)


def read_meets(log, address):
    return sum(1 for _, _, fields in log.kinds["read_meets_change"] if fields["address"] == address)


AIMS = {
    "alarm_dropped_at_pop": alarm_dropped_at_pop,
    "alarm_dropped_before_pop": alarm_dropped_before_pop,
    "alarm_enters_after_pop": alarm_enters_after_pop,
    "alarm_enters_at_pop": alarm_enters_at_pop,
    "empty_pop_meets_alarm": empty_pop_meets_alarm,
    "pop_clears_newer_alarm": pop_clears_newer_alarm,
    "alarm_after_pop_clear": alarm_after_pop_clear,
    "table_read_misses_next": table_read_misses_next,
    "table_write_then_op": table_write_then_op,
    "op_then_table_write": op_then_table_write,
    "firmware_after_valley": firmware_after_valley,
    "def_ofs_reaches_sweep_end": lambda log: def_ofs_at_sweep_end(log, 2),
    "def_ofs_misses_sweep_end": lambda log: def_ofs_at_sweep_end(log, 3),
    "def_ofs_splits_sweep": def_ofs_splits_sweep,
    "sweep_write_at_last_write_back": lambda log: sweep_write_at_end(log, 4),
    "sweep_write_after_last_write_back": lambda log: sweep_write_at_end(log, 5),
    "credit_return_blocked": lambda log: len(log.kinds["credit_return_blocked"]),
    **{f"table_read_sees_{d}": (lambda log, d=d: table_read_sees(log, d)) for d in range(1, 5)},
    **{f"lookup_{d}_after_{name}": (lambda log, d=d, ops=ops: lookup_after(log, ops, d))
       for d in (3, 4) for name, ops in (("firmware", ("table_write", "pop")), ("valley", ("valley",)),
                                         ("result", ("result",)), ("erase", ("erase",)))},
    **{f"{first}_then_{second}": (lambda log, first=first, second=second: op_then_op(log, first, second))
       for first in ("valley", "result", "erase") for second in ("valley", "result", "erase")
       if first != second},
    **{f"sweep_start_with_{name}": (lambda log, name=name: sweep_start_with(log, name))
       for name in ("sense", "res", "ev", "lkreq")},
    **{f"irq_clear_meets_{name}": (lambda log, bit=bit: irq_clear_meets(log, bit))
       for bit, name in IRQ_NAMES.items()},
    # A write executing in x reaches operations entered in x-2 and lookups of x-1 on
    **{f"write_{name}_{verb}_{kind}": (lambda log, address=address, kind=kind, distance=distance:
                                       write_meets(log, address, kind, distance))
       for address, name in REGISTER_NAMES.items() if address in r.WRITE_MASK
       for kind, reach, miss in (("op", 2, 3), ("lookup", 1, 2))
       for verb, distance in (("reaches", reach), ("misses", miss))},
    **{f"read_meets_{name}": (lambda log, address=address: read_meets(log, address))
       for address, name in REGISTER_NAMES.items()},
}


def count_aims(log, blocks, names):
    """Hits of each named aim in the event log of one trace."""
    unknown = [name for name in names if name not in AIMS]
    if unknown:
        raise KeyError(f"unknown aim {' '.join(unknown)}")
    events = Log(log, blocks)
    return {name: AIMS[name](events) for name in names}
