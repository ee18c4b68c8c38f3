#!/usr/bin/env python3
"""Judge the port trace of a job-flow case against the job-flow model."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from vy_model.jobflow import NEVER, OUTCOME_NAMES, PAGES, FlowModel  # noqa: E402
from vy_model.profile_slots import profile_register  # noqa: E402
from vy_model.profiles import load as load_profile  # noqa: E402
from vy_model.regmap import REG  # noqa: E402
from vy_model.scriptflow import ScriptModel, label_pages  # noqa: E402

SHOWN = 30
RESPONSES = {"OKAY": 0, "SLVERR": 2}


def check_same_end(model, groups):
    """Every group of plan jobs must end in one cycle, each with its own outcome, so
    that an aimed case cannot miss its coincidence unnoticed. A job given with a third
    field must end that many cycles after the others. Returns the proof lines."""
    jobs = {job.plan: job for job in model.jobs}
    proof = []
    for group in groups:
        ends = []
        for plan, name, *later in group:
            job = jobs.get(plan)
            if job is None or not job.allowed:
                model.error(f"same end: job {plan} has no end in the model")
                continue
            outcome = OUTCOME_NAMES[job.allowed[0][0]]
            lo, hi = job.end_window
            if outcome != name or lo != hi or lo >= NEVER:
                model.error(f"same end: job {plan} (tag {job.tag}) ends {outcome} at cycle "
                            f"{lo if lo < NEVER else 'never'}, the case aims at {name} in one exact cycle")
                continue
            ends.append((lo, plan, job.tag, name, later[0] if later else 0))
        if len(ends) != len(group):
            continue
        text = ", ".join(f"job {plan} tag {tag} {name} at {end}" for end, plan, tag, name, _ in ends)
        if len({end - delay for end, _, _, _, delay in ends}) != 1:
            model.error(f"same end: {text}, not in one cycle")
        else:
            proof.append(f"same end: {text}")
    return proof


def check_mark_aims(model, aims):
    """Every aimed abort mark must fall the named number of cycles after the timer
    expiry of its job's read at that step, in a cycle in which the read loads, so that
    a case that drifts off its race fails. Returns the proof lines."""
    jobs = {job.plan: job for job in model.jobs}
    proof = []
    for aim in aims:
        plan, step, delta = aim["job"], aim["step"], aim["delta"]
        job = jobs.get(plan)
        if job is None:
            model.error(f"mark aim: job {plan} is not in the trace")
            continue
        name = f"mark aim: job {plan} (tag {job.tag}) step {step}"
        expiry = model.slots.get((plan, step), NEVER)
        if expiry >= NEVER:
            # A job marked before it reaches its limit takes no turn, so the aim is
            # measured from the cycle in which it reaches the limit
            expiry = min((c["reached"] for c in model.candidates if c["key"] == (plan, step)),
                         default=NEVER)
        marks = model.marks_for(job, job.created)
        pages = job.pages.get(step, [])[:PAGES[step]]
        if expiry >= NEVER or not marks or not pages:
            model.error(f"{name}: needs a timer expiry, an abort mark and pages of the read, the "
                        f"model has expiry {expiry if expiry < NEVER else 'never'}, marks {marks} "
                        f"and {len(pages)} pages")
            continue
        mark = marks[0]
        complete = pages[-1].taken_last if len(pages) == PAGES[step] else NEVER
        first = pages[0].taken_first
        outcome = OUTCOME_NAMES[job.allowed[0][0]] if job.allowed else "no outcome"
        text = (f"{name}: abort mark at {mark}, timer expiry at {expiry}, read loading from {first} "
                f"to {complete if complete < NEVER else 'never'}, ends {outcome} at {job.end_window[0]}")
        if mark - expiry != delta or not first <= mark < complete:
            model.error(f"{text}, the case aims at the mark {delta:+d} cycles from the expiry while "
                        f"the read loads")
        else:
            proof.append(text)
    return proof


def event_cycle(model, job, step, event):
    """Cycle of the job's first event of a kind at a step, from the model, or NEVER."""
    pages = job.pages.get(step, [])[:PAGES[step]]
    if event == "mark":
        return min(model.marks_for(job, job.created), default=NEVER)
    if event == "response":
        return min((rsp["cycle"] for s, rsp in job.responses if s == step and rsp["error"]), default=NEVER)
    if event == "input_error":
        return min((page.error for page in pages if page.error is not None), default=NEVER)
    if event == "expiry":
        expiry = model.slots.get((job.plan, step), NEVER)
        if expiry >= NEVER:
            expiry = min((c["reached"] for c in model.candidates if c["key"] == (job.plan, step)),
                         default=NEVER)
        return expiry
    raise ValueError(f"unknown event {event}")


