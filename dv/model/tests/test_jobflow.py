"""Job-flow model on short hand-written port traces."""

import numpy as np
import pytest

from gen_jobs import expiries
from vy_model import channel, ems, schedule
from vy_model.encoder import Encoder, symbol_bits
from vy_model.jobflow import ABORTED, INPUT_ERROR, NEVER, TIMEOUT, FlowModel, Job, Packet, payload_beats
from vy_model.profiles import load
from vy_model.regmap import REG

EPOCH = 5
E0 = 1000


@pytest.fixture(scope="module")
def one_job():
    profile = load("default")
    rng = np.random.default_rng(7)
    code = Encoder(profile).encode(Encoder(profile).random_payload(rng, 1))[0]
    ch = channel.TlcChannel(14.0)
    table = ch.llr_table(channel.DEFAULT_OFFSETS[0], 4.0)
    _, regions = ch.read(ch.write(rng, symbol_bits(code)), channel.DEFAULT_OFFSETS[0])
    res = ems.decode(profile, ems.table_values(regions, table)[None], 8, 8, 10, workers=1)
    assert res.success[0]
    decode = dict(success=True, iterations=int(res.iterations[0]), corrected=int(res.corrected[0]))
    config = dict(name="unit", epoch=EPOCH, iter_max=[10, 10, 10], read_timeout=0, wait_limit=0,
                  slots={"0": "default"}, offsets={"1": [-12, 0, 12], "2": [-24, -16, -8, 0, 8, 16, 24]},
                  jobs=[dict(tag=3, slot=0, last_step=0, decodes={"0": decode})])
    return config, {"j0s0": res.decisions[0]}, profile


def trace(config, decisions, first_beat, status_outcome=0, extra=(), ready=("IR 10 1",)):
    t = schedule.profile_timing(load("default"))
    res = config["jobs"][0]["decodes"]["0"]
    header = 3 | EPOCH << 14
    lines = ["START 10", "X 10 1", *ready, "OR 10 1", f"P {E0 - 80} 0 3 0 0 {EPOCH}",
             f"IB {E0 - 71} {header:05x}", f"IE {E0} {header:05x} 72", f"OV {first_beat}"]
    beats = payload_beats(decisions["j0s0"][:2048])
    lines += [f"OB {first_beat + n} {b:032x}" for n, b in enumerate(beats)]
    status = 3 | status_outcome << 8 | res["iterations"] << 16 | res["corrected"] << 32
    end = first_beat + len(beats)
    lines.append(f"OS {end} {status:032x}")
    lines += list(extra)
    lines.append(f"AR {end + 100} {REG['REG_CNT_DECODE']:04x}")
    lines.append(f"RD {end + 102} 00000001 0")
    lines.append(f"END {end + 200}")
    return lines, t.latency(res["iterations"])


def judge(one_job, shift=0, config=None, **kwargs):
    base, decisions, profile = one_job
    config = config or base
    res = config["jobs"][0]["decodes"]["0"]
    latency = schedule.profile_timing(profile).latency(res["iterations"])
    lines, _ = trace(config, decisions, E0 + latency + shift, **kwargs)
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.run()
    return model


def test_exact_job_passes(one_job):
    model = judge(one_job)
    assert model.errors == []
    assert model.checked_latency == 1


def test_late_packet_is_a_deviation(one_job):
    model = judge(one_job, shift=1)
    assert model.deviations == 1


def test_wrong_outcome_fails(one_job):
    model = judge(one_job, status_outcome=1)
    assert any("allowed: SUCCESS" in e for e in model.errors)


def test_abort_in_decode_allows_aborted(one_job):
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    mid = E0 + t.t_in + t.t_conv + t.t_head + t.t_iter // 2
    write = [f"AW {mid} {REG['REG_ABORT']:04x}", f"WD {mid} 00000003", f"B {mid + 2} 0"]
    model = judge(one_job, extra=write)
    if config["jobs"][0]["decodes"]["0"]["iterations"] > 1:
        assert any("allowed: ABORTED at step 0" in e for e in model.errors)
    else:
        assert model.errors == []


