#!/usr/bin/env python3
"""Regenerate dv/tests/cases/profiles.json, the two shipped profiles."""

import argparse
import hashlib
import itertools
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model import schedule  # noqa: E402
from vy_model.profiles import (  # noqa: E402
    NUM_COLS, PROFILES_JSON, Profile, Z, four_cycles, parity_invertible)

DEFAULT_SEED = "default profile"
WORN_SEED = "worn profile"
WORN_CANDIDATES = 8
WORN_ORDER_STEPS = 12000


def rng_for(word):
    return np.random.default_rng(int.from_bytes(hashlib.sha256(word.encode()).digest()[:8], "little"))


def pick_shifts(rng, row_columns, attempts=100000):
    """Shifts with no 4-cycle, drawn column by column with retries per column."""
    m = len(row_columns)
    rows_of = {c: [r for r in range(m) if c in row_columns[r]] for c in range(NUM_COLS)}
    for _ in range(attempts):
        shift = {}
        ok = True
        for c in rng.permutation(NUM_COLS):
            for _ in range(200):
                trial = {r: int(rng.integers(Z)) for r in rows_of[c]}
                if _no_cycle_with(shift, c, trial, row_columns):
                    for r, s in trial.items():
                        shift[(r, c)] = s
                    break
            else:
                ok = False
                break
        if ok:
            return shift
    raise RuntimeError("no 4-cycle-free shift assignment found")


def _no_cycle_with(shift, c, trial, row_columns):
    rows = sorted(trial)
    for i, r1 in enumerate(rows):
        for r2 in rows[i + 1:]:
            delta = trial[r1] - trial[r2]
            for c2 in row_columns[r1]:
                if c2 == c or (r1, c2) not in shift or (r2, c2) not in shift:
                    continue
                if (delta - shift[(r1, c2)] + shift[(r2, c2)]) % Z == 0:
                    return False
    return True


def finish(name, rng, row_columns):
    """Add shifts and coefficients until the parity part is invertible."""
    for _ in range(1000):
        shift = pick_shifts(rng, row_columns)
        rows = [[[c, shift[(r, c)], int(rng.integers(1, 16))] for c in cols]
                for r, cols in enumerate(row_columns)]
        profile = Profile(name, rows)
        if not four_cycles(profile) and parity_invertible(profile):
            return profile
    raise RuntimeError(f"no invertible parity part found for {name}")


def build_default():
    rng = rng_for(DEFAULT_SEED)
    m = 4
    payload = [int(c) for c in rng.permutation(32)]
    two_apart = {0: payload[0:8], 1: payload[8:16]}
    adjacent = {r: payload[16 + 4 * r:20 + 4 * r] + [32 + r] for r in range(m)}

    # rows r and r+2 list their 8 shared columns in opposite orders
    far = {}
    for r in (0, 1):
        far[r] = [int(c) for c in rng.permutation(two_apart[r])]
        far[r + 2] = far[r][::-1]

    # position 13+k of row r is position 12-k of row r+1
    nxt = {r: [int(c) for c in rng.permutation(adjacent[r])] for r in range(m)}
    row_columns = []
    for r in range(m):
        prev = nxt[(r - 1) % m][::-1]
        row_columns.append(far[r] + prev + nxt[r])
    return finish("default", rng, row_columns)


def worn_incidence(rng):
    """Every column in 3 of 6 rows and every row of degree 18, with invertible parity."""
    m = 6
    while True:
        room = np.full(m, 18)
        sets = []
        for _ in range(NUM_COLS):
            if np.count_nonzero(room) < 3:
                break
            rows = rng.choice(m, size=3, replace=False, p=room / room.sum())
            room[rows] -= 1
            sets.append(set(int(r) for r in rows))
        if len(sets) == NUM_COLS and not room.any():
            return [[c for c in range(NUM_COLS) if r in sets[c]] for r in range(m)]


def adjacent_overlap(row_columns):
    m = len(row_columns)
    return sum(len(set(row_columns[r]) & set(row_columns[(r + 1) % m])) for r in range(m))


def search_order(rng, row_columns, steps):
    """Local search over entry orders for a small T_iter, fixed step count."""
    rows = [list(rng.permutation(cols)) for cols in row_columns]
    best = schedule.t_iter(rows)
    for _ in range(steps):
        r = int(rng.integers(len(rows)))
        i, j = rng.choice(len(rows[r]), size=2, replace=False)
        rows[r][i], rows[r][j] = rows[r][j], rows[r][i]
        cost = schedule.t_iter(rows)
        if cost <= best:
            best = cost
        else:
            rows[r][i], rows[r][j] = rows[r][j], rows[r][i]
    return [[int(c) for c in row] for row in rows], best


def build_worn(candidates=WORN_CANDIDATES, steps=WORN_ORDER_STEPS):
    """Best of several random incidences, each with its layer order and entry order searched."""
    rng = rng_for(WORN_SEED)
    best = None
    for _ in range(candidates):
        row_columns = worn_incidence(rng)

        # layer order with the least sharing between consecutive layers
        perms = sorted(itertools.permutations(range(6)),
                       key=lambda p: (adjacent_overlap([row_columns[i] for i in p]), p))
        row_columns = [row_columns[i] for i in perms[0]]

        row_columns, cost = search_order(rng, row_columns, steps)
        if best is None or cost < best[0]:
            best = (cost, row_columns)
    return finish("worn", rng, best[1])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=PROFILES_JSON)
    parser.add_argument("--check", action="store_true",
                        help="compare with the committed file instead of writing it")
    args = parser.parse_args()

    profiles = {"default": build_default(), "worn": build_worn()}
    data = {"profiles": {}}
    for name, p in profiles.items():
        t = schedule.profile_timing(p)
        data["profiles"][name] = {
            "t_iter": t.t_iter,
            "stalls": list(t.stalls),
            "rows": p.to_json(),
        }
    text = _compact(data)
    if args.check:
        same = args.out.read_text() == text
        print("profiles.json is up to date" if same else "profiles.json differs")
        return 0 if same else 1
    args.out.write_text(text)
    for name in profiles:
        print(name, "T_iter", data["profiles"][name]["t_iter"], "stalls", data["profiles"][name]["stalls"])
    return 0


def _compact(data):
    lines = ["{", ' "profiles": {']
    names = list(data["profiles"])
    for n, name in enumerate(names):
        p = data["profiles"][name]
        lines.append(f'  "{name}": {{')
        lines.append(f'   "t_iter": {p["t_iter"]},')
        lines.append(f'   "stalls": {json.dumps(p["stalls"])},')
        lines.append('   "rows": [')
        for r, row in enumerate(p["rows"]):
            tail = "," if r < len(p["rows"]) - 1 else ""
            lines.append("    " + json.dumps(row) + tail)
        lines.append("   ]")
        lines.append("  }" + ("," if n < len(names) - 1 else ""))
    lines.append(" }")
    lines.append("}")
    return "\n".join(lines) + "\n"


if __name__ == "__main__":
    sys.exit(main())
