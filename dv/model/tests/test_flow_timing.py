"""Exact cycles of status-only beats and read requests in the job-flow model."""

import pytest

from vy_model.jobflow import (NEVER, FlowModel, Job, Packet, Request, busy_spans, place_output,
                              queue_departures, status_load)
from vy_model.profiles import load
from vy_model.regmap import REG

EPOCH = 5
ABORTED = 2
IDLE = busy_spans([])


def present_in_order(ends, accept_after=0, pending=()):
    """Presentation cycles of status-only beats of jobs ending at ends, in order, with
    each beat accepted accept_after cycles after its presentation."""
    shown, spans, before = [], [], None
    for end in ends:
        load_cycle = status_load(end, before, busy_spans(spans), list(pending))
        presented = load_cycle + 1
        shown.append(presented)
        spans.append((presented, presented + accept_after))
        before = load_cycle
    return shown


# Status-only beats

def test_document_example_with_ready_high():
    # ABORT accepted in 100, BVALID in 102 where tags 3 and 9 end
    assert present_in_order([102, 102]) == [107, 108]


def test_document_example_behind_a_decode_packet():
    # A decode packet pending from 104 has its status beat accepted in 240
    assert present_in_order([102, 102], pending=[(104, 240)]) == [242, 243]


def test_document_example_ahead_of_a_waiting_end_decision():
    # A second end decision waits for the buffer, and both beats go out before it
    loads, decided = place_output([102, 102], [(104, 240), (200, 500)], IDLE)
    assert loads == [241, 242]
    assert decided == [104, 243]


@pytest.mark.parametrize("end", [0, 57, 102, 103, 4099])
def test_idle_beat_is_presented_five_cycles_after_the_end(end):
    assert present_in_order([end]) == [end + 5]


def test_beats_of_one_cycle_follow_back_to_back():
    assert present_in_order([300] * 5) == [305, 306, 307, 308, 309]


def test_later_end_is_not_pulled_forward():
    # Jobs ending in 300 and 310: the second waits for its own E + 4
    assert present_in_order([300, 310]) == [305, 315]
    # Ending one cycle apart, the second is one cycle behind the first
    assert present_in_order([300, 301]) == [305, 306]


@pytest.mark.parametrize("held", [1, 2, 25])
def test_beat_behind_a_held_beat_follows_its_handshake(held):
    # The first beat is presented in 305 and accepted in 305 + held, and the second
    # one is loaded in that handshake cycle
    assert present_in_order([300, 300], accept_after=held) == [305, 306 + held]


def test_beat_loaded_before_the_end_decision_goes_first():
    # Loaded in 104, before the end decision in 105, so it is presented in 105
    assert present_in_order([100], pending=[(105, 400)]) == [105]


def test_decode_end_decision_in_the_load_cycle_goes_first():
    # E + 4 is the end decision itself, so the beat waits for the decode packet
    assert present_in_order([101], pending=[(105, 400)]) == [402]
    assert present_in_order([102], pending=[(105, 400)]) == [402]


def test_beat_waits_for_a_presented_decode_beat():
    # A beat still presented in the load cycle holds the register even after the
    # packet stopped being pending, for example the last beat of a reset era
    assert status_load(100, None, busy_spans([(103, 110)]), []) == 110


# Status-only beats behind a decode packet whose status beat is accepted in H = 240.
# Decode packet A ends at 104, and B's end decision is held since 200 unless a test
# says otherwise.

H = 240


def behind(ends, spans=(), natural=200):
    """Presentation cycles of the beats and the end decision of B."""
    loads, decided = place_output(ends, [(104, H), (natural, 900)], busy_spans(spans))
    assert decided[0] == 104
    return [load + 1 for load in loads], decided[1]


def test_held_decision_with_one_beat_queued():
    # Loaded in H + 1, and the decision follows in H + 2
    assert behind([150]) == ([H + 2], H + 2)
    # Queued exactly at H + 1
    assert behind([H - 3]) == ([H + 2], H + 2)


def test_held_decision_with_two_beats_queued():
    assert behind([150, 160]) == ([H + 2, H + 3], H + 3)
    # The first beat is held at the port until 260, so the second is loaded there and
    # the decision waits for it
    assert behind([150, 160], spans=[(H + 2, 260)]) == ([H + 2, 261], 261)


def test_beat_that_joins_the_run():
    # Held first beat as above. The third beat is queued from 261, while the second
    # one is loaded in 260, so it joins and the decision moves to 262.
    spans = [(H + 2, 260)]
    assert behind([150, 160, 257], spans=spans) == ([H + 2, 261, 262], 262)


