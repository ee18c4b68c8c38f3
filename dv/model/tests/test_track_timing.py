"""Cycle rules of the tracker model: lookup window, slot priorities, reads and alarms."""

import pytest
from track_traces import START, Bench, checked, enabled_bench, offer_read, responses

from vy_track_model import regs as r
from vy_track_model.arith import Field, make_event, make_lookup, make_result


def test_lookup_window_sees_entry_a_minus_4_only(tmp_path):
    bench = enabled_bench()
    bench.offer("res", make_result(2, 1, 0, failed=1), at=START)
    for ident in range(3):
        bench.offer("lkreq", make_lookup(ident, 2, 1, 2), at=START + 2)
    bench.run(30)
    entry = bench.cycles_of("res")[0]
    assert entry == START
    assert bench.cycles_of("lkreq") == [entry + 2, entry + 3, entry + 4]
    pending = [rsp["pending"] for rsp in responses(bench)]
    assert pending == [0, 0, 1]
    checked(bench, tmp_path)


def test_lookup_latency_and_backpressure(tmp_path):
    bench = enabled_bench()
    for ident in range(12):
        bench.offer("lkreq", make_lookup(ident, 1, 0, 1), at=START)
    bench.rsp_ready = lambda t: int(t >= START + 10)
    bench.run(40)
    accepted = bench.cycles_of("lkreq")
    assert accepted[:8] == list(range(START, START + 8))
    # Eight wait until the first response is taken in START+10, ready again in START+11
    assert accepted[8] == START + 11
    rsp_cycles = [t for t, kind, _ in bench.seen if kind == "rsp"]
    assert rsp_cycles[:8] == list(range(START + 10, START + 18))
    assert rsp_cycles[8] == max(accepted[8] + 4, rsp_cycles[7] + 1)
    assert [rsp["id"] for rsp in responses(bench)] == list(range(12))
    first = responses(bench)[0]
    assert first["offsets"] == [-12, 0, 12, 0, 0, 0, 0] and first["error"] == 0
    checked(bench, tmp_path)


def test_lookup_errors():
    bench = enabled_bench()
    bench.offer("lkreq", make_lookup(1, 4, 0, 0), at=START)
    bench.offer("lkreq", make_lookup(2, 0, 3, 0), at=START)
    bench.offer("lkreq", make_lookup(3, 0, 0, 3), at=START)
    bench.offer("lkreq", make_lookup(4, 3, 2, 0), at=START)
    bench.run(30)
    assert [(rsp["id"], rsp["error"]) for rsp in responses(bench)] == [
        (1, 1), (2, 1), (3, 1), (4, 0)]
    assert all(rsp["offsets"] == [0] * 7 and rsp["conf"] == 0 for rsp in responses(bench)[:3])


def test_valley_operation_moves_the_offset(tmp_path):
    bench = enabled_bench()
    offer_read(bench, 1, 2, (50, 40, 30, 20, 5, 60), at=START)
    bench.run(START + 7 * 72 + 20)
    last_beat = bench.cycles_of("sense")[-1]
    assert len(bench.cycles_of("sense")) == 7 * 72
    # Fitted valley 1 (slope -65, curvature 305), taken in full from a cold field
    assert Field.unpack(bench.model.table_word(1) >> 56) == Field(offset=1, conf=1)
    assert bench.model.counters[r.CNT_READS] == 1
    checked(bench, tmp_path)

    # The valley operation enters in b+5 and takes the slot from an event there
    bench = enabled_bench()
    offer_read(bench, 1, 2, (50, 40, 30, 20, 5, 60), at=START)
    bench.offer("ev", make_event(0, erase=0), at=last_beat + 5)
    bench.offer("res", make_result(0, 0, 1), at=last_beat + 5)
    bench.run(last_beat + 20)
    assert bench.cycles_of("ev") == [last_beat + 6]
    assert bench.cycles_of("res") == [last_beat + 7]
    checked(bench, tmp_path)


