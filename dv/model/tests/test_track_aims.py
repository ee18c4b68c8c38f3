"""Aims of the tracker cases, counted on traces of the model bench."""

import pytest
from track_traces import Bench, save

from vy_track_model import check_trace
from vy_track_model import regs as r
from vy_track_model.aims import AIMS, count_aims
from vy_track_model.arith import make_result

BLOCKS = 20


def ready_bench():
    bench = Bench(BLOCKS)
    bench.write(r.CTRL, 1)
    bench.run(40)
    return bench, bench.model.t


def aims_of(bench, tmp_path, *names):
    result = check_trace(save(tmp_path, bench.lines()), BLOCKS, log=True)
    assert result.ok, result.errors[:5]
    return count_aims(result.log, BLOCKS, names)


@pytest.mark.parametrize("pop_delay, dropped", [(2, 0), (3, 1), (4, 1)])
def test_pop_against_the_write_back_of_an_alarm(tmp_path, pop_delay, dropped):
    bench, t0 = ready_bench()
    for block in range(17):
        bench.offer("res", make_result(block, 0, 0, failed=1), at=t0)
    # The 17th alarm enters in t0+16 and writes back in t0+20, and the pop write
    # executes in the cycle after its acceptance
    bench.write(r.ALARM_POP, 0, at=t0 + 16 + pop_delay)
    bench.run(40)
    model = bench.model
    assert model.counters[r.CNT_ALARM_OVF] == dropped
    assert len(model.queue) == 15 + 1 - dropped
    hits = aims_of(bench, tmp_path, "alarm_dropped_at_pop", "alarm_dropped_before_pop",
                   "alarm_enters_after_pop")
    assert hits == {"alarm_dropped_at_pop": int(pop_delay == 3),
                    "alarm_dropped_before_pop": int(pop_delay == 4),
                    "alarm_enters_after_pop": int(pop_delay == 2)}


def test_reads_and_clears_meet_their_events(tmp_path):
    bench, t0 = ready_bench()
    bench.write(r.IRQ_ENABLE, 0xF, at=t0)
    bench.offer("res", make_result(3, 1, 0, failed=1), at=t0 + 10)
    bench.read(r.CNT_RESULTS, at=t0 + 9)
    bench.write(r.IRQ_STATUS, r.IRQ_ALARM, at=t0 + 13)
    bench.run(30)
    reads = [item[2] for item in bench.seen if item[1] == "r"]
    assert reads == [(0, r.OKAY)]
    assert bench.model.counters[r.CNT_RESULTS] == 1
    assert bench.model.irq_status & r.IRQ_ALARM
    hits = aims_of(bench, tmp_path, "read_meets_CNT_RESULTS", "irq_clear_meets_alarm",
                   "irq_clear_meets_alarm_ovf")
    assert hits == {"read_meets_CNT_RESULTS": 1, "irq_clear_meets_alarm": 1,
                    "irq_clear_meets_alarm_ovf": 0}


def test_unknown_aim_is_refused():
    with pytest.raises(KeyError):
        count_aims([], BLOCKS, ["no_such_aim"])
    assert "credit_return_blocked" in AIMS
