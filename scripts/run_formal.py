#!/usr/bin/env python3
"""Runs every dv/formal/*/*.sby with SymbiYosys and prints one line per proof."""

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TOOLS = ["sby", "yosys"]
# Programs behind the engines and solvers of the [engines] sections
ENGINE_TOOLS = {"smtbmc": "yosys-smtbmc", "abc": "yosys-abc", "btor": "btormc"}
SOLVER_TOOLS = {"yices": "yices-smt2", "boolector": "boolector", "bitwuzla": "bitwuzla",
                "z3": "z3", "btormc": "btormc"}
# A proof can take a few GB in the solver
PROOF_MEMORY = 2 << 30
MAX_PROOFS = 4

sys.path.insert(0, str(REPO / "dv"))
from run_tests import default_jobs  # noqa: E402


def engine_tools(text):
    """Programs that the [engines] section of a .sby file runs."""
    section = re.search(r"^\[engines\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    tools = set()
    for line in (section.group(1) if section else "").splitlines():
        words = [word for word in line.split(":")[-1].split() if not word.startswith("-")]
        if not words:
            continue
        tools.add(ENGINE_TOOLS.get(words[0], words[0]))
        if words[0] == "smtbmc":
            tools.add(SOLVER_TOOLS.get(words[1] if len(words) > 1 else "yices"))
    return tools - {None}


def option(text, key):
    found = re.search(rf"^\s*(?:\w+:\s*)?{key}\s+(\S+)", text, re.M)
    return found.group(1) if found else "-"


def tasks_of(text):
    tasks = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", text, re.M | re.S)
    return tasks.group(1).split() if tasks else []


def prove(sby, build, timeout, jobs):
    name = f"{sby.parent.name}/{sby.stem}"
    text = sby.read_text()
    workdir = build / sby.parent.name / sby.stem
    workdir.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    count = len(tasks_of(text)) or 1
    proc = subprocess.Popen(["sby", "-f", "-j", str(jobs), "--prefix", str(workdir), str(sby)],
                            cwd=sby.parent,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=timeout)
        status = re.findall(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)", out)
        # Every task must end, and every one must pass
        worst = [kind for kind in ("FAIL", "ERROR", "TIMEOUT", "UNKNOWN") if kind in status]
        result = worst[0] if worst else "PASS" if len(status) == count else "ERROR"
        if result == "PASS" and proc.returncode != 0:
            result = "ERROR"
    except subprocess.TimeoutExpired:
        # The solvers run in the proof's own process group
        os.killpg(proc.pid, signal.SIGKILL)
        out, _ = proc.communicate()
        result = "TIMEOUT"
    seconds = time.monotonic() - start
    (build / sby.parent.name / f"{sby.stem}.out").write_text(out)
    return name, option(text, "mode"), option(text, "depth"), result, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=0,
                        help="solver processes at once, default one per core within the free memory")
    # The vy_rrc proof takes about 500 s on a loaded 8-core machine, so a proof gets twice
    # that before it counts as undecided
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per proof")
    parser.add_argument("--known-fail", action="append", default=[], metavar="DIR/NAME",
                        help="leave this proof out, or with --run-known report its failure apart")
    parser.add_argument("--run-known", action="store_true",
                        help="also run the proofs given with --known-fail")
    args = parser.parse_args()

    proofs = sorted((REPO / "dv" / "formal").glob("*/*.sby"))
    if not proofs:
        print("ERROR no .sby file under dv/formal")
        return 1
    tools = set(TOOLS).union(*(engine_tools(sby.read_text()) for sby in proofs))
    missing = sorted(tool for tool in tools if shutil.which(tool) is None)
    if missing:
        print(f"ERROR missing tools: {' '.join(missing)}")
        return 1

    names = {f"{sby.parent.name}/{sby.stem}" for sby in proofs}
    unknown = sorted(set(args.known_fail) - names)
    if unknown:
        print(f"ERROR no such proof: {' '.join(unknown)}")
        return 1
    skipped = [sby for sby in proofs
               if f"{sby.parent.name}/{sby.stem}" in args.known_fail and not args.run_known]
    proofs = [sby for sby in proofs if sby not in skipped]

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    # Up to four proofs at once, sharing the jobs among their tasks. The longest go first,
    # by the times of the last run, else by their number of tasks.
    history_file = build / "proof_times.json"
    try:
        history = json.loads(history_file.read_text())
    except (OSError, ValueError):
        history = {}
    jobs = args.jobs if args.jobs > 0 else default_jobs(PROOF_MEMORY)
    at_once = max(1, min(jobs, MAX_PROOFS, len(proofs)))
    task_jobs = max(1, -(-jobs // at_once))

    def expected(sby):
        name = f"{sby.parent.name}/{sby.stem}"
        return history.get(name, 0), len(tasks_of(sby.read_text()))

    order = sorted(proofs, key=expected, reverse=True)
    with ThreadPoolExecutor(max_workers=at_once) as pool:
        done = dict(zip(order, pool.map(lambda sby: prove(sby, build, args.timeout, task_jobs),
                                        order)))
    results = [done[sby] for sby in proofs]
    history.update({name: round(seconds, 1) for name, _, _, result, seconds in results
                    if result == "PASS"})
    history_file.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    failed, known = [], [f"{sby.parent.name}/{sby.stem}" for sby in skipped]
    for sby in skipped:
        print(f"{sby.parent.name + '/' + sby.stem:<24} not run (known failure)")
    for name, mode, depth, result, seconds in results:
        note = ""
        if result != "PASS":
            if name in args.known_fail:
                known.append(name)
                note = "  (known failure)"
            else:
                failed.append(name)
        print(f"{name:<24} {mode:<6} depth {depth:<4} {result:<8} {seconds:7.1f} s{note}")
    if known:
        print(f"{len(known)} known failures: {' '.join(known)}")
    passed = sum(result == "PASS" for _, _, _, result, _ in results)
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
