"""Arithmetic of the tracker model against the Tracker specification."""

import pytest

from vy_track_model.arith import (CAUSE_FAIL, CAUSE_LIMIT, CAUSE_NONE, CAUSE_TRACK, Field,
                                  effective_gain, fit_shift, fit_sums, gap_counts, level_step,
                                  offset_move, pick_gap, result_update, run_midpoint,
                                  strobe_offsets, valley, valley_run, valley_update)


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

    new, cause = valley_update(Field(offset=56, conf=3), 72, 4, -64, 64)
    assert (new.offset, cause) == (64, CAUSE_NONE)

    # The same move from a cold field doubles and passes the limit
    new, cause = valley_update(Field(offset=56), 72, 4, -64, 64)
    assert (new.offset, new.conf, cause) == (64, 1, CAUSE_LIMIT)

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


@pytest.mark.parametrize("conf, gain, used", [
    (0, 4, 8), (1, 4, 8), (2, 4, 8), (3, 4, 4),
    (0, 0, 0), (3, 0, 0),
    (0, 1, 2), (2, 3, 6), (3, 3, 3),
    (0, 5, 8), (1, 8, 8), (0, 12, 12), (2, 15, 15), (3, 15, 15),
])
def test_effective_gain_of_each_confidence(conf, gain, used):
    assert effective_gain(gain, conf) == used


def test_cold_gain_over_the_first_reads():
    # With GAIN 4 the first three valleys are taken in full, later ones by half
    field = Field(offset=0)
    offsets = []
    for measured in (-10, -13, -20, -30, -30):
        field, _ = valley_update(field, measured, 4, -64, 64)
        offsets.append(field.offset)
    assert offsets == [-10, -13, -20, -25, -28]
    assert field.conf == 3

    # An erased field starts cold again
    field, _ = valley_update(Field(offset=-28), 0, 4, -64, 64)
    assert field.offset == 0


def test_fit_by_hand():
    counts = (900, 410, 230, 230, 380, 700)
    slope, curve = fit_sums(counts)
    assert slope == -4500 - 1230 - 230 + 230 + 1140 + 3500 == -1090
    assert curve == 4500 - 410 - 920 - 920 - 380 + 3500 == 5370
    # 2 * 48 * 1090 / (15 * 5370) = 1.299
    assert fit_shift(slope, curve, 48) == (209280 + 80550) // 161100 == 1
    assert valley(counts, STEP2) == 1

    counts = (620, 310, 180, 210, 400, 830)
    assert fit_sums(counts) == (1350, 4980)
    assert valley(counts, STEP2) == -2


@pytest.mark.parametrize("counts, run, midpoint, measured", [
    ((900, 410, 230, 230, 380, 700), (2, 3), 0, 1),
    ((900, 410, 230, 231, 380, 700), (2, 2), -4, 1),
    ((0, 0, 0, 0, 0, 0), (0, 5), 0, 0),
])
def test_valley_examples_of_the_specification(counts, run, midpoint, measured):
    assert pick_gap(counts) == 2
    assert valley_run(counts) == run
    assert run_midpoint(counts, STEP2) == midpoint
    assert valley(counts, STEP2) == measured


@pytest.mark.parametrize("counts, slope, curve, measured", [
    # Exactly half a unit from the centre strobe rounds away from it
    ((35, 22, 14, 8, 9, 40), -20, 256, 1),
    ((28, 25, 5, 4, 37, 30), 45, 192, -2),
    ((39, 8, 21, 32, 26, 23), -15, 64, 2),
    ((20, 12, 12, 15, 26, 22), 55, 64, -6),
    ((20, 28, 14, 3, 20, 16), -55, 64, 6),
])
def test_fit_rounds_half_away_from_the_centre(counts, slope, curve, measured):
    assert fit_sums(counts) == (slope, curve)
    twice = 4 * 48 * abs(slope)
    assert twice % (15 * curve) == 0 and (twice // (15 * curve)) % 2 == 1
    assert valley(counts, STEP2) == measured


@pytest.mark.parametrize("counts, strobes, measured", [
    # Vertex far below the strobes: clamped to the lowest
    ((100, 110, 120, 130, 140, 151), STEP2, -24),
    ((3, 3, 3, 8, 9, 9), STEP2, -24),
    # and far above them: clamped to the highest
    ((151, 140, 130, 120, 110, 100), STEP2, 24),
    ((9, 9, 8, 4, 4, 4), STEP2, 24),
    # Uneven strobes clamp to their own ends
    ((100, 110, 120, 130, 140, 151), (-31, -16, -8, 0, 8, 16, 24), -31),
    ((151, 140, 130, 120, 110, 100), (-31, -16, -8, 2, 8, 16, 20), 20),
])
def test_fit_clamps_to_the_strobe_span(counts, strobes, measured):
    assert fit_shift(*fit_sums(counts), strobes[6] - strobes[0]) > 24
    assert valley(counts, strobes) == measured


def test_fit_on_uneven_strobes():
    # span 55: 4 * 55 * 1090 + 15 * 5370 = 320350, over 30 * 5370 = 161100
    assert valley((900, 410, 230, 230, 380, 700), (-31, -16, -8, 0, 8, 16, 24)) == 1
    assert valley((900, 410, 230, 230, 380, 700), (-31, -16, -8, 5, 8, 16, 24)) == 6


@pytest.mark.parametrize("counts, measured", [
    # A gap without a cell
    ((50, 20, 0, 5, 30, 80), -4),
    ((9, 9, 9, 9, 0, 0), 16),
    ((0, 3, 7, 9, 9, 9), -20),
    # No curvature, or a hump
    ((100, 110, 120, 130, 140, 150), -20),
    ((10, 50, 60, 60, 50, 10), -20),
    ((1, 1, 9, 9, 9, 9), -16),
])
def test_fit_falls_back_to_the_run_midpoint(counts, measured):
    slope, curve = fit_sums(counts)
    assert min(counts) == 0 or curve <= 0
    assert valley(counts, STEP2) == run_midpoint(counts, STEP2) == measured


@pytest.mark.parametrize("counts, winner, run, midpoint, measured", [
    # Winner inside its run, at the low end, and at the high end
    ((9, 3, 3, 3, 8, 9), 2, (1, 3), -4, -2),
    ((9, 9, 3, 3, 3, 8), 2, (2, 4), 4, 3),
    ((9, 9, 9, 3, 3, 3), 3, (3, 5), 12, 12),
    ((3, 3, 3, 8, 9, 9), 2, (0, 2), -12, -24),
    ((9, 9, 8, 4, 4, 4), 3, (3, 5), 12, 24),
    ((4, 4, 4, 9, 9, 9), 2, (0, 2), -12, -12),
    ((7, 7, 1, 7, 7, 7), 2, (2, 2), -4, -2),
    # Equal counts that are not adjacent to the winner stay out of the run
    ((2, 5, 2, 9, 2, 9), 2, (2, 2), -4, -24),
    ((1, 1, 9, 9, 9, 9), 1, (0, 1), -16, -16),
    ((9, 9, 9, 9, 0, 0), 4, (4, 5), 16, 16),
])
def test_valley_run_with_the_winner_anywhere(counts, winner, run, midpoint, measured):
    assert pick_gap(counts) == winner
    assert valley_run(counts) == run
    assert run_midpoint(counts, STEP2) == midpoint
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
