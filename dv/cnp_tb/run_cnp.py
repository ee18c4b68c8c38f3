#!/usr/bin/env python3
"""Generates the check-node vectors, builds both testbenches and runs every test."""

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent

BENCHES = {"ecn": "tb_ecn", "cnp": "tb_cnp"}
BUILD_TIMEOUT = 900
GEN_TIMEOUT = 900


def rtl_sources():
    rtl = REPO / "rtl"
    files = [rtl / "pkg" / "vy_pkg.sv", rtl / "pkg" / "vy_gf_pkg.sv"]
    files += sorted((rtl / "common").glob("*.sv"))
    files += sorted((rtl / "cnp").glob("*.sv"))
    return files


def build(bench, build_dir):
    obj = build_dir / f"obj_{bench}"
    log = build_dir / f"build_{bench}.log"
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", "8",
           "--timescale", "1ns/1ps", "-Wno-fatal",
           "--top-module", bench, "--Mdir", str(obj), "-o", bench,
           f"+incdir+{REPO / 'rtl' / 'common'}",
           *map(str, rtl_sources()), str(HERE / f"{bench}.sv")]
    try:
        proc = subprocess.run(cmd, cwd=build_dir, capture_output=True, text=True, timeout=BUILD_TIMEOUT)
    except subprocess.TimeoutExpired:
        log.write_text("build timed out\n")
        return None, "build timed out"
    log.write_text(proc.stdout + proc.stderr)
    if proc.returncode != 0:
        first = next((l for l in (proc.stdout + proc.stderr).splitlines() if "%Error" in l), "see log")
        return None, f"build error: {first.strip()}"
    warnings = len(re.findall(r"^%Warning", proc.stdout + proc.stderr, re.M))
    return obj / bench, warnings


def run_test(binary, name, seed, build_dir, timeout):
    log = build_dir / f"{name}.log"
    cmd = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
           f"+vectors={build_dir / (name + '.vec')}", f"+test={name}"]
    try:
        proc = subprocess.run(cmd, cwd=build_dir, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        log.write_text("time-out\n")
        return False, f"time-out after {timeout} s"
    out = proc.stdout + proc.stderr
    log.write_text(out)
    result = re.search(rf"^RESULT {re.escape(name)} (PASS|FAIL) ?(.*)$", out, re.M)
    if result and result.group(1) == "PASS" and proc.returncode == 0:
        return True, result.group(2)
    if result:
        reason = result.group(2)
    else:
        lines = [l for l in out.splitlines() if l.strip() and not l.startswith("- ")]
        reason = f"exit code {proc.returncode}, no result" + (f": {lines[-1].strip()}" if lines else "")
    first_error = next((l for l in out.splitlines() if l.startswith("ERROR") or "%Error" in l), None)
    if first_error and first_error not in reason:
        reason += f"; first: {first_error.strip()}"
    return False, reason


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", type=Path, default=REPO / "build" / "cnp_tb")
    parser.add_argument("--only", nargs="*", help="run these tests only")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per test")
    args = parser.parse_args()
    build_dir = args.build_dir.resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    gen = [sys.executable, str(HERE / "gen_cnp_vectors.py"), "--out", str(build_dir)]
    if args.only:
        gen += ["--only", *args.only]
    try:
        proc = subprocess.run(gen, capture_output=True, text=True, timeout=GEN_TIMEOUT)
        gen_ok = proc.returncode == 0
        gen_msg = (proc.stderr.strip().splitlines() or ["no output"])[-1]
    except subprocess.TimeoutExpired:
        gen_ok, gen_msg = False, "vector generation timed out"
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

    with ThreadPoolExecutor(2) as pool:
        builds = dict(zip(BENCHES, pool.map(lambda b: build(BENCHES[b], build_dir), BENCHES)))

    passed = failed = 0
    jobs = {}
    with ThreadPoolExecutor(8) as pool:
        for kind, name, seed in tests:
            binary, _ = builds[kind]
            if binary is not None:
                jobs[name] = pool.submit(run_test, binary, name, seed, build_dir, args.timeout)
        for kind, name, seed in tests:
            binary, info = builds[kind]
            if binary is None:
                ok, detail = False, info
            else:
                ok, detail = jobs[name].result()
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
