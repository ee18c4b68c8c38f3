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
