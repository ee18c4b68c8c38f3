"""Cycle-exact transaction model of vy_track.

The model keeps the state of every cycle t as the interface defines it (values in
cycle t, events of cycle t visible from t+1). outputs() gives the ready and valid
bits of the current cycle, and advance() takes the handshakes of that cycle and moves
on. Operations are kept with their entry cycle and applied in full at their
write-back cycle, with the configuration captured in their update cycle.
"""

from collections import Counter, deque
from dataclasses import dataclass, replace

from . import regs as r
from .arith import (CAUSE_NONE, Field, default_word, event_fields, lookup_fields,
                    make_response, pack_word, result_fields, result_update, strobe_offsets,
                    valley_update)
from .sense import SenseReader

ALARM_DEPTH = 16
RSP_DEPTH = 8
LAT_UPDATE = 4
LAT_VALLEY = 5
LAT_LOOKUP = 4
COUNTER_MAX = (1 << 32) - 1


@dataclass
class Op:
    kind: str
    entry: int
    block: int
    ptype: int = None
    data: object = None
    cfg: r.Config = None


@dataclass
class Sweep:
    start: int
    next_block: int = 0
    last_entry: int = None


@dataclass
class Lookup:
    accept: int
    request: dict
    field: Field
    response: int = None


@dataclass
class Write:
    address: int
    data: int
    accepted: int
    firmware: bool


@dataclass
class Handshakes:
    sense: tuple = None
    res: int = None
    ev: int = None
    lkreq: int = None
    lkrsp: bool = False
    aw: int = None
    w: int = None
    b: bool = False
    ar: int = None
    r: bool = False


