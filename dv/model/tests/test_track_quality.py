"""Drifting channel and the short tracking-quality run."""

import re

import numpy as np
import pytest

import track_quality
from vy_model.channel import OFFSET_UNIT, TlcChannel
from vy_track_model.drift import DriftingTlcChannel

LINE = re.compile(r"^(PASS|MISS) (lower|middle|upper) (distance|excess|soft reads) ")


def test_states_drift_down_in_proportion_to_the_state():
    chan = DriftingTlcChannel(22.0, "upper")
    assert isinstance(chan, TlcChannel)
    states = np.arange(8)
    moved = states - chan.voltage(states, np.zeros(8), 1)
    assert moved[0] == 0
    assert moved[7] / OFFSET_UNIT == pytest.approx(1.28)
    assert np.all(np.diff(moved) > 0)
    assert chan.voltage(states, np.zeros(8), 24)[7] == pytest.approx(7 - 24 * 0.02)


def test_cells_hold_their_page_bits():
    chan = DriftingTlcChannel(22.0, "middle")
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, 9216, dtype=np.uint8)
    states, noise = chan.program(rng, bits)
    voltage = chan.voltage(states, noise, 0)
    assert chan.errors(voltage, bits, 0) < 5
    minimizers, errors = chan.best_offsets(voltage, bits)
    assert 0 in minimizers and errors <= chan.errors(voltage, bits, 0)

    # Far drift leaves a single offset worse than one offset per reference
    voltage = chan.voltage(states, noise, 60)
    _, errors = chan.best_offsets(voltage, bits)
    assert chan.errors_per_reference(voltage, bits) < errors


def run(capsys, args):
    code = track_quality.main(args)
    return code, capsys.readouterr().out.splitlines()


def test_short_run_compares_every_target(capsys):
    code, lines = run(capsys, ["--short", "--strict"])
    verdicts = [LINE.match(line) for line in lines if LINE.match(line)]
    assert len(verdicts) == 9
    assert {(m.group(2), m.group(3)) for m in verdicts} == {
        (page, figure) for page in ("lower", "middle", "upper")
        for figure in ("distance", "excess", "soft reads")}
    misses = sum(m.group(1) == "MISS" for m in verdicts)
    assert lines[-1].startswith(f"{misses} of 9 targets missed")
    assert code == (1 if misses else 0)


def test_run_without_strict_exits_zero(capsys):
    code, lines = run(capsys, ["--pages", "1", "--steps", "4"])
    assert code == 0
    assert sum(bool(LINE.match(line)) for line in lines) == 9
