"""Arithmetic of the tracker: formats, valley pick, offset and error-level updates."""

from dataclasses import dataclass, replace

STROBES = {0: 1, 1: 3, 2: 7}
MAX_STROBES = 7
BEATS_PER_PAGE = 72
LEVEL_FAIL = 0xFFFF
CONF_MAX = 3
ALPHA_MAX = 4
COLD_GAIN = 8
FIT_SLOPE = (-5, -3, -1, 1, 3, 5)
FIT_CURVE = (5, -1, -4, -4, -1, 5)

CAUSE_NONE, CAUSE_LIMIT, CAUSE_TRACK, CAUSE_FAIL = range(4)


def signed(value, width=8):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def saturate(value, lo=-128, hi=127):
    return max(lo, min(hi, value))


def sign(value):
    return (value > 0) - (value < 0)


# Port formats

def sense_header(tuser):
    return dict(block=tuser & 0xFFFF, ptype=(tuser >> 16) & 3, step=(tuser >> 18) & 3,
                strobe=(tuser >> 20) & 7, offset=signed(tuser >> 23))


def make_sense_header(block, ptype, step, strobe, offset):
    return block | ptype << 16 | step << 18 | strobe << 20 | (offset & 0xFF) << 23


def result_fields(word):
    return dict(block=word & 0xFFFF, ptype=(word >> 16) & 3, step=(word >> 18) & 3,
                failed=(word >> 20) & 1, corrected=(word >> 21) & 0xFFF)


def make_result(block, ptype, corrected, failed=0, step=0):
    return block | ptype << 16 | step << 18 | failed << 20 | corrected << 21


def event_fields(word):
    return dict(block=word & 0xFFFF, erase=(word >> 16) & 1)


def make_event(block, erase=1):
    return block | erase << 16


def lookup_fields(word):
    return dict(id=word & 0xFF, block=(word >> 8) & 0xFFFF, ptype=(word >> 24) & 3,
                step=(word >> 26) & 3)


def make_lookup(ident, block, ptype, step):
    return ident | block << 8 | ptype << 24 | step << 26


def make_response(ident, offsets=(0,) * MAX_STROBES, conf=0, pending=0, error=0):
    word = ident & 0xFF
    for k, offset in enumerate(offsets):
        word |= (offset & 0xFF) << (8 * k + 8)
    return word | conf << 64 | pending << 66 | error << 67


def response_fields(word):
    return dict(id=word & 0xFF, offsets=[signed(word >> (8 * k + 8)) for k in range(MAX_STROBES)],
                conf=(word >> 64) & 3, pending=(word >> 66) & 1, error=(word >> 67) & 1)


# Table fields

@dataclass(frozen=True)
class Field:
    offset: int = 0
    level: int = 0
    conf: int = 0
    armed: int = 1
    pending: int = 0

    def pack(self):
        return ((self.offset & 0xFF) | self.level << 8 | self.conf << 24 | self.armed << 26
                | self.pending << 27)

    @classmethod
    def unpack(cls, word):
        return cls(offset=signed(word), level=(word >> 8) & 0xFFFF, conf=(word >> 24) & 3,
                   armed=(word >> 26) & 1, pending=(word >> 27) & 1)


def default_word(def_ofs):
    return tuple(Field(offset=signed(def_ofs >> (8 * p))) for p in range(4))


def pack_word(word):
    return sum(field.pack() << (28 * p) for p, field in enumerate(word))


# Valley measurement

def gap_counts(pages):
    """Counts of the n-1 gaps of one read, each page a sequence of 128-bit beats."""
    return [sum((a ^ b).bit_count() for a, b in zip(low, high))
            for low, high in zip(pages[:-1], pages[1:])]


def pick_gap(counts):
    centre = len(counts) - 1
    return min(range(len(counts)), key=lambda g: (counts[g], abs(2 * g - centre), g))


def valley_run(counts):
    """First and last gap of the run of adjacent gaps that share the winner's count."""
    low = high = pick_gap(counts)
    while low > 0 and counts[low - 1] == counts[low]:
        low -= 1
    while high + 1 < len(counts) and counts[high + 1] == counts[high]:
        high += 1
    return low, high


def run_midpoint(counts, offsets):
    low, high = valley_run(counts)
    return (offsets[low] + offsets[high + 1]) // 2


def fit_sums(counts):
    """Slope and curvature sums of the parabola fitted to the six gap counts."""
    return (sum(w * c for w, c in zip(FIT_SLOPE, counts)),
            sum(w * c for w, c in zip(FIT_CURVE, counts)))


def fit_shift(slope, curve, span):
    """Distance of the vertex from the centre strobe, rounded half away from zero."""
    return (4 * span * abs(slope) + 15 * curve) // (30 * curve)


def valley(counts, offsets):
    if len(counts) != 6 or min(counts) == 0:
        return run_midpoint(counts, offsets)
    slope, curve = fit_sums(counts)
    if curve <= 0:
        return run_midpoint(counts, offsets)

    centre = offsets[3]
    shift = fit_shift(slope, curve, offsets[6] - offsets[0])
    if slope > 0:
        return centre - min(shift, centre - offsets[0])
    return centre + min(shift, offsets[6] - centre)


# Updates

def effective_gain(gain, conf):
    """Gain of a valley operation on a field of confidence count conf."""
    if conf < CONF_MAX:
        return max(gain, min(2 * gain, COLD_GAIN))
    return gain


def offset_move(offset, valley_offset, gain):
    q = (valley_offset - offset) * gain
    return sign(q) * ((abs(q) + 4) // 8)


def valley_update(field, valley_offset, gain, ofs_min, ofs_max):
    """New field and alarm cause of a valley operation."""
    gain = effective_gain(gain, field.conf)
    raw = field.offset + offset_move(field.offset, valley_offset, gain)
    cause = CAUSE_LIMIT if raw > ofs_max or raw < ofs_min else CAUSE_NONE
    if raw > ofs_max:
        raw = ofs_max
    elif raw < ofs_min:
        raw = ofs_min
    return replace(field, offset=raw, conf=min(field.conf + 1, CONF_MAX)), cause


def level_step(level, corrected, alpha):
    d = 16 * corrected - level
    step = -(-abs(d) >> alpha)
    return level + sign(d) * step


def result_update(field, corrected, failed, alpha, err_high, err_low):
    """New field and alarm cause of a decode result."""
    if failed:
        return replace(field, level=LEVEL_FAIL, armed=0), CAUSE_FAIL
    level = level_step(field.level, corrected, alpha)
    integer = level >> 4
    if field.armed and integer >= err_high:
        return replace(field, level=level, armed=0), CAUSE_TRACK
    if not field.armed and integer < err_low:
        return replace(field, level=level, armed=1), CAUSE_NONE
    return replace(field, level=level), CAUSE_NONE


def strobe_offsets(offset, step_offsets, step):
    """Lookup offsets of a step: stored offset plus each strobe's step offset."""
    count = STROBES[step]
    return [saturate(offset + step_offsets[k]) if k < count else 0 for k in range(MAX_STROBES)]
