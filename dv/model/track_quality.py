#!/usr/bin/env python3
"""Tracking quality of the tracker's arithmetic on the drifting TLC channel."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from fractions import Fraction

import numpy as np

from vy_model.channel import PAGE_REFS, page_bits
from vy_track_model.arith import Field, gap_counts, strobe_offsets, valley, valley_update
from vy_track_model.drift import DriftingTlcChannel
from vy_track_model.regs import Config

CELLS = 9216
SNRS = (13.0, 22.0)

# Targets, applied from the fourth soft read on
FIRST_JUDGED = 4
MAX_DISTANCE = 4
MAX_EXCESS = Fraction(1, 10)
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

        # Hard read at the tracked offset, against the nearest offset of fewest errors
        tracked = strobe_offsets(field.offset, cfg.ofs_step[0], 0)[0]
        minimizers, best_errors = chan.best_offsets(voltage, bits)
        rows.append(dict(retention=retention, offset=tracked, best=nearest(minimizers, tracked),
                         errors=chan.errors(voltage, bits, tracked), best_errors=best_errors,
                         per_ref=chan.errors_per_reference(voltage, bits)))
    return rows


def nearest(minimizers, tracked):
    """Offset of fewest errors nearest the tracked one, the lower at equal distance."""
    return int(min(minimizers, key=lambda offset: (abs(offset - tracked), offset)))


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


def summarize(snr, page, runs):
    judged = [row for rows in runs for row in rows if row["retention"] >= FIRST_JUDGED]
    noisy = [row for row in judged if row["best_errors"]]
    clean = [row for row in judged if not row["best_errors"]]
    last = [rows[-1] for rows in runs]
    return dict(
        snr=snr,
        page=page,
        distance=max(abs(row["offset"] - row["best"]) for row in judged),
        excess=max((Fraction(row["errors"], row["best_errors"]) - 1 for row in noisy),
                   default=Fraction(0)),
        excess_bits=max(row["errors"] - row["best_errors"] for row in judged),
        clean_misses=sum(row["errors"] > 0 for row in clean),
        converge=max(soft_reads_to_converge(rows) for rows in runs),
        errors=sum(row["errors"] for row in last) / len(last),
        best_errors=sum(row["best_errors"] for row in last) / len(last),
        per_ref=sum(row["per_ref"] for row in last) / len(last))


def run_page_type(snr, page, pages, steps, seed):
    # Seed each page type on its own so the figures do not depend on the job count
    rng = np.random.default_rng([seed, list(PAGE_REFS).index(page), round(10 * snr)])
    chan = DriftingTlcChannel(snr, page)
    runs = [track_page(chan, rng, steps, Config()) for _ in range(pages)]
    return summarize(snr, page, runs)


def reads_text(reads, steps):
    return str(reads) if reads <= steps else "never"


def verdicts(s, steps):
    excess_text = (f"excess {float(s['excess']) * 100:.1f} % <= {float(MAX_EXCESS) * 100:.0f} %, "
                   f"{s['clean_misses']} reads with errors where the best has none")
    return [
        (f"distance {s['distance']} <= {MAX_DISTANCE}", s["distance"] <= MAX_DISTANCE),
        (excess_text, s["excess"] <= MAX_EXCESS and s["clean_misses"] == 0),
        (f"soft reads {reads_text(s['converge'], steps)} <= {MAX_SOFT_READS}",
         s["converge"] <= MAX_SOFT_READS),
    ]


def report(snr, summaries, pages, steps):
    print(f"SNR {snr:g} dB, {pages} pages per page type, retention steps 1 to {steps}, "
          f"worst over pages from soft read {FIRST_JUDGED} on")
    print(f"{'page':8} {'distance':>8} {'excess':>8} {'excess bits':>11} {'clean misses':>12} "
          f"{'reads':>5} {'errors at step ' + str(steps) + ': tracked':>29} {'best':>6} "
          f"{'per ref':>7}")
    for s in summaries:
        reads = reads_text(s["converge"], steps)
        print(f"{s['page']:8} {s['distance']:8d} {float(s['excess']) * 100:7.1f}% "
              f"{s['excess_bits']:11d} {s['clean_misses']:12d} {reads:>5} "
              f"{s['errors']:29.1f} {s['best_errors']:6.1f} {s['per_ref']:7.1f}")
    misses = 0
    for s in summaries:
        for text, ok in verdicts(s, steps):
            misses += not ok
            print(f"{'PASS' if ok else 'MISS'} {snr:g} dB {s['page']} {text}")
    print()
    return misses


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pages", type=int, default=8, help="pages per page type")
    parser.add_argument("--steps", type=int, default=24, help="retention steps")
    parser.add_argument("--snr", type=float, nargs="+", default=list(SNRS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1, help="worker processes")
    parser.add_argument("--short", action="store_true", help="2 pages and 6 steps")
    parser.add_argument("--strict", action="store_true", help="exit 1 on a missed target")
    args = parser.parse_args(argv)
    if args.short:
        args.pages, args.steps = 2, 6
    if args.steps < FIRST_JUDGED:
        parser.error(f"the targets apply from step {FIRST_JUDGED}")

    started = time.time()
    tasks = [(snr, page, args.pages, args.steps, args.seed) for snr in args.snr
             for page in PAGE_REFS]
    if args.jobs > 1:
        with ProcessPoolExecutor(args.jobs) as pool:
            summaries = list(pool.map(run_page_type, *zip(*tasks)))
    else:
        summaries = [run_page_type(*task) for task in tasks]

    misses = 0
    for snr in args.snr:
        misses += report(snr, [s for s in summaries if s["snr"] == snr], args.pages, args.steps)
    print(f"{misses} of {3 * len(summaries)} targets missed in {time.time() - started:.1f} s")
    return 1 if args.strict and misses else 0


if __name__ == "__main__":
    sys.exit(main())