def test_beat_one_cycle_after_the_run_waits():
    # Queued from 262, one cycle after the run has ended in 261: B goes first, and the
    # beat follows B's status handshake in 900
    spans = [(H + 2, 260)]
    assert behind([150, 160, 258], spans=spans) == ([H + 2, 261, 902], 261)


def test_decision_without_a_beat_takes_the_free_buffer():
    assert behind([]) == ([], H + 1)
    # A beat queued from H + 2 comes too late for the run
    assert behind([H - 2]) == ([902], H + 1)


def test_run_holds_a_decision_at_its_own_y():
    # B would end at H + 2 on its own, inside the run of two beats
    assert behind([150, 160], natural=H + 2) == ([H + 2, H + 3], H + 3)
    # After the run it keeps its own Y
    assert behind([150, 160], natural=H + 4) == ([H + 2, H + 3], H + 4)


def test_own_end_decision_without_a_run_goes_first():
    # No decode packet before it: a beat queued from Y itself waits for the packet
    loads, decided = place_output([101], [(105, 400)], IDLE)
    assert (loads, decided) == ([401], [105])
    # Queued one cycle earlier, the beat goes first
    loads, decided = place_output([100], [(105, 400)], IDLE)
    assert (loads, decided) == ([104], [105])
    # The run behind A is over: the beat queued from B's own Y waits for B
    assert behind([296], natural=300) == ([902], 300)
    assert behind([295], natural=300) == ([300], 300)


def test_ready_high_changes_no_end_decision():
    # All 32 tags end together behind A and go out one a cycle, which is over long
    # before the next decode can end (112 cycles after H at the earliest)
    presented, decided = behind([150] * 32, natural=H + 112)
    assert presented == list(range(H + 2, H + 34))
    assert decided == H + 112
    assert behind([150] * 32, natural=H + 30) == (presented, H + 33)


def test_run_ends_after_32_loads():
    # More beats than the run takes, all queued: the decision follows the 32nd load,
    # and the rest wait for B's status handshake in 900
    presented, decided = behind([150] * 40, natural=H + 1)
    assert presented == list(range(H + 2, H + 34)) + list(range(902, 910))
    assert decided == H + 33
    # Beats that join one a cycle while the run goes on count against it as well
    presented, decided = behind([H - 3 + k for k in range(40)], natural=H + 1)
    assert presented[:32] == list(range(H + 2, H + 34))
    assert decided == H + 33


def limited_runs(ends, natural=H + 1):
    limited = []
    place_output(ends, [(104, H), (natural, 900)], IDLE, limited)
    return limited


def test_run_ended_by_the_limit_is_reported():
    assert limited_runs([150] * 40) == [H]
    assert limited_runs([150] * 33) == [H]
    # The 32nd load falls in H + 32, so a beat must be queued in H + 33
    assert limited_runs([150] * 32 + [H + 29]) == [H]
    assert limited_runs([150] * 32 + [H + 30]) == []


def test_run_that_empties_its_queue_is_not_reported():
    assert limited_runs([150] * 32) == []
    assert limited_runs([150] * 31) == []
    assert limited_runs([]) == []


def test_run_without_a_held_decision_is_not_reported():
    # B ends on its own only after the 32nd load, so the limit does not hold it
    assert limited_runs([150] * 40, natural=H + 33) == [H]
    assert limited_runs([150] * 40, natural=H + 34) == []


# Read requests

def queue(entries, presented=(), era_end=NEVER):
    """Runs the queue on (Q, tag, job end) and returns (dropped, presented) per tag.
    presented lists (first cycle, handshake) of the requests on the port."""
    rows = [dict(queued=q, tag=tag, ended=ended) for q, tag, ended in entries]
    queue_departures(rows, busy_spans(presented), era_end)
    return {row["tag"]: ("dropped", row["left"]) if row["dropped"] else row["presented"] for row in rows}


def test_document_request_example_with_ready_high():
    # Tags 6, 8 and 10 fail in 410, and tag 8's job ends in 412
    got = queue([(410, 6, NEVER), (410, 8, 412), (410, 10, NEVER)])
    assert got == {6: 413, 8: ("dropped", 413), 10: 415}


def test_document_request_example_with_ready_low():
    # Ready low from 410 until 430: tag 6 presented in 413 and accepted in 430
    got = queue([(410, 6, NEVER), (410, 8, 412), (410, 10, NEVER)], presented=[(413, 430)])
    assert got == {6: 413, 8: ("dropped", 413), 10: 431}


