"""Checks a vy_track port trace against the model.

    PYTHONPATH=dv/model python3 -m vy_track_model.check TRACE [--blocks N] [--max-errors K]
        [--aim NAME=COUNT ...]
"""

import argparse
import sys

from .aims import AIMS, count_aims
from .replay import check_trace


def aim_argument(text):
    name, _, count = text.partition("=")
    if name not in AIMS:
        raise argparse.ArgumentTypeError(f"unknown aim {name}")
    return name, int(count or 1)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Checks a vy_track port trace against the model.")
    parser.add_argument("trace")
    parser.add_argument("--blocks", type=int, default=2048)
    parser.add_argument("--max-errors", type=int, default=20)
    parser.add_argument("--aim", type=aim_argument, action="append", default=[], metavar="NAME=COUNT",
                        help="a coincidence that must happen at least COUNT times")
    args = parser.parse_args(argv)
    result = check_trace(args.trace, args.blocks, log=bool(args.aim))
    if not result.ok:
        for line in result.errors[:args.max_errors]:
            print(line)
        print(f"FAIL {result.total_errors} mismatches")
        return 1

    # Aims are counted on a trace that matches the model only
    wanted = dict(args.aim)
    hits = count_aims(result.log, args.blocks, list(wanted)) if wanted else {}
    missed = [f"{name} {hits[name]} of {count}" for name, count in wanted.items() if hits[name] < count]
    if missed:
        print(f"aims missed: {', '.join(missed)}")
        print("FAIL aims missed")
        return 1
    counts = " ".join(f"{key}={value}" for key, value in sorted(result.counts.items()))
    aims = " ".join(f"{name}={hits[name]}" for name in wanted)
    print(f"PASS {counts}" + (f" aims {aims}" if aims else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