def test_idle_latency_counts_the_input_register(one_job):
    _, _, profile = one_job
    assert schedule.profile_timing(profile).latency(1) == 265 + 288
    assert judge(one_job, shift=-1).deviations == 1


def test_last_beat_held_in_the_input_register(one_job):
    # Input ready low for five cycles after the last beat: the block takes it at E0 + 6
    held = ("IR 10 1", f"IR {E0 + 1} 0", f"IR {E0 + 6} 1")
    model = judge(one_job, shift=5, ready=held)
    assert model.errors == []
    assert model.jobs[0].pages[0][0].taken_last == E0 + 6
    assert judge(one_job, ready=held).deviations == 1


def test_job_created_when_first_beat_is_taken(one_job):
    model = judge(one_job, ready=("IR 10 1", f"IR {E0 - 70} 0", f"IR {E0 - 68} 1"))
    assert model.jobs[0].created == E0 - 68


def test_read_timer_expiry_and_freeze(one_job):
    model = judge(one_job)
    job = model.jobs[0]
    other = Job(1, 4, 0, 1, 2000, EPOCH, 0)
    model.limits["read"][:] = 300
    # Nothing freezes the timer: Y + READ_TIMEOUT + 1
    assert model.read_expiry(101, job) == 401
    # The read of job 0 completes in E0 + 1 and starts its conversion there, and the
    # input stalls from E0 + 2 to E0 + 1 + 143. Job 0's own page freezes nothing of its
    # own timer, but the page freezes the timer of another job from the cycle in which
    # the block takes its first beat, E0 - 70, to the cycle of its last beat.
    assert model.read_expiry(E0 - 10, job) == E0 - 10 + 300 + 143
    assert model.read_expiry(E0 - 10, other) == E0 - 10 + 300 + 143 + 12


def test_disabled_input_freezes_the_read_timer(one_job):
    # CTRL.enable clear from the cycle of the first write's BVALID, 1202, to the cycle
    # before the second one's, 1301
    ctrl = REG["REG_CTRL"]
    writes = [f"AW 1200 {ctrl:04x}", f"WD 1200 {EPOCH << 8:08x}", "B 1202 0",
              f"AW 1300 {ctrl:04x}", f"WD 1299 {EPOCH << 8 | 1:08x}", "B 1302 0"]
    model = judge(one_job, extra=writes)
    assert model.enabled[1201] and not model.enabled[1202]
    assert not model.enabled[1301] and model.enabled[1302]
    model.limits["read"][:] = 300
    assert model.read_expiry(1150, model.jobs[0]) == 1150 + 300 + 100


def test_limit_write_below_the_count_expires_at_once(one_job):
    # A WAIT_LIMIT of 500 rewritten to 100 by a write accepted at 400: the register
    # holds 100 from 402, when the count from 101 is already past it
    model = judge(one_job, extra=[f"AW 400 {REG['REG_WAIT_LIMIT']:04x}", "WD 400 00000064", "B 402 0"])
    model.limits["wait"][:402] = 500
    assert model.wait_expiry(101) == 402
    model.limits["wait"][:] = 0
    assert model.wait_expiry(101) == NEVER


@pytest.mark.parametrize("offset,count", [(-1, 0), (0, 1)])
def test_counter_read_sees_its_acceptance_cycle(one_job, offset, count):
    # The decode starts in E0 + 161, and a read accepted in that cycle counts it
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    start = E0 + t.t_in + t.t_conv
    model = judge(one_job)
    read = dict(addr=REG["REG_CNT_DECODE"], ar=start + offset, r=start + offset + 2, data=count, resp=0)
    model.reads = [read]
    model.errors = []
    model.check_readback()
    assert model.errors == []
    model.reads = [dict(read, data=1 - count)]
    model.check_readback()
    assert any("CNT_DECODE" in e for e in model.errors)


