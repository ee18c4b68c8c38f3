"""Abort marks on a job whose read loads, against the job's timer expiry."""

import pytest

from vy_model import schedule
from vy_model.jobflow import ABORTED, NEVER, OUTCOME_NAMES, TIMEOUT, FlowModel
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


def test_read_timer_expiry_while_the_discard_waits_its_turn():
    # Tag 1 fails step 0 and its step-1 page is taken from C + 145 of tag 2's step-0
    # read, which completes in C = 2072 and converts. WAIT_LIMIT ends tag 1's wait in
    # C + 151, a cycle after an abort of every job marks both. Tag 2's complete read is
    # discarded in C + 151 and tag 1's loading read in C + 152, so tag 1 is marked when
    # it reaches its limit and takes no turn.
    y = E0 + TIMING.latency(1) - 2
    mark = 2072 + 150
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(OFFSETS["1"]))
    lines = page(0, E0 - 71, header(1, last_step=1)) + [f"Q {y + 3} 1 1 {EPOCH} {offsets:014x}"]
    lines += page(1, 2000, header(2)) + page(0, 2072 + 144, header(1, 1, 0, 1))
    lines += abort_write(mark - 2, tag=None) + [f"A 2400 1 0 {EPOCH}"]
    lines += status(mark + 1, 2, ABORTED, 0) + status(mark + 2, 1, ABORTED, 1)
    lines += timeouts_read(2500, 0) + ["END 2700"]
    jobs = [dict(tag=1, slot=0, last_step=1, decodes={"0": FAILED}),
            dict(tag=2, slot=0, last_step=0, decodes={"0": FAILED})]
    model = judge(jobs, lines, wait_limit=mark + 1 - (y + 1))
    assert model.errors == []
    assert model.slots[(0, 1)] == NEVER
    assert outcome_at(model, 1) == (ABORTED, (mark + 1, mark + 1))
    assert outcome_at(model, 0) == (ABORTED, (mark + 2, mark + 2))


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
