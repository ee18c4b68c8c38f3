#!/usr/bin/env python3
"""Builds the top-level testbench once and runs it on model vectors, one case at a time."""

import argparse
import json
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = ROOT / "dv" / "model" / "gen_vectors.py"
GENERATORS = {"gen_jobs": ROOT / "dv" / "model" / "gen_jobs.py",
              "gen_flow": ROOT / "dv" / "model" / "gen_flow.py"}
CHECKERS = {"check_flow": ROOT / "dv" / "model" / "check_flow.py"}


def run(command, timeout, log):
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=timeout)
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        log.write_text(output)
        return None, output, time.monotonic() - start
    log.write_text(result.stdout)
    return result.returncode, result.stdout, time.monotonic() - start


def newest_source():
    sources = [path for folder in ("rtl", "dv/tb") for path in (ROOT / folder).rglob("*")
               if path.is_file()]
    return max(path.stat().st_mtime for path in sources)


def build(build_dir, timeout):
    obj = build_dir / "tb_top"
    binary = obj / "tb_top"
    if binary.is_file() and binary.stat().st_mtime > newest_source():
        return binary
    command = [
        "verilator", "--binary", "--timing", "--assert", "-O3", "-j", "8",
        "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
        "-Wno-fatal", "--top-module", "tb_top", "-Mdir", str(obj), "-o", "tb_top",
        "-F", "rtl/vy_nbldpc.f", "-F", "dv/tb/tb_top.f",
    ]
    code, output, _ = run(command, timeout, build_dir / "build.log")
    if code != 0:
        tail = "\n".join(output.splitlines()[-20:])
        print(f"build failed ({'timeout' if code is None else f'exit {code}'}):\n{tail}")
        return None
    return binary


def last_line(output, prefixes):
    for line in reversed(output.splitlines()):
        if line.startswith(prefixes):
            return line
    return ""


def run_case(name, binary, args, build_dir):
    case_file = CASES / f"{name}.json"
    vectors = build_dir / "vectors" / name
    logs = build_dir / "logs"
    (logs / name).parent.mkdir(parents=True, exist_ok=True)
    if not case_file.is_file():
        return False, f"no case file {case_file.relative_to(ROOT)}"
    try:
        case = json.loads(case_file.read_text())
    except json.JSONDecodeError as error:
        return False, f"bad case file: {error}"

    generator = GENERATORS.get(case.get("generator"), GENERATOR)
    command = [sys.executable, str(generator), "--case", str(case_file), "--out", str(vectors)]
    code, output, _ = run(command, args.gen_timeout, logs / f"{name}.gen.log")
    if code != 0:
        reason = "timed out" if code is None else f"exit {code}"
        return False, f"generator {reason}: {last_line(output, ('Error', 'error', 'Traceback')) or output[-200:]}"

    plusargs = [
        f"+vectors={vectors}", f"+seed={args.seed}", f"+case={name}",
        f"+in_gap={case.get('in_gap', 'none')}", f"+out_ready={case.get('out_ready', 'high')}",
        "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
    ] + [f"+{plusarg}" for plusarg in args.plusarg]
    code, output, seconds = run([str(binary)] + plusargs, args.sim_timeout, logs / f"{name}.sim.log")
    summary = last_line(output, ("PASS ", "FAIL "))
    if code is None:
        return False, f"simulation timed out after {args.sim_timeout} s"
    if code != 0 or not summary.startswith("PASS "):
        first_error = ""
        for line in output.splitlines():
            if "ERROR" in line or "%Error" in line or "%Fatal" in line:
                first_error = line
                break
        return False, f"{summary or f'exit {code}'}  first: {first_error}"

    # Cases that leave a port trace are judged by their own checker
    if "checker" in case:
        checker = CHECKERS.get(case["checker"])
        if checker is None:
            return False, f"unknown checker {case['checker']}"
        command = [sys.executable, str(checker), "--vectors", str(vectors)]
        code, output, _ = run(command, args.gen_timeout, logs / f"{name}.check.log")
        verdict = last_line(output, ("PASS ", "FAIL "))
        if code != 0 or not verdict.startswith("PASS "):
            first_error = next((line for line in output.splitlines() if "ERROR" in line), "")
            reason = "timed out" if code is None else verdict or f"exit {code}"
            return False, f"checker: {reason}  first: {first_error}"
        summary = f"{summary}; {verdict}"
    return True, f"{summary}  ({seconds:.0f} s)"


def is_case(path):
    """Case files name their case; other JSON files in the folder are data."""
    try:
        return "name" in json.loads(path.read_text())
    except (OSError, json.JSONDecodeError):
        return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, default every case file")
    parser.add_argument("--known-fail", action="append", default=[], metavar="NAME",
                        help="report this case separately when it fails")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[], metavar="ARG",
                        help="extra simulator plusarg without the '+', e.g. script_trace")
    parser.add_argument("--build", default=str(ROOT / "build"), help="build directory")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--gen-timeout", type=int, default=1800)
    parser.add_argument("--sim-timeout", type=int, default=3600)
    args = parser.parse_args()

    names = args.cases or [path.stem for path in sorted(CASES.glob("*.json")) if is_case(path)]
    if not names:
        print("no cases found")
        print("0 passed, 1 failed")
        return 1

    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    binary = build(build_dir, args.build_timeout)
    if binary is None:
        print(f"0 passed, {len(names)} failed")
        return 1

    passed, failed, known = [], [], []
    for name in names:
        ok, text = run_case(name, binary, args, build_dir)
        if ok:
            passed.append(name)
            note = "  (listed as a known failure)" if name in args.known_fail else ""
            print(f"PASS {name}: {text}{note}")
        elif name in args.known_fail:
            known.append(name)
            print(f"KNOWN-FAIL {name}: {text}")
        else:
            failed.append(name)
            print(f"FAIL {name}: {text}")
        sys.stdout.flush()

    if known:
        print(f"{len(known)} known failures: {' '.join(known)}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
