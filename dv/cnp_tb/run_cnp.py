#!/usr/bin/env python3
"""Generates the check-node vectors while both testbenches build, then runs every test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

sys.path.insert(0, str(REPO / "dv"))
from run_tests import default_jobs, make_flags  # noqa: E402

BENCHES = {"ecn": "tb_ecn", "cnp": "tb_cnp"}
BUILD_TIMEOUT = 900
# Nearly all of the suite's time is the two builds, and its tests run for seconds, so
# the C++ is compiled without optimization
BUILD_LEVEL = "-O0"
GEN_TIMEOUT = 900


def rtl_sources():
    rtl = REPO / "rtl"
    files = [rtl / "pkg" / "vy_pkg.sv", rtl / "pkg" / "vy_gf_pkg.sv"]
    files += sorted((rtl / "common").glob("*.sv"))
    files += sorted((rtl / "cnp").glob("*.sv"))
    # Proof properties bound into the units
    formal = REPO / "dv" / "formal"
    files += [formal / "ecn" / "vy_ecn_invariants.sv", formal / "sel" / "vy_sel6of16_contract.sv",
              formal / "sel" / "vy_sel6of16_ranks.sv"]
    return files


def build_env(build_dir):
    """Compiles through ccache when it is installed, with the cache in the build folder."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
    return env


def build(bench, build_dir, jobs, coverage):
    obj = build_dir / f"obj_{bench}"
    log = build_dir / f"build_{bench}.log"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", str(jobs),
           "--timescale", "1ns/1ps", "-Wno-fatal",
           *(["--coverage-line", "--coverage-user"] if coverage else []), *make_flags(BUILD_LEVEL),
           "--top-module", bench, "--Mdir", str(obj), "-o", bench,
           f"+incdir+{REPO / 'rtl' / 'common'}",
           *map(str, rtl_sources()), str(HERE / f"{bench}.sv")]
    try:
        proc = subprocess.run(cmd, cwd=build_dir, capture_output=True, text=True,
                              timeout=BUILD_TIMEOUT, env=build_env(build_dir))
    except subprocess.TimeoutExpired:
        log.write_text("build timed out\n")
        return None, "build timed out"
    log.write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0:
        first = next((l for l in (proc.stdout + proc.stderr).splitlines() if "%Error" in l), "see log")
        return None, f"build error: {first.strip()}"
    warnings = len(re.findall(r"^%Warning", proc.stdout + proc.stderr, re.M))
    return obj / bench, warnings


def run_test(binary, name, seed, build_dir, timeout, coverage):
    log = build_dir / f"{name}.log"
    cmd = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+vectors={build_dir / (name + '.vec')}", f"+test={name}"]
    data = build_dir / "coverage" / f"{name}.dat"
    if coverage:
        data.unlink(missing_ok=True)
        cmd.append(f"+verilator+coverage+file+{data}")
    start = time.monotonic()
    try:
        proc = subprocess.run(cmd, cwd=build_dir, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        log.write_text("time-out\n")
        return False, f"time-out after {timeout} s"
    seconds = time.monotonic() - start
    out = proc.stdout + proc.stderr
    log.write_text(out)
    result = re.search(rf"^RESULT {re.escape(name)} (PASS|FAIL) ?(.*)$", out, re.M)
    if result and result.group(1) == "PASS" and proc.returncode == 0:
        if coverage and not data.is_file():
            return False, f"no coverage data written to {data}"
        return True, f"{result.group(2)}  ({seconds:.0f} s)"
    if result:
        reason = result.group(2)
    else:
        lines = [l for l in out.splitlines() if l.strip() and not l.startswith("- ")]
        reason = f"exit code {proc.returncode}, no result" + (f": {lines[-1].strip()}" if lines else "")
    first_error = next((l for l in out.splitlines() if l.startswith("ERROR") or "%Error" in l), None)
    if first_error and first_error not in reason:
        reason += f"; first: {first_error.strip()}"
    return False, reason


def generate(build_dir, only, jobs):
    gen = [sys.executable, str(HERE / "gen_cnp_vectors.py"), "--out", str(build_dir),
           "--jobs", str(jobs)]
    if only:
        gen += ["--only", *only]
    try:
        proc = subprocess.run(gen, capture_output=True, text=True, timeout=GEN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, "vector generation timed out"
    return proc.returncode == 0, (proc.stderr.strip().splitlines() or ["no output"])[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "cnp_tb")
    parser.add_argument("--only", nargs="*", help="run these tests only")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test")
    parser.add_argument("--jobs", type=int, default=0,
                        help="tests run at once, and build jobs, default one per core within "
                             "the free memory")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one data file per test")
    args = parser.parse_args()
    jobs = args.jobs if args.jobs > 0 else default_jobs()
    build_dir = args.build_dir.resolve()
    if args.coverage:
        build_dir = build_dir / "coverage_build"
    (build_dir / "coverage").mkdir(parents=True, exist_ok=True)

    # Vectors are generated while both benches build
    with ThreadPoolExecutor(3) as pool:
        gen_job = pool.submit(generate, build_dir, args.only, jobs)
        build_jobs = {kind: pool.submit(build, bench, build_dir, jobs, args.coverage)
                      for kind, bench in BENCHES.items()}
        gen_ok, gen_msg = gen_job.result()
        builds = {kind: job.result() for kind, job in build_jobs.items()}
    if not gen_ok:
        print(f"FAIL vector generation: {gen_msg}")
        print("0 passed, 1 failed")
        return 1

    tests = []
    for line in (build_dir / "manifest.txt").read_text().splitlines():
        if not line.strip():
            continue
        kind, name, seed, *_ = line.split()
        tests.append((kind, name, int(seed)))

    missing = sorted(set(args.only or []) - {name for _, name, _ in tests})
    if not tests or missing:
        print(f"FAIL no such test: {' '.join(missing) or 'none selected'}")
        print(f"0 passed, {max(1, len(missing))} failed")
        return 1

    passed = failed = 0
    runs = {}
    with ThreadPoolExecutor(jobs) as pool:
        for kind, name, seed in tests:
            binary, _ = builds[kind]
            if binary is not None:
                runs[name] = pool.submit(run_test, binary, name, seed, build_dir, args.timeout,
                                         args.coverage)
        for kind, name, seed in tests:
            binary, info = builds[kind]
            if binary is None:
                ok, detail = False, info
            else:
                ok, detail = runs[name].result()
            passed += ok
            failed += not ok
            print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}", flush=True)

    for kind, bench in BENCHES.items():
        binary, info = builds[kind]
        if binary is not None and info:
            print(f"note: {info} Verilator warnings in {bench}, see {build_dir / f'build_{bench}.log'}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