def test_status_live_and_busy(one_job):
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    start = E0 + t.t_in + t.t_conv
    model = judge(one_job)
    live = REG["STATUS_LIVE_MASK"] & (1 << REG["STATUS_LIVE_SHIFT"])
    busy = REG["STATUS_BUSY_MASK"]
    cases = [(E0 - 71, 0), (E0 - 70, live), (start - 2, live), (start - 1, live | busy)]
    for at, data in cases:
        model.errors = []
        model.reads = [dict(addr=REG["REG_STATUS"], ar=at, r=at + 2, data=data, resp=0)]
        model.check_readback()
        assert model.errors == [], (at, data)


def test_discards_take_turns(one_job):
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.end_decisions = {502}
    model.discard_requests = [
        dict(key=(0, 1), mark=500, kind="loading", order=400, era=0),
        dict(key=(1, 0), mark=500, kind="converting", order=300, era=0),
        dict(key=(2, 0), mark=500, kind="queued", order=200, era=0),
        dict(key=(3, 0), mark=500, kind="queued", order=100, era=0),
    ]
    # Converting before loading on the input, oldest page first on the queue, and
    # never a page discard in an end decision
    assert model.order_discards() == {(1, 0): 501, (0, 1): 502, (3, 0): 501, (2, 0): 503}



def test_abort_all_discards_of_the_race_cases(one_job):
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)

    # race_abort_discard: a converting and a loading read, then a complete read waiting
    # for a channel page beside a page waiting for the core, which the queue discards
    # in the same cycle
    model.end_decisions = set()
    model.discard_requests = [dict(key="loading", mark=500, kind="loading", order=450, era=0),
                              dict(key="complete", mark=500, kind="converting", order=300, era=0)]
    assert model.order_discards() == {"complete": 501, "loading": 502}
    model.discard_requests = [dict(key="complete", mark=500, kind="converting", order=450, era=0),
                              dict(key="queued", mark=500, kind="queued", order=300, era=0)]
    assert model.order_discards() == {"complete": 501, "queued": 501}

    # race_abort_core: the decode stops at Y_1 = 500, and a page discard that falls there
    # moves to the next cycle
    model.end_decisions = {500}
    for mark, gone in ((498, 499), (499, 501), (500, 501)):
        model.discard_requests = [dict(key="queued", mark=mark, kind="queued", order=300, era=0)]
        assert model.order_discards() == {"queued": gone}


@pytest.mark.parametrize("offset", [-1, 0, 1, 2])
def test_wait_sweep_expiries(one_job, offset):
    # race_counter_wait: tag 2 reaches WAIT_LIMIT in 1000 and tag 3, created offset
    # cycles after the end decision of tag 2, offset cycles later
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.error_cycles = set()
    model.candidates = [dict(era=0, reached=1000, tag=2, key=2, live_until=2000),
                        dict(era=0, reached=1000 + offset, tag=3, key=3, live_until=2000)]
    want = {2: 1000, 3: 999} if offset < 0 else {2: 1000, 3: 1000 + max(offset, 1)}
    assert model.order_expiries() == want
    assert expiries({2: 1000, 3: 1000 + offset}) == want


def abort_write(cycle):
    return [f"AW {cycle} {REG['REG_ABORT']:04x}", f"WD {cycle} 00000003", f"B {cycle + 2} 0"]


def test_abort_mark_against_decode_start(one_job):
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    start = E0 + t.t_in + t.t_conv
    # A mark set in the cycle before the decode starts ends the job without a decode
    model = judge(one_job, extra=abort_write(start - 3))
    assert any("allowed: ABORTED at step 0" in e for e in model.errors)
    # A mark set in the start cycle finds the job in decode, and the decode stops at
    # Y_1, which finishes a one-iteration success
    model = judge(one_job, extra=abort_write(start - 2))
    if config["jobs"][0]["decodes"]["0"]["iterations"] == 1:
        assert model.errors == []
    else:
        assert any("allowed: ABORTED at step 0" in e for e in model.errors)


def test_abort_mark_at_the_end_decision(one_job):
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    iterations = config["jobs"][0]["decodes"]["0"]["iterations"]
    y = E0 + t.latency(iterations) - 2
    # The success at Y wins over a mark set at Y, and a mark one cycle later is too late
    assert judge(one_job, extra=abort_write(y - 2)).errors == []
    assert judge(one_job, extra=abort_write(y - 1)).errors == []


