"""Arithmetic of the tracker model against the Tracker specification."""

import pytest

from vy_track_model.arith import (CAUSE_FAIL, CAUSE_LIMIT, CAUSE_NONE, CAUSE_TRACK, Field,
                                  gap_counts, level_step, offset_move, pick_gap,
                                  result_update, strobe_offsets, valley, valley_run,
                                  valley_update)


@pytest.mark.parametrize("offset, target, gain, move", [
    (0, 1, 4, 1),     # 0.5 rounds away from zero
    (0, -1, 4, -1),
    (0, 3, 4, 2),     # 1.5
    (0, -3, 4, -2),
    (0, 3, 1, 0),     # 0.375
    (0, 4, 1, 1),     # 0.5
    (0, -4, 1, -1),
    (10, 10, 8, 0),
    (-20, 20, 8, 40),
    (0, -4, 4, -2),
    (5, 0, 15, -9),   # -75 / 8 = -9.375
    (0, 5, 0, 0),
])
def test_offset_move_rounds_to_nearest_away_from_zero(offset, target, gain, move):
    assert offset_move(offset, target, gain) == move


def test_offset_clamp_and_limit_alarm():
    field = Field(offset=60)
    new, cause = valley_update(field, 127, 8, -64, 64)
    assert (new.offset, new.conf, cause) == (64, 1, CAUSE_LIMIT)

    new, cause = valley_update(Field(offset=56), 72, 4, -64, 64)
    assert (new.offset, cause) == (64, CAUSE_NONE)

    new, cause = valley_update(Field(offset=-60, conf=3, level=77, armed=0, pending=1),
                               -128, 4, -64, 64)
    assert new == Field(offset=-64, level=77, conf=3, armed=0, pending=1)
    assert cause == CAUSE_LIMIT


@pytest.mark.parametrize("alpha", range(5))
@pytest.mark.parametrize("start, count", [(0, 114), (0, 1), (1824, 3), (65535, 0), (300, 19)])
def test_level_reaches_a_steady_count_without_overshoot(alpha, start, count):
    level = start
    target = 16 * count
    for _ in range(200):
        new = level_step(level, count, alpha)
        assert min(level, target) <= new <= max(level, target)
        level = new
    assert level == target


def test_level_step_rounds_away_from_zero():
    assert level_step(0, 1, 4) == 1
    assert level_step(17, 1, 4) == 16
    assert level_step(0, 114, 4) == 114
    assert level_step(114, 114, 4) == 221
    assert level_step(20, 0, 2) == 15


def test_level_rises_of_the_worked_example():
    levels = [0]
    for _ in range(3):
        levels.append(level_step(levels[-1], 114, 4))
    assert [b - a for a, b in zip(levels, levels[1:])] == [114, 107, 101]


def run_results(field, counts, alpha=4, err_high=100, err_low=32):
    causes = []
    for count in counts:
        field, cause = result_update(field, count, 0, alpha, err_high, err_low)
        causes.append(cause)
    return field, causes


def test_track_fires_once_under_a_steady_count():
    field, causes = run_results(Field(), [114] * 100)
    assert field.level == 1824 and field.level >> 4 == 114
    assert causes.count(CAUSE_TRACK) == 1
    first = causes.index(CAUSE_TRACK)
    levels = [0]
    for _ in range(first + 1):
        levels.append(level_step(levels[-1], 114, 4))
    assert levels[-1] >> 4 >= 100 > levels[-2] >> 4
    assert field.armed == 0


def test_track_rearms_only_below_err_low():
    field, causes = run_results(Field(), [114] * 60)
    assert causes.count(CAUSE_TRACK) == 1

    # Down to 40: below ERR_HIGH but never below ERR_LOW, so no re-arm and no alarm
    field, causes = run_results(field, [40] * 100)
    assert field.armed == 0 and field.level == 640 and CAUSE_TRACK not in causes
    field, causes = run_results(field, [114] * 100)
    assert CAUSE_TRACK not in causes

    # Below ERR_LOW once, then the next rise fires again
    field, causes = run_results(field, [20] * 100)
    assert field.armed == 1 and CAUSE_TRACK not in causes
    field, causes = run_results(field, [114] * 100)
    assert causes.count(CAUSE_TRACK) == 1


