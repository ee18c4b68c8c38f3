"""Abort marks on a job whose read loads, against the job's timer expiry, error
responses and input errors."""

import pytest

from check_flow import check_event_aims
from vy_model import schedule
from vy_model.jobflow import (ABORTED, INPUT_ERROR, NEVER, OUTCOME_NAMES, READ_ERROR, TIMEOUT,
                              FlowModel)
from vy_model.profiles import load
from vy_model.regmap import REG

EPOCH = 5
E0 = 1000
PROFILE = load("default")
TIMING = schedule.profile_timing(PROFILE)
FAILED = dict(success=False, iterations=1, corrected=0)
OFFSETS = {"1": [-12, 0, 12], "2": [-24, -16, -8, 0, 8, 16, 24]}

# A status-only beat is presented five cycles after its job ends with ready held high
PRESENTED = 5


def judge(jobs, lines, read_timeout=0, wait_limit=0):
    config = dict(name="unit", epoch=EPOCH, iter_max=[1, 1, 1], read_timeout=read_timeout,
                  wait_limit=wait_limit, slots={"0": "default"}, offsets=OFFSETS, jobs=jobs)
    model = FlowModel(config, {}, {"0": PROFILE}, REG)
    model.load_trace(["START 10", "X 10 1", "IR 10 1", "OR 10 1", *lines])
    model.run()
    return model


def header(tag, step=0, strobe=0, last_step=0):
    return tag | step << 5 | strobe << 7 | last_step << 12 | EPOCH << 14


def page(plan, first, hdr, beats=72):
    return [f"P {first - 9} {plan} 0 0 0 {EPOCH}", f"IB {first} {hdr:05x}",
            f"IE {first + beats - 1} {hdr:05x} {beats}"]


def abort_write(accepted, tag=3):
    data = REG["ABORT_ALL"] if tag is None else tag
    return [f"AW {accepted} {REG['REG_ABORT']:04x}", f"WD {accepted} {data:08x}", f"B {accepted + 2} 0"]


def status(end, tag, outcome, step):
    presented = end + PRESENTED
    return [f"OV {presented}", f"OS {presented} {tag | outcome << 8 | step << 12:032x}"]


def timeouts_read(cycle, count):
    return [f"AR {cycle} {REG['REG_CNT_TIMEOUT']:04x}", f"RD {cycle + 2} {count:08x} 0"]


def outcome_at(model, plan=0):
    job = model.jobs[plan]
    return job.allowed[0][0], job.end_window


# A step-1 read of tag 3 loads its pages back to back from 3000, and its READ_TIMEOUT
# expires in X = 3180, inside the third page (3145 to 3216 as the block takes it)
STEP1_EXPIRY = 3180


def step1_run(delta, outcome, end, timeouts=None):
    """Tag 3 fails one step-0 iteration and requests step 1. The abort mark is set
    delta cycles after the read timer's expiry, the status beat follows from the job's
    end in the given cycle, and CNT_TIMEOUT is read after it."""
    y = E0 + TIMING.latency(1) - 2
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(OFFSETS["1"]))
    lines = page(0, E0 - 71, header(3, last_step=1)) + [f"Q {y + 3} 3 1 {EPOCH} {offsets:014x}"]
    for strobe in range(3):
        lines += page(0, 3000 + 72 * strobe, header(3, 1, strobe, 1))
    mark = STEP1_EXPIRY + delta
    lines += abort_write(mark - 2) + [f"A 3230 3 0 {EPOCH}"]
    timeouts = int(outcome == TIMEOUT) if timeouts is None else timeouts
    lines += status(end, 3, outcome, 1) + timeouts_read(3400, timeouts) + ["END 3600"]
    # Nothing freezes the timer: Y + READ_TIMEOUT + 1
    jobs = [dict(tag=3, slot=0, last_step=1, decodes={"0": FAILED})]
    return judge(jobs, lines, read_timeout=STEP1_EXPIRY - y - 1)