@pytest.mark.parametrize("limit,passes", [(70, True), (69, False)])
def test_step0_wait_limit_counts_from_creation(one_job, limit, passes):
    # The page's beats are taken from E0 - 70 to E0 + 1, and the wait limit expires at
    # creation + limit + 1. A read that completes in the expiry cycle wins.
    config = dict(one_job[0], wait_limit=limit)
    model = judge(one_job, config=config)
    if passes:
        assert model.errors == []
    else:
        assert any("allowed: TIMEOUT at step 0" in e for e in model.errors)


def test_expiries_lowest_tag_first(one_job):
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.error_cycles = {501}
    model.candidates = [dict(era=0, reached=500, tag=9, key="older", live_until=600),
                        dict(era=0, reached=500, tag=2, key="younger", live_until=600),
                        dict(era=0, reached=500, tag=5, key="done", live_until=501)]
    # Tag 2 takes cycle 500, no timer expires with the error response in 501, and the
    # job of tag 5 has ended before its turn comes
    assert model.order_expiries() == {"younger": 500, "older": 502, "done": NEVER}


def test_presented_request_stays_with_its_aborted_job(one_job):
    # Job 0 on tag 3 fails step 0, its request is presented and held, and an abort ends
    # the job. Job 1 takes the tag before the old request leaves, so that request and
    # the pages that answer it are not job 1's, and the pages are dropped.
    config, decisions, profile = one_job
    plan = [dict(tag=3, slot=0, last_step=1, decodes={}), dict(tag=3, slot=0, last_step=1, decodes={})]
    config = dict(config, jobs=plan)
    step0 = 3 | 1 << 12 | EPOCH << 14
    aborted = 3 | 2 << 8 | 1 << 12
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1",
             f"P {E0 - 80} 0 3 0 1 {EPOCH}", f"IB {E0 - 71} {step0:05x}", f"IE {E0} {step0:05x} 72",
             "QV 1700 3 1", "AW 1800 0024", "WD 1800 00000003", "B 1802 0",
             "OV 1810", f"OS 1810 {aborted:032x}",
             f"P 1900 1 3 0 1 {EPOCH}", f"IB 1910 {step0:05x}", f"IE 1981 {step0:05x} 72",
             f"Q 2500 3 1 {EPOCH} 000000000c00f4"]
    for strobe in range(3):
        header = 3 | 1 << 5 | strobe << 7 | EPOCH << 14
        lines += [f"IB {3000 + 72 * strobe} {header:05x}", f"IE {3071 + 72 * strobe} {header:05x} 72"]
    lines += [f"A 3300 3 0 {EPOCH}", "OV 3600", f"OS 3600 {aborted:032x}", "END 4000"]
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.register_events()
    model.build_jobs()
    assert model.errors == []
    first, second = model.jobs
    assert first.requests[1].cycle == 2500 and first.requests[1].presented == 1700
    assert second.requests == {} and second.pages.get(1) == []
    assert len(model.counters["page_drop"].events) == 3


def test_abort_marks_a_job_created_after_its_acceptance(one_job):
    # An ABORT accepted in cycle a sets its mark in a + 2, so it reaches a job created
    # in a + 1 or a + 2 but not one created in a + 3
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.resets = []
    model.aborts = [dict(mark=102, tag=None)]
    for created, hit in ((101, True), (102, True), (103, False)):
        job = Job(0, 3, 0, 0, created, EPOCH, 0, end=500)
        assert bool(model.marks_for(job, created)) == hit


