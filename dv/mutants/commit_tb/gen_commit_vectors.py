#!/usr/bin/env python3
"""Profiles for the commit-engine testbench, with the model's error code, stalls and timing."""

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from vy_model import profiles, schedule  # noqa: E402

SLOTS = 4
MAX_ROWS = 8
MAX_DEG = 18
NUM_COLS = 36
ROW_FIELD = 16
DEG_FIELD = 32
COL_FIELD = 64

TESTS = {"commit_random": 301, "commit_errors": 302}


def random_valid(rng, rows=None, degrees=None):
    m = rows or rng.randint(2, MAX_ROWS)
    while degrees is None:
        candidate = [rng.randint(2, MAX_DEG) for _ in range(m)]
        if sum(candidate) >= NUM_COLS:
            degrees = candidate
    columns = [[] for _ in range(m)]
    # Every column in some row first, then the free places get other columns
    order = list(range(NUM_COLS))
    rng.shuffle(order)
    for col in order:
        free = [r for r in range(m) if len(columns[r]) < degrees[r]]
        columns[rng.choice(free)].append(col)
    for r in range(m):
        spare = [c for c in range(NUM_COLS) if c not in columns[r]]
        columns[r] += rng.sample(spare, degrees[r] - len(columns[r]))
        rng.shuffle(columns[r])
    return [[(c, rng.randrange(64), rng.randint(1, 15)) for c in row] for row in columns]


def broken(rng, code):
    """A profile that breaks exactly the rule of one error code."""
    rows = random_valid(rng)
    m = len(rows)
    if code == profiles.COMMIT_BAD_ROWS:
        return rows, rng.choice([0, 1, 9, 15]), [len(row) for row in rows]
    degrees = [len(row) for row in rows]
    r = rng.randrange(m)
    e = rng.randrange(degrees[r])
    if code == profiles.COMMIT_BAD_DEGREE:
        degrees[r] = rng.choice([0, 1, 19, 31])
    elif code == profiles.COMMIT_BAD_COLUMN:
        rows[r][e] = (rng.randint(NUM_COLS, COL_FIELD - 1),) + rows[r][e][1:]
    elif code == profiles.COMMIT_COLUMN_TWICE:
        # Overwrite with a column that stays used elsewhere so that no column goes missing
        other = rng.choice([k for k in range(degrees[r]) if k != e])
        col = rows[r][other][0]
        lost = rows[r][e][0]
        if not any(lost in [c for c, _, _ in row] for i, row in enumerate(rows) if i != r):
            return broken(rng, code)
        rows[r][e] = (col,) + rows[r][e][1:]
    elif code == profiles.COMMIT_COLUMN_UNUSED:
        used = {c for row in rows for c, _, _ in row}
        counts = {c: sum(c in [x for x, _, _ in row] for row in rows) for c in used}
        once = [c for c in used if counts[c] == 1]
        if not once:
            return broken(rng, code)
        victim = rng.choice(once)
        for i, row in enumerate(rows):
            for k, entry in enumerate(row):
                if entry[0] == victim:
                    present = {c for c, _, _ in row}
                    spare = [c for c in range(NUM_COLS) if c not in present and c != victim]
                    row[k] = (rng.choice(spare),) + entry[1:]
    elif code == profiles.COMMIT_ZERO_COEF:
        rows[r][e] = rows[r][e][:2] + (0,)
    return rows, m, degrees


def expected(rows, m, degrees):
    entries = [row + [(0, 0, 1)] * (MAX_DEG - len(row)) for row in rows]
    code = profiles.validate(m, degrees, entries)
    if code != profiles.COMMIT_OK:
        return code, None, 0, 0
    columns = [[c for c, _, _ in row[:degrees[r]]] for r, row in enumerate(rows)]
    stalls = schedule.stalls(columns)
    t_iter = schedule.t_iter(columns)
    t_fixed = (schedule.T_IN + schedule.T_CONV + schedule.T_HEAD + schedule.T_TAIL_BASE
               + 4 * degrees[m - 1])
    return code, stalls, t_iter, t_fixed


def write_test(path, name, seed):
    rng = random.Random(seed)
    cases = []
    if name == "commit_random":
        for shipped in ("default", "worn"):
            profile = profiles.load(shipped)
            rows = [[(e.col, e.shift, e.coef) for e in row] for row in profile.rows]
            cases.append((rows, len(rows), [len(row) for row in rows]))
        # Degrees far apart make the check-node rule bind, equal small ones the C2V rule
        cases.append((random_valid(rng, 8, [18, 2, 18, 2, 18, 2, 18, 2]), 8, [18, 2] * 4))
        cases.append((random_valid(rng, 2, [18, 18]), 2, [18, 18]))
        for _ in range(40):
            rows = random_valid(rng)
            cases.append((rows, len(rows), [len(row) for row in rows]))
    else:
        codes = [profiles.COMMIT_BAD_ROWS, profiles.COMMIT_BAD_DEGREE, profiles.COMMIT_BAD_COLUMN,
                 profiles.COMMIT_COLUMN_TWICE, profiles.COMMIT_COLUMN_UNUSED,
                 profiles.COMMIT_ZERO_COEF]
        for _ in range(4):
            for code in codes:
                cases.append(broken(rng, code))
                rows = random_valid(rng)
                cases.append((rows, len(rows), [len(row) for row in rows]))

    lines = [f"PROFILES {len(cases)}"]
    for rows, m, degrees in cases:
        code, stalls, t_iter, t_fixed = expected(rows, m, degrees)
        slot = rng.randrange(SLOTS)
        all_degrees = degrees + [rng.randrange(DEG_FIELD) for _ in range(MAX_ROWS - len(degrees))]
        lines.append(f"P {slot} {m} {code} {t_iter} {t_fixed}")
        lines.append("D " + " ".join(str(d) for d in all_degrees[:MAX_ROWS]))
        lines.append("S " + " ".join(str(s) for s in (stalls or []) + [0] * (MAX_ROWS - len(stalls or []))))
        first, last = {}, {}
        if code == profiles.COMMIT_OK:
            for r in range(m):
                for c, _, _ in rows[r]:
                    first.setdefault(c, r)
                    last[c] = r
        # Places the commit must not read hold random entries
        for r in range(MAX_ROWS):
            for e in range(MAX_DEG):
                if r < len(rows) and e < len(rows[r]):
                    c, s, h = rows[r][e]
                else:
                    c, s, h = rng.randrange(COL_FIELD), rng.randrange(64), rng.randrange(16)
                used = code == profiles.COMMIT_OK and r < m and e < degrees[r]
                flags = f"{int(first[c] == r)} {int(last[c] == r)}" if used else "- -"
                lines.append(f"E {r} {e} {c} {s} {h} {int(used)} {flags}")
    path.write_text("\n".join(lines) + "\n")
    return len(cases)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    manifest = []
    for name, seed in TESTS.items():
        if args.only and name not in args.only:
            continue
        count = write_test(args.out / f"{name}.vec", name, seed)
        manifest.append(f"commit {name} {seed} {count} profiles")
    (args.out / "manifest.txt").write_text("\n".join(manifest) + "\n")
    print("\n".join(manifest))


if __name__ == "__main__":
    main()
