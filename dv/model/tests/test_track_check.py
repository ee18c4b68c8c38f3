"""Replay checker of the tracker model on traces built by hand."""

import pytest
from track_traces import enabled_bench, save

from vy_track_model import check_trace
from vy_track_model import regs as r
from vy_track_model.arith import make_lookup, make_response, make_result
from vy_track_model.trace import TraceError, parse_lines


def test_generated_trace_passes(tmp_path):
    bench = enabled_bench()
    bench.offer("lkreq", make_lookup(5, 1, 0, 2), at=8)
    bench.offer("res", make_result(1, 0, 3), at=8)
    bench.read(r.CNT_RESULTS, at=3)
    bench.run(40)
    result = check_trace(save(tmp_path, bench.lines()), blocks=4)
    assert result.ok, result.errors[:5]
    assert result.counts["lookups"] == 1
    assert result.counts["responses"] == 1


def test_hand_written_lookup_after_reset(tmp_path):
    """Every output of this trace is written from the interface by hand: with 4 blocks
    the reset sweep keeps the streams low in cycles 0 to 7, CTRL.enable written in
    cycle 0 executes in 1 and answers in 2, and a lookup accepted in 8 answers in 12."""
    step2 = (-24, -16, -8, 0, 8, 16, 24)
    rsp = make_response(0x2A, step2)
    lines = ["0 RST 0", "0 IN 0 0 0 0 0 0 0 0 0 0", "0 OUT 0 0 0 0 0 0 0 0 0 0 0",
             "1 RST 1", "1 IN 0 0 0 0 1 1 1 1 0 1", "1 OUT 0 0 0 0 0 1 1 0 1 0 0",
             "1 AW 4", "1 W 1 f",
             "2 IN 0 0 0 0 1 0 0 1 0 1", "2 OUT 0 0 0 0 0 0 0 0 1 0 0",
             "3 OUT 0 0 0 0 0 0 0 1 1 0 0", "3 B 0",
             "4 OUT 0 0 0 0 0 1 1 0 1 0 0",
             "9 IN 0 0 0 1 1 0 0 1 0 1", "9 OUT 1 1 1 1 0 1 1 0 1 0 0",
             "9 LKREQ 800002a", "10 IN 0 0 0 0 1 0 0 1 0 1",
             "13 OUT 1 1 1 1 1 1 1 0 1 0 0", "13 LKRSP " + f"{rsp:x}",
             "13 RSPDATA " + f"{rsp:x}", "14 OUT 1 1 1 1 0 1 1 0 1 0 0", "20 END"]
    result = check_trace(save(tmp_path, lines), blocks=4)
    assert result.ok, result.errors[:5]


def fault_lines(lines, n, kind, replace):
    out = []
    for line in lines:
        fields = line.split(" ")
        if int(fields[0]) == n and fields[1] == kind:
            line = replace(line)
        out.append(line)
    return out


def base_lookup_trace():
    bench = enabled_bench()
    bench.offer("lkreq", make_lookup(7, 2, 1, 1), at=8)
    bench.run(30)
    return bench.lines(), [item for item in bench.seen if item[1] == "rsp"][0]


def test_wrong_response_is_caught(tmp_path):
    lines, (n_rsp, _, rsp) = base_lookup_trace()
    n = n_rsp + 2
    bad = rsp ^ (1 << 64)
    lines = fault_lines(lines, n, "LKRSP", lambda line: f"{n} LKRSP {bad:x}")
    lines = fault_lines(lines, n, "RSPDATA", lambda line: f"{n} RSPDATA {bad:x}")
    result = check_trace(save(tmp_path, lines), blocks=4)
    assert not result.ok
    assert any("response expected" in error for error in result.errors)


