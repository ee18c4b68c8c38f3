import json
from pathlib import Path

import pytest

from gen_vectors import case_profile
from vy_model import profiles, schedule
from vy_model.profiles import NUM_COLS

CASES = Path(__file__).resolve().parents[2] / "tests" / "cases"

EVEN = list(range(0, NUM_COLS, 2))
ODD = list(range(1, NUM_COLS, 2))


def written_profiles():
    found = {}
    for path in sorted(CASES.glob("*.json")):
        spec = json.loads(path.read_text())
        if isinstance(spec.get("profile"), dict):
            found[path.stem] = spec["profile"]
    return found


WRITTEN = written_profiles()


def test_every_planned_case_has_its_profile():
    assert {"stall_example", "short_first_layer", "eight_row_column", "two_rows"} <= set(WRITTEN)


@pytest.mark.parametrize("case", sorted(WRITTEN))
def test_written_profile_is_usable(case):
    given = WRITTEN[case]
    p = case_profile(given)
    assert not profiles.four_cycles(p)
    assert profiles.parity_invertible(p)
    t = schedule.profile_timing(p)
    assert t.t_iter == given["t_iter"] == sum(4 * d for d in p.degrees) + sum(t.stalls)
    assert t.t_tail == 4 * p.degrees[-1] + 30


def test_stall_example_rows_and_timing():
    p = case_profile(WRITTEN["stall_example"])
    assert [p.columns(r) for r in range(6)] == [EVEN, ODD, EVEN[::-1], ODD[::-1], EVEN, ODD]
    t = schedule.profile_timing(p)
    assert t.stalls == (24, 0, 0, 0, 0, 0) and t.t_iter == 456
    assert t.latency(2) == 1 + 160 + 2 + 2 * 456 + 102


def test_short_first_layer_follows_a_long_layer():
    p = case_profile(WRITTEN["short_first_layer"])
    assert p.degrees[0] <= 3 and p.degrees[-1] == 18
    assert set(p.columns(0)) & set(p.columns(p.m - 1))
    # the check-node rule alone puts 8 d_q - 4 d_r - 4 d_q idle cycles before layer 0
    t = schedule.profile_timing(p)
    assert t.stalls[0] >= 8 * p.degrees[-1] - 4 * p.degrees[0] - 4 * p.degrees[-1]


def test_eight_row_column():
    p = case_profile(WRITTEN["eight_row_column"])
    assert p.m == 8
    everywhere = set.intersection(*(set(p.columns(r)) for r in range(8)))
    assert everywhere
    assert len({p.position(r, min(everywhere)) for r in range(8)}) > 2


def test_two_rows_same_row_bound():
    p = case_profile(WRITTEN["two_rows"])
    assert p.m == 2 and p.degrees == [18, 18]
    req = schedule.requirements([p.columns(0), p.columns(1)])
    # the same row one iteration back: posterior rule at e = 0 over the C2V rule
    assert req[0][0] == 8 * 18 + schedule.D - 4
    assert req[0][0] >= 8 * 18 + schedule.D - 7
    assert schedule.profile_timing(p).stalls == (24, 0)


def test_case_profile_rejects_bad_rows():
    rows = WRITTEN["two_rows"]["rows"]
    bad = [list(r) for r in rows]
    bad[0][0] = [bad[0][0][0], bad[0][0][1], 0]
    with pytest.raises(ValueError, match="code 6"):
        case_profile({"name": "bad", "rows": bad})
    with pytest.raises(ValueError, match="T_iter"):
        case_profile({"name": "off", "rows": rows, "t_iter": 167})
    with pytest.raises(ValueError, match="stalls"):
        case_profile({"name": "off", "rows": rows, "stalls": [0, 24]})

