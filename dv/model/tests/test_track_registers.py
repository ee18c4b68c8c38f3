"""Register slave of the tracker model: addresses, readies, table commands and the reset sweep."""

import pytest
from track_traces import START, Bench, checked, enabled_bench, responses

from vy_track_model import regs as r
from vy_track_model.arith import Field, make_lookup, make_result


def reads(bench):
    return [value for _, kind, value in bench.seen if kind == "r"]


def b_responses(bench):
    return [(t, value) for t, kind, value in bench.seen if kind == "b"]


def test_two_lowest_address_bits_are_ignored(tmp_path):
    bench = enabled_bench()
    bench.read(r.ID | 3)
    bench.read(r.CTRL | 1)
    bench.write(r.GAIN | 2, 7)
    bench.read(r.GAIN | 1, at=20)
    bench.read(r.GAIN, at=20)
    bench.read(0x03C | 2, at=20)
    bench.write(0x03C | 1, 5, at=20)
    bench.run(40)
    assert reads(bench) == [(r.ID_VALUE, r.OKAY), (1, r.OKAY), (7, r.OKAY), (7, r.OKAY),
                            (0, r.DECERR)]
    assert [value for _, value in b_responses(bench)] == [r.OKAY, r.OKAY, r.DECERR]
    checked(bench, tmp_path)


def test_axi_readies_low_only_while_an_access_is_held(tmp_path):
    bench = Bench()
    bench.offer("aw", r.GAIN, at=3)
    bench.offer("w", (5, 0xF), at=6)
    bench.read(r.ID, at=2)
    bench.r_ready = lambda t: int(t >= 10)
    bench.run(16)

    # AW taken in 3 and W in 6, so the write executes in 7 and B is taken in 8.
    # AR taken in 2 executes in 3, and R waits for RREADY in 10.
    expected = {t: (int(t < 4 or t > 8), int(t < 7 or t > 8), int(t < 3 or t > 10))
                for t in range(16)}
    seen = {t: tuple(bench.outputs_at(t)[name] for name in ("awready", "wready", "arready"))
            for t in range(16)}
    assert seen == expected
    assert [t for t, _ in b_responses(bench)] == [8]
    assert [t for t, kind, _ in bench.seen if kind == "r"] == [10]
    assert bench.outputs_at(4)["rvalid"] == 1 and bench.outputs_at(3)["rvalid"] == 0
    checked(bench, tmp_path)


def test_table_commands_without_an_operation(tmp_path):
    bench = enabled_bench()
    bench.write(r.TBL_BLOCK, 1, at=START)
    bench.write(r.TBL_CMD, 0)
    bench.write(r.TBL_CMD, 3)
    bench.write(r.TBL_BLOCK, 4)
    bench.write(r.TBL_CMD, 1)
    bench.write(r.TBL_CMD, 2)
    bench.write(r.TBL_BLOCK, 0x7FF)
    bench.write(r.TBL_CMD, 6)
    bench.run(80)
    model = bench.model

    # Every such command is answered in the cycle after it executes
    accepted = [t for t, name, _ in bench.taken if name == "w"]
    answers = b_responses(bench)
    assert [t for t, _ in answers] == [t + 2 for t in accepted]
    assert [value for _, value in answers] == [
        r.OKAY, r.OKAY, r.OKAY, r.OKAY, r.OKAY, r.SLVERR, r.SLVERR, r.OKAY, r.SLVERR]
    assert model.counts["operations"] == 4
    assert model.counters[r.CNT_BAD] == 0
    assert all(model.regs[address] == 0 for address in r.TBL_W)
    checked(bench, tmp_path)


@pytest.mark.parametrize("executes, loaded", [(25, False), (26, True)])
def test_table_window_is_loaded_for_reads_from_e_plus_5(tmp_path, executes, loaded):
    bench = enabled_bench()
    bench.write(r.TBL_BLOCK, 1)
    bench.offer("res", make_result(1, 0, 0, failed=1), at=START)
    bench.write(r.TBL_CMD, 1, at=20)
    bench.read(r.TBL_W[0], at=executes - 1)
    bench.run(40)

    # TBL_CMD taken in 20 enters in 21 and loads TBL_W in 25
    assert [t for t, name, _ in bench.taken if name == "w"][-1] == 20
    assert b_responses(bench)[-1] == (26, r.OKAY)
    assert bench.cycles_of("ar") == [executes - 1]
    word = Field(level=0xFFFF, armed=0, pending=1).pack()
    assert reads(bench) == [(word if loaded else 0, r.OKAY)]
    checked(bench, tmp_path)


def test_reset_sweep_takes_def_ofs_in_each_update_cycle(tmp_path):
    bench = Bench(blocks=16)
    bench.write(r.IRQ_ENABLE, r.IRQ_SWEEP_DONE)
    bench.write(r.DEF_OFS, 0x0506_0708, at=6)
    bench.write(r.CTRL, 1)
    for ident, (block, ptype) in enumerate((block, ptype) for block in (4, 5)
                                           for ptype in range(3)):
        bench.offer("lkreq", make_lookup(ident, block, ptype, 0))
    bench.run(40)

    # DEF_OFS executes in 7, so it reaches the sweep entries from 5 on. The last
    # block enters in 15 and writes back in 19, which raises SWEEP_DONE.
    assert [t for t, name, _ in bench.taken if name == "w"][1] == 6
    assert [rsp["offsets"][0] for rsp in responses(bench)] == [0, 0, 0, 8, 7, 6]
    assert bench.cycles_of("lkreq")[0] == 20
    assert [bench.outputs_at(t)["irq"] for t in (19, 20)] == [0, 1]
    assert [bench.outputs_at(t)["lk_req_ready"] for t in (19, 20)] == [0, 1]
    assert bench.model.irq_status == r.IRQ_SWEEP_DONE
    checked(bench, tmp_path)
