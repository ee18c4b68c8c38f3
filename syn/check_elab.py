#!/usr/bin/env python3
"""Fail the elaboration check on latches or on Yosys check findings."""
import pathlib
import re
import sys


def main(log_path, top="vy_nbldpc"):
    log = pathlib.Path(log_path)
    latches = log.parent / "latches.txt"
    stat = log.parent / "stat.txt"
    for needed in (log, latches, stat):
        if not needed.is_file():
            print(f"elab: missing {needed}")
            return 1
    problems = []
    found = [line for line in latches.read_text().splitlines() if "$" in line or "/" in line]
    problems += [f"latch: {line.strip()}" for line in found]
    text = log.read_text()
    for pattern in (r"Latch inferred", r"Found and reported [1-9]\d* problems", r"multiple conflicting drivers",
                    r"Found logic loop", r"is used but has no driver"):
        problems += [f"yosys: {m.group(0)}" for m in re.finditer(pattern, text)]
    if not re.search(rf"=== {top} ===", stat.read_text()):
        problems.append("elab: stat report has no top module")
    for line in problems:
        print(line)
    print(f"elab: {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(*sys.argv[1:3]))
