#!/usr/bin/env python3
"""Summarize the synthesis and timing reports, failing on a missing or unparsed section."""
import pathlib
import re
import sys


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def hierarchy(stat_text, top):
    start = stat_text.find("=== design hierarchy ===")
    if start < 0:
        fail("no design hierarchy section in synth_stat.txt")
    rows = []
    for line in stat_text[start:].splitlines()[1:]:
        match = re.fullmatch(r"\s+(\d+)\s+([\d.]+(?:E[+-]\d+)?)\s+(\S+)", line)
        if match:
            rows.append((match.group(3), int(match.group(1)), float(match.group(2))))
        elif rows:
            break
    if not rows or rows[0][0] != top:
        fail("design hierarchy does not start with the top module")
    return rows


def timing(sta_text):
    values = {}
    for key in ("VY_WNS", "VY_TNS", "VY_HOLD_WNS"):
        match = re.search(rf"^{key} (-?[\d.]+)$", sta_text, re.M)
        if not match:
            fail(f"no {key} line in sta.log")
        values[key] = float(match.group(1))
    if "Startpoint:" not in sta_text:
        fail("no path report in sta.log")
    return values


def main(build, top):
    build = pathlib.Path(build)
    stat = next(build.glob(f"reports/asap7/{top}/base/synth_stat.txt"), None)
    sta = build / "sta.log"
    if stat is None or not sta.is_file():
        fail(f"missing report under {build}")
    rows = hierarchy(stat.read_text(), top)
    values = timing(sta.read_text())
    macros = re.findall(r"^\s+(\d+)\s+[\d.]+\s+(fake\w+)$", stat.read_text(), re.M)
    print(f"{'module':48} {'cells':>10} {'area um2':>12}")
    for name, cells, area in rows:
        print(f"{name:48} {cells:>10} {area:>12.1f}")
    for count, name in macros:
        print(f"macro {name}: {count}")
    print(f"setup WNS {values['VY_WNS']:.1f} ps, TNS {values['VY_TNS']:.1f} ps, "
          f"hold WNS {values['VY_HOLD_WNS']:.1f} ps at 425 MHz, slow corner")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2] if len(sys.argv) > 2 else "vy_nbldpc"))
