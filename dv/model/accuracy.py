#!/usr/bin/env python3
"""Frame error rate of the fixed-point decoder against floating-point EMS at step 2.

Both decoders see the same noisy reads. The fixed-point one gets the step-2 table of
the channel at each SNR, the floating-point one the exact region LLRs, and both run
n_m = 6 with the same offsets in nats. The study is not part of CI.
"""

import argparse
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import channel, ems  # noqa: E402
from vy_model.encoder import Encoder, symbol_bits  # noqa: E402
from vy_model.profiles import load  # noqa: E402

STEP = 2
TARGET_FER = 1e-2
TARGET_GAP_DB = 0.2
CHUNK = 25


def run_chunk(args):
    opts, point, chunk, count = args
    snr = opts.snr[point]
    profile = load(opts.profile)
    encoder = Encoder(profile)
    rng = np.random.default_rng([opts.seed, point, chunk])
    payload = encoder.random_payload(rng, count)
    code = encoder.encode(payload)
    ch = channel.TlcChannel(snr, opts.page)
    offsets = channel.DEFAULT_OFFSETS[STEP]
    _, regions = ch.read(ch.write(rng, symbol_bits(code)), offsets)

    table = ch.llr_table(offsets, opts.scale)
    gamma_ch, gamma_c2v = opts.gamma
    fixed = ems.LayeredDecoder(profile, gamma_ch, gamma_c2v, fixed=True)
    res_fixed = fixed.decode(ems.table_values(regions, table), opts.iter_max)

    # the float decoder works in nats, so the offsets are scaled like the table
    floating = ems.LayeredDecoder(profile, gamma_ch / opts.scale, gamma_c2v / opts.scale, fixed=False)
    res_float = floating.decode(ch.region_llr(offsets)[regions], opts.iter_max)

    def errors(res):
        ok = res.success & np.all(res.payload(profile) == payload, axis=1)
        return int(count - ok.sum()), int(res.iterations.sum())

    return point, errors(res_fixed), errors(res_float)


def crossing(snr, fer, target=TARGET_FER):
    """SNR where FER falls through target, interpolated linearly in log FER."""
    for k in range(len(snr) - 1):
        lo, hi = fer[k], fer[k + 1]
        if lo >= target > hi:
            if hi == 0:
                return None
            frac = (math.log10(lo) - math.log10(target)) / (math.log10(lo) - math.log10(hi))
            return snr[k] + frac * (snr[k + 1] - snr[k])
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--snr", type=float, nargs="+", default=[9.8, 10.0, 10.2, 10.4, 10.6])
    parser.add_argument("--codewords", type=int, default=2000)
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--iter-max", type=int, default=10)
    parser.add_argument("--profile", default="default")
    parser.add_argument("--page", default="lower")
    parser.add_argument("--scale", type=float, default=4.0, help="table units per nat")
    parser.add_argument("--gamma", type=int, nargs=2, default=[8, 8], help="gamma_ch gamma_c2v")
    parser.add_argument("--seed", type=int, default=2026)
    opts = parser.parse_args()
    opts.snr = sorted(opts.snr)

    work = []
    for point in range(len(opts.snr)):
        for chunk, start in enumerate(range(0, opts.codewords, CHUNK)):
            work.append((opts, point, chunk, min(CHUNK, opts.codewords - start)))

    n = len(opts.snr)
    err = {"fixed": [0] * n, "float": [0] * n}
    iters = {"fixed": [0] * n, "float": [0] * n}
    start = time.monotonic()
    ctx = multiprocessing.get_context("fork")
    with ctx.Pool(opts.workers) as pool:
        for point, (e_fix, i_fix), (e_flt, i_flt) in pool.imap_unordered(run_chunk, work):
            err["fixed"][point] += e_fix
            err["float"][point] += e_flt
            iters["fixed"][point] += i_fix
            iters["float"][point] += i_flt
    minutes = (time.monotonic() - start) / 60

    fer = {mode: [e / opts.codewords for e in err[mode]] for mode in err}
    print(f"profile {opts.profile}, {opts.page} page, step {STEP}, {opts.codewords} codewords per point, "
          f"ITER_MAX {opts.iter_max}, gamma {opts.gamma[0]} and {opts.gamma[1]}, {opts.scale:g} units per nat")
    print(f"{'SNR (dB)':>9}  {'table':<34} {'FER fixed':>10} {'FER float':>10} {'iter fixed':>10} {'iter float':>10}")
    for k, snr in enumerate(opts.snr):
        table = channel.TlcChannel(snr, opts.page).llr_table(channel.DEFAULT_OFFSETS[STEP], opts.scale)
        print(f"{snr:9.2f}  {str(table):<34} {fer['fixed'][k]:10.4f} {fer['float'][k]:10.4f} "
              f"{iters['fixed'][k] / opts.codewords:10.2f} {iters['float'][k] / opts.codewords:10.2f}")

    at = {mode: crossing(opts.snr, fer[mode]) for mode in fer}
    for mode in ("fixed", "float"):
        text = "not bracketed by the points" if at[mode] is None else f"{at[mode]:.3f} dB"
        print(f"FER {TARGET_FER:g} {mode}: {text}")
    print(f"run time {minutes:.1f} min on {opts.workers} workers")
    if None in at.values():
        print("gap: not measured, widen the SNR points")
        return 1
    gap = at["fixed"] - at["float"]
    verdict = "within" if gap <= TARGET_GAP_DB else "above"
    print(f"gap {gap:.3f} dB, {verdict} the target of {TARGET_GAP_DB} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
