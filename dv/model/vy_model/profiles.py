"""Code profiles: base rows of (column, shift, coefficient) entries."""

import json
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from .gf import GF16

Z = 64
NUM_COLS = 36
NUM_SYMS = NUM_COLS * Z
MIN_ROWS, MAX_ROWS = 2, 8
MIN_DEG, MAX_DEG = 2, 18

PROFILES_JSON = Path(__file__).resolve().parents[2] / "tests" / "cases" / "profiles.json"

# Commit error codes of PROF_STATUS
COMMIT_OK = 0
COMMIT_BAD_ROWS = 1
COMMIT_BAD_DEGREE = 2
COMMIT_BAD_COLUMN = 3
COMMIT_COLUMN_TWICE = 4
COMMIT_COLUMN_UNUSED = 5
COMMIT_ZERO_COEF = 6


@dataclass(frozen=True)
class Entry:
    col: int
    shift: int
    coef: int


class Profile:
    def __init__(self, name, rows):
        self.name = name
        self.rows = [[Entry(*map(int, e)) for e in row] for row in rows]
        code = validate(len(self.rows), [len(r) for r in self.rows],
                        [[(e.col, e.shift, e.coef) for e in r] for r in self.rows])
        if code != COMMIT_OK:
            raise ValueError(f"profile {name} fails the commit checks with code {code}")
        self.m = len(self.rows)
        self.k = NUM_COLS - self.m
        self.degrees = [len(r) for r in self.rows]

        # first and last touch rows of every column
        self.first_touch = {}
        self.last_touch = {}
        for r, row in enumerate(self.rows):
            for e in row:
                self.first_touch.setdefault(e.col, r)
                self.last_touch[e.col] = r

    @property
    def payload_symbols(self):
        return Z * self.k

    def position(self, r, col):
        for e, entry in enumerate(self.rows[r]):
            if entry.col == col:
                return e
        return None

    def columns(self, r):
        return [e.col for e in self.rows[r]]

    def to_json(self):
        return [[[e.col, e.shift, e.coef] for e in row] for row in self.rows]

    def parity_check_matrix(self):
        """H as a galois array of 64m x 2304."""
        h = np.zeros((Z * self.m, NUM_SYMS), dtype=np.uint8)
        checks = np.arange(Z)
        for r, row in enumerate(self.rows):
            for e in row:
                h[r * Z + checks, e.col * Z + (checks + e.shift) % Z] = e.coef
        return GF16(h)

    def register_words(self):
        """(rows, [degree per row], [[entry word per edge]]) as written to PROF_*."""
        words = [[e.col | (e.shift << 6) | (e.coef << 12) for e in row] for row in self.rows]
        return self.m, list(self.degrees), words


def validate(rows, degrees, entries):
    """Commit check of a profile, returning the PROF_STATUS error code.

    entries[r][e] is (column, shift, coefficient) for e < degrees[r]. When a profile
    breaks several rules, the lowest code is returned.
    """
    if not MIN_ROWS <= rows <= MAX_ROWS:
        return COMMIT_BAD_ROWS
    errors = set()
    used = set()
    for r in range(rows):
        d = degrees[r]
        if not MIN_DEG <= d <= MAX_DEG:
            errors.add(COMMIT_BAD_DEGREE)
            continue
        seen = set()
        for col, _shift, coef in entries[r][:d]:
            if col > NUM_COLS - 1:
                errors.add(COMMIT_BAD_COLUMN)
            elif col in seen:
                errors.add(COMMIT_COLUMN_TWICE)
            seen.add(col)
            used.add(col)
            if coef == 0:
                errors.add(COMMIT_ZERO_COEF)
    if not set(range(NUM_COLS)) <= used:
        errors.add(COMMIT_COLUMN_UNUSED)
    return min(errors) if errors else COMMIT_OK


def four_cycles(profile):
    """List of (r1, r2, c1, c2) closing a 4-cycle after lifting."""
    found = []
    shifts = [{e.col: e.shift for e in row} for row in profile.rows]
    for r1 in range(profile.m):
        for r2 in range(r1 + 1, profile.m):
            shared = sorted(set(shifts[r1]) & set(shifts[r2]))
            for i, c1 in enumerate(shared):
                for c2 in shared[i + 1:]:
                    delta = shifts[r1][c1] - shifts[r2][c1] + shifts[r2][c2] - shifts[r1][c2]
                    if delta % Z == 0:
                        found.append((r1, r2, c1, c2))
    return found


def parity_part(profile):
    h = profile.parity_check_matrix()
    return h[:, Z * profile.k:]


def parity_invertible(profile):
    return np.linalg.matrix_rank(parity_part(profile)) == Z * profile.m


_CACHE = {}


def load(name):
    """A shipped profile by name ("default" or "worn")."""
    if name not in _CACHE:
        data = json.loads(PROFILES_JSON.read_text())
        _CACHE[name] = Profile(name, data["profiles"][name]["rows"])
    return _CACHE[name]
