#!/usr/bin/env python3
"""Frame error rate of the fixed-point decoder against floating-point EMS at step 2.

The floating-point decoder runs at its own best offsets, found by a sweep of gamma_ch
and gamma_c2v at one SNR. Both decoders then see the same noisy reads at every SNR.
"""

import argparse
import json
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
CHUNK = 20

# Offsets in nats
COARSE_GRID = (0.5, 1.0, 2.0, 3.0)
FINE_STEP = 0.25

# Seed words of the two studies, hashed with the SNR point and chunk
SWEEP_STREAM = 1
CURVE_STREAM = 2


def reads(opts, stream, snr, chunk, count):
    """Payload, step-2 regions and channel of one chunk of codewords."""
    profile = load(opts.profile)
    encoder = Encoder(profile)
    rng = np.random.default_rng([opts.seed, stream, round(snr * 100), chunk])
    payload = encoder.random_payload(rng, count)
    code = encoder.encode(payload)
    ch = channel.TlcChannel(snr, opts.page)
    _, regions = ch.read(ch.write(rng, symbol_bits(code)), channel.DEFAULT_OFFSETS[STEP])
    return profile, payload, regions, ch


def frame_errors(profile, payload, res):
    ok = res.success & np.all(res.payload(profile) == payload, axis=1)
    return int(payload.shape[0] - ok.sum()), int(res.iterations.sum())


def run_sweep_chunk(args):
    """Float decodes of one chunk at every offset pair."""
    opts, snr, chunk, count, pairs = args
    profile, payload, regions, ch = reads(opts, SWEEP_STREAM, snr, chunk, count)
    llr = ch.region_llr(channel.DEFAULT_OFFSETS[STEP])[regions]
    out = []
    for gamma_ch, gamma_c2v in pairs:
        decoder = ems.LayeredDecoder(profile, gamma_ch, gamma_c2v, fixed=False)
        out.append(((gamma_ch, gamma_c2v), frame_errors(profile, payload, decoder.decode(llr, opts.iter_max))))
    return out


def run_curve_chunk(args):
    """Fixed-point and float decodes of one chunk at one SNR."""
    opts, snr, chunk, count, float_gamma = args
    profile, payload, regions, ch = reads(opts, CURVE_STREAM, snr, chunk, count)
    offsets = channel.DEFAULT_OFFSETS[STEP]
    table = ch.llr_table(offsets, opts.scale)
    fixed = ems.LayeredDecoder(profile, *opts.gamma, fixed=True)
    floating = ems.LayeredDecoder(profile, *float_gamma, fixed=False)
    return (snr,
            frame_errors(profile, payload, fixed.decode(ems.table_values(regions, table), opts.iter_max)),
            frame_errors(profile, payload, floating.decode(ch.region_llr(offsets)[regions], opts.iter_max)))


def chunks(count):
    return [(k, min(CHUNK, count - start)) for k, start in enumerate(range(0, count, CHUNK))]


def sweep(pool, opts, pairs):
    errors = {pair: 0 for pair in pairs}
    work = [(opts, opts.sweep_snr, k, n, pairs) for k, n in chunks(opts.sweep_codewords)]
    for result in pool.imap_unordered(run_sweep_chunk, work):
        for pair, (err, _) in result:
            errors[pair] += err
    return errors


def best_pair(errors):
    """Fewest frame errors, ties to the smaller offsets."""
    return min(errors, key=lambda pair: (errors[pair], pair))


def fine_grid(center):
    steps = [FINE_STEP * k for k in (-1, 0, 1)]
    values = [[round(c + s, 3) for s in steps if c + s > 0] for c in center]
    return [(a, b) for a in values[0] for b in values[1]]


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