@pytest.mark.parametrize("q", [0, 1, 410, 411, 99999])
def test_lone_request_is_presented_three_cycles_after_q(q):
    assert queue([(q, 4, NEVER)]) == {4: q + 3}


def test_same_cycle_requests_go_lowest_tag_first():
    got = queue([(500, 20, NEVER), (500, 3, NEVER), (500, 11, NEVER)])
    assert got == {3: 503, 11: 504, 20: 505}


def test_older_request_goes_before_a_lower_tag():
    got = queue([(500, 20, NEVER), (501, 3, NEVER)])
    assert got == {20: 503, 3: 504}


def test_full_queue_presents_the_last_at_q_plus_34():
    got = queue([(700, tag, NEVER) for tag in range(32)])
    assert got[0] == 703 and got[31] == 734


def test_request_waits_for_the_port():
    # The port still holds an older request until 620
    assert queue([(600, 1, NEVER)], presented=[(590, 620)]) == {1: 621}
    # Accepted in the cycle the request reaches the head
    assert queue([(600, 1, NEVER)], presented=[(590, 602)]) == {1: 603}
    assert queue([(600, 1, NEVER)], presented=[(590, 603)]) == {1: 604}


def test_job_ending_at_the_head_cycle_still_sends():
    # The job ends in 602, the cycle at the head, so the request is presented in 603
    assert queue([(600, 1, 602)]) == {1: 603}
    # Ended in 601, before the head cycle: dropped there
    assert queue([(600, 1, 601)]) == {1: ("dropped", 602)}


def test_waiting_request_dropped_the_cycle_after_its_job_ends():
    # Port held until 700, the job at the head ends in 650
    assert queue([(600, 1, 650)], presented=[(590, 700)]) == {1: ("dropped", 651)}


def test_cancelled_request_ahead_leaves_in_one_cycle():
    # Tag 2 ended while queued behind tag 1, and tag 5 follows it
    got = queue([(800, 1, NEVER), (800, 2, 801), (800, 5, NEVER)])
    assert got == {1: 803, 2: ("dropped", 803), 5: 805}
    # Two cancelled requests ahead
    got = queue([(800, 1, 801), (800, 2, 801), (800, 5, NEVER)])
    assert got == {1: ("dropped", 802), 2: ("dropped", 803), 5: 805}


def test_reset_empties_the_queue():
    got = queue([(800, 1, NEVER), (800, 2, NEVER)], era_end=804)
    assert got == {1: 803, 2: None}


# The checks on a trace

@pytest.fixture
def model():
    config = dict(name="unit", epoch=EPOCH, iter_max=[10, 10, 10], read_timeout=0, wait_limit=0,
                  slots={"0": "default"}, offsets={"1": [0, 0, 0], "2": [0] * 7}, jobs=[])
    flow = FlowModel(config, {}, {"0": load("default")}, REG)
    flow.resets, flow.pending, flow.packets, flow.requests, flow.closed = [], [], [], [], {}
    flow.jobs = []
    return flow


def aborted(model, tag, end, presented, accepted=None):
    job = Job(len(model.jobs), tag, 0, 1, 100, EPOCH, 0, end_window=(end, end))
    job.allowed = [(ABORTED, 1, None)]
    packet = Packet(presented, presented if accepted is None else accepted, [],
                    dict(tag=tag, outcome=ABORTED), 0, job)
    job.packet = packet
    model.packets.append(packet)
    model.jobs.append(job)
    return job


def decoded(model, tag, natural, presented, accepted):
    """A decode packet whose end decision falls at natural on a free buffer."""
    job = Job(len(model.jobs), tag, 0, 0, 50, EPOCH, 0)
    job.packet = Packet(presented, accepted, [0] * 128, dict(tag=tag, outcome=0), 0, job)
    model.packets.append(job.packet)
    model.jobs.append(job)
    model.decode_packets.append(dict(era=0, natural=natural, handshake=accepted, key=(job.plan, 0)))
    return job


def judge_output(model):
    """Places the output as the replay does, then runs the checks on the placement."""
    decided = model.place_output()
    model.pending = [(decided[(job.plan, 0)], job.packet.presented, job) for job in model.jobs
                     if (job.plan, 0) in decided]
    model.errors, model.checked_beats, model.checked_decisions = [], 0, 0
    model.check_status_timing()
    model.check_decisions()
    model.check_status_bound()
    return decided


@pytest.mark.parametrize("reached", [0, 1, 2])
def test_case_fails_short_of_its_limited_runs(model, reached):
    model.cfg["expect_limited_runs"] = 2
    model.limited_runs = [H] * reached
    model.errors = []
    model.check_limited_runs()
    assert bool(model.errors) == (reached < 2)


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_status_timing_check_is_exact(model, shift):
    aborted(model, 9, 102, 108 + shift)
    aborted(model, 3, 102, 107)
    judge_output(model)
    assert model.checked_beats == 2
    assert bool(model.errors) == (shift != 0)


