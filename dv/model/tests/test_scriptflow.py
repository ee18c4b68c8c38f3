"""Script model of the jobs and race cases on short hand-written port traces."""

import pytest

from vy_model import schedule
from vy_model.jobflow import BAD_PROFILE, TIMEOUT
from vy_model.profiles import load
from vy_model.regmap import REG
from vy_model.scriptflow import ScriptModel, label_pages

EPOCH = 4
LIMIT = 100
FIRST = 500


def config(**changes):
    settings = dict(name="unit", epoch=EPOCH, iter_max=[10, 10, 10], read_timeout=0,
                    wait_limit=LIMIT, slots={"0": "default"},
                    offsets={"1": [-12, 0, 12], "2": [-24, -16, -8, 0, 8, 16, 24]},
                    jobs=[dict(tag=6, slot=0, last_step=0, profile="default", decodes={})],
                    page_jobs={"a0": 0})
    settings.update(changes)
    return settings


def open_page_trace(presented, tail=()):
    """A step-0 page of tag 6 cut after 40 beats, and the status-only beat of its job."""
    header = 6 | EPOCH << 14
    status = 6 | TIMEOUT << 8
    return ["START 10", "X 10 1", "IR 10 1", "OR 10 1", f"IB {FIRST} {header:05x}",
            f"PL {FIRST} a0", f"OV {presented}", f"OS {presented} {status:032x}", *tail,
            f"END {presented + 300}"]


def judge(lines, settings=None):
    model = ScriptModel(settings or config(), {}, {"0": load("default")}, REG)
    model.load_trace(label_pages(lines, (settings or config())["page_jobs"]))
    model.run()
    return model


def test_label_pages_names_the_job_ahead_of_the_first_beat():
    lines = ["IB 20 00003", "PL 20 b1", "IE 91 00003 72", "IB 95 00004", "PL 95 nowhere"]
    assert label_pages(lines, {"b1": 2}) == ["P 20 2", "IB 20 00003", "IE 91 00003 72",
                                             "P 95 -1", "IB 95 00004"]


def test_open_page_ends_by_wait_limit():
    # Created when its first beat is taken, expired LIMIT + 1 cycles later, and its
    # status-only beat presented in E + 5
    created = FIRST + schedule.T_IN
    expiry = created + 1 + LIMIT
    model = judge(open_page_trace(expiry + 5))
    assert model.errors == []
    assert model.checked_beats == 1
    assert model.jobs[0].end_window[0] == expiry


@pytest.mark.parametrize("shift", [-1, 1])
def test_open_page_beat_one_cycle_off_fails(shift):
    expiry = FIRST + schedule.T_IN + 1 + LIMIT
    model = judge(open_page_trace(expiry + 5 + shift))
    assert any("status-only beat of tag 6" in text for text in model.errors)


def test_reset_removes_an_open_page_job():
    lines = open_page_trace(0)
    lines = [line for line in lines if not line.startswith(("OV", "OS"))]
    lines.insert(-1, f"X {FIRST + 50} 0")
    model = judge(lines)
    assert model.errors == []
    assert model.packets == []


def full_page_trace(tail=(), presented=None):
    """A whole step-0 page of tag 6 on profile 0, and a status-only beat."""
    header = 6 | EPOCH << 14
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1", *tail, f"IB {FIRST} {header:05x}",
             f"PL {FIRST} a0", f"IE {FIRST + 71} {header:05x} 72"]
    if presented is not None:
        lines += [f"OV {presented}", f"OS {presented} {6 | BAD_PROFILE << 8:032x}"]
    return lines + [f"END {FIRST + 500}"]


def write(addr, data, accepted, resp=0):
    return [f"AW {accepted} {addr:04x}", f"WD {accepted} {data:08x}", f"B {accepted + 2} {resp}"]


def test_job_on_an_invalid_profile_ends_bad_profile():
    # A table write executed in the cycle before the creation clears the valid bit
    created = FIRST + schedule.T_IN
    entry = write(REG["REG_PROF_ENTRY"](0, 2, 5), 0x1234, created - 2)
    model = judge(full_page_trace(entry, created + 5))
    assert model.errors == []
    assert model.checked_beats == 1


def test_write_in_the_creation_cycle_must_get_slverr():
    created = FIRST + schedule.T_IN
    for resp, failing in ((2, False), (0, True)):
        entry = write(REG["REG_PROF_ENTRY"](0, 2, 5), 0x1234, created - 1, resp)
        model = judge(full_page_trace(entry))
        assert any("got response" in text for text in model.errors) == failing


def test_held_request_at_reset_is_kept_with_its_presentation():
    lines = ["START 10", "X 10 1", "IR 10 1", "OR 10 1", "QV 200 7 1", "X 230 0", "X 234 1",
             "END 400"]
    model = ScriptModel(config(jobs=[]), {}, {"0": load("default")}, REG)
    model.load_trace(lines)
    held = [req for req in model.requests if req.tag == 7]
    assert len(held) == 1
    assert (held[0].cycle, held[0].presented, held[0].epoch) == (229, 200, None)

