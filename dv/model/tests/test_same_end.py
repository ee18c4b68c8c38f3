"""Short reads and same-end groups of the job-flow checker."""

import numpy as np
import pytest

from check_flow import check_same_end
from vy_model.jobflow import BAD_PROFILE, NEVER, TIMEOUT, FlowModel, Job, Page
from vy_model.profiles import load
from vy_model.regmap import REG

GROUP = [[0, "TIMEOUT"], [1, "BAD_PROFILE"]]


@pytest.fixture
def model():
    config = dict(name="unit", epoch=5, iter_max=[1, 1, 1], read_timeout=0, wait_limit=0,
                  slots={"0": "default"}, offsets={}, jobs=[])
    return FlowModel(config, {}, {"0": load("default")}, REG)


def ended(model, ends):
    model.jobs = []
    for plan, (tag, outcome, cycle) in enumerate(ends):
        job = Job(plan, tag, 0, 1, 100, 5, 0)
        job.allowed, job.end_window = [(outcome, 1, None)], (cycle, cycle)
        model.jobs.append(job)


def page(first, job):
    return Page(first, first + 71, 72, dict(strobe=0), job)


def test_short_read_ends_where_the_next_page_waits(model):
    mine = [page(2000, 0)]
    later = page(2100, 1)
    model.pages = mine + [later]
    model.enabled = np.ones(3000, dtype=bool)
    assert model.intrusion(mine, 3) == 2101

    # The first beat waits while the block is disabled, and the error comes once it is enabled
    model.enabled[2101:2105] = False
    assert model.intrusion(mine, 3) == 2105


def test_whole_or_untouched_read_has_no_input_error(model):
    mine = [page(2000, 0), page(2072, 0), page(2144, 0)]
    model.pages = mine + [page(2300, 1)]
    model.enabled = np.ones(3000, dtype=bool)
    assert model.intrusion(mine, 3) == NEVER
    assert model.intrusion([], 3) == NEVER

    # A short read with no later page waits on
    model.pages = mine[:1]
    assert model.intrusion(mine[:1], 3) == NEVER


def test_same_end_group_passes_in_one_cycle(model):
    ended(model, [(12, TIMEOUT, 1780), (4, BAD_PROFILE, 1780)])
    proof = check_same_end(model, [GROUP])
    assert model.errors == []
    assert proof == ["same end: job 0 tag 12 TIMEOUT at 1780, job 1 tag 4 BAD_PROFILE at 1780"]


@pytest.mark.parametrize("delta", [-1, 1])
def test_same_end_group_one_cycle_apart_fails(model, delta):
    ended(model, [(12, TIMEOUT, 1780), (4, BAD_PROFILE, 1780 + delta)])
    assert check_same_end(model, [GROUP]) == []
    assert any("not in one cycle" in e for e in model.errors)


def test_same_end_wrong_outcome_fails(model):
    ended(model, [(12, BAD_PROFILE, 1780), (4, BAD_PROFILE, 1780)])
    check_same_end(model, [GROUP])
    assert any("aims at TIMEOUT" in e for e in model.errors)


def test_same_end_missing_job_fails(model):
    ended(model, [(12, TIMEOUT, 1780)])
    check_same_end(model, [GROUP])
    assert any("job 1 has no end" in e for e in model.errors)


def test_same_end_later_by_the_given_cycles(model):
    ended(model, [(12, TIMEOUT, 1781), (4, BAD_PROFILE, 1780)])
    assert len(check_same_end(model, [[[0, "TIMEOUT", 1], [1, "BAD_PROFILE"]]])) == 1
    assert model.errors == []
    check_same_end(model, [[[0, "TIMEOUT", 2], [1, "BAD_PROFILE"]]])
    assert model.errors