@pytest.mark.parametrize("delta,outcome", [(-1, ABORTED), (0, ABORTED), (1, TIMEOUT)])
def test_mark_against_the_expiry_of_a_loading_read(delta, outcome):
    # From the mark the job waits for its discard in the next cycle, and a timer that
    # expires in the mark cycle or later finds it marked. A mark after the expiry is
    # too late. A job marked before its expiry takes no turn.
    end = STEP1_EXPIRY + delta + 1 if outcome == ABORTED else STEP1_EXPIRY
    model = step1_run(delta, outcome, end)
    assert model.errors == []
    assert outcome_at(model) == (outcome, (end, end))
    assert model.slots[(0, 1)] == (NEVER if delta < 0 else STEP1_EXPIRY)

    # The other outcome at its own end cycle fails, and so does a timeout counted
    # beside the right outcome
    other = TIMEOUT if outcome == ABORTED else ABORTED
    other_end = STEP1_EXPIRY if other == TIMEOUT else STEP1_EXPIRY + delta + 1
    errors = step1_run(delta, other, other_end).errors
    assert any(f"allowed: {OUTCOME_NAMES[outcome]} at step 1" in e for e in errors)
    errors = step1_run(delta, outcome, end, timeouts=1 - int(outcome == TIMEOUT)).errors
    assert any(e.startswith("CNT_TIMEOUT reads") for e in errors)


def step0_run(beats, delta, outcome, end, limit=40):
    """A step-0 page of tag 3 created in E0 - 70, whose WAIT_LIMIT expires in
    E0 - 69 + limit while it loads, and an abort mark delta cycles after that."""
    mark = E0 - 69 + limit + delta
    lines = page(0, E0 - 71, header(3), beats) + abort_write(mark - 2)
    lines += status(end, 3, outcome, 0) + timeouts_read(E0 + 100, int(outcome == TIMEOUT))
    lines.append(f"END {E0 + 300}")
    return judge([dict(tag=3, slot=0, last_step=0, decodes={"0": FAILED})], lines, wait_limit=limit)


@pytest.mark.parametrize("beats", [72, 71])
@pytest.mark.parametrize("delta,outcome", [(-1, ABORTED), (0, ABORTED), (1, TIMEOUT)])
def test_mark_against_the_wait_limit_of_a_loading_page(beats, delta, outcome):
    # The same race on a step-0 page, whole or one beat short, so that the job would
    # end INPUT_ERROR at its TLAST
    expiry = E0 - 29
    end = expiry + delta + 1 if outcome == ABORTED else expiry
    model = step0_run(beats, delta, outcome, end)
    assert model.errors == []
    assert outcome_at(model) == (outcome, (end, end))
    other, other_end = (TIMEOUT, expiry) if outcome == ABORTED else (ABORTED, expiry + delta + 1)
    errors = step0_run(beats, delta, other, other_end).errors
    assert any(f"allowed: {OUTCOME_NAMES[outcome]} at step 0" in e for e in errors)


def test_expiry_while_the_discard_waits_its_turn():
    # Tag 2's read completes in E0 + 1 and converts, and tag 1's page is created in
    # C + 145. WAIT_LIMIT is written to 5 in between, so tag 1 reaches it in C + 151.
    # An abort of every job marks both in C + 150. The input discards the complete
    # read first, in C + 151, and the loading one in C + 152, so tag 1 is marked when
    # it reaches its limit, takes no turn and ends ABORTED.
    created = E0 + 146
    mark = created + 5
    wait = REG["REG_WAIT_LIMIT"]
    lines = page(0, E0 - 71, header(2)) + [f"AW {E0 + 100} {wait:04x}", f"WD {E0 + 100} 00000005",
                                           f"B {E0 + 102} 0"]
    lines += page(1, created - 1, header(1)) + abort_write(mark - 2, tag=None)
    lines += status(mark + 1, 2, ABORTED, 0) + status(mark + 2, 1, ABORTED, 0)
    lines += timeouts_read(E0 + 400, 0) + [f"END {E0 + 600}"]
    jobs = [dict(tag=2, slot=0, last_step=0, decodes={"0": FAILED}),
            dict(tag=1, slot=0, last_step=0, decodes={"0": FAILED})]
    model = judge(jobs, lines)
    assert model.errors == []
    assert model.slots[(1, 0)] == NEVER
    assert outcome_at(model, 0) == (ABORTED, (mark + 1, mark + 1))
    assert outcome_at(model, 1) == (ABORTED, (mark + 2, mark + 2))


