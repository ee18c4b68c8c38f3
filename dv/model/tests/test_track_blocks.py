"""Tracker model on small tables: the block range check and a sweep that ends next to a valley."""

import pytest
from track_traces import Bench, checked, offer_read, responses

from vy_track_model import regs as r
from vy_track_model.arith import Field, make_event, make_lookup, make_result

BLOCKS = 5
# The reset sweep of 5 blocks writes back its last block in cycle 8
READY = BLOCKS + 4


def small_bench():
    bench = Bench(blocks=BLOCKS)
    bench.write(r.CTRL, 1)
    return bench


def test_blocks_past_the_table_change_no_word(tmp_path):
    bench = small_bench()
    bench.offer("res", make_result(4, 0, 0, failed=1), at=READY)
    bench.offer("res", make_result(0, 1, 0, failed=1))
    # 8 and 0xFFFC cut to 3 bits are blocks 0 and 4, 0xFFFF is 7
    for block in (BLOCKS, 8, 0xFFFF):
        bench.offer("res", make_result(block, 0, 0, failed=1))
    for block in (BLOCKS, 8, 0xFFFC):
        bench.offer("ev", make_event(block, erase=1), at=READY + 20)
    bench.offer("ev", make_event(BLOCKS, erase=0))
    for ident, block in enumerate((4, 0, BLOCKS, 0xFFFF)):
        bench.offer("lkreq", make_lookup(ident, block, 0, 2), at=READY + 40)
    bench.write(r.TBL_BLOCK, BLOCKS, at=READY + 40)
    bench.write(r.TBL_CMD, 2)
    bench.run(READY + 80)
    model = bench.model

    failed = Field(level=0xFFFF, armed=0, pending=1)
    assert Field.unpack(model.table_word(4)) == failed
    assert Field.unpack(model.table_word(0) >> 28) == failed
    assert Field.unpack(model.table_word(0)) == Field()
    assert model.counters[r.CNT_RESULTS] == 5 and model.counters[r.CNT_EVENTS] == 4
    assert model.counters[r.CNT_BAD] == 7
    assert model.counters[r.CNT_ALARMS] == 2
    assert model.irq_status & r.IRQ_INPUT_ERR

    # Step 2 offsets of offset 0, then two errors with every other field 0
    rsp = responses(bench)
    assert [(x["error"], x["pending"]) for x in rsp] == [(0, 1), (0, 0), (1, 0), (1, 0)]
    assert rsp[0]["offsets"] == [-24, -16, -8, 0, 8, 16, 24]
    assert rsp[2]["offsets"] == [0] * 7 and rsp[3]["conf"] == 0

    # TBL_CMD on block 5 is answered SLVERR and makes no operation
    assert [value for _, kind, value in bench.seen if kind == "b"][-1] == r.SLVERR
    assert model.counts["operations"] == BLOCKS + 9
    checked(bench, tmp_path)


@pytest.mark.parametrize("block, step, word", [
    (4, 1, Field()),
    (3, 1, Field(offset=6, conf=1)),
    (3, 0, Field()),
])
def test_valley_in_the_last_slot_of_a_sweep(tmp_path, block, step, word):
    bench = small_bench()
    if step == 1:
        offer_read(bench, block, 0, (30, 10), (-12, 0, 12), at=READY, step=1)
        last_beat = READY + 3 * 72 - 1
    else:
        bench.page(block, 0, 0, 0, 0, at=READY)
        last_beat = READY + 71
    # CTRL.sweep executes in the cycle of the last beat, so the sweep enters blocks
    # 0 to 3 in b+1 to b+4 and the valley operation takes b+5 from block 4
    bench.write(r.IRQ_ENABLE, r.IRQ_SWEEP_DONE, at=READY)
    bench.write(r.IRQ_STATUS, r.IRQ_SWEEP_DONE)
    bench.write(r.CTRL, 0x101, at=last_beat - 1)
    bench.run(last_beat + 30)

    assert bench.cycles_of("sense")[-1] == last_beat
    last_write_back = last_beat + (10 if step else 9)
    low = [t for t, out, _ in bench.history if t > READY and not out["sense_tready"]]
    assert low == list(range(last_beat + 1, last_write_back + 1))
    irq = [t for t, out, _ in bench.history if t > READY + 10 and out["irq"]]
    assert irq[0] == last_write_back + 1
    # Block 4 is swept after the valley operation, block 3 before it
    assert Field.unpack(bench.model.table_word(block)) == word
    checked(bench, tmp_path)
