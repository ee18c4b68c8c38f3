#!/usr/bin/env python3
"""Builds the tracker testbench once, runs the tracker cases on it and checks each trace with the model."""

import argparse
import json
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases" / "track"
GENERATOR = ROOT / "dv" / "track_tb" / "gen_track.py"
MODEL_PATH = ROOT / "dv" / "model"

sys.path.insert(0, str(ROOT / "dv"))
from build_stamp import Stamp, built_text  # noqa: E402

BASE_FLAGS = [
    "--binary", "--timing", "--assert", "-O3",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
    "-Wno-fatal", "--top-module", "tb_track", "-o", "tb_track",
]
TB_FILES = ["-F", "dv/track_tb/tb_track.f"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
BLOCKS = 2048

# Gate-level build: the synthesized vy_track with its submodules, the cell models that
# dv/gate/cell_models.py writes from the ASAP7 Liberty functions, and the register-file
# model. The testbench still needs the tracker package for its port widths.
NETLIST_PART = "vy_track"
MACRO_MODELS = ["syn/models/fakeregfile_128x64.v"]
GATE_FLAGS = ["-DVY_GATE", "-fno-dfg", "rtl/track/vy_track_pkg.sv"]
# -Os compiles ten times slower than -O0 on a netlist, and takes half as long again on the RTL
NO_OPT_MAKEFLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]


def run(command, timeout, log, env=None):
    start = time.monotonic()
    log.parent.mkdir(parents=True, exist_ok=True)
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout, env=env)
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        log.write_text(output)
        return None, output, time.monotonic() - start
    log.write_text(result.stdout)
    return result.returncode, result.stdout, time.monotonic() - start


def tail(output, count=4):
    return " | ".join(line.strip() for line in output.splitlines()[-count:] if line.strip())


def gate_files(netlist, cell_models):
    """Cell models, macro model and netlist of a gate build, or an error text."""
    if not cell_models:
        return None, "no cell models given (--cell-models)"
    missing = [model for model in cell_models if not Path(model).is_file()]
    if missing:
        return None, f"no cell model file {' '.join(missing)}"
    path = Path(netlist).resolve() / NETLIST_PART / "netlist.v"
    if not path.is_file() or path.stat().st_size == 0:
        return None, f"no netlist {path} (run make synth SYNTH_TOP=vy_track first)"
    cells = [str(Path(model).resolve()) for model in cell_models]
    return [*cells, *(str(ROOT / model) for model in MACRO_MODELS), str(path)], ""


def build(build_dir, args, blocks):
    """Builds the model of one value of Blocks, in tb_track_b<N> unless it is the default."""
    if args.netlist:
        if blocks != BLOCKS:
            return None, f"the netlist is synthesized at Blocks={BLOCKS} only"
        files, error = gate_files(args.netlist, args.cell_models)
        if files is None:
            return None, f"gate build: {error}"
        name = "tb_track_gate"
        flags = BASE_FLAGS + GATE_FLAGS + files + TB_FILES + NO_OPT_MAKEFLAGS
    else:
        name = "tb_track_cov" if args.coverage else "tb_track"
        if blocks != BLOCKS:
            name += f"_b{blocks}"
        rtl = ["-F", str(Path(args.rtl).resolve())]
        flags = (BASE_FLAGS + rtl + TB_FILES + (COVERAGE_FLAGS if args.coverage else [])
                 + ([f"-GBlocks={blocks}"] if blocks != BLOCKS else [])
                 + (NO_OPT_MAKEFLAGS if args.quick_build else []))
    obj = build_dir / name
    binary = obj / "tb_track"
    stamp = Stamp(ROOT, obj, binary, [flags])
    cause = stamp.stale()
    if not cause:
        return binary, "up to date"

    stamp.clear()
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
    command = ["verilator", "-j", str(args.jobs), *flags, "-Mdir", str(obj)]
    code, output, seconds = run(command, args.build_timeout, build_dir / f"build_{name}.log", env)
    if code != 0:
        return None, f"build {'timed out' if code is None else f'exit {code}'}: {tail(output)}"
    return binary, built_text(f"built in {seconds:.0f} s", cause, stamp.write([obj], obj))


def case_blocks(name):
    """Blocks of a case, the default when the case file is missing or unreadable."""
    try:
        return int(json.loads((CASES / f"{name}.json").read_text()).get("blocks", BLOCKS))
    except (OSError, ValueError, TypeError):
        return BLOCKS