def print_grid(title, errors, opts):
    print(f"{title}: frame errors of {opts.sweep_codewords} codewords at {opts.sweep_snr:g} dB, "
          "gamma_ch down, gamma_c2v across (nats)")
    rows = sorted({a for a, _ in errors})
    cols = sorted({b for _, b in errors})
    print("        " + "".join(f"{b:>7g}" for b in cols))
    for a in rows:
        print(f"{a:>7g} " + "".join(f"{errors[(a, b)]:>7d}" if (a, b) in errors else "      -" for b in cols))


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--snr", type=float, nargs="+", default=[9.6, 9.8, 10.0, 10.2, 10.4])
    parser.add_argument("--codewords", type=int, default=2000, help="codewords per SNR point")
    parser.add_argument("--sweep-snr", type=float, default=10.0, help="SNR of the offset sweep")
    parser.add_argument("--sweep-codewords", type=int, default=1000)
    parser.add_argument("--float-gamma", type=float, nargs=2, metavar=("CH", "C2V"),
                        help="skip the sweep and use these float offsets in nats")
    parser.add_argument("--cores", type=int, default=4, help="worker processes")
    parser.add_argument("--iter-max", type=int, default=10)
    parser.add_argument("--profile", default="default")
    parser.add_argument("--page", default="lower")
    parser.add_argument("--scale", type=float, default=4.0, help="table units per nat")
    parser.add_argument("--gamma", type=int, nargs=2, default=[8, 8], help="fixed-point gamma_ch gamma_c2v")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--out", type=Path, help="write the results as JSON here")
    opts = parser.parse_args()
    opts.snr = sorted(opts.snr)

    # Build the generator and compile the galois kernels once, before the workers fork
    encoder = Encoder(load(opts.profile))
    encoder.encode(encoder.random_payload(np.random.default_rng(0), 1))

    start = time.monotonic()
    ctx = multiprocessing.get_context("fork")
    results = dict(seed=opts.seed, profile=opts.profile, page=opts.page, step=STEP, iter_max=opts.iter_max,
                   fixed_gamma=opts.gamma, scale=opts.scale)
    with ctx.Pool(opts.cores) as pool:
        # offset sweep
        if opts.float_gamma:
            best = tuple(opts.float_gamma)
        else:
            coarse = sweep(pool, opts, [(a, b) for a in COARSE_GRID for b in COARSE_GRID])
            print_grid("coarse sweep", coarse, opts)
            print(f"after {(time.monotonic() - start) / 60:.1f} min", flush=True)
            fine_pairs = [p for p in fine_grid(best_pair(coarse)) if p not in coarse]
            fine = sweep(pool, opts, fine_pairs)
            both = {**coarse, **fine}
            print_grid("fine sweep", {p: both[p] for p in fine_grid(best_pair(coarse))}, opts)
            best = best_pair(both)
            results["sweep"] = dict(snr=opts.sweep_snr, codewords=opts.sweep_codewords,
                                    errors=[[a, b, e] for (a, b), e in sorted(both.items())])
            print(f"best float offsets: gamma_ch {best[0]:g}, gamma_c2v {best[1]:g} nats, "
                  f"{both[best]} frame errors, after {(time.monotonic() - start) / 60:.1f} min")
        results["float_gamma"] = list(best)

        # curves
        n = len(opts.snr)
        err = {"fixed": [0] * n, "float": [0] * n}
        iters = {"fixed": [0] * n, "float": [0] * n}
        work = [(opts, snr, k, count, best) for snr in opts.snr for k, count in chunks(opts.codewords)]
        for snr, (e_fix, i_fix), (e_flt, i_flt) in pool.imap_unordered(run_curve_chunk, work):
            point = opts.snr.index(snr)
            err["fixed"][point] += e_fix
            err["float"][point] += e_flt
            iters["fixed"][point] += i_fix
            iters["float"][point] += i_flt
    minutes = (time.monotonic() - start) / 60

    fer = {mode: [e / opts.codewords for e in err[mode]] for mode in err}
    print(f"profile {opts.profile}, {opts.page} page, step {STEP}, {opts.codewords} codewords per point, "
          f"ITER_MAX {opts.iter_max}, fixed gamma {opts.gamma[0]} and {opts.gamma[1]} at {opts.scale:g} units per nat, "
          f"float gamma {best[0]:g} and {best[1]:g} nats")
    print(f"{'SNR (dB)':>9}  {'step-2 table':<34} {'FER fixed':>10} {'FER float':>10} {'iter fixed':>10} {'iter float':>10}")
    points = []
    for k, snr in enumerate(opts.snr):
        table = channel.TlcChannel(snr, opts.page).llr_table(channel.DEFAULT_OFFSETS[STEP], opts.scale)
        print(f"{snr:9.2f}  {str(table):<34} {fer['fixed'][k]:10.4f} {fer['float'][k]:10.4f} "
              f"{iters['fixed'][k] / opts.codewords:10.2f} {iters['float'][k] / opts.codewords:10.2f}")
        points.append(dict(snr=snr, table=table, fixed_errors=err["fixed"][k], float_errors=err["float"][k],
                           fixed_iterations=iters["fixed"][k], float_iterations=iters["float"][k]))
    results.update(codewords=opts.codewords, points=points, minutes=round(minutes, 1), cores=opts.cores)

    at = {mode: crossing(opts.snr, fer[mode]) for mode in fer}
    for mode in ("fixed", "float"):
        text = "not bracketed by the points" if at[mode] is None else f"{at[mode]:.3f} dB"
        print(f"FER {TARGET_FER:g} {mode}: {text}")
    print(f"run time {minutes:.1f} min on {opts.cores} workers")
    status = 0
    if None in at.values():
        print("gap: not measured, widen the SNR points")
        status = 1
    else:
        gap = at["fixed"] - at["float"]
        verdict = "within" if gap <= TARGET_GAP_DB else "above"
        print(f"gap {gap:.3f} dB, {verdict} the target of {TARGET_GAP_DB} dB")
        results.update(fixed_snr=at["fixed"], float_snr=at["float"], gap=gap)
        status = 0 if gap <= TARGET_GAP_DB else 1
        if "sweep" in results:
            nearest = min(opts.snr, key=lambda s: abs(s - at["float"]))
            if nearest != opts.sweep_snr:
                print(f"note: the float curve crosses FER {TARGET_FER:g} nearest {nearest:g} dB, "
                      f"not at the sweep SNR {opts.sweep_snr:g} dB")
    if opts.out:
        opts.out.write_text(json.dumps(results, indent=1) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