class Tracker:
    def __init__(self, blocks=2048):
        self.blocks = blocks
        self.counts = Counter()
        # Event log for the aims of a case, kept only when set to a list
        self.log = None
        self.resets = -1
        self.reset()

    def reset(self):
        self.resets += 1
        self.t = 0
        self.regs = dict(r.RESET)
        self.cfg = r.config_of(self.regs)
        self.irq_status = 0
        self.counters = dict.fromkeys(r.COUNTERS, 0)
        self.table = {}
        self.queue = deque()
        self.ops = deque()
        self.valley_entries = {}
        self.sweep = Sweep(start=0)
        self.lookups = deque()
        self.last_rsp_accept = -1
        self.sense = SenseReader(self.blocks)
        self.beat = None
        self.aw = None
        self.wdata = None
        self.write = None
        self.fw_entered = False
        self.read = None
        self.b = None
        self.r = None
        self._sweep_request = False

    # State of the current cycle

    def busy(self):
        sweep = self.sweep
        return sweep is not None and (sweep.last_entry is None
                                      or self.t <= sweep.last_entry + LAT_UPDATE)

    def valley_enters(self):
        return self.t in self.valley_entries

    def sweep_enters(self):
        return (self.sweep is not None and self.sweep.next_block < self.blocks
                and not self.valley_enters())

    def firmware_enters(self):
        write = self.write
        return (write is not None and write.firmware and not self.fw_entered
                and write.accepted < self.t and not self.valley_enters() and not self.busy())

    def head_response(self):
        """Response presented in this cycle, or None."""
        if not self.lookups:
            return None
        head = self.lookups[0]
        if self.t < max(head.accept + LAT_LOOKUP, self.last_rsp_accept + 1):
            return None
        return head.response

    def outputs(self, ev_valid):
        streams = self.cfg.enable and not self.busy()
        ev_ready = streams and not self.valley_enters() and not self.firmware_enters()
        return dict(
            sense_tready=int(bool(streams)),
            res_ready=int(bool(ev_ready and not ev_valid)),
            ev_ready=int(bool(ev_ready)),
            lk_req_ready=int(bool(streams and len(self.lookups) < RSP_DEPTH)),
            lk_rsp_valid=int(self.head_response() is not None),
            awready=int(self.aw is None),
            wready=int(self.wdata is None),
            bvalid=int(self.b is not None and self.t >= self.b[0]),
            arready=int(self.read is None),
            rvalid=int(self.r is not None and self.t >= self.r[0]),
            irq=int(bool(self.irq_status & self.regs[r.IRQ_ENABLE])),
        )

    def pending_b(self):
        return self.b[1] if self.b is not None else None

    def pending_r(self):
        return self.r[1:] if self.r is not None else None

    # Register reads

    def register(self, address):
        """Value and response of a read executing in this cycle."""
        if address not in r.MAPPED:
            return 0, r.DECERR
        if address == r.ID:
            return r.ID_VALUE, r.OKAY
        if address == r.STATUS:
            return int(self.busy()), r.OKAY
        if address == r.IRQ_STATUS:
            return self.irq_status, r.OKAY
        if address == r.ALARM_HEAD:
            if not self.queue:
                return 0, r.OKAY
            block, ptype, cause = self.queue[0]
            return block | ptype << 16 | cause << 20 | 1 << 31, r.OKAY
        if address == r.ALARM_LEVEL:
            return len(self.queue), r.OKAY
        if address in r.COUNTERS:
            return self.counters[address], r.OKAY
        if address in r.WRITE_ONLY:
            return 0, r.OKAY
        return self.regs[address], r.OKAY

    # One cycle

    def advance(self, hs):
        t = self.t
        self._irq_set = 0
        self._irq_clear = 0
        self._bumps = Counter()
        self._reg_updates = {}
        busy = self.busy()
        queue_level = len(self.queue)

        # Read execution
        executed_read = None
        if self.read is not None and self.read[1] == t:
            self.r = (t + 1, *self.register(self.read[0]))
            self.counts["register_reads"] += 1
            executed_read = self.read[0]

        # Slot of this cycle
        if self.valley_enters():
            block, ptype, valley = self.valley_entries.pop(t)
            self._enter(Op("valley", t, block, ptype, valley))
        elif self.sweep_enters():
            sweep = self.sweep
            self._enter(Op("sweep", t, sweep.next_block, data=sweep.next_block == self.blocks - 1))
            sweep.next_block += 1
            if sweep.next_block == self.blocks:
                sweep.last_entry = t
        elif self.firmware_enters():
            self._enter_firmware()
        if hs.ev is not None:
            event = event_fields(hs.ev)
            self._bump(r.CNT_EVENTS)
            self.counts["events"] += 1
            self._enter(Op("erase" if event["erase"] else "event", t, event["block"]))
        if hs.res is not None:
            result = result_fields(hs.res)
            self._bump(r.CNT_RESULTS)
            self.counts["results"] += 1
            self._enter(Op("result", t, result["block"], result["ptype"], result))

        # Updates and write-backs
        for op in self.ops:
            if op.entry + LAT_UPDATE - 1 == t:
                op.cfg = self.cfg
        while self.ops and self.ops[0].entry + LAT_UPDATE <= t:
            self._write_back(self.ops.popleft(), queue_level)

        # Lookups
        if hs.lkreq is not None:
            request = lookup_fields(hs.lkreq)
            self._bump(r.CNT_LOOKUPS)
            self.note("lookup", block=request["block"], ptype=request["ptype"])
            self.lookups.append(Lookup(t, request, self._field(request["block"], request["ptype"])))
            self.counts["lookups"] += 1
        for lookup in self.lookups:
            if lookup.accept + 2 == t:
                lookup.response = self._response(lookup)
        if hs.lkrsp and self.lookups:
            self.lookups.popleft()
            self.last_rsp_accept = t
            self.counts["responses"] += 1

        # Strobe pages
        if self.beat is not None:
            for outcome in self.sense.beat(*self.beat, self.cfg.page_types):
                if outcome[0] == "drop":
                    self._bump(r.CNT_DROPS)
                    self._irq_set |= r.IRQ_INPUT_ERR
                    self.counts["drops"] += 1
                else:
                    self._bump(r.CNT_READS)
                    self.counts["reads"] += 1
                    _, block, ptype, valley = outcome
                    if valley is not None:
                        self.valley_entries[t - 1 + LAT_VALLEY] = (block, ptype, valley)
        self.beat = hs.sense
        if hs.sense is not None:
            self.counts["beats"] += 1

        # Register slave
        write = self.write
        if write is not None and not write.firmware and write.accepted + 1 == t:
            self._execute_write(write, busy)
        if hs.aw is not None:
            self.aw = hs.aw
        if hs.w is not None:
            self.wdata = hs.w
        if self.write is None and self.aw is not None and self.wdata is not None:
            self._accept_write()
        if hs.ar is not None:
            self.read = (r.word_address(hs.ar), t + 1)
        if hs.b:
            self.aw = self.wdata = self.write = self.b = None
        if hs.r:
            self.read = self.r = None

        # End of cycle
        if self._irq_set & self._irq_clear:
            self.note("irq_clear_meets_set", bits=self._irq_set & self._irq_clear)
        if self._sweep_request:
            taken = [name for name in ("sense", "res", "ev", "lkreq") if getattr(hs, name) is not None]
            self.note("sweep_start", taken=taken)
        self.irq_status = (self.irq_status & ~self._irq_clear) | self._irq_set
        for address, amount in self._bumps.items():
            self.counters[address] = min(COUNTER_MAX, self.counters[address] + amount)
        if self._reg_updates:
            self.regs.update(self._reg_updates)
            self.cfg = r.config_of(self.regs)
        sweep = self.sweep
        if (sweep is not None and sweep.last_entry is not None
                and t >= sweep.last_entry + LAT_UPDATE):
            self.sweep = None
        if self._sweep_request:
            self._sweep_request = False
            self.sweep = Sweep(start=t + 1)
            self.counts["sweeps"] += 1
        self.t += 1
        self.counts["cycles"] += 1
        # A read that returned the value before an event of its own cycle
        if self.log is not None and executed_read is not None:
            if self.register(executed_read)[0] != self.r[1]:
                self.log.append((self.resets, t, "read_meets_change", dict(address=executed_read)))

    # Operations

    def note(self, kind, **fields):
        if self.log is not None:
            self.log.append((self.resets, self.t, kind, fields))

    def _enter(self, op):
        self.ops.append(op)
        self.counts["operations"] += 1
        self.note("entry", op=op.kind, block=op.block, ptype=op.ptype)

    def _enter_firmware(self):
        write = self.write
        t = self.t
        self.fw_entered = True
        self.note("firmware", accepted=write.accepted)
        if write.address == r.ALARM_POP:
            head = self.queue.popleft() if self.queue else None
            block, ptype = (head[0], head[1]) if head else (None, None)
            self._enter(Op("pop", t, block, ptype, head))
            self.b = (t + 1, r.OKAY)
        else:
            block = self.regs[r.TBL_BLOCK]
            if write.data & 3 == 1:
                self._enter(Op("table_read", t, block))
            else:
                fields = tuple(Field.unpack(self.regs[address]) for address in r.TBL_W)
                self._enter(Op("table_write", t, block, data=fields))
            self.b = (t + LAT_UPDATE + 1, r.OKAY)

    def _word(self, block):
        word = self.table.get(block)
        return word if word is not None else default_word(self.cfg.def_ofs)

    def _field(self, block, ptype):
        return self._word(block)[ptype] if block < self.blocks else None

    def _write_back(self, op, queue_level):
        cfg = op.cfg
        self.counts["write_backs"] += 1
        if op.kind == "pop" and op.data is None:
            return
        if op.block >= self.blocks or (op.ptype is not None and op.ptype >= cfg.page_types):
            self._bump(r.CNT_BAD)
            self._irq_set |= r.IRQ_INPUT_ERR
            self.counts["bad_operations"] += 1
            return

        if op.kind in ("sweep", "erase"):
            self.table[op.block] = default_word(cfg.def_ofs)
            if op.kind == "sweep" and op.data:
                self._irq_set |= r.IRQ_SWEEP_DONE
            return
        if op.kind == "event":
            return
        if op.kind == "table_read":
            for address, field in zip(r.TBL_W, self._word(op.block)):
                self._reg_updates[address] = field.pack()
            return
        if op.kind == "table_write":
            self.table[op.block] = op.data
            return

        word = list(self._word(op.block))
        field = word[op.ptype]
        cause = CAUSE_NONE
        if op.kind == "pop":
            field = replace(field, pending=0)
            self.note("pop_clear", block=op.block, ptype=op.ptype,
                      queued=any(entry[:2] == (op.block, op.ptype) for entry in self.queue))
        elif op.kind == "valley":
            field, cause = valley_update(field, op.data, cfg.gain, cfg.ofs_min, cfg.ofs_max)
            self.counts["valley_operations"] += 1
        else:
            field, cause = result_update(field, op.data["corrected"], op.data["failed"],
                                         cfg.alpha, cfg.err_high, cfg.err_low)

        if cause != CAUSE_NONE:
            self._bump(r.CNT_ALARMS)
            self.counts["alarms"] += 1
            self.note("alarm", block=op.block, ptype=op.ptype, level=queue_level,
                      entered=queue_level < ALARM_DEPTH)
            if queue_level < ALARM_DEPTH:
                self.queue.append((op.block, op.ptype, cause))
                field = replace(field, pending=1)
                self._irq_set |= r.IRQ_ALARM
            else:
                self._bump(r.CNT_ALARM_OVF)
                self._irq_set |= r.IRQ_ALARM_OVF
                self.counts["alarm_drops"] += 1
        word[op.ptype] = field
        self.table[op.block] = tuple(word)

    def _response(self, lookup):
        request = lookup.request
        cfg = self.cfg
        if (request["block"] >= self.blocks or request["ptype"] >= cfg.page_types
                or request["step"] == 3):
            return make_response(request["id"], error=1)
        field = lookup.field
        offsets = strobe_offsets(field.offset, cfg.ofs_step[request["step"]], request["step"])
        return make_response(request["id"], offsets, field.conf, field.pending)

    # Register writes

    def _accept_write(self):
        address, data = r.word_address(self.aw), self.wdata
        firmware = address == r.ALARM_POP or (
            address == r.TBL_CMD and data & 3 in (1, 2) and self.regs[r.TBL_BLOCK] < self.blocks)
        self.write = Write(address, data, self.t, firmware)
        self.fw_entered = False
        self.counts["register_writes"] += 1

    def _execute_write(self, write, busy):
        t = self.t
        address, data = write.address, write.data
        response = r.OKAY
        if address not in r.MAPPED:
            response = r.DECERR
        elif address == r.IRQ_STATUS:
            self._irq_clear = data & 0xF
        elif address == r.TBL_CMD:
            if data & 3 in (1, 2):
                response = r.SLVERR
        elif address in r.WRITE_MASK:
            self.note("write", address=address, data=data, busy=busy)
            self._reg_updates[address] = r.store_value(address, data)
            if address == r.CTRL and data >> 8 & 1 and not busy:
                self._sweep_request = True
        self.b = (t + 1, response)

    def _bump(self, address):
        self._bumps[address] += 1

    def table_word(self, block):
        """Packed word of a block as every operation so far has left it."""
        return pack_word(self._word(block))
