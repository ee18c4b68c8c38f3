#!/usr/bin/env python3
"""Run every test suite of the project and print one combined count."""
import argparse
import re
import subprocess
import sys
import time

COUNT = re.compile(r"(\d+) passed(?:, (\d+) failed)?")
PYTEST = re.compile(r"(?:(\d+) failed, )?(\d+) passed")

# Top-level cases that fail on the current RTL, listed in doc/verification.rst
KNOWN_FAIL = ("race_abort_iteration",)


def run(name, cmd, timeout):
    print(f"== {name}: {' '.join(cmd)}", flush=True)
    start = time.time()
    try:
        proc = subprocess.run(cmd, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        print(f"== {name}: timed out after {timeout} s")
        return 0, 1
    output = proc.stdout + proc.stderr
    print(output.rstrip())
    lines = [line for line in output.splitlines() if "passed" in line]
    passed = failed = 0
    parsed = False
    if lines:
        last = lines[-1]
        if name == "model":
            match = PYTEST.search(last)
            if match:
                failed, passed = int(match.group(1) or 0), int(match.group(2))
                parsed = True
        else:
            match = COUNT.search(last)
            if match:
                passed, failed = int(match.group(1)), int(match.group(2) or 0)
                parsed = True
    if not parsed:
        print(f"== {name}: no result line, counted as a failure")
        failed += 1
    elif proc.returncode != 0 and failed == 0:
        print(f"== {name}: exit code {proc.returncode}, counted as a failure")
        failed += 1
    print(f"== {name}: {passed} passed, {failed} failed in {time.time() - start:.0f} s", flush=True)
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", default="8")
    args = parser.parse_args()
    suites = [
        ("model", [sys.executable, "-m", "pytest", "-q", "dv/model/tests"], 600),
        ("cnp", [sys.executable, "dv/cnp_tb/run_cnp.py"], 1200),
        ("top", [sys.executable, "dv/tb/run_top.py"]
         + [f"--known-fail={name}" for name in KNOWN_FAIL], 3000),
    ]
    total_passed = total_failed = 0
    for name, cmd, timeout in suites:
        passed, failed = run(name, cmd, timeout)
        total_passed += passed
        total_failed += failed
    print(f"{total_passed} passed, {total_failed} failed")
    return 1 if total_failed else 0


if __name__ == "__main__":
    sys.exit(main())
