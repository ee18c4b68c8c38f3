import re
import subprocess
import sys
from pathlib import Path

import numpy as np
import pytest

from vy_model import channel, ems, schedule
from vy_model.profiles import load

MODEL = Path(__file__).resolve().parents[1]
CASES = MODEL.parent / "tests" / "cases"


@pytest.fixture(scope="module")
def smoke(tmp_path_factory):
    out = tmp_path_factory.mktemp("smoke")
    subprocess.run([sys.executable, str(MODEL / "gen_vectors.py"), "--case", str(CASES / "smoke.json"),
                    "--out", str(out)], check=True)
    return out


def blocks(path, head):
    lines = path.read_text().split("\n")[:-1]
    out = []
    i = 0
    while i < len(lines):
        fields = lines[i].split()
        assert fields[0] == head
        n = 72 * int(fields[6]) if head == "READ" else int(fields[7])
        beats = lines[i + 1:i + 1 + n]
        assert all(re.fullmatch(r"[0-9a-f]{32}", b) for b in beats)
        out.append(([int(x) for x in fields[1:]], [int(b, 16) for b in beats]))
        i += 1 + n
    return out


def test_setup_file(smoke):
    lines = (smoke / "setup.txt").read_text().split("\n")[:-1]
    for line in lines:
        assert re.fullmatch(r"W [0-9a-f]{4} [0-9a-f]{8}|[RP] [0-9a-f]{4} [0-9a-f]{8} [0-9a-f]{8}", line), line
    assert lines[-1] == f"W 0004 {int(lines[-2].split()[2], 16) | 1:08x}"
    t = schedule.profile_timing(load("default"))
    assert f"R 010c {t.t_iter | (t.t_fixed << 16):08x} ffffffff" in lines
    assert len([l for l in lines if re.match(r"W 1[0-3][0-9a-f]{2} ", l)]) == 4 * 18 + 4


def test_timing_file(smoke):
    assert (smoke / "timing.txt").read_text() == "PROFILE 0 288 2 102 1 160 32\n"


def test_reads_and_packets(smoke):
    reads = blocks(smoke / "reads.txt", "READ")
    packets = blocks(smoke / "expect.txt", "PKT")
    assert len(reads) == len(packets) == 4
    for n, ((hdr, beats), (pkt, payload)) in enumerate(zip(reads, packets)):
        tag, step, prof, last_step, epoch, npages, gap = hdr
        assert (tag, step, prof, last_step, npages, gap) == (n, 0, 0, 0, 1, 0)
        assert len(beats) == 72
        ptag, outcome, pstep, iters, corrected, pprof, nbeats = pkt
        assert (ptag, outcome, pstep, pprof, nbeats) == (n, 0, 0, 0, 64)
        assert 1 <= iters <= 10

        # the read's hard decisions differ from the payload in at most the corrected symbols
        hard = np.array([(b >> (4 * k)) & 15 for b in beats[:64] for k in range(32)])
        out = np.array([(b >> (4 * k)) & 15 for b in payload for k in range(32)])
        assert np.count_nonzero(hard != out) <= corrected


def test_page_and_payload_packing():
    bits = np.zeros(9216, dtype=np.uint8)
    bits[[0, 127, 128, 9215]] = 1
    beats = channel.page_bits(bits)
    assert beats[0] == (1 << 127) | 1 and beats[1] == 1 and beats[71] == 1 << 127
    from gen_vectors import payload_beats
    sym = np.zeros(2048, dtype=np.uint8)
    sym[0], sym[31], sym[32] = 0x3, 0xA, 0x5
    out = payload_beats(sym)
    assert out[0] == 0x3 | (0xA << 124) and out[1] == 0x5


def test_case_jobs_decode_to_sent_codewords():
    sys.path.insert(0, str(MODEL))
    from gen_vectors import Case
    case = Case(CASES / "smoke.json")
    jobs = case.build_jobs()
    for job in jobs:
        assert job.result["success"]
        assert np.array_equal(job.result["decisions"], job.code)
        regions = job.regions
        t = ems.table_values(regions, case.tables[0])
        hard = (t.reshape(-1, 4) < 0) @ (1 << np.arange(4))
        assert job.result["corrected"] == np.count_nonzero(hard != job.code)


def test_latency_checker(smoke, tmp_path):
    packets = blocks(smoke / "expect.txt", "PKT")
    t = schedule.profile_timing(load("default"))
    reads = [dict(e=1000 + 300 * n, timing=t, iterations=p[0][3], beats=p[0][6] + 1)
             for n, p in enumerate(packets)]
    times = schedule.timeline(reads)
    lines = [f"LAT E {p[0][0]} {r['e']}" for p, r in zip(packets, reads)]
    lines += [f"LAT F {p[0][0]} {x.first_beat}" for p, x in zip(packets, times)]
    cmd = [sys.executable, str(MODEL / "check_latency.py"), "--vectors", str(smoke), "--log", str(tmp_path / "sim.log")]

    (tmp_path / "sim.log").write_text("\n".join(lines) + "\n")
    assert subprocess.run(cmd).returncode == 0

    lines[-1] = f"LAT F {packets[-1][0][0]} {times[-1].first_beat + 1}"
    (tmp_path / "sim.log").write_text("\n".join(lines) + "\n")
    assert subprocess.run(cmd).returncode == 1