def check_event_aims(model, aims):
    """Every aimed event must fall the named number of cycles after the base event of
    the same read, so that a case that drifts off its meeting fails. An aim can also
    name whether the read loads in the cycle of the event, and the cycle of the job's
    end counted from the base. Returns the proof lines."""
    jobs = {job.plan: job for job in model.jobs}
    proof = []
    for aim in aims:
        plan, step, event, base, delta = aim["job"], aim["step"], aim["event"], aim["base"], aim["delta"]
        job = jobs.get(plan)
        if job is None:
            model.error(f"event aim: job {plan} is not in the trace")
            continue
        name = f"event aim: job {plan} (tag {job.tag}) step {step}"
        at, since = event_cycle(model, job, step, event), event_cycle(model, job, step, base)
        if max(at, since) >= NEVER:
            model.error(f"{name}: needs a {event} and a {base}, the model has "
                        f"{at if at < NEVER else 'none'} and {since if since < NEVER else 'none'}")
            continue
        pages = job.pages.get(step, [])[:PAGES[step]]
        whole = len(pages) == PAGES[step] and all(page.error is None for page in pages)
        first = pages[0].taken_first if pages and pages[0].error != pages[0].taken_first else NEVER
        complete = pages[-1].taken_last if whole else NEVER
        loads = first <= at < complete
        outcome = OUTCOME_NAMES[job.allowed[0][0]] if job.allowed else "no outcome"
        end = job.end_window[0]
        text = (f"{name}: {event} at {at}, {base} at {since}, read "
                f"{'loading' if loads else 'not loading'} then, ends {outcome} at "
                f"{end if end < NEVER else 'never'}")
        missed = []
        if at - since != delta:
            missed.append(f"{event} {delta:+d} cycles from the {base}")
        if "loading" in aim and loads != aim["loading"]:
            missed.append(f"the read {'loading' if aim['loading'] else 'not loading'} then")
        if "end" in aim and end - since != aim["end"]:
            missed.append(f"the end {aim['end']:+d} cycles from the {base}")
        if missed:
            model.error(f"{text}, the case aims at {' and '.join(missed)}")
        else:
            proof.append(text)
    return proof


def register_name(reg, addr):
    found = profile_register(reg, addr)
    if found is None:
        return f"0x{addr:04x}"
    slot, kind, row, entry = found
    if kind == "ro":
        kind = "status" if addr == reg["REG_PROF_STATUS"](slot) else "timing"
    fields = [slot] + [k for k in (row, entry) if k is not None]
    return f"PROF_{kind.upper()}({', '.join(map(str, fields))})"


def check_write_aims(model, aims):
    """Every aimed profile write must meet the event the case aims it at, and the model
    must allow it exactly the response the case names, so that a write that misses its
    cycle fails instead of passing under a looser rule. Returns the proof lines."""
    book = getattr(model, "book", None)
    if book is None:
        if aims:
            model.error("write aims: the model followed no profile write")
        return []
    jobs = {job.plan: job for job in model.jobs}
    proof = []
    for aim in aims:
        addr, nth, want = aim["addr"], aim["nth"], RESPONSES[aim["resp"]]
        name = f"{register_name(model.reg, addr)} write {nth}"
        writes = [w for w in model.writes if w["addr"] == addr]
        verdict = next((v for v in book.verdicts if nth < len(writes) and v["write"] is writes[nth]), None)
        if verdict is None:
            model.error(f"write aim: {name} is not in the trace")
            continue
        x, slot = verdict["x"], verdict["slot"]
        busy, maybe = book.committing(x, verdict["era"])
        holders = verdict["holders"]
        reason = aim["reason"]
        missed = []
        if reason == "handshake":
            job = jobs.get(aim["job"])
            handshake = job.packet.accepted if job is not None and job.packet is not None else None
            if handshake is None or x != handshake + aim["offset"]:
                missed.append(f"executed in {x}, the status handshake of job {aim['job']} is {handshake}")
            elif holders != ([job] if aim["offset"] == 0 else []):
                missed.append(f"the jobs of slot {slot} live are plan jobs {[h.plan for h in holders]}")
            where = f"H + {aim['offset']} of job {aim['job']} (tag {job.tag if job else '?'})"
        elif reason == "live":
            if not holders:
                missed.append("no job of its slot is live")
            where = f"while plan jobs {', '.join(str(h.plan) for h in holders)} reference slot {slot}"
        elif reason == "committing":
            if slot not in busy:
                missed.append(f"slot {slot} is not surely committing")
            where = f"while slot {slot} commits"
        elif reason == "other":
            if not busy - {slot} or slot in busy | maybe:
                missed.append(f"no other slot is surely committing alone (slots {sorted(busy | maybe)})")
            where = f"while slot {', '.join(map(str, sorted(busy - {slot})))} commits"
        else:
            if busy or maybe:
                missed.append(f"slots {sorted(busy | maybe)} may be committing")
            where = "with no commit"
        if reason in ("live", "other", "idle") and (slot in busy | maybe):
            missed.append(f"slot {slot} may be committing")
        if reason in ("committing", "other", "idle") and holders:
            missed.append(f"plan jobs {[h.plan for h in holders]} reference slot {slot}")
        if verdict["allowed"] != {want}:
            missed.append(f"the model allows responses {sorted(verdict['allowed'])}")
        if missed:
            model.error(f"write aim: {name} at {x} aimed {reason} with {aim['resp']}: {'; '.join(missed)}")
        else:
            proof.append(f"write aim: {name} executed at {x}, {where}, {aim['resp']}")
    return proof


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
    proof = check_same_end(model, config.get("same_end", []))
    proof += check_write_aims(model, config.get("write_aims", []))
    proof += check_mark_aims(model, config.get("mark_aims", []))
    proof += check_event_aims(model, config.get("event_aims", []))

    for note in model.notes:
        print(f"note: {note}")
    for line in proof:
        print(line)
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
               f"accesses={model.checked_accesses} registers={model.register_reads} "
               f"errors={len(model.errors)}")
    summary += f" limited_runs={len(model.limited_runs)}"
    if config.get("aims") or any(model.profile_counts.values()):
        print("profile events: " + " ".join(f"{k}={v}" + (f"/{config['aims'][k]}" if k in config.get("aims", {}) else "")
                                            for k, v in model.profile_counts.items()))
    print(("PASS " if not model.errors else "FAIL ") + summary)
    return 0 if not model.errors else 1


if __name__ == "__main__":
    sys.exit(main())