def epoch_trace(write_at, responses, step1_epochs, presented=1700):
    """Job on tag 3 fails step 0 and has its step-1 request of epoch 5 accepted at
    1700. CTRL.epoch becomes 6 by a write whose later handshake is at write_at, and the
    step-1 pages and responses carry the given epochs."""
    step0 = 3 | 1 << 12 | EPOCH << 14
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1",
             f"P {E0 - 80} 0 3 0 1 {EPOCH}", f"IB {E0 - 71} {step0:05x}", f"IE {E0} {step0:05x} 72",
             f"QV {presented} 3 1", f"Q 1700 3 1 {EPOCH} 000000000c00f4",
             f"AW {write_at} {REG['REG_CTRL']:04x}", f"WD {write_at} {(EPOCH + 1) << 8 | 1:08x}",
             f"B {write_at + 2} 0"]
    for strobe, epoch in enumerate(step1_epochs):
        header = 3 | 1 << 5 | strobe << 7 | 1 << 12 | epoch << 14
        lines += [f"IB {2000 + 72 * strobe} {header:05x}", f"IE {2071 + 72 * strobe} {header:05x} 72"]
    lines += [f"A {cycle} 3 0 {epoch}" for cycle, epoch in responses]
    lines += ["OV 3500", f"OS 3500 {3 | 2 << 8 | 1 << 12:032x}", "END 4000"]
    return lines


def epoch_model(one_job, lines):
    config, decisions, profile = one_job
    config = dict(config, offsets={"1": [-12, 0, 12], "2": [0] * 7},
                  jobs=[dict(tag=3, slot=0, last_step=1, decodes={})])
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.register_events()
    model.build_jobs()
    model.response_events()
    return model


def test_response_closes_on_the_request_epoch(one_job):
    # After CTRL.epoch moves from 5 to 6, a response of epoch 6 is dropped and the one
    # of epoch 5 closes the request
    model = epoch_model(one_job, epoch_trace(1800, [(2500, EPOCH + 1), (2600, EPOCH)], []))
    assert model.errors == []
    assert model.counters["rsp_drop"].events == [(2500, 2500)]
    (req,) = model.requests
    assert model.closed[id(req)]["cycle"] == 2600
    assert model.jobs[0].responses == [(1, model.closed[id(req)])]


def test_pages_follow_ctrl_epoch_after_a_change(one_job):
    # Pages of the request's old epoch are dropped once CTRL.epoch has changed, and
    # pages of the new epoch are taken as the read
    old = epoch_model(one_job, epoch_trace(1800, [(2600, EPOCH)], [EPOCH] * 3))
    assert len(old.stale_pages) == 3 and old.jobs[0].pages.get(1, []) == []
    new = epoch_model(one_job, epoch_trace(1800, [(2600, EPOCH)], [EPOCH + 1] * 3))
    assert new.stale_pages == [] and len(new.jobs[0].pages[1]) == 3


@pytest.mark.parametrize("write_at,fails", [(1697, True), (1698, False)])
def test_request_carries_the_epoch_before_its_presentation(one_job, write_at, fails):
    # A write accepted at 1697 executes at 1698 and is in use from 1699, the cycle
    # before the request is presented, so a request of epoch 5 is wrong. A write
    # accepted at 1698 comes too late for it.
    model = epoch_model(one_job, epoch_trace(write_at, [(2600, EPOCH)], [], presented=1700))
    epoch_errors = [e for e in model.errors if "has epoch" in e]
    assert bool(epoch_errors) == fails


@pytest.mark.parametrize("late,fails", [(0, True), (1, False)])
def test_gamma_write_against_the_decode_start(one_job, late, fails):
    # The decodes of a case assume its own GAMMA, so a different value that the
    # register holds by the decode start is an error, and one a cycle later is not
    config, _, profile = one_job
    t = schedule.profile_timing(profile)
    accepted = E0 + t.t_in + t.t_conv + late - 2
    write = [f"AW {accepted} {REG['REG_GAMMA']:04x}", f"WD {accepted} 00000214", f"B {accepted + 2} 0"]
    model = judge(one_job, config=dict(config, gamma=[8, 8]), extra=write)
    assert any("GAMMA holds 0x00000214" in e for e in model.errors) == fails


@pytest.mark.parametrize("write_at,fails", [(1697, True), (1698, False)])
def test_request_carries_the_offsets_before_its_presentation(one_job, write_at, fails):
    # An OFS_STEP1 write accepted at 1697 is held from 1699, the cycle before the
    # request is presented, so the request must carry it
    lines = epoch_trace(1500, [(2600, EPOCH)], [], presented=1700)
    lines[lines.index("B 1502 0") + 1:1] = [f"AW {write_at} {REG['REG_OFS_STEP1']:04x}",
                                            f"WD {write_at} 00102030", f"B {write_at + 2} 0"]
    model = epoch_model(one_job, lines)
    offset_errors = [e for e in model.errors if "offsets" in e]
    assert bool(offset_errors) == fails


