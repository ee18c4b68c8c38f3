import json
from itertools import combinations

import numpy as np
import pytest

from vy_model import profiles, schedule
from vy_model.encoder import Encoder
from vy_model.gf import GF16
from vy_model.profiles import NUM_COLS, Z


@pytest.fixture(scope="module", params=["default", "worn"])
def profile(request):
    return profiles.load(request.param)


def test_shape(profile):
    m = {"default": 4, "worn": 6}[profile.name]
    per_col = {"default": 2, "worn": 3}[profile.name]
    assert profile.m == m
    assert profile.k == NUM_COLS - m
    assert profile.degrees == [18] * m
    counts = np.zeros(NUM_COLS, dtype=int)
    for r in range(m):
        cols = profile.columns(r)
        assert len(set(cols)) == len(cols)
        counts[cols] += 1
        for e in profile.rows[r]:
            assert 0 <= e.shift < Z and 1 <= e.coef <= 15
    assert list(counts) == [per_col] * NUM_COLS


def test_no_four_cycle(profile):
    shift = [{e.col: e.shift for e in row} for row in profile.rows]
    for r1, r2 in combinations(range(profile.m), 2):
        shared = set(shift[r1]) & set(shift[r2])
        for c1, c2 in combinations(sorted(shared), 2):
            delta = shift[r1][c1] - shift[r2][c1] + shift[r2][c2] - shift[r1][c2]
            assert delta % Z != 0, (r1, r2, c1, c2)


def test_parity_part_invertible(profile):
    hp = profiles.parity_part(profile)
    assert hp.shape == (Z * profile.m, Z * profile.m)
    assert np.linalg.matrix_rank(hp) == Z * profile.m


def test_encoder_gives_codewords(profile):
    enc = Encoder(profile)
    rng = np.random.default_rng(7)
    payload = enc.random_payload(rng, 3)
    code = enc.encode(payload)
    assert np.array_equal(code[:, :Z * profile.k], payload)
    h = profile.parity_check_matrix()
    assert not np.any(np.asarray(h @ GF16(code).T))
    # a single changed symbol breaks a check
    code[0, 5] ^= 1
    assert np.any(np.asarray(h @ GF16(code[:1]).T))


def test_default_positions():
    p = profiles.load("default")
    m = p.m
    for r in range(m):
        cols = p.columns(r)
        far = set(p.columns((r + 2) % m))
        prev = set(p.columns((r - 1) % m))
        nxt = set(p.columns((r + 1) % m))
        assert set(cols[0:8]) <= far and len(set(cols) & far) == 8
        assert set(cols[8:13]) <= prev and len(set(cols) & prev) == 5
        assert set(cols[13:18]) <= nxt and len(set(cols) & nxt) == 5
        for pos in range(8):
            assert p.position((r + 2) % m, cols[pos]) == 7 - pos
        for k in range(5):
            assert p.position((r + 1) % m, cols[13 + k]) == 12 - k
    parity = set(range(32, 36))
    assert p.k == 32 and all(c in parity for c in range(32, 36))


def test_frozen_timing_matches_schedule():
    data = json.loads(profiles.PROFILES_JSON.read_text())["profiles"]
    for name, entry in data.items():
        t = schedule.profile_timing(profiles.load(name))
        assert t.t_iter == entry["t_iter"]
        assert list(t.stalls) == entry["stalls"]
    assert data["default"]["t_iter"] == 288


def rows_of(profile):
    return [[(e.col, e.shift, e.coef) for e in row] for row in profile.rows]


def test_validate_codes():
    p = profiles.load("default")
    entries = rows_of(p)
    degs = list(p.degrees)
    assert profiles.validate(p.m, degs, entries) == profiles.COMMIT_OK
    assert profiles.validate(1, degs, entries) == profiles.COMMIT_BAD_ROWS
    assert profiles.validate(9, degs + [18] * 5, entries) == profiles.COMMIT_BAD_ROWS

    bad = [list(r) for r in entries]
    assert profiles.validate(p.m, [18, 19, 18, 18], bad) == profiles.COMMIT_BAD_DEGREE
    assert profiles.validate(p.m, [18, 1, 18, 18], bad) == profiles.COMMIT_BAD_DEGREE

    bad = [list(r) for r in entries]
    bad[2][4] = (36, 0, 1)
    assert profiles.validate(p.m, degs, bad) == profiles.COMMIT_BAD_COLUMN

    bad = [list(r) for r in entries]
    bad[1][3] = (bad[1][2][0], 5, 1)
    assert profiles.validate(p.m, degs, bad) == profiles.COMMIT_COLUMN_TWICE

    bad = [list(r) for r in entries]
    bad[0][0] = (bad[0][0][0], bad[0][0][1], 0)
    assert profiles.validate(p.m, degs, bad) == profiles.COMMIT_ZERO_COEF

    # dropping the last edge of row 0 leaves a column with a single row, still used
    assert profiles.validate(p.m, [17, 18, 18, 18], entries) == profiles.COMMIT_OK
    # three rows of the default profile leave the columns of rows 3/1 pairs unused
    two = [entries[0], entries[2]]
    assert profiles.validate(2, [18, 18], two) == profiles.COMMIT_COLUMN_UNUSED

    # the lowest code wins when several rules break
    bad = [list(r) for r in entries]
    bad[0][0] = (40, 0, 0)
    assert profiles.validate(p.m, degs, bad) == profiles.COMMIT_BAD_COLUMN