def test_firmware_operation_waits_for_a_valley_and_blocks_events(tmp_path):
    bench = enabled_bench()
    offer_read(bench, 1, 2, (50, 40, 30, 20, 5, 60), at=START)
    bench.run(START + 7 * 72 + 40)
    last_beat = bench.cycles_of("sense")[-1]

    # TBL_CMD read accepted in b+4 would execute in b+5, where the valley enters
    bench = enabled_bench()
    offer_read(bench, 1, 2, (50, 40, 30, 20, 5, 60), at=START)
    bench.write(r.TBL_BLOCK, 1, at=last_beat - 20)
    bench.write(r.TBL_CMD, 1, at=last_beat + 4)
    bench.offer("ev", make_event(3, erase=1), at=last_beat + 5)
    bench.read(r.TBL_W[2], at=last_beat + 30)
    bench.run(last_beat + 40)
    cmd_aw = [t for t, name, value in bench.taken if name == "aw" and value == r.TBL_CMD]
    assert cmd_aw == [last_beat + 4]
    entry = last_beat + 6
    assert bench.cycles_of("ev") == [entry + 1]
    b_cycles = [t for t, kind, _ in bench.seen if kind == "b"]
    assert b_cycles[-1] == entry + 5
    _, _, (data, resp) = [item for item in bench.seen if item[1] == "r"][-1]
    assert Field.unpack(data) == Field(offset=1, conf=1) and resp == r.OKAY
    checked(bench, tmp_path)


def test_event_beats_result_and_reset_sweep_holds_streams(tmp_path):
    bench = enabled_bench()
    bench.offer("res", make_result(0, 0, 2), at=0)
    bench.offer("ev", make_event(0), at=0)
    bench.offer("lkreq", make_lookup(0, 0, 0, 0), at=0)
    bench.run(30)
    assert bench.cycles_of("ev") == [START]
    assert bench.cycles_of("res") == [START + 1]
    assert bench.cycles_of("lkreq") == [START]
    assert bench.model.counters[r.CNT_EVENTS] == 1
    checked(bench, tmp_path)


def test_sweep_takes_slots_and_raises_sweep_done(tmp_path):
    bench = Bench(blocks=4)
    bench.write(r.IRQ_ENABLE, 0xF)
    bench.run(12)
    assert bench.model.irq_status == r.IRQ_SWEEP_DONE
    irq_high = [line for line in bench.writer.lines if " OUT " in line and line.endswith(" 1")]
    # SWEEP_DONE in write-back cycle 7 sets the bit from cycle 8, sample 10
    assert irq_high[0].split(" ")[0] == "10"
    checked(bench, tmp_path)


def test_alarm_queue_overflow_and_pop(tmp_path):
    bench = Bench(blocks=20)
    bench.write(r.CTRL, 1)
    for block in range(18):
        bench.offer("res", make_result(block, 0, 0, failed=1), at=0)
    bench.run(60)
    model = bench.model
    assert len(model.queue) == 16
    assert model.counters[r.CNT_ALARMS] == 18 and model.counters[r.CNT_ALARM_OVF] == 2
    assert model.irq_status == r.IRQ_SWEEP_DONE | r.IRQ_ALARM | r.IRQ_ALARM_OVF
    assert Field.unpack(model.table_word(15)).pending == 1
    assert Field.unpack(model.table_word(16)).pending == 0

    bench.read(r.ALARM_HEAD)
    bench.write(r.ALARM_POP, 0)
    bench.read(r.ALARM_LEVEL, at=model.t + 10)
    bench.run(20)
    reads = [item[2] for item in bench.seen if item[1] == "r"]
    assert reads[0] == (0 | 3 << 20 | 1 << 31, r.OKAY)
    assert reads[1] == (15, r.OKAY)
    assert Field.unpack(model.table_word(0)).pending == 0
    checked(bench, tmp_path)