def test_failed_result():
    field, cause = result_update(Field(offset=9, conf=2, level=5), 3, 1, 2, 64, 32)
    assert field == Field(offset=9, conf=2, level=0xFFFF, armed=0) and cause == CAUSE_FAIL
    field, cause = result_update(field, 3, 1, 2, 64, 32)
    assert cause == CAUSE_FAIL
    field, cause = result_update(field, 0, 0, 0, 64, 32)
    assert field.level == 0 and field.armed == 1 and cause == CAUSE_NONE


STEP2 = (-24, -16, -8, 0, 8, 16, 24)


@pytest.mark.parametrize("counts, run, measured", [
    ((900, 410, 230, 230, 380, 700), (2, 3), 0),
    ((900, 410, 230, 231, 380, 700), (2, 2), -4),
    ((0, 0, 0, 0, 0, 0), (0, 5), 0),
])
def test_valley_examples_of_the_specification(counts, run, measured):
    assert pick_gap(counts) == 2
    assert valley_run(counts) == run
    assert valley(counts, STEP2) == measured


@pytest.mark.parametrize("counts, winner, run, measured", [
    # Winner inside its run, at the low end, and at the high end
    ((9, 3, 3, 3, 8, 9), 2, (1, 3), -4),
    ((9, 9, 3, 3, 3, 8), 2, (2, 4), 4),
    ((9, 9, 9, 3, 3, 3), 3, (3, 5), 12),
    ((3, 3, 3, 8, 9, 9), 2, (0, 2), -12),
    ((9, 9, 8, 4, 4, 4), 3, (3, 5), 12),
    ((4, 4, 4, 9, 9, 9), 2, (0, 2), -12),
    ((7, 7, 1, 7, 7, 7), 2, (2, 2), -4),
    # Equal counts that are not adjacent to the winner stay out of the run
    ((2, 5, 2, 9, 2, 9), 2, (2, 2), -4),
    ((1, 1, 9, 9, 9, 9), 1, (0, 1), -16),
    ((9, 9, 9, 9, 0, 0), 4, (4, 5), 16),
])
def test_valley_run_with_the_winner_anywhere(counts, winner, run, measured):
    assert pick_gap(counts) == winner
    assert valley_run(counts) == run
    assert valley(counts, STEP2) == measured


def test_valley_run_of_three_strobes():
    assert valley([5, 5], (-12, 0, 12)) == 0
    assert valley([5, 6], (-12, 0, 12)) == -6
    assert valley([6, 5], (-12, 0, 12)) == 6
    # Uneven strobes give a run midpoint away from the gap midpoints
    assert valley([0, 0], (-13, -4, 20)) == 3
    assert valley([0, 0, 0, 0, 0, 0], (-31, -16, -8, 0, 8, 16, 24)) == -4


@pytest.mark.parametrize("strobes, order", [(3, [0, 1]), (7, [2, 3, 1, 4, 0, 5])])
def test_valley_tie_order(strobes, order):
    gaps = strobes - 1
    picked = []
    remaining = set(range(gaps))
    while remaining:
        counts = [5 if g in remaining else 9 for g in range(gaps)]
        gap = pick_gap(counts)
        picked.append(gap)
        remaining.remove(gap)
    assert picked == order


def test_smallest_count_wins_over_centre():
    assert pick_gap([3, 4, 4, 4, 4, 4]) == 0
    assert pick_gap([9, 9, 9, 9, 9, 8]) == 5
    assert pick_gap([1, 0]) == 1


def test_valley_rounds_towards_minus_infinity():
    assert valley([1, 0], (-9, -4, 3)) == -1
    assert valley([0, 1], (-9, -4, 3)) == -7
    assert valley([0, 1], (-8, -3, 3)) == -6


def test_gap_counts_over_beats():
    low = [0] * 72
    high = [0] * 72
    high[0] = 0b1011
    high[71] = 1 << 127
    assert gap_counts([low, high, high]) == [4, 0]


def test_strobe_offsets_saturate_and_pad():
    step2 = (-24, -16, -8, 0, 8, 16, 24)
    assert strobe_offsets(110, step2, 2) == [86, 94, 102, 110, 118, 126, 127]
    assert strobe_offsets(-110, step2, 2)[0] == -128
    assert strobe_offsets(5, (-12, 0, 12), 1) == [-7, 5, 17, 0, 0, 0, 0]
    assert strobe_offsets(5, (3,), 0) == [8, 0, 0, 0, 0, 0, 0]