def signed(value):
    return (value + 128 & 0xFF) - 128


def loop_closed(trace_path):
    """(ok, text) of a closed-loop case, in which every read must use the offsets of its
    own lookup of the same block, page type and step, accepted before its first beat."""
    if str(MODEL_PATH) not in sys.path:
        sys.path.insert(0, str(MODEL_PATH))
    from vy_track_model.trace import TraceError, read_trace

    try:
        trace = read_trace(trace_path)
    except (TraceError, OSError) as error:
        return False, f"loop check: {error}"
    in_flight = []
    latest = {}
    reads = []
    in_page = False
    for n in range(trace.end + 1):
        lines = trace.at(n)
        if lines.get("RST") == [0]:
            in_flight.clear()
        if "LKREQ" in lines:
            word = lines["LKREQ"][0]
            lookup = dict(cycle=n, rsp=None)
            in_flight.append(lookup)
            latest[word >> 8 & 0xFFFF, word >> 24 & 3, word >> 26 & 3] = lookup
        if "LKRSP" in lines and in_flight:
            in_flight.pop(0)["rsp"] = lines["LKRSP"][0]
        if "SENSE" in lines:
            user, last, _ = lines["SENSE"]
            if not in_page:
                key = (user & 0xFFFF, user >> 16 & 3, user >> 18 & 3)
                if user >> 20 & 7 == 0:
                    reads.append(dict(cycle=n, key=key, offsets=[], lookup=latest.pop(key, None)))
                reads[-1]["offsets"].append(signed(user >> 23))
            in_page = not last
    if not reads:
        return False, "loop check: no reads in the trace"
    for read in reads:
        lookup = read["lookup"]
        where = "read of block {} page type {} step {}".format(*read["key"]) + f" in sample {read['cycle']}"
        if lookup is None or lookup["cycle"] >= read["cycle"]:
            return False, f"loop check: no lookup before the {where}"
        if lookup["rsp"] is None:
            return False, f"loop check: no response to the lookup of the {where}"
        expected = [signed(lookup["rsp"] >> (8 * k + 8)) for k in range(len(read["offsets"]))]
        if read["offsets"] != expected:
            return False, f"loop check: {where} on offsets {read['offsets']}, its lookup gave {expected}"
    return True, f"{len(reads)} reads on their own lookups"