def test_read_faults_are_dropped(tmp_path):
    bench = enabled_bench()
    counts = (50, 40, 30, 20, 5, 60)
    # A good step-0 read, then strobe index 1 with no read in progress
    bench.page(1, 0, 0, 0, 0, at=START)
    bench.page(1, 0, 1, 1, 0)
    # Short page, after which the strobe-0 page has ended the draining
    bench.page(1, 0, 1, 0, -12, beats=71)
    # Offsets not ascending, and the drained strobe 2
    bench.page(1, 0, 1, 0, -12)
    bench.page(1, 0, 1, 1, -12)
    bench.page(1, 0, 1, 2, 12)
    # Incomplete read cut by a new strobe 0, which then completes
    offer_read(bench, 2, 1, counts[:1], (-12, 0), step=1)
    offer_read(bench, 2, 1, counts[:2], (-12, 0, 12), step=1)
    # Block past the table
    bench.page(4, 0, 0, 0, 0)
    bench.run(START + 12 * 72 + 20)
    model = bench.model
    assert len(bench.cycles_of("sense")) == 12 * 72 - 1
    assert model.counters[r.CNT_DROPS] == 5
    assert model.counters[r.CNT_READS] == 2
    assert model.irq_status & r.IRQ_INPUT_ERR
    checked(bench, tmp_path)


def test_page_without_tlast_drains_to_the_next_tlast():
    bench = enabled_bench()
    bench.page(1, 0, 0, 0, 0, at=START, beats=80)
    bench.offers["sense"][71] = (START, (bench.offers["sense"][71][1][0], 0, 0))
    bench.page(1, 0, 0, 0, 0)
    bench.run(START + 160)
    assert bench.model.counters[r.CNT_DROPS] == 1
    assert bench.model.counters[r.CNT_READS] == 1


def test_faulty_strobe_0_page_after_an_incomplete_read_drops_two(tmp_path):
    bench = enabled_bench()
    bench.page(1, 0, 1, 0, -12, at=START)
    bench.page(4, 0, 1, 0, -12)
    bench.run(START + 2 * 72 + 10)

    # The first beat of the second page is taken in START+72 and checked in the next cycle
    assert bench.counter_steps(r.CNT_DROPS) == [(START + 73, 2)]
    assert bench.model.counters[r.CNT_READS] == 0
    assert bench.model.irq_status & r.IRQ_INPUT_ERR
    checked(bench, tmp_path)


def test_page_type_count_is_checked_on_the_first_page_only(tmp_path):
    bench = Bench()
    bench.write(r.CTRL, 3)
    offer_read(bench, 1, 3, (30, 10), (-12, 0, 12), at=START, step=1)
    bench.write(r.CTRL, 1, at=START + 100)
    offer_read(bench, 1, 3, (30, 10), (-12, 0, 12), step=1)
    bench.run(START + 4 * 72 + 20)

    # The read ends in b and its valley operation enters in b+5, past the count
    last_beat = START + 3 * 72 - 1
    assert bench.cycles_of("sense")[3 * 72 - 1] == last_beat
    assert bench.counter_steps(r.CNT_READS) == [(last_beat + 1, 1)]
    assert bench.counter_steps(r.CNT_BAD) == [(last_beat + 5 + 4, 1)]
    assert bench.counter_steps(r.CNT_DROPS) == [(last_beat + 2, 1)]
    checked(bench, tmp_path)


@pytest.mark.parametrize("writes", [((0x101, 100),), ((0, 100), (1, 110))],
                         ids=["sweep", "disable"])
def test_read_goes_on_when_ready_returns(tmp_path, writes):
    bench = enabled_bench()
    offer_read(bench, 1, 0, (30, 10), (-12, 0, 12), at=START, step=1)
    for data, at in writes:
        bench.write(r.CTRL, data, at=at)
    bench.run(START + 3 * 72 + 40)

    # CTRL executes in 101, so ready is low from 102 up to the sweep's last write-back
    # in 109, or up to the execution of the enable in 111
    low = [t for t, out, _ in bench.history if 90 <= t < 130 and not out["sense_tready"]]
    assert low == list(range(102, 110 if len(writes) == 1 else 112))
    assert len(bench.cycles_of("sense")) == 3 * 72
    assert bench.model.counters[r.CNT_DROPS] == 0
    assert bench.model.counters[r.CNT_READS] == 1

    # Valley of gap 1 is (0 + 12) / 2 = 6, taken in full from a cold field
    assert Field.unpack(bench.model.table_word(1)) == Field(offset=6, conf=1)
    checked(bench, tmp_path)
