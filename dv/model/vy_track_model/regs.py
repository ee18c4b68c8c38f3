"""Register map and configuration of the tracker."""

from dataclasses import dataclass, field

from .arith import ALPHA_MAX, signed

ID_VALUE = 0x5654_0100

OKAY, SLVERR, DECERR = 0, 2, 3

ID = 0x000
CTRL = 0x004
STATUS = 0x008
IRQ_STATUS = 0x00C
IRQ_ENABLE = 0x010
GAIN = 0x014
ALPHA = 0x018
ERR_HIGH = 0x01C
ERR_LOW = 0x020
OFS_LIMIT = 0x024
DEF_OFS = 0x028
OFS_STEP0 = 0x02C
OFS_STEP1 = 0x030
OFS_STEP2_LO = 0x034
OFS_STEP2_HI = 0x038
TBL_BLOCK = 0x040
TBL_CMD = 0x044
TBL_W = (0x050, 0x054, 0x058, 0x05C)
ALARM_HEAD = 0x060
ALARM_POP = 0x064
ALARM_LEVEL = 0x068
CNT_READS = 0x080
CNT_DROPS = 0x084
CNT_RESULTS = 0x088
CNT_EVENTS = 0x08C
CNT_LOOKUPS = 0x090
CNT_ALARMS = 0x094
CNT_ALARM_OVF = 0x098
CNT_BAD = 0x09C

COUNTERS = {CNT_READS: "reads", CNT_DROPS: "drops", CNT_RESULTS: "results",
            CNT_EVENTS: "events", CNT_LOOKUPS: "lookups", CNT_ALARMS: "alarms",
            CNT_ALARM_OVF: "alarm_ovf", CNT_BAD: "bad"}

# Writable registers and the bits they keep
WRITE_MASK = {CTRL: 0x3, IRQ_ENABLE: 0xF, GAIN: 0xF, ALPHA: 0x7, ERR_HIGH: 0xFFF,
              ERR_LOW: 0xFFF, OFS_LIMIT: 0xFFFF, DEF_OFS: 0xFFFF_FFFF, OFS_STEP0: 0xFF,
              OFS_STEP1: 0xFF_FFFF, OFS_STEP2_LO: 0xFFFF_FFFF, OFS_STEP2_HI: 0xFF_FFFF,
              TBL_BLOCK: 0xFFFF, **{address: 0xFFF_FFFF for address in TBL_W}}

READ_ONLY = {ID, STATUS, ALARM_HEAD, ALARM_LEVEL, *COUNTERS}
WRITE_ONLY = {TBL_CMD, ALARM_POP}
MAPPED = set(WRITE_MASK) | READ_ONLY | WRITE_ONLY | {IRQ_STATUS}

IRQ_INPUT_ERR, IRQ_ALARM, IRQ_ALARM_OVF, IRQ_SWEEP_DONE = 1, 2, 4, 8

RESET = {CTRL: 0, IRQ_ENABLE: 0, GAIN: 4, ALPHA: 2, ERR_HIGH: 64, ERR_LOW: 32,
         OFS_LIMIT: (64 << 8) | (-64 & 0xFF), DEF_OFS: 0, OFS_STEP0: 0,
         OFS_STEP1: (12 << 16) | (-12 & 0xFF), OFS_STEP2_LO: 0x00F8F0E8,
         OFS_STEP2_HI: 0x181008, TBL_BLOCK: 0, **{address: 0 for address in TBL_W}}


def word_address(address):
    """Register address of an access: 12 bits, of which the two lowest are ignored."""
    return address & 0xFFC


def store_value(address, data):
    """Value a write keeps in a writable register."""
    value = data & WRITE_MASK[address]
    if address == ALPHA:
        value = min(value, ALPHA_MAX)
    return value


@dataclass(frozen=True)
class Config:
    """Configuration as the operations and lookups use it."""

    enable: int = 0
    qlc: int = 0
    gain: int = 4
    alpha: int = 2
    err_high: int = 64
    err_low: int = 32
    ofs_min: int = -64
    ofs_max: int = 64
    def_ofs: int = 0
    ofs_step: tuple = field(default=((0,), (-12, 0, 12), (-24, -16, -8, 0, 8, 16, 24)))

    @property
    def page_types(self):
        return 4 if self.qlc else 3


def config_of(regs):
    step2 = regs[OFS_STEP2_LO] | regs[OFS_STEP2_HI] << 32
    return Config(enable=regs[CTRL] & 1, qlc=(regs[CTRL] >> 1) & 1, gain=regs[GAIN],
                  alpha=regs[ALPHA], err_high=regs[ERR_HIGH], err_low=regs[ERR_LOW],
                  ofs_min=signed(regs[OFS_LIMIT]), ofs_max=signed(regs[OFS_LIMIT] >> 8),
                  def_ofs=regs[DEF_OFS],
                  ofs_step=((signed(regs[OFS_STEP0]),),
                            tuple(signed(regs[OFS_STEP1] >> (8 * k)) for k in range(3)),
                            tuple(signed(step2 >> (8 * k)) for k in range(7))))