def discard_turn_run(timer, response, outcome=ABORTED, end=None):
    """Tag 1 fails step 0 and its step-1 page is taken from C + 145 of tag 2's step-0
    read, which completes in C = 2072 and converts. An abort of every job marks both in
    C + 150. Tag 2's complete read is discarded in C + 151 and tag 1's loading read in
    C + 152. With timer, WAIT_LIMIT ends tag 1's wait in C + 151. Tag 1 gets a response
    with the given error bit in response."""
    y = E0 + TIMING.latency(1) - 2
    mark = 2072 + 150
    end = mark + 2 if end is None else end
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(OFFSETS["1"]))
    lines = page(0, E0 - 71, header(1, last_step=1)) + [f"Q {y + 3} 1 1 {EPOCH} {offsets:014x}"]
    lines += page(1, 2000, header(2)) + page(0, 2072 + 144, header(1, 1, 0, 1))
    lines += abort_write(mark - 2, tag=None) + [f"A {response[0]} 1 {response[1]} {EPOCH}"]
    lines += status(mark + 1, 2, ABORTED, 0) + status(end, 1, outcome, 1)
    lines += timeouts_read(2500, 0) + ["END 2700"]
    jobs = [dict(tag=1, slot=0, last_step=1, decodes={"0": FAILED}),
            dict(tag=2, slot=0, last_step=0, decodes={"0": FAILED})]
    limit = mark + 1 - (y + 1) if timer else 0
    return judge(jobs, lines, wait_limit=limit), mark


def test_read_timer_expiry_while_the_discard_waits_its_turn():
    # WAIT_LIMIT ends tag 1's wait in C + 151, so tag 1 is marked when it reaches its
    # limit and takes no turn
    model, mark = discard_turn_run(True, (2400, 0))
    assert model.errors == []
    assert model.slots[(0, 1)] == NEVER
    assert outcome_at(model, 1) == (ABORTED, (mark + 1, mark + 1))
    assert outcome_at(model, 0) == (ABORTED, (mark + 2, mark + 2))


def test_error_response_while_the_discard_waits_its_turn():
    # An error response of tag 1 in C + 151, between its mark and its discard
    model, mark = discard_turn_run(False, (2072 + 151, 1))
    assert model.errors == []
    assert outcome_at(model, 0) == (ABORTED, (mark + 2, mark + 2))
    model, _ = discard_turn_run(False, (2072 + 151, 1), READ_ERROR, mark + 1)
    assert any("allowed: ABORTED at step 1" in e for e in model.errors)


# Error responses and input errors of a step-1 read of tag 3, whose pages the port
# accepts back to back from 3000, so that the block takes page k from 3001 + 72k

def step1_meet(pages, mark, responses, outcome, end, rsp_late=0, extra=(), step1=None):
    """Tag 3 fails one step-0 iteration and requests step 1. pages holds (first,
    strobe, beats, change) of the step-1 pages, with the port cycle of the first
    changed beat or None, responses the cycles of error responses. The abort mark is
    set in mark, and the status beat follows from the job's end. extra holds further
    trace lines, and step1 the result of a step-1 decode that the job reaches."""
    y = E0 + TIMING.latency(1) - 2
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(OFFSETS["1"]))
    lines = page(0, E0 - 71, header(3, last_step=1)) + [f"Q {y + 3} 3 1 {EPOCH} {offsets:014x}"]
    for first, strobe, beats, change in pages:
        hdr = header(3, 1, strobe, 1)
        lines += page(0, first, hdr, beats)
        if change is not None:
            lines.insert(-1, f"IH {change} {hdr ^ 1 << 10:05x} {change - first}")
    lines += [*extra, *abort_write(mark - 2)]
    lines += [f"A {cycle} 3 1 {EPOCH}" for cycle in responses]
    lines += status(end, 3, outcome, 1)
    lines += [f"AR 3400 {REG['REG_CNT_RSP_LATE']:04x}", f"RD 3402 {rsp_late:08x} 0", "END 3600"]
    decodes = {"0": FAILED} if step1 is None else {"0": FAILED, "1": step1}
    jobs = [dict(tag=3, slot=0, last_step=1, decodes=decodes)]
    return judge(jobs, lines)


def judged_both_ways(run, outcome, end, other, other_end):
    """The model allows the outcome at its end, and fails the other one at its own end."""
    model = run(outcome, end)
    assert model.errors == []
    assert outcome_at(model) == (outcome, (end, end))
    errors = run(other, other_end).errors
    assert any(f"allowed: {OUTCOME_NAMES[outcome]} at step 1" in e for e in errors)
    return model


WHOLE = [(3000, 0, 72, None), (3072, 1, 72, None), (3144, 2, 72, None)]