def test_status_only_packets_leave_in_end_order(one_job):
    config, decisions, profile = one_job
    model = FlowModel(config, decisions, {"0": profile}, REG)
    jobs = [Job(0, 9, 0, 1, 100, EPOCH, 0, end_window=(500, 500)),
            Job(1, 2, 0, 1, 100, EPOCH, 0, end_window=(500, 500)),
            Job(2, 4, 0, 1, 100, EPOCH, 0, end_window=(499, 499))]
    for order, (job, presented) in enumerate(zip(jobs, (501, 503, 505))):
        job_packet = Packet(presented, presented, [], {}, 0, job)
        model.packets = getattr(model, "packets", []) + [job_packet]
    # Tag 9 and tag 2 end together, so tag 2 must go first, and tag 4 ended earlier
    model.check_status_order()
    assert len(model.errors) == 2
    model.errors, model.packets = [], [model.packets[2], model.packets[1], model.packets[0]]
    for n, packet in enumerate(model.packets):
        packet.presented = packet.accepted = 501 + 2 * n
    model.check_status_order()
    assert model.errors == []


def status_read(at, data):
    return dict(addr=REG["REG_STATUS"], ar=at, r=at + 2, data=data, resp=0)


@pytest.mark.parametrize("offset,count", [(-1, 1), (0, 0)])
def test_live_job_ends_with_its_status_handshake(one_job, offset, count):
    model = judge(one_job)
    handshake = model.packets[0].accepted
    live = REG["STATUS_LIVE_MASK"] & (count << REG["STATUS_LIVE_SHIFT"])
    model.errors = []
    model.reads = [status_read(handshake + offset, live)]
    model.check_readback()
    assert model.errors == []
    model.reads = [status_read(handshake + offset, live ^ (1 << REG["STATUS_LIVE_SHIFT"]))]
    model.check_readback()
    assert any("STATUS reads" in e for e in model.errors)


def irq_read(at, data):
    return dict(addr=REG["REG_IRQ_STATUS"], ar=at, r=at + 2, data=data, resp=0)


@pytest.mark.parametrize("offset", [-1, 0, 1])
def test_packet_bit_rises_with_the_status_handshake(one_job, offset):
    model = judge(one_job)
    handshake = model.packets[0].accepted
    seen = REG["IRQ_PACKET"] if offset >= 0 else 0
    model.errors = []
    model.reads = [irq_read(handshake + offset, seen)]
    model.check_readback()
    assert model.errors == []
    model.reads = [irq_read(handshake + offset, seen ^ REG["IRQ_PACKET"])]
    model.check_readback()
    assert any("PACKET" in e for e in model.errors)


@pytest.mark.parametrize("late,kept", [(-1, False), (0, False), (1, True), (2, True)])
def test_packet_bit_against_a_clear(one_job, late, kept):
    # The clear is accepted in a and executes in a + 1, the handshake falls in a + late
    model = judge(one_job)
    handshake = model.packets[0].accepted
    accepted = handshake - late
    model.writes = [dict(addr=REG["REG_IRQ_STATUS"], data=REG["IRQ_PACKET"], aw=accepted,
                         w=accepted, b=accepted + 2, resp=0)]
    model.errors = []
    model.reads = [irq_read(accepted + 10, REG["IRQ_PACKET"] if kept else 0)]
    model.check_readback()
    assert model.errors == []
    model.reads = [irq_read(accepted + 10, 0 if kept else REG["IRQ_PACKET"])]
    model.check_readback()
    assert any("PACKET" in e for e in model.errors)


