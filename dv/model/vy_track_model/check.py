"""Checks a vy_track port trace against the model.

    PYTHONPATH=dv/model python3 -m vy_track_model.check TRACE [--blocks N] [--max-errors K]
"""

import argparse
import sys

from .replay import check_trace


def main(argv=None):
    parser = argparse.ArgumentParser(description="Checks a vy_track port trace against the model.")
    parser.add_argument("trace")
    parser.add_argument("--blocks", type=int, default=2048)
    parser.add_argument("--max-errors", type=int, default=20)
    args = parser.parse_args(argv)
    result = check_trace(args.trace, args.blocks)
    if result.ok:
        counts = " ".join(f"{key}={value}" for key, value in sorted(result.counts.items()))
        print(f"PASS {counts}")
        return 0
    for line in result.errors[:args.max_errors]:
        print(line)
    print(f"FAIL {result.total_errors} mismatches")
    return 1


if __name__ == "__main__":
    sys.exit(main())