@pytest.mark.parametrize("delta", [-1, 0, 1, 2])
def test_error_response_from_the_mark_of_a_loading_read(delta):
    # The mark falls in 3100, while strobe 1 loads, and the read is discarded in 3101.
    # An error response in the mark cycle or the discard cycle leaves the job ABORTED
    # at the discard and is counted nowhere. One a cycle before the mark ends the job
    # READ_ERROR there.
    mark, cycle = 3100, 3100 + delta
    if delta < 0:
        outcome, end, other, other_end = READ_ERROR, cycle, ABORTED, mark + 1
    else:
        outcome, end, other, other_end = ABORTED, mark + 1, READ_ERROR, min(cycle, mark + 1)
    model = judged_both_ways(lambda o, e: step1_meet(WHOLE, mark, [cycle], o, e),
                             outcome, end, other, other_end)
    assert model.counters["rsp_late"].events == []


def test_error_response_after_the_abort_of_a_complete_read():
    # The read completes in 3216 and converts when the mark falls in 3300, so the job
    # ends ABORTED at the discard in 3301. Its request stays outstanding, and an error
    # response in 3350 is one after a complete read.
    model = step1_meet(WHOLE, 3300, [3350], ABORTED, 3301, rsp_late=1, step1=FAILED)
    assert model.errors == []
    assert outcome_at(model) == (ABORTED, (3301, 3301))
    assert model.counters["rsp_late"].events == [(3350, 3350)]
    errors = step1_meet(WHOLE, 3300, [3350], ABORTED, 3301, step1=FAILED).errors
    assert any(e.startswith("CNT_RSP_LATE reads") for e in errors)


# Input errors that the block takes in 3113: TLAST of a 41-beat strobe 1, the changed
# beat 41 of strobe 1, and the first beat of strobe 2 in the place of strobe 1 after a
# 41-beat gap
SHOWN = 3113
BROKEN = {
    "short": [(3000, 0, 72, None), (3072, 1, 41, None)],
    "header": [(3000, 0, 72, None), (3072, 1, 72, 3112)],
    "strobe": [(3000, 0, 72, None), (3112, 2, 72, None)],
}


@pytest.mark.parametrize("kind", sorted(BROKEN))
@pytest.mark.parametrize("delta", [-1, 0, 1])
def test_input_error_in_the_mark_cycle_of_a_loading_read(kind, delta):
    # A mark a cycle before the error ends the job ABORTED at the discard in the error
    # cycle, and a mark in the error cycle ends it ABORTED there, as the error drops the
    # read. A mark one cycle after it finds the job ended INPUT_ERROR.
    mark = SHOWN + delta
    if delta <= 0:
        outcome, end, other, other_end = ABORTED, SHOWN, INPUT_ERROR, SHOWN
    else:
        outcome, end, other, other_end = INPUT_ERROR, SHOWN, ABORTED, mark + 1
    model = judged_both_ways(lambda o, e: step1_meet(BROKEN[kind], mark, [], o, e),
                             outcome, end, other, other_end)

    # Strobe 0 loads whole, and strobe 1 up to the beat that shows the error, or up to
    # the discard
    pages = model.jobs[0].pages[1]
    assert model.loads[(0, id(pages[0]))] == (3001, 3072)
    if kind == "strobe":
        assert (0, id(pages[1])) not in model.loads
    else:
        assert model.loads[(0, id(pages[1]))] == (3074, min(SHOWN, end))


@pytest.mark.parametrize("delta", [-1, 0, 1])
def test_strobe_out_of_order_on_the_first_page_in_the_mark_cycle(delta):
    # Strobe 1 in the place of strobe 0 loads nothing, so the job still waits for its
    # read when the block takes that beat in 3001. A mark in that cycle ends the job
    # ABORTED at once, as an abort goes ahead of an input error in one cycle.
    mark = 3001 + delta
    pages = [(3000, 1, 72, None)]
    if delta <= 0:
        outcome, end, other, other_end = ABORTED, mark, INPUT_ERROR, 3001
    else:
        outcome, end, other, other_end = INPUT_ERROR, 3001, ABORTED, mark
    model = judged_both_ways(lambda o, e: step1_meet(pages, mark, [], o, e),
                             outcome, end, other, other_end)
    # The page belongs to the read when its first beat comes no later than the mark
    assert model.counters["page_drop"].events == ([(3001, 3001)] if delta < 0 else [])


@pytest.mark.parametrize("delta", [-1, 0, 1])
def test_event_aim_fails_a_mark_off_its_cycle(delta):
    # The aim of race_abort_input_error, met only by the mark in the error cycle
    mark = SHOWN + delta
    outcome, end = (INPUT_ERROR, SHOWN) if delta > 0 else (ABORTED, SHOWN)
    model = step1_meet(BROKEN["header"], mark, [], outcome, end)
    assert model.errors == []
    aim = dict(job=0, step=1, event="mark", base="input_error", delta=0, loading=True, end=0)
    proof = check_event_aims(model, [aim])
    assert (proof != []) == (delta == 0)
    assert (model.errors == []) == (delta == 0)


