"""Drifting channel and the short tracking-quality run."""

import re

import numpy as np
import pytest

import track_quality
from vy_model.channel import OFFSET_UNIT, TlcChannel
from vy_track_model.drift import DriftingTlcChannel

LINE = re.compile(r"^(PASS|MISS) (13|22) dB (lower|middle|upper) (distance|excess|soft reads) ")
PAGES = ("lower", "middle", "upper")
FIGURES = ("distance", "excess", "soft reads")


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


def test_short_run_compares_every_target_at_both_snrs(capsys):
    code, lines = run(capsys, ["--short", "--strict", "--jobs", "2"])
    verdicts = [LINE.match(line) for line in lines if LINE.match(line)]
    assert len(verdicts) == 18
    assert {m.group(2, 3, 4) for m in verdicts} == {
        (snr, page, figure) for snr in ("13", "22") for page in PAGES for figure in FIGURES}
    misses = sum(m.group(1) == "MISS" for m in verdicts)
    assert lines[-1].startswith(f"{misses} of 18 targets missed")
    assert code == (1 if misses else 0)


def test_run_without_strict_exits_zero(capsys):
    code, lines = run(capsys, ["--pages", "1", "--steps", "4", "--snr", "22"])
    assert code == 0
    assert sum(bool(LINE.match(line)) for line in lines) == 9


def test_nearest_minimizer_breaks_ties():
    assert track_quality.nearest(np.array([-9, -8, -7, 3, 4]), 0) == 3
    assert track_quality.nearest(np.array([-9, -8, 5]), 2) == 5
    assert track_quality.nearest(np.array([-2, 2]), 0) == -2


def rows(*triples):
    return [dict(retention=retention, offset=offset, best=0, errors=errors, best_errors=best,
                 per_ref=best)
            for retention, (offset, errors, best) in enumerate(triples, 1)]


def verdict(run_rows):
    summary = track_quality.summarize(22.0, "upper", [run_rows])
    return [ok for _, ok in track_quality.verdicts(summary, len(run_rows))]


def test_excess_needs_no_errors_where_the_best_has_none():
    clean = [(9, 5, 0), (2, 0, 0), (2, 0, 0), (2, 0, 0), (4, 11, 10), (-4, 0, 0)]
    assert verdict(rows(*clean)) == [True, True, True]
    assert verdict(rows(*clean[:5], (-4, 1, 0))) == [True, False, False]
    assert verdict(rows(*clean[:4], (4, 12, 10), clean[5])) == [True, False, False]
    assert verdict(rows(*clean[:4], (5, 11, 10), clean[5])) == [False, True, False]
    # Misses before the fourth soft read count only against the soft reads
    assert verdict(rows((9, 5, 0), (9, 5, 0), *clean[2:])) == [True, True, True]
    assert verdict(rows((9, 5, 0), (9, 5, 0), (9, 5, 0), *clean[3:])) == [True, True, False]
    assert verdict(rows((9, 5, 0), (9, 5, 0), (9, 5, 0), (9, 5, 0), *clean[4:])) == [
        False, False, False]