@pytest.mark.parametrize("offset,proto", [(-1, 1), (0, 0)])
def test_tag_free_after_the_status_handshake(one_job, offset, proto):
    # A step-0 page of the same tag accepted in the handshake cycle plus offset is taken
    # one cycle later. Taken in the handshake cycle, it meets a live tag.
    handshake = judge(one_job).packets[0].accepted
    header = 3 | EPOCH << 14
    first = handshake + offset
    page = [f"IB {first} {header:05x}", f"IE {first + 71} {header:05x} 72"]
    model = judge(one_job, extra=page)
    assert model.counters["proto_err"].bounds(0, NEVER) == (proto, proto)
    created = [job.created for job in model.jobs]
    assert created[1:] == ([] if proto else [first + schedule.T_IN])


def one_beat_page(one_job, beats, presented):
    config, decisions, profile = one_job
    config = dict(config, jobs=[dict(tag=3, slot=0, last_step=0, decodes={})])
    header = 3 | EPOCH << 14
    status = 3 | 5 << 8
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1", f"P {E0 - beats} 0 3 0 0 {EPOCH}",
             f"IB {E0 - beats + 1} {header:05x}", f"IE {E0} {header:05x} {beats}",
             f"OV {presented}", f"OS {presented} {status:032x}", f"END {E0 + 100}"]
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.run()
    return model


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_one_beat_page_ends_input_error_at_creation(one_job, shift):
    # Taken and created in E0 + 1, so the status beat is loaded in E0 + 5
    model = one_beat_page(one_job, 1, E0 + 6 + shift)
    assert model.outcomes == {"INPUT_ERROR": 1}
    assert model.jobs[0].end_window == (E0 + 1, E0 + 1)
    assert model.checked_beats == 1
    assert (model.errors == []) == (shift == 0)


def broken_page(one_job, beats, presented, change=None, extra=(), wait_limit=0):
    """A step-0 page of tag 3 whose last beat the port accepts in E0, with its header
    changed from the beat accepted in change on, and a status-only INPUT_ERROR beat."""
    config, decisions, profile = one_job
    config = dict(config, wait_limit=wait_limit, jobs=[dict(tag=3, slot=0, last_step=0, decodes={})])
    header = 3 | EPOCH << 14
    last = header if change is None else header | 1 << 12
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1", f"P {E0 - beats} 0 3 0 0 {EPOCH}",
             f"IB {E0 - beats + 1} {header:05x}"]
    if change is not None:
        lines.append(f"IH {change} {last:05x} {change - (E0 - beats + 1)}")
    lines += [f"IE {E0} {last:05x} {beats}", *extra]
    if presented is not None:
        lines += [f"OV {presented}", f"OS {presented} {3 | 5 << 8:032x}"]
    lines.append(f"END {E0 + 300}")
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.run()
    return model


@pytest.mark.parametrize("beats", [2, 71, 73])
@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_wrong_length_ends_at_its_tlast(one_job, beats, shift):
    # TLAST is taken in E0 + 1, also for a page that runs past beat 72
    model = broken_page(one_job, beats, E0 + 6 + shift)
    assert model.jobs[0].end_window == (E0 + 1, E0 + 1)
    assert model.outcomes == {"INPUT_ERROR": 1}
    assert (model.errors == []) == (shift == 0)


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_header_change_ends_at_the_changed_beat(one_job, shift):
    change = E0 - 31
    model = broken_page(one_job, 72, change + 6 + shift, change=change)
    job = model.jobs[0]
    assert job.end_window == (change + 1, change + 1)
    assert (model.errors == []) == (shift == 0)

    # The page loads from its first beat up to the changed one, and the rest is drained
    assert model.page_loads()[(0, id(job.pages[0][0]))] == (E0 - 70, change + 1)


def test_header_change_on_tlast_of_a_short_page(one_job):
    # Both errors show on the same beat
    model = broken_page(one_job, 40, E0 + 6, change=E0)
    assert model.jobs[0].end_window == (E0 + 1, E0 + 1)
    assert model.errors == []


@pytest.mark.parametrize("accepted,outcome", [(E0 - 10, ABORTED), (E0 - 2, ABORTED),
                                              (E0 - 1, ABORTED), (E0, INPUT_ERROR)])