def test_event_aim_fails_a_read_that_does_not_load_or_ends_elsewhere():
    model = step1_meet(BROKEN["header"], SHOWN, [], ABORTED, SHOWN)
    aim = dict(job=0, step=1, event="mark", base="input_error", delta=0)
    assert check_event_aims(model, [dict(aim, loading=False)]) == []
    assert any("not loading then" in e for e in model.errors)
    model.errors = []
    assert check_event_aims(model, [dict(aim, end=1)]) == []
    assert any("the end +1 cycles from the input_error" in e for e in model.errors)
    model.errors = []
    assert check_event_aims(model, [dict(aim, event="response")]) == []
    assert any("needs a response" in e for e in model.errors)


@pytest.mark.parametrize("delta", [0, 1])
def test_page_of_another_read_in_the_mark_cycle(delta):
    # The read stops after strobe 0, and the first beat of a stray step-2 page of tag 7,
    # accepted in 3100, waits in the input register in 3101. A mark there ends tag 3
    # ABORTED in that cycle, as the input error drops the read, and the cycle stays an
    # input stall. A mark a cycle later finds the job ended INPUT_ERROR.
    mark = 3101 + delta
    stray = header(7, 2, 0, 2)
    extra = [f"IB 3100 {stray:05x}", f"IE 3171 {stray:05x} 72"]
    outcome, end = (ABORTED, mark) if delta == 0 else (INPUT_ERROR, 3101)
    model = step1_meet([(3000, 0, 72, None)], mark, [], outcome, end, extra=extra)
    assert model.errors == []
    assert outcome_at(model) == (outcome, (end, end))
    assert model.intrusions == [3101]
def turn_run(delta, seen):
    """Tag 9 fails step 0 in Y and waits for its step-1 read, and tag 1 is created in Y
    by a step-0 page. WAIT_LIMIT is written to 30 in between, so both reach it in
    X = Y + 31 while tag 1 loads. An abort of tag 1 marks it in X + delta, and a
    CNT_TIMEOUT read accepted in X sees seen expiries."""
    limit = 30
    y = E0 + TIMING.latency(1) - 2
    reached = y + limit + 1
    mark = reached + delta
    ended = mark + 1
    wait = REG["REG_WAIT_LIMIT"]
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(OFFSETS["1"]))
    lines = page(0, E0 - 71, header(9, last_step=1))
    lines += [f"AW {E0 + 100} {wait:04x}", f"WD {E0 + 100} {limit:08x}", f"B {E0 + 102} 0",
              f"Q {y + 3} 9 1 {EPOCH} {offsets:014x}"]
    lines += page(1, y - 1, header(1)) + abort_write(mark - 2, tag=1)
    lines += timeouts_read(reached, seen)
    # Jobs that end in one cycle leave lowest tag first
    lines += status(ended, 1, ABORTED, 0)
    presented = ended + PRESENTED + 1
    lines += [f"OV {presented}", f"OS {presented} {9 | TIMEOUT << 8 | 1 << 12:032x}"]
    lines += [f"A {presented + 50} 9 0 {EPOCH}", f"END {presented + 300}"]
    jobs = [dict(tag=9, slot=0, last_step=1, decodes={"0": FAILED}),
            dict(tag=1, slot=0, last_step=0, decodes={"0": FAILED})]
    return judge(jobs, lines), reached


@pytest.mark.parametrize("delta", [-1, 0])
def test_marked_loading_job_gives_its_turn_away(delta):
    # Marked in X - 1, tag 1 takes no turn in X, and tag 9 expires there although its
    # tag is higher. Marked in X, tag 1 takes the turn of X and tag 9 expires in X + 1.
    # Both end in the cycle of tag 1's discard.
    model, reached = turn_run(delta, seen=int(delta < 0))
    assert model.errors == []
    expiry = reached + 1 + delta
    assert model.slots[(0, 1)] == expiry
    assert outcome_at(model, 0) == (TIMEOUT, (expiry, expiry))
    assert outcome_at(model, 1) == (ABORTED, (expiry, expiry))

    # The port shows the turn only through the counter: the beat of tag 9 follows the
    # one of tag 1 in the same cycle whether tag 9 expires with it or one cycle later
    errors = turn_run(delta, seen=int(delta >= 0))[0].errors
    assert any(e.startswith("CNT_TIMEOUT reads") for e in errors)
