#!/usr/bin/env python3
"""Read a finished layout's figures and fail on any violation or missing report."""
import pathlib
import re
import sys


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def main(build, design):
    build = pathlib.Path(build)
    drc = build / f"reports/asap7/{design}/base/5_route_drc.rpt"
    sta = build / "pnr_sta.log"
    for path in (drc, sta):
        if not path.is_file():
            fail(f"missing {path}")
    violations = len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    text = sta.read_text()
    slacks = {}
    for corner, check, value in re.findall(
            r"^VY_CORNER (\w+) (setup|hold)\s*\n\s*worst slack (?:max|min) (-?[\d.]+)", text, re.M):
        slacks[(corner, check)] = float(value)
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                fail(f"no {check} slack at {corner} in {sta}")
    unrouted = re.search(r"^VY_UNROUTED (\d+)$", text, re.M)
    cells = re.search(r"^VY_CELLS (\d+)$", text, re.M)
    parasitics = re.search(r"^VY_PARASITICS (\w+)$", text, re.M)
    if not (unrouted and cells and parasitics):
        fail(f"unparsed {sta}")
    print(f"{design}: {cells.group(1)} instances, {unrouted.group(1)} unrouted nets, "
          f"{violations} router DRC violations, parasitics from {parasitics.group(1)}")
    for (corner, check), value in sorted(slacks.items()):
        print(f"{design}: worst {check} slack at {corner} {value:.1f} ps")
    bad = [f"{check} at {corner}" for (corner, check), value in slacks.items() if value < 0]
    if violations or int(unrouted.group(1)) or bad:
        fail(f"{design} misses: {violations} DRC, {unrouted.group(1)} unrouted, "
             f"negative slack {', '.join(bad) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