def test_abort_against_a_broken_page(one_job, accepted, outcome):
    # The mark is set in accepted + 2 and the loading read is discarded a cycle later.
    # A mark before the error cycle E0 + 1 ends the job ABORTED at the discard, one in
    # it ABORTED there, as the error drops the read, and one after it finds the job
    # ended. The page loads up to its TLAST at the latest.
    mark = accepted + 2
    model = broken_page(one_job, 71, None, extra=abort_write(accepted))
    job = model.jobs[0]
    end = min(mark + 1, E0 + 1)
    assert job.allowed[0][0] == outcome
    assert job.end_window == (end, end)
    assert model.loads[(0, id(job.pages[0][0]))] == (E0 - 69, min(end, E0 + 1))


@pytest.mark.parametrize("limit,outcome", [(69, INPUT_ERROR), (68, TIMEOUT)])
def test_wait_limit_against_a_broken_page(one_job, limit, outcome):
    # Created in E0 - 69, the limit is reached in E0 - 68 + limit, and the error in
    # E0 + 1 goes first in the same cycle
    model = broken_page(one_job, 71, None, wait_limit=limit)
    job = model.jobs[0]
    assert job.allowed[0][0] == outcome
    assert job.end_window[0] == min(E0 + 1, E0 - 68 + limit)


def step1_read(one_job, strobes, presented, beats=72):
    """Tag 3 fails one step-0 iteration and requests step 1, whose pages come back to
    back from cycle 3000 with the given strobes, and ends INPUT_ERROR at step 1."""
    config, decisions, profile = one_job
    failed = dict(success=False, iterations=1, corrected=0)
    config = dict(config, jobs=[dict(tag=3, slot=0, last_step=1, decodes={"0": failed})])
    t = schedule.profile_timing(profile)
    request = E0 + t.latency(1) - 2 + 3
    offsets = sum((v & 0xFF) << 8 * k for k, v in enumerate(config["offsets"]["1"]))
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1", f"P {E0 - 80} 0 3 0 0 {EPOCH}",
             f"IB {E0 - 71} {3 | 1 << 12 | EPOCH << 14:05x}",
             f"IE {E0} {3 | 1 << 12 | EPOCH << 14:05x} 72",
             f"Q {request} 3 1 {EPOCH} {offsets:014x}"]
    first = 3000
    for strobe in strobes:
        header = 3 | 1 << 5 | strobe << 7 | EPOCH << 14
        lines += [f"IB {first} {header:05x}", f"IE {first + beats - 1} {header:05x} {beats}"]
        first += beats
    lines += [f"A {first + 10} 3 0 {EPOCH}", f"OV {presented}",
              f"OS {presented} {3 | 5 << 8 | 1 << 12:032x}", f"END {first + 300}"]
    model = FlowModel(config, decisions, {"0": profile}, REG)
    model.load_trace(lines)
    model.run()
    return model


@pytest.mark.parametrize("shift", [-1, 0, 1])
def test_strobe_out_of_order_ends_at_its_first_beat(one_job, shift):
    # Strobe 2 in the place of strobe 1 is taken in 3073, and its page freezes nothing
    model = step1_read(one_job, [0, 2], 3078 + shift)
    job = model.jobs[0]
    assert job.end_window == (3073, 3073)
    assert (model.errors == []) == (shift == 0)
    pages = job.pages[1]
    assert model.loads[(0, id(pages[0]))] == (3001, 3072)
    assert (0, id(pages[1])) not in model.loads


def test_strobe_out_of_order_drops_the_pages_behind_it(one_job):
    model = step1_read(one_job, [0, 2, 1], 3078)
    assert model.errors == []
    assert model.jobs[0].end_window == (3073, 3073)
    assert model.counters["page_drop"].bounds(0, NEVER) == (1, 1)


def test_short_page_of_a_later_step_ends_at_its_tlast(one_job):
    # The first page of the read ends at beat 71, whose TLAST is taken in 3071, and the
    # two pages behind it are dropped
    model = step1_read(one_job, [0, 1, 2], 3076, beats=71)
    assert model.errors == []
    assert model.jobs[0].end_window == (3071, 3071)
    assert model.counters["page_drop"].bounds(0, NEVER) == (2, 2)
