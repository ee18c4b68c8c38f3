#!/usr/bin/env python3
"""Check first-beat cycles of a simulation against the decode timeline of the model.

The simulation log gives, for every step-0 read, the cycle in which the port accepts its
last beat (``LAT E <tag> <cycle>``) and the cycle of the first beat of its packet
(``LAT F <tag> <cycle>``). The check holds for cases with one read per job and the
output always ready.
"""

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import schedule  # noqa: E402


def read_timing(path):
    timing = {}
    for line in path.read_text().split("\n"):
        if line.startswith("PROFILE"):
            slot, t_iter, t_head, t_tail, t_in, t_conv, k_cols = map(int, line.split()[1:])
            timing[slot] = schedule.Timing(t_iter, t_head, t_tail, t_conv, k_cols, (), t_in)
    return timing


def read_packets(path):
    packets = []
    for line in path.read_text().split("\n"):
        if line.startswith("PKT"):
            tag, outcome, step, iters, corrected, profile, nbeats = map(int, line.split()[1:])
            packets.append(dict(tag=tag, step=step, iterations=iters, profile=profile, beats=nbeats + 1))
    return packets


def read_log(path):
    events = {"E": [], "F": []}
    for line in path.read_text(errors="replace").split("\n"):
        m = re.search(r"LAT ([EF]) (\d+) (\d+)", line)
        if m:
            events[m.group(1)].append((int(m.group(2)), int(m.group(3))))
    return events


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--vectors", type=Path, required=True, help="folder written by gen_vectors.py")
    parser.add_argument("--log", type=Path, required=True, help="simulation log")
    args = parser.parse_args()

    timing = read_timing(args.vectors / "timing.txt")
    packets = read_packets(args.vectors / "expect.txt")
    events = read_log(args.log)
    if any(p["step"] != 0 for p in packets):
        print("check_latency: jobs with later steps are not supported")
        return 1
    if len(events["E"]) != len(packets) or len(events["F"]) != len(packets):
        print(f"check_latency: {len(packets)} packets expected, log has "
              f"{len(events['E'])} E and {len(events['F'])} F events")
        return 1

    reads = []
    for (tag, e), pkt in zip(events["E"], packets):
        if tag != pkt["tag"]:
            print(f"check_latency: read with tag {tag} where tag {pkt['tag']} was expected")
            return 1
        reads.append(dict(e=e, timing=timing[pkt["profile"]], iterations=pkt["iterations"], beats=pkt["beats"]))

    errors = 0
    for n, (times, (tag, first)) in enumerate(zip(schedule.timeline(reads), events["F"])):
        if first != times.first_beat:
            errors += 1
            print(f"read {n} tag {tag}: first beat at {first}, expected {times.first_beat} "
                  f"(E {times.e}, R {times.r}, s {times.s}, Y {times.y})")
    print(f"{len(packets) - errors} passed, {errors} failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