def test_ready_one_cycle_early_is_caught(tmp_path):
    """The streams come up in cycle 8 after the 4-block sweep, and a trace that shows
    lk_req_ready in cycle 7 fails."""
    lines, _ = base_lookup_trace()
    first = next(line for line in lines if line.split(" ")[1] == "OUT" and line.endswith(
        "1 1 1 1 0 1 1 0 1 0 0"))
    n = int(first.split(" ")[0])
    early = [line for line in lines if line.split(" ")[0] != str(n - 1) or
             line.split(" ")[1] != "OUT"]
    index = next(i for i, line in enumerate(early) if int(line.split(" ")[0]) > n - 1)
    early.insert(index, f"{n - 1} OUT 0 0 0 1 0 1 1 0 1 0 0")
    result = check_trace(save(tmp_path, early), blocks=4)
    assert not result.ok
    assert any(error.startswith(f"sample {n - 1}: lk_req_ready expected 0 seen 1")
               for error in result.errors)


def test_response_one_cycle_early_is_caught(tmp_path):
    lines, (n_rsp, _, rsp) = base_lookup_trace()
    n = n_rsp + 2
    shifted = []
    for line in lines:
        fields = line.split(" ")
        if int(fields[0]) == n and fields[1] in ("OUT", "LKRSP", "RSPDATA"):
            fields[0] = str(n - 1)
        shifted.append(" ".join(fields))
    shifted.sort(key=lambda line: int(line.split(" ")[0]))
    shifted.insert(shifted.index(f"{n - 1} RSPDATA {rsp:x}") + 1,
                   f"{n} OUT 1 1 1 1 0 1 1 0 1 0 0")
    result = check_trace(save(tmp_path, shifted), blocks=4)
    assert not result.ok
    assert any("lk_rsp_valid expected 0 seen 1" in error for error in result.errors)


def test_wrong_register_value_is_caught(tmp_path):
    bench = enabled_bench()
    bench.read(r.ID, at=3)
    bench.run(20)
    n, _, (data, resp) = [item for item in bench.seen if item[1] == "r"][0]
    assert data == 0x5654_0100 and resp == r.OKAY
    lines = fault_lines(bench.lines(), n + 2, "R", lambda line: f"{n + 2} R 56540101 0")
    result = check_trace(save(tmp_path, lines), blocks=4)
    assert not result.ok


@pytest.mark.parametrize("text", ["", "0 RST 1\n0 IN 0 0 0 0 0 0 0 0 0 0\n",
                                  "0 RST 1\n0 IN 0 0 0 0 0 0 0 0 0 0\n0 OUT 0 0 0 0 0 0\n0 END\n",
                                  "0 RST 1\n0 OUT 0 0 0 0 0 0 0 0 0 0 0\n0 IN 0 0 0 0 0 0 0 0 0 0\n0 END\n",
                                  "0 END\n1 RST 0\n"])
def test_bad_traces_fail(tmp_path, text):
    path = tmp_path / "bad.trace"
    path.write_text(text)
    result = check_trace(path, blocks=4)
    assert not result.ok
    assert result.errors[0].startswith("trace:")


def test_missing_trace_fails(tmp_path):
    assert not check_trace(tmp_path / "absent.trace").ok


def test_truncated_trace_fails(tmp_path):
    bench = enabled_bench()
    bench.offer("lkreq", make_lookup(1, 0, 0, 0), at=8)
    bench.run(20)
    lines = bench.lines()
    assert check_trace(save(tmp_path, lines), blocks=4).ok
    assert not check_trace(save(tmp_path, lines[:-1], "cut.trace"), blocks=4).ok
    assert not check_trace(save(tmp_path, lines[:len(lines) // 2], "half.trace"), blocks=4).ok


def test_sample_index_is_decimal():
    head = ["0 RST 1", "0 IN 0 0 0 0 0 0 0 0 0 0", "0 OUT 0 0 0 0 0 0 0 0 0 0 0"]
    trace = parse_lines(head + ["10 OUT 0 0 0 0 0 1 1 0 1 0 0", "16 END"])
    assert sorted(trace.samples) == [0, 10] and trace.end == 16
    with pytest.raises(TraceError):
        parse_lines(head + ["a OUT 0 0 0 0 0 1 1 0 1 0 0", "10 END"])
    with pytest.raises(TraceError):
        parse_lines(head + ["1f END"])
