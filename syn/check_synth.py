#!/usr/bin/env python3
"""Summarize synthesis and timing, failing on negative slack or a missing or unparsed report."""
import pathlib
import re
import sys


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def hierarchy(stat_text, top):
    start = stat_text.find("=== design hierarchy ===")
    if start < 0:
        # A module without submodules has only its own section
        match = re.search(rf"^=== {re.escape(top)} ===$.*?^\s+(\d+)\s+([\d.]+(?:E[+-]\d+)?)\s+cells$",
                          stat_text, re.M | re.S)
        if not match:
            fail(f"no design hierarchy section and no cell count in the report of {top}")
        return [(top, int(match.group(1)), float(match.group(2)))]
    rows = []
    for line in stat_text[start:].splitlines()[1:]:
        match = re.fullmatch(r"\s+(\d+)\s+([\d.]+(?:E[+-]\d+)?)\s+(\S+)", line)
        if match:
            rows.append((match.group(3), int(match.group(1)), float(match.group(2))))
        elif rows:
            break
    if not rows or rows[0][0] != top:
        fail(f"design hierarchy of {top} does not start with its top module")
    return rows


def timing(sta_text):
    values = {}
    for key in ("VY_WNS", "VY_TNS", "VY_HOLD_WNS", "VY_HOLD_TNS"):
        match = re.search(rf"^{key} (-?[\d.]+)$", sta_text, re.M)
        if not match:
            fail(f"no {key} line in sta.log")
        values[key] = float(match.group(1))
    if "Startpoint:" not in sta_text:
        fail("no path report in sta.log")
    return values


def lane_count(netlist, lane):
    """Instances of a lane in the top netlist, where the lane is a black box."""
    text = netlist.read_text()
    return len(re.findall(rf"^\s*{lane}\s+\S+\s*\(", text, re.M))


def main(build, parts):
    build = pathlib.Path(build)
    top = parts[-1]
    print(f"{'module':56} {'cells':>9} {'area um2':>11}")
    totals = {}
    macros = {}
    for part in parts:
        base = build / part
        stat = base / f"reports/asap7/{part}/base/synth_stat.txt"
        if not stat.is_file():
            fail(f"missing {stat}")
        text = stat.read_text()
        rows = hierarchy(text, part)
        for name, cells, area in rows:
            print(f"{name:56} {cells:>9} {area:>11.1f}")
        totals[part] = rows[0][1:]
        netlist = base / "netlist.v"
        if not netlist.is_file():
            fail(f"missing {netlist}")
        for name in re.findall(r"^\s*(fake\w+)\s+\S+\s*\(", netlist.read_text(), re.M):
            macros.setdefault(part, {}).setdefault(name, 0)
            macros[part][name] += 1
    cells, area = totals[top]
    copies = {part: 1 for part in parts}
    for lane in parts[:-1]:
        copies[lane] = lane_count(build / top / "netlist.v", lane)
        if copies[lane] == 0:
            fail(f"no instance of {lane} in the netlist of {top}")
        cells += copies[lane] * totals[lane][0] - copies[lane]
        area += copies[lane] * totals[lane][1]
    for part, counts in macros.items():
        for name, count in counts.items():
            print(f"macro {name} in {part}: {count} per copy, {count * copies[part]} in all")
    if len(parts) > 1:
        lanes = ", ".join(f"{copies[lane]} x {lane}" for lane in parts[:-1])
        print(f"{top} with {lanes}: {cells} cells, {area:.1f} um2")
    sta = build / "sta.log"
    if not sta.is_file():
        fail(f"missing {sta}")
    values = timing(sta.read_text())
    print(f"setup WNS {values['VY_WNS']:.1f} ps, TNS {values['VY_TNS']:.1f} ps at the slow corner, "
          f"hold WNS {values['VY_HOLD_WNS']:.1f} ps, TNS {values['VY_HOLD_TNS']:.1f} ps "
          f"at the fast corner, 425 MHz")
    misses = [name for name, key in (("setup", "VY_WNS"), ("hold", "VY_HOLD_WNS"))
              if values[key] < 0]
    if misses:
        fail(f"negative {' and '.join(misses)} slack, see {sta}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 3:
        fail("usage: check_synth.py BUILD PART... TOP")
    sys.exit(main(sys.argv[1], sys.argv[2:]))