def test_status_timing_check_sees_a_pending_decode(model):
    decoded(model, 12, 104, 106, 240)
    aborted(model, 3, 102, 242)
    aborted(model, 9, 102, 243)
    judge_output(model)
    assert model.errors == [] and model.checked_beats == 2
    model.packets[-1].presented = 242
    judge_output(model)
    assert len(model.errors) == 1


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_held_decision_check_is_exact(model, shift):
    # Beat of tag 3 held at the port from 242 to 250, so the beat of tag 9 is loaded
    # in 250 and the decision of tag 13 follows in 251. Its first payload beat is
    # loaded in 252, once the beat of tag 9 has been accepted.
    decoded(model, 12, 104, 106, H)
    aborted(model, 3, 102, 242, 250)
    aborted(model, 9, 102, 251, 251)
    decoded(model, 13, 200, 253 + shift, 400)
    decided = judge_output(model)
    assert decided[(3, 0)] == 251
    assert model.checked_decisions == 2 and model.checked_beats == 2
    assert bool(model.errors) == (shift != 0)


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_status_bound_check(model, shift):
    # The beat of tag 3 is queued from 106, behind A, whose status beat is accepted in
    # 240. B's is accepted in 300, so a handshake of the beat in 301 comes behind two.
    a = decoded(model, 12, 104, 106, H)
    b = decoded(model, 13, 200, 243, 300)
    aborted(model, 3, 102, 299, 300 + shift)
    model.pending = [(104, 106, a), (H + 1, 243, b)]
    model.check_status_bound()
    assert model.checked_bounds == 1
    assert bool(model.errors) == (shift > 0)
    assert all("behind 2 decode packets" in e for e in model.errors)


def waiting(model, tag, decided, ended=NEVER, presented=None, accepted=None):
    job = Job(len(model.jobs), tag, 0, 1, 100, EPOCH, 0, end_window=(ended, ended))
    job.queued[1] = (decided, decided)
    if presented is not None:
        req = Request(accepted or presented, tag, 1, EPOCH, 0, presented, job)
        job.requests[1] = req
        model.requests.append(req)
    model.jobs.append(job)
    return job


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_request_timing_check_is_exact(model, shift):
    model.jobs = []
    waiting(model, 6, 410, presented=413, accepted=430)
    waiting(model, 8, 410, ended=412)
    waiting(model, 10, 410, presented=431 + shift)
    model.check_request_timing()
    assert (model.checked_requests, model.checked_drops) == (2, 1)
    assert bool(model.errors) == (shift != 0)


def test_request_of_a_cancelled_entry_must_not_be_sent(model):
    model.jobs = []
    waiting(model, 6, 410, presented=413)
    waiting(model, 8, 410, ended=412, presented=415)
    model.check_request_timing()
    assert any("drops it" in e for e in model.errors)


def test_request_queued_after_the_closing_response(model):
    # The tag's previous request is answered in 900, after the failed decode in 850
    model.jobs = []
    old = waiting(model, 4, 300, presented=303)
    model.closed[id(old.requests[1])] = dict(cycle=900)
    newer = Job(1, 4, 0, 2, 100, EPOCH, 0)
    newer.queued[1] = (850, 850)
    req = Request(903, 4, 1, EPOCH, 0, 903, newer)
    newer.requests[1] = req
    model.requests.append(req)
    model.jobs.append(newer)
    model.check_request_timing()
    assert model.errors == [] and model.checked_requests == 2
    req.presented = req.cycle = 853
    model.check_request_timing()
    assert any("rule gives 903" in e for e in model.errors)


def test_request_queued_after_a_cancelled_request_of_its_tag(model):
    # Tag 4's first job ends while its request waits behind a held port, and the tag's
    # next job fails its decode in 640 while the cancelled request still waits. The
    # cancelled one is dropped at the head in 651 (its job ended in 650), which sets Q.
    model.jobs = []
    waiting(model, 1, 590, presented=593, accepted=700)
    waiting(model, 4, 600, ended=650)
    newer = waiting(model, 4, 640, presented=701)
    model.check_request_timing()
    assert model.errors == []
    assert (model.checked_requests, model.checked_drops) == (2, 1)
    newer.requests[1].presented = newer.requests[1].cycle = 654
    model.check_request_timing()
    assert any("rule gives 701" in e for e in model.errors)