def run_case(name, binary, build_dir, args):
    """Returns (ok, text) for one case."""
    case_file = CASES / f"{name}.json"
    if not case_file.is_file():
        return False, f"no case file {case_file.relative_to(ROOT)}"
    try:
        case = json.loads(case_file.read_text())
    except json.JSONDecodeError as error:
        return False, f"bad case file: {error}"
    work = build_dir / "cases" / name
    work.mkdir(parents=True, exist_ok=True)
    stimulus = work / "stimulus.txt"
    trace = work / "trace.txt"
    trace.unlink(missing_ok=True)

    # Stimulus
    code, output, _ = run([sys.executable, str(GENERATOR), "--case", str(case_file), "--out", str(stimulus)],
                          args.timeout, work / "gen.log")
    if code != 0:
        return False, f"generator {'timed out' if code is None else f'exit {code}'}: {tail(output, 2)}"

    # Simulation
    plusargs = [f"+stimulus={stimulus}", f"+trace={trace}", "+verilator+rand+reset+2",
                f"+verilator+seed+{int(case['seed'])}"]
    if args.coverage:
        coverage = build_dir / "coverage" / f"{name}.dat"
        coverage.parent.mkdir(parents=True, exist_ok=True)
        coverage.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage}")
    code, output, sim_seconds = run([str(binary), *plusargs], args.timeout, work / "sim.log")
    if code is None:
        return False, f"simulation timed out after {args.timeout} s"
    if code != 0 or "DONE " not in output:
        first = next((line for line in output.splitlines() if "ERROR" in line or "%Error" in line
                      or "%Fatal" in line), tail(output, 2))
        return False, f"simulation exit {code}: {first.strip()}"
    if args.coverage and not coverage.is_file():
        return False, f"no coverage data in {coverage}"

    # Model check of the trace
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join(filter(None, [str(MODEL_PATH), env.get("PYTHONPATH")]))
    command = [sys.executable, "-m", "vy_track_model.check", str(trace), "--blocks",
               str(case.get("blocks", BLOCKS)),
               "--max-errors", str(args.max_errors),
               *(f"--aim={name}={count}" for name, count in case.get("aims", {}).items())]
    code, output, check_seconds = run(command, args.timeout, work / "check.log", env)
    lines = [line.strip() for line in output.splitlines() if line.strip()]
    verdict = next((line for line in reversed(lines) if line.startswith("PASS")), "")
    if code == 0 and verdict and case.get("closed_loop"):
        closed, text = loop_closed(trace)
        if not closed:
            return False, text
        verdict += f" {text}"
    if code == 0 and verdict:
        return True, f"{verdict[4:].strip()} (sim {sim_seconds:.0f} s, check {check_seconds:.0f} s)"
    reason = "timed out" if code is None else f"exit {code}"
    mismatches = [line for line in lines if line.startswith(("sample ", "aims missed"))][:args.max_errors]
    return False, f"checker {reason}: {'; '.join(mismatches) or tail(output, 3)}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, default every case of the folder")
    parser.add_argument("--build", default=str(ROOT / "build" / "track"), help="build folder")
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--known-fail", action="append", default=[], metavar="NAME",
                        help="a case that may fail without failing the run")
    parser.add_argument("--rtl", default=str(ROOT / "rtl" / "vy_track.f"), help="file list of the design")
    parser.add_argument("--netlist", metavar="DIR",
                        help="run on the synthesized netlist DIR/vy_track/netlist.v instead of the RTL")
    parser.add_argument("--cell-models", action="append", default=[], metavar="FILE",
                        help="cell models of a --netlist build")
    parser.add_argument("--quick-build", action="store_true",
                        help="compile the C++ without optimization, for a few short cases")
    parser.add_argument("--max-errors", type=int, default=3)
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each step of a case")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)
    if args.netlist and args.coverage:
        parser.error("--netlist and --coverage cannot be combined")

    names = args.cases or sorted(path.stem for path in CASES.glob("*.json"))
    if not names:
        print("no tracker cases found")
        print("0 passed, 1 failed")
        return 1

    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    blocks_of = {name: case_blocks(name) for name in names}
    binaries = {}
    for blocks in sorted(set(blocks_of.values()), reverse=True):
        binary, info = build(build_dir, args, blocks)
        binaries[blocks] = (binary, info)
        print(f"build Blocks={blocks}{' netlist' if args.netlist else ''}: {info}", flush=True)

    start = time.monotonic()
    results = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name in names:
            binary, info = binaries[blocks_of[name]]
            if binary is None:
                results[name] = (False, info)
            else:
                futures[name] = pool.submit(run_case, name, binary, build_dir, args)
        for name, future in futures.items():
            try:
                results[name] = future.result()
            except Exception as error:  # a runner crash fails the case
                results[name] = (False, f"runner error: {type(error).__name__}: {error}")

    passed = failed = 0
    known = []
    for name in names:
        ok, text = results[name]
        if ok:
            passed += 1
            print(f"PASS {name}: {text}")
        elif name in args.known_fail:
            known.append(name)
            print(f"FAIL {name}: {text} (known failure)")
        else:
            failed += 1
            print(f"FAIL {name}: {text}")

    # Port-level cover points, summed over the cases that simulated
    totals = {}
    for name in names:
        log = build_dir / "cases" / name / "sim.log"
        if binaries[blocks_of[name]][0] is None or not log.is_file():
            continue
        for line in log.read_text(errors="replace").splitlines():
            words = line.split()
            if len(words) == 3 and words[0] == "COVER":
                totals[words[1]] = totals.get(words[1], 0) + int(words[2])
    if totals:
        missed = [point for point, count in totals.items() if count == 0]
        print(f"cover: {len(totals) - len(missed)} of {len(totals)} points hit"
              + (f", not hit: {' '.join(missed)}" if missed else ""))
        if args.coverage:
            (build_dir / "coverage").mkdir(exist_ok=True)
            (build_dir / "coverage" / "cover_points.txt").write_text(
                "".join(f"{point} {count}\n" for point, count in sorted(totals.items())))

    if args.coverage and shutil.which("verilator_coverage"):
        data = sorted(str(path) for path in (build_dir / "coverage").glob("*.dat"))
        if data:
            merged = build_dir / "coverage" / "merged.info"
            run(["verilator_coverage", "--write-info", str(merged), *data], args.timeout,
                build_dir / "coverage.log")
    if known:
        print(f"{len(known)} known failures: {' '.join(known)}")
    print(f"cases took {time.monotonic() - start:.0f} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
