from vy_model import profiles, schedule

EVEN = list(range(0, 36, 2))
ODD = list(range(1, 36, 2))
# rows 0, 2, 4 hold the even columns, rows 1, 3, 5 the odd ones, rows 2 and 3 descending
SPLIT_ROWS = [EVEN, ODD, EVEN[::-1], ODD[::-1], EVEN, ODD]


def test_default_profile_has_no_stall():
    t = schedule.profile_timing(profiles.load("default"))
    assert t.stalls == (0, 0, 0, 0)
    assert t.t_iter == 288
    assert t.t_tail == 102 and t.t_head == 2 and t.t_conv == 160 and t.t_in == 1
    assert t.t_fixed == 265


def test_split_profile_stalls():
    assert schedule.stalls(SPLIT_ROWS) == [24, 0, 0, 0, 0, 0]
    assert schedule.t_iter(SPLIT_ROWS) == 6 * 72 + 24
    assert schedule.stalls(SPLIT_ROWS, d=32) == [28, 0, 0, 0, 0, 0]
    assert schedule.t_iter(SPLIT_ROWS, d=32) == 460


def test_split_profile_meets_every_rule():
    # check the result against the three rules directly, slot by slot
    rows = SPLIT_ROWS
    m = len(rows)
    s = schedule.stalls(rows)
    starts = []
    t = 0
    for it in range(3):
        for r in range(m):
            t += s[r]
            starts.append((t, r))
            t += 4 * len(rows[r])
    d = schedule.D
    for later in range(m, len(starts)):
        t_r, r = starts[later]
        for k in range(1, m + 1):
            t_q, q = starts[later - k]
            dq, dr = len(rows[q]), len(rows[r])
            for e_r, c in enumerate(rows[r]):
                if c in rows[q]:
                    e_q = rows[q].index(c)
                    for g in range(4):
                        write = t_q + 8 * (dq - 1) - 4 * e_q + g + d
                        read = t_r + 4 * e_r + g
                        assert read >= write + 1
            if k == 1:
                assert t_r - t_q >= 8 * dq - 4 * dr


def test_stall_is_minimal_for_one_row():
    # a single stall less on row 0 breaks the posterior rule between rows 4 and 0
    rows = SPLIT_ROWS
    req = schedule.requirements(rows)
    assert req[4][0] == 8 * 18 + schedule.D - 4
    assert req[4][0] - 2 * 72 == 24


def test_idle_latency_default():
    t = schedule.profile_timing(profiles.load("default"))
    for iters in range(1, 11):
        assert t.latency(iters) == 265 + 288 * iters
        out = schedule.timeline([dict(e=1000, timing=t, iterations=iters, beats=65)])
        assert out[0].r - out[0].e == 161
        assert out[0].s - out[0].e == 161
        assert out[0].first_beat - out[0].e == 265 + 288 * iters
    assert t.decode_cycles(10) == 2983


def test_timeline_back_to_back():
    t = schedule.profile_timing(profiles.load("default"))
    reads = [dict(e=100 + 300 * n, timing=t, iterations=10, beats=65) for n in range(4)]
    out = schedule.timeline(reads)
    assert [o.page for o in out] == [0, 1, 0, 1]
    for prev, cur in zip(out, out[1:]):
        assert cur.s == prev.y + 1
        assert cur.y - cur.s == t.decode_cycles(10) - 1
    # the third read waits for the page of the first decode
    assert out[2].r == out[0].y + 160
    assert out[3].r == out[1].y + 160


def test_timeline_page_reuse_when_idle():
    t = schedule.profile_timing(profiles.load("default"))
    reads = [dict(e=0, timing=t, iterations=1, beats=65), dict(e=5000, timing=t, iterations=2, beats=65)]
    out = schedule.timeline(reads)
    assert out[1].page == 1
    assert out[1].s == 5161


def test_input_register_against_a_busy_page():
    # Both pages busy: the third read is converted into page 0, freed at Y_free. Its
    # last beat is taken T_in after the port accepts it, so E = Y_free - 1 meets Y_free
    # exactly and E = Y_free is one cycle late.
    t = schedule.profile_timing(profiles.load("default"))
    first = [dict(e=0, timing=t, iterations=1, beats=65), dict(e=100, timing=t, iterations=1, beats=65)]
    y_free = schedule.timeline(first)[0].y
    for e, r in ((y_free - 2, y_free + 160), (y_free - 1, y_free + 160), (y_free, y_free + 161)):
        out = schedule.timeline(first + [dict(e=e, timing=t, iterations=1, beats=65)])
        assert out[2].page == 0 and out[2].r == r
