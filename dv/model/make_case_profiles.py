#!/usr/bin/env python3
"""Regenerate the profiles written out in case files, deterministically."""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from make_profiles import finish, rng_for  # noqa: E402
from vy_model import schedule  # noqa: E402
from vy_model.profiles import NUM_COLS  # noqa: E402

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

EVEN = list(range(0, NUM_COLS, 2))
ODD = list(range(1, NUM_COLS, 2))


def dual_diagonal(m):
    """Parity column of every row: row r holds parity r and r - 1, a block bidiagonal part."""
    first = NUM_COLS - m
    return [[first + r] + ([first + r - 1] if r > 0 else []) for r in range(m)]


def spread(rng, slots, columns):
    """Deal columns into rows with the given free slots, no column twice in a row.

    Every column is dealt once before any is dealt again.
    """
    rows = [[] for _ in slots]
    room = list(slots)
    pool = []
    while sum(room):
        if not pool:
            pool = [int(c) for c in rng.permutation(columns)]
        c = pool.pop()
        open_rows = [r for r in range(len(rows)) if room[r] and c not in rows[r]]
        if not open_rows:
            continue
        r = max(open_rows, key=lambda x: (room[x], -x))
        rows[r].append(c)
        room[r] -= 1
    return rows


def stall_example():
    """Rows 0, 2, 4 hold the even columns and rows 1, 3, 5 the odd ones, rows 2 and 3 descending."""
    rows = [EVEN, ODD, EVEN[::-1], ODD[::-1], EVEN, ODD]
    return finish("stall_example", rng_for("stall example"), rows)


def short_first_layer():
    """A first layer of degree 3 after four long layers."""
    m = 5
    rng = rng_for("short first layer")
    degrees = [3, 18, 17, 18, 18]
    parity = dual_diagonal(m)
    payload = list(range(NUM_COLS - m))
    head = [int(c) for c in rng.choice(payload, size=2, replace=False)]

    # row 1 and the last row hold a column of the short layer at their start
    shared = {1: head[0], m - 1: head[1]}
    slots = [degrees[r] - len(parity[r]) - (r in shared) for r in range(1, m)]
    rest = spread(rng, slots, [c for c in payload if c not in head])
    rows = [head + parity[0]]
    for r in range(1, m):
        body = rest[r - 1] + parity[r]
        rng.shuffle(body)
        rows.append(([shared[r]] if r in shared else []) + body)
    return finish("short_first_layer", rng, rows)


def eight_row_column():
    """Eight rows of mixed degree with column 0 in every row, at changing positions."""
    m = 8
    rng = rng_for("eight row column")
    degrees = [9, 8, 10, 9, 7, 11, 9, 9]
    parity = dual_diagonal(m)
    payload = list(range(1, NUM_COLS - m))
    rest = spread(rng, [degrees[r] - 1 - len(parity[r]) for r in range(m)], payload)
    rows = []
    for r in range(m):
        body = rest[r] + parity[r]
        rng.shuffle(body)
        at = [0, len(body), 3, 0, len(body) // 2, 1, len(body), 2][r]
        rows.append(body[:at] + [0] + body[at:])
    return finish("eight_row_column", rng, rows)


def two_rows():
    """Two rows of degree 18, so every column sits in one row and the same row returns every layer pair."""
    rng = rng_for("two rows")
    payload = [int(c) for c in rng.permutation(NUM_COLS - 2)]
    rows = [payload[:17] + [NUM_COLS - 2], payload[17:] + [NUM_COLS - 1]]
    rows = [[int(c) for c in rng.permutation(row)] for row in rows]
    return finish("two_rows", rng, rows)


BUILDERS = {
    "stall_example": stall_example,
    "short_first_layer": short_first_layer,
    "eight_row_column": eight_row_column,
    "two_rows": two_rows,
}


def profile_entry(profile):
    t = schedule.profile_timing(profile)
    return {"name": profile.name, "t_iter": t.t_iter, "stalls": list(t.stalls), "rows": profile.to_json()}


def case_text(case):
    """One key per line, profile rows and jobs one per line."""
    lines = ["{"]
    keys = list(case)
    for n, key in enumerate(keys):
        tail = "," if n < len(keys) - 1 else ""
        value = case[key]
        if key == "profile" and isinstance(value, dict):
            lines.append(' "profile": {')
            lines.append(f'  "name": {json.dumps(value["name"])},')
            lines.append(f'  "t_iter": {value["t_iter"]},')
            lines.append(f'  "stalls": {json.dumps(value["stalls"])},')
            lines.append('  "rows": [')
            for r, row in enumerate(value["rows"]):
                lines.append("   " + json.dumps(row) + ("," if r < len(value["rows"]) - 1 else ""))
            lines.append("  ]")
            lines.append(" }" + tail)
        elif key == "jobs":
            lines.append(' "jobs": [')
            for j, job in enumerate(value):
                lines.append("  " + json.dumps(job) + ("," if j < len(value) - 1 else ""))
            lines.append(" ]" + tail)
        else:
            lines.append(f" {json.dumps(key)}: {json.dumps(value)}{tail}")
    lines.append("}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true", help="compare with the case files instead of writing them")
    args = parser.parse_args()

    stale = 0
    for path in sorted(CASES.glob("*.json")):
        case = json.loads(path.read_text())
        given = case.get("profile")
        if not isinstance(given, dict) or given.get("name") not in BUILDERS:
            continue
        profile = BUILDERS[given["name"]]()
        case["profile"] = profile_entry(profile)
        text = case_text(case)
        if args.check:
            if path.read_text() != text:
                print(f"{path.name} differs")
                stale += 1
        else:
            path.write_text(text)
            t = case["profile"]
            print(f"{path.name}: {t['name']}, m = {profile.m}, degrees {profile.degrees}, "
                  f"stalls {t['stalls']}, T_iter {t['t_iter']}")
    if args.check:
        print("case profiles are up to date" if not stale else f"{stale} case files differ")
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
