"""Register map of the block, read from the C header that firmware uses."""
import pathlib
import re

HEADER = pathlib.Path(__file__).resolve().parents[3] / "include" / "vy_regs.h"

_DEFINE = re.compile(r"^#define\s+VY_(\w+?)(?:\(([\w\s,]*)\))?\s+(.+?)\s*(?:/\*.*)?$")
_UNSIGNED = re.compile(r"\b(0x[0-9A-Fa-f]+|\d+)u\b")


def _load(path=HEADER):
    names = {}
    for line in path.read_text().splitlines():
        match = _DEFINE.match(line.strip())
        if not match or match.group(1) == "REGS_H":
            continue
        name, args, body = match.groups()
        body = _UNSIGNED.sub(r"\1", body)
        if args is None:
            names[name] = eval(body, {}, dict(names))  # noqa: S307, header constants only
        else:
            params = ", ".join(arg.strip() for arg in args.split(","))
            names[name] = eval(f"lambda {params}: {body}", {}, dict(names))  # noqa: S307
    return names


REG = _load()
"""Every VY_ macro without its prefix: REG["REG_CTRL"] == 0x004,
REG["REG_PROF_ENTRY"](p, r, e) gives an entry address."""


def _lanes(mask, count):
    return sum(mask(k) for k in range(count))


# Fields of the read-write registers. A read returns the last word written, and 0 in
# every bit outside these fields.
FIELDS = {
    "CTRL": REG["CTRL_ENABLE_MASK"] | REG["CTRL_EPOCH_MASK"],
    "IRQ_ENABLE": REG["IRQ_MASK"],
    "GAMMA": REG["GAMMA_CH_MASK"] | REG["GAMMA_C2V_MASK"],
    "ITER_MAX": _lanes(REG["ITER_MAX_MASK"], 3),
    "READ_TIMEOUT": 0xFFFFFFFF,
    "WAIT_LIMIT": 0xFFFFFFFF,
    "OFS_STEP1": _lanes(REG["OFS_MASK"], 3),
    "OFS_STEP2_LO": _lanes(REG["OFS_MASK"], 4),
    "OFS_STEP2_HI": _lanes(REG["OFS_MASK"], 3),
    "LLR_STEP0": _lanes(REG["LLR_MASK"], 2),
    "LLR_STEP1": _lanes(REG["LLR_MASK"], 4),
    "LLR_STEP2_LO": _lanes(REG["LLR_MASK"], 4),
    "LLR_STEP2_HI": _lanes(REG["LLR_MASK"], 4),
}


def reset_word(name):
    return REG.get(f"{name}_RESET", 0)


def written_words(lines, words=None):
    """Words of the read-write registers after the writes of a register script (lines
    such as "W 0014 00000808"), from their reset values or the words given."""
    words = dict(words) if words else {name: reset_word(name) for name in FIELDS}
    names = {REG[f"REG_{name}"]: name for name in FIELDS}
    for line in lines:
        tokens = line.split()
        if "W" not in tokens:
            continue
        at = tokens.index("W")
        name = names.get(int(tokens[at + 1], 16) & ~3)
        if name is not None:
            words[name] = int(tokens[at + 2], 16) & FIELDS[name]
    return words
