#!/usr/bin/env python3
"""Judge the port trace of a job-flow case against the job-flow model."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model.jobflow import FlowModel  # noqa: E402
from vy_model.profiles import load as load_profile  # noqa: E402
from vy_model.regmap import REG  # noqa: E402
from vy_model.scriptflow import ScriptModel, label_pages  # noqa: E402

SHOWN = 30


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--vectors", type=Path, required=True)
    parser.add_argument("--trace", type=Path, help="default: trace.txt of the vector folder")
    args = parser.parse_args()

    config = json.loads((args.vectors / "model.json").read_text())
    trace = args.trace or args.vectors / "trace.txt"
    if not trace.is_file():
        print(f"ERROR no trace {trace}")
        print(f"FAIL {config['name']}: no trace")
        return 1
    with np.load(args.vectors / "decisions.npz") as data:
        decisions = {key: data[key] for key in data.files}
    profiles = {slot: load_profile(name) for slot, name in config["slots"].items()}

    lines = trace.read_text().splitlines()
    # Directed scripts name their pages by label
    if "page_jobs" in config:
        model = ScriptModel(config, decisions, profiles, REG)
        lines = label_pages(lines, config["page_jobs"])
    else:
        model = FlowModel(config, decisions, profiles, REG)
    model.load_trace(lines)
    model.run()

    for note in model.notes:
        print(f"note: {note}")
    for text in model.errors[:SHOWN]:
        print(f"ERROR {text}")
    if len(model.errors) > SHOWN:
        print(f"ERROR {len(model.errors) - SHOWN} further errors not shown")
    outcomes = " ".join(f"{k}={v}" for k, v in sorted(model.outcomes.items()))
    summary = (f"{config['name']}: jobs={len(model.jobs)}/{len(config['jobs'])} packets={len(model.packets)} "
               f"requests={len(model.requests)} resets={len(model.resets)} most_live={model.most_live} "
               f"most_queued={model.most_queued} {outcomes} "
               f"latency={model.checked_latency} checked {model.deviations} off "
               f"counters={model.counter_reads} read {model.inexact_counts} as a range "
               f"replays={model.replays} timed: status_only={model.checked_beats} "
               f"decisions={model.checked_decisions} bounded={model.checked_bounds} "
               f"presented={model.checked_requests} dropped={model.checked_drops} "
               f"errors={len(model.errors)}")
    summary += f" limited_runs={len(model.limited_runs)}"
    print(("PASS " if not model.errors else "FAIL ") + summary)
    return 0 if not model.errors else 1


if __name__ == "__main__":
    sys.exit(main())
