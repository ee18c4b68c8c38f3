#!/usr/bin/env python3
"""Tracking quality of the tracker's arithmetic on the drifting TLC channel."""

import argparse
import math
import sys
import time

import numpy as np

from vy_model.channel import PAGE_REFS, page_bits
from vy_track_model.arith import Field, gap_counts, strobe_offsets, valley, valley_update
from vy_track_model.drift import DriftingTlcChannel
from vy_track_model.regs import Config

CELLS = 9216

# Targets, applied from the fourth soft read on
FIRST_JUDGED = 4
MAX_DISTANCE = 4
MAX_EXCESS = 0.10
MAX_SOFT_READS = 3


def track_page(chan, rng, steps, cfg):
    bits = rng.integers(0, 2, CELLS, dtype=np.uint8)
    states, noise = chan.program(rng, bits)
    field = Field(offset=0)
    rows = []
    for retention in range(1, steps + 1):
        voltage = chan.voltage(states, noise, retention)

        # Soft read around the looked-up offsets, then the valley operation
        strobes = strobe_offsets(field.offset, cfg.ofs_step[2], 2)
        pages = [page_bits(chan.strobe(voltage, offset)) for offset in strobes]
        measured = valley(gap_counts(pages), strobes)
        field, _ = valley_update(field, measured, cfg.gain, cfg.ofs_min, cfg.ofs_max)

        # Hard read at the tracked offset
        tracked = strobe_offsets(field.offset, cfg.ofs_step[0], 0)[0]
        # When several offsets tie on errors, the target is the middle of their range
        minimizers, best_errors = chan.best_offsets(voltage, bits)
        best = (int(minimizers.min()) + int(minimizers.max())) / 2
        nearest = int(np.abs(minimizers - tracked).min())
        rows.append(dict(retention=retention, offset=tracked, best=best, nearest=nearest,
                         errors=chan.errors(voltage, bits, tracked), best_errors=best_errors,
                         per_ref=chan.errors_per_reference(voltage, bits)))
    return rows


def within(row):
    return (abs(row["offset"] - row["best"]) <= MAX_DISTANCE
            and row["errors"] <= (1 + MAX_EXCESS) * row["best_errors"])


def soft_reads_to_converge(rows):
    """Soft reads after which both targets hold at every later step."""
    reads = len(rows) + 1
    for row in reversed(rows):
        if not within(row):
            break
        reads = row["retention"]
    return reads


def excess(row):
    if row["errors"] <= row["best_errors"]:
        return 0.0
    return math.inf if row["best_errors"] == 0 else row["errors"] / row["best_errors"] - 1


def summarize(page, runs):
    judged = [row for rows in runs for row in rows if row["retention"] >= FIRST_JUDGED]
    last = [rows[-1] for rows in runs]
    return dict(
        page=page,
        distance=max(abs(row["offset"] - row["best"]) for row in judged),
        nearest=max(row["nearest"] for row in judged),
        excess=max(excess(row) for row in judged),
        excess_bits=max(row["errors"] - row["best_errors"] for row in judged),
        converge=max(soft_reads_to_converge(rows) for rows in runs),
        errors=sum(row["errors"] for row in last) / len(last),
        best_errors=sum(row["best_errors"] for row in last) / len(last),
        per_ref=sum(row["per_ref"] for row in last) / len(last))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pages", type=int, default=8, help="pages per page type")
    parser.add_argument("--steps", type=int, default=24, help="retention steps")
    parser.add_argument("--snr", type=float, default=22.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--short", action="store_true", help="2 pages and 6 steps")
    parser.add_argument("--strict", action="store_true", help="exit 1 on a missed target")
    args = parser.parse_args(argv)
    if args.short:
        args.pages, args.steps = 2, 6
    if args.steps < FIRST_JUDGED:
        parser.error(f"the targets apply from step {FIRST_JUDGED}")

    started = time.time()
    cfg = Config()
    rng = np.random.default_rng(args.seed)
    summaries = []
    for page in PAGE_REFS:
        chan = DriftingTlcChannel(args.snr, page)
        runs = [track_page(chan, rng, args.steps, cfg) for _ in range(args.pages)]
        summaries.append(summarize(page, runs))

    print(f"SNR {args.snr:g} dB, {args.pages} pages per page type, retention steps 1 to "
          f"{args.steps}, worst over pages from soft read {FIRST_JUDGED} on")
    print(f"{'page':8} {'distance':>8} {'nearest':>7} {'excess':>8} {'excess bits':>11} {'reads':>5} "
          f"{'errors at step ' + str(args.steps) + ': tracked':>29} {'best':>6} {'per ref':>7}")
    for s in summaries:
        print(f"{s['page']:8} {s['distance']:8.1f} {s['nearest']:7d} {s['excess'] * 100:7.1f}% "
              f"{s['excess_bits']:11d} {s['converge']:5d} {s['errors']:29.1f} "
              f"{s['best_errors']:6.1f} {s['per_ref']:7.1f}")

    misses = 0
    for s in summaries:
        checks = [
            (f"distance {s['distance']:.1f} <= {MAX_DISTANCE}", s["distance"] <= MAX_DISTANCE),
            (f"excess {s['excess'] * 100:.1f} % <= {MAX_EXCESS * 100:.0f} %",
             s["excess"] <= MAX_EXCESS),
            (f"soft reads {s['converge']} <= {MAX_SOFT_READS}", s["converge"] <= MAX_SOFT_READS),
        ]
        for text, ok in checks:
            misses += not ok
            print(f"{'PASS' if ok else 'MISS'} {s['page']} {text}")
    print(f"{misses} of {3 * len(summaries)} targets missed in {time.time() - started:.1f} s")
    return 1 if args.strict and misses else 0


if __name__ == "__main__":
    sys.exit(main())
