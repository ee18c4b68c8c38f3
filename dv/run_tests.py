#!/usr/bin/env python3
"""Run every test suite of the project at the same time and print one combined count."""
import argparse
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
COUNT = re.compile(r"(\d+) passed(?:, (\d+) failed)?")
PYTEST = re.compile(r"(?:(\d+) failed, )?(\d+) passed")

# Top-level cases that fail on the current RTL, listed in doc/verification.rst, each
# with a regular expression that its output must match, so that it fails for that
# reason only
KNOWN_FAIL = {}

# Tracker cases that fail on the current RTL, listed in doc/track_verification.rst
TRACK_KNOWN_FAIL = []

# Memory of one job: a top-level simulation takes under 50 MB, but a build beside it
# takes about 1 GB for Verilator and 0.5 GB for each compiler
JOB_MEMORY = 1 << 30


def default_jobs(job_memory=JOB_MEMORY):
    """One job per core, fewer when the free memory is short."""
    cores = len(os.sched_getaffinity(0))
    try:
        with open("/proc/meminfo") as meminfo:
            free = next(int(line.split()[1]) << 10 for line in meminfo
                        if line.startswith("MemAvailable:"))
    except (OSError, StopIteration, ValueError):
        return cores
    return max(1, min(cores, free // job_memory))


# clang compiles the generated C++ about three times faster than GCC, in half the
# memory, so the Verilator builds use it where it is installed
CLANG = "clang++-19"


def make_flags(level):
    """Verilator -MAKEFLAGS that compile the C++ at this level and run-once code at -O0."""
    flags = [f"OPT_FAST={level}", f"OPT_GLOBAL={level}", "OPT_SLOW=-O0"]
    clang = shutil.which(CLANG)
    if clang:
        # libstdc++ offers coroutines to clang only in C++20
        flags += [f"CXX={clang}", f"LINK={clang}", "CFG_CXXFLAGS_COROUTINES=-std=gnu++20"]
    return ["-MAKEFLAGS", " ".join(flags)]


def suites(build, jobs, coverage):
    """(name, command, time-out in seconds, niceness) of every suite. Each one prints a
    closing 'N passed, M failed' line, or pytest's own."""
    benches = build / "coverage" if coverage else build
    extra = ["--coverage"] if coverage else []
    # The top-level suite takes longest, so the others run at a lower priority
    return [
        ("model", [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "dv/model/tests"],
         1200, 5),
        ("cnp", [sys.executable, "dv/cnp_tb/run_cnp.py", "--build-dir", str(benches / "cnp_tb"),
                 "--jobs", jobs, *extra], 1200, 5),
        ("top", [sys.executable, "dv/tb/run_top.py", "--build", str(benches / "top"),
                 "--jobs", jobs, *extra,
                 *(f"--known-fail={name}={reason}" for name, reason in KNOWN_FAIL.items())],
         3000, 0),
        ("track", [sys.executable, "dv/track_tb/run_track.py", "--build", str(benches / "track"),
                   "--jobs", jobs, *extra, *(f"--known-fail={name}" for name in TRACK_KNOWN_FAIL)],
         1200, 5),
    ]


def counts(output):
    """(passed, failed) from the last line that counts passes, or None."""
    lines = [line for line in output.splitlines() if "passed" in line]
    if not lines:
        return None
    match = COUNT.search(lines[-1])
    if match and "failed" in lines[-1] and match.group(2) is not None:
        return int(match.group(1)), int(match.group(2))
    match = PYTEST.search(lines[-1])
    if match:
        return int(match.group(2)), int(match.group(1) or 0)
    return None


def run(name, cmd, timeout, nice):
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, errors="replace", timeout=timeout,
                              preexec_fn=(lambda: os.nice(nice)) if nice else None)
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        return output + f"\n== {name}: timed out after {timeout} s\n", 0, 1
    output = proc.stdout
    result = counts(output)
    passed, failed = result or (0, 0)
    if result is None:
        output += f"\n== {name}: no result line, counted as a failure"
        failed += 1
    elif proc.returncode != 0 and failed == 0:
        output += f"\n== {name}: exit code {proc.returncode}, counted as a failure"
        failed += 1
    output += f"\n== {name}: {passed} passed, {failed} failed in {time.monotonic() - start:.0f} s"
    return output, passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=0,
                        help="jobs of each suite, default one per core within the free memory")
    parser.add_argument("--coverage", action="store_true",
                        help="run both testbenches on coverage builds, data under BUILD/coverage")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    jobs = str(args.jobs if args.jobs > 0 else default_jobs())

    # Suites run side by side, each one's output is printed whole once it ends
    lock = threading.Lock()
    totals = [0, 0]

    def run_suite(name, cmd, timeout, nice):
        with lock:
            print(f"== {name}: {' '.join(cmd)}", flush=True)
        output, passed, failed = run(name, cmd, timeout, nice)
        with lock:
            print(output.strip(), flush=True)
            totals[0] += passed
            totals[1] += failed

    # The time-outs are set for 8 cores, so they stretch on a smaller machine
    stretch = max(1, 8 // len(os.sched_getaffinity(0)))
    start = time.monotonic()
    threads = [threading.Thread(target=run_suite, args=(name, cmd, timeout * stretch, nice))
               for name, cmd, timeout, nice in suites(build, jobs, args.coverage)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    print(f"== all suites in {time.monotonic() - start:.0f} s")
    print(f"{totals[0]} passed, {totals[1]} failed")
    return 1 if totals[1] else 0


if __name__ == "__main__":
    sys.exit(main())
