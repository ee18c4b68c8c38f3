#!/usr/bin/env python3
"""Builds the top-level testbench once and runs every case on it, several at a time."""

import argparse
import heapq
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
GENERATOR = ROOT / "dv" / "model" / "gen_vectors.py"
GENERATORS = {"gen_jobs": ROOT / "dv" / "model" / "gen_jobs.py",
              "gen_flow": ROOT / "dv" / "model" / "gen_flow.py"}
CHECKERS = {"check_flow": ROOT / "dv" / "model" / "check_flow.py"}

sys.path.insert(0, str(ROOT / "dv"))
from build_stamp import Stamp, built_text  # noqa: E402
from model_pool import ModelPool  # noqa: E402
from run_tests import default_jobs, make_flags  # noqa: E402

BASE_FLAGS = [
    "--binary", "--timing", "--assert", "-O3",
    "--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
    "-Wno-fatal", "--top-module", "tb_top", "-o", "tb_top",
]
RTL_FILES = ["-F", "rtl/vy_nbldpc.f", "-F", "dv/tb/tb_top.f"]
# The long cases run 8 times slower at -O0, and -Os takes 4 times the CPU of -O0 to compile
RTL_MAKEFLAGS = make_flags("-O1")
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Gate-level build: the three synthesized parts, the cell models that dv/gate/cell_models.py
# writes from the ASAP7 Liberty functions, and the macro models. Each lane netlist is
# built once as a library and shared by its 16 instances, and the top is built last.
NETLIST_PARTS = ("vy_cnp_lane", "vy_vnp_lane", "vy_nbldpc")
LANES = NETLIST_PARTS[:2]
MACRO_MODELS = ["syn/models/fakeram_256x64.v", "syn/models/fakeregfile_128x64.v"]
GATE_CONFIG = "dv/gate/netlist.vlt"
GATE_FLAGS = ["-DVY_GATE", "-fno-dfg", GATE_CONFIG, "-F", "dv/tb/tb_gate.f"]
# -Os compiles ten times slower than -O0
GATE_MAKEFLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
LANE_FLAGS = ["--cc", "--build", "-O3", "--x-assign", "unique", "--x-initial", "unique",
              "--timescale", "1ns/1ps", "-Wno-fatal", "-fno-dfg"]

# The wrapper that --lib-create writes makes every lane output follow every lane input
# through the library's combinational update. The two lanes feed each other (c2v_o into
# c2v_new_i, v2c_o into v2c_i), so Verilator sees a loop and may break it on the
# wrapper's call counter, which changes on every call, and the settle region then never
# converges. Every lane output leaves a flop, so we take the outputs from the clocked
# update alone and check at each edge that no combinational update has moved them.
LANE_SELECT = re.compile(r"^( *)// Select between combinatorial and sequential results\n"
                         r"\1always_comb begin\n.*?\n\1end\n", re.M | re.S)
LANE_CLOCKED = re.compile(r"^( *)// Evaluate clock edges\n\1always @\(.*?\) begin\n", re.M)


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


def build_env(build_dir):
    """Compiles through ccache when it is installed, with the cache in the build folder."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
    return env


def gate_files(netlist, cell_models):
    """Cell models, macro models and netlists of a gate build, or an error text."""
    if not cell_models:
        return None, "no cell models given (--cell-models)"
    missing = [model for model in cell_models if not Path(model).is_file()]
    if missing:
        return None, f"no cell model file {' '.join(missing)}"
    netlists = [Path(netlist).resolve() / part / "netlist.v" for part in NETLIST_PARTS]
    missing = [str(path) for path in netlists if not path.is_file() or path.stat().st_size == 0]
    if missing:
        return None, f"no netlist {' '.join(missing)} (run make synth first)"
    cells = [Path(model).resolve() for model in cell_models]
    return [*cells, *(ROOT / model for model in MACRO_MODELS), *netlists], ""


def build(build_dir, args):
    if args.netlist:
        return build_gate(build_dir, args)
    obj = build_dir / ("tb_top_cov" if args.coverage else "tb_top")
    flags = BASE_FLAGS + RTL_FILES + RTL_MAKEFLAGS + (COVERAGE_FLAGS if args.coverage else [])
    binary = obj / "tb_top"
    stamp = Stamp(ROOT, obj, binary, [flags])
    cause = stamp.stale()
    if not cause:
        return binary, "up to date"

    stamp.clear()
    command = ["verilator", "-j", str(args.jobs), *flags, "-Mdir", str(obj)]
    log = build_dir / ("build_cov.log" if args.coverage else "build.log")
    code, output, seconds = run(command, args.build_timeout, log, build_env(build_dir))
    if code != 0:
        return None, f"build {'timed out' if code is None else f'exit {code}'}: {log_tail(output)}"
    return binary, built_text(f"built in {seconds:.0f} s", cause, stamp.write([obj], obj))


def log_tail(output):
    return " | ".join(line for line in output.splitlines()[-5:] if line.strip())


def clocked_wrapper(folder, lane):
    """Writes the lane wrapper with outputs from the clocked update only, or an error text."""
    text = (folder / f"{lane}.sv").read_text()
    select = LANE_SELECT.search(text)
    clocked = LANE_CLOCKED.search(text)
    outputs = re.findall(r"^ *(\w+) = \1_seq__V;$", select.group(0), re.M) if select else []
    if not outputs or clocked is None or "time last_seq_seqnum__V;" not in text:
        return None, f"unexpected layout of {lane}.sv from --lib-create"

    indent = select.group(1)
    lines = [f"{indent}always_comb begin"]
    lines += [f"{indent}    {name} = {name}_seq__V;" for name in outputs]
    lines.append(f"{indent}end")
    combo = ", ".join(f"{name}_combo__V" for name in outputs)
    seq = ", ".join(f"{name}_seq__V" for name in outputs)
    inner = clocked.group(1) + "    "
    check = [
        f"{inner}if (clocked__V && last_combo_seqnum__V > last_seq_seqnum__V &&",
        f"{inner}    {{{combo}}} != {{{seq}}}) begin",
        f'{inner}    $error("%m: lane output changed without a clock edge");',
        f"{inner}end",
        f"{inner}clocked__V <= 1'b1;",
    ]
    text = (text[:clocked.end()] + "\n".join(check) + "\n" + text[clocked.end():select.start()] +
            "\n".join(lines) + "\n" + text[select.end():])
    text = text.replace("time last_seq_seqnum__V;",
                        "time last_seq_seqnum__V;\n    bit clocked__V = 1'b0;", 1)
    out = folder / f"{lane}_clocked.sv"
    out.write_text(text)
    return out, ""


def build_gate(build_dir, args):
    """Builds each lane as a library, then the testbench on the top netlist, one step at a time."""
    files, error = gate_files(args.netlist, args.cell_models)
    if files is None:
        return None, f"gate build: {error}"
    models = [str(path) for path in files[:-len(NETLIST_PARTS)]]
    netlists = dict(zip(NETLIST_PARTS, files[-len(NETLIST_PARTS):]))
    obj = build_dir / "tb_gate"
    steps = []
    top = str(netlists["vy_nbldpc"])
    for lane in LANES:
        flags = [*LANE_FLAGS, *GATE_MAKEFLAGS, "--lib-create", lane, "--top-module", lane,
                 *models, str(netlists[lane])]
        steps.append((lane, flags, obj / lane))
    lanes = [str(obj / lane / name) for lane in LANES for name in (f"{lane}_clocked.sv", f"lib{lane}.a")]
    flags = [*BASE_FLAGS, *GATE_FLAGS, *GATE_MAKEFLAGS, *models, top, *lanes]
    steps.append(("tb_top", flags, obj / "tb_top"))

    binary = obj / "tb_top" / "tb_top"
    stamp = Stamp(ROOT, obj, binary, [flags for _, flags, _ in steps])
    cause = stamp.stale()
    if not cause:
        return binary, "up to date"
    stamp.clear()

    # One step at a time, so the peak memory is that of the largest step
    start = time.monotonic()
    times = []
    for name, flags, folder in steps:
        remaining = args.build_timeout - (time.monotonic() - start)
        if remaining <= 0:
            return None, f"build timed out before {name}"
        folder.mkdir(parents=True, exist_ok=True)
        command = ["verilator", "-j", str(args.jobs), *flags, "-Mdir", str(folder)]
        log = build_dir / f"build_gate_{name}.log"
        code, output, seconds = run(command, remaining, log, build_env(build_dir))
        if code != 0:
            reason = "timed out" if code is None else f"exit {code}"
            return None, f"build of {name} {reason}: {log_tail(output)}"
        if name in LANES:
            wrapper, error = clocked_wrapper(folder, name)
            if wrapper is None:
                return None, f"build of {name}: {error}"
        times.append(f"{name} {seconds:.0f} s")
    unstamped = stamp.write([folder for _, _, folder in steps], obj)
    return binary, built_text(f"built in {time.monotonic() - start:.0f} s ({', '.join(times)})",
                              cause, unstamped)


def last_line(output, prefixes):
    for line in reversed(output.splitlines()):
        if line.startswith(prefixes):
            return line
    return ""


def vector_size(folder):
    return sum(path.stat().st_size for path in folder.rglob("*") if path.is_file())


class Slots:
    """Job slots shared by generators and simulations, longest expected work first."""

    def __init__(self, count):
        self.free = count
        self.waiting = []
        self.order = 0
        self.lock = threading.Condition()

    def acquire(self, weight):
        with self.lock:
            self.order += 1
            entry = (-weight, self.order)
            heapq.heappush(self.waiting, entry)
            while self.free == 0 or self.waiting[0] != entry:
                self.lock.wait()
            heapq.heappop(self.waiting)
            self.free -= 1

    def release(self):
        with self.lock:
            self.free += 1
            self.lock.notify_all()


class Case:
    def __init__(self, name, args, build_dir, history, pool):
        self.name = name
        self.args = args
        self.pool = pool
        self.vectors = build_dir / "vectors" / name
        self.logs = build_dir / "logs"
        self.coverage_file = build_dir / "coverage" / f"{name}.dat"
        self.history = history.get(name) or {}
        self.ok = False
        self.text = ""
        self.output = ""
        self.known = any(entry.split("=", 1)[0] == name for entry in args.known_fail)
        self.gen_seconds = 0.0
        self.sim_seconds = 0.0
        self.model_cpu = 0.0

    def generate(self):
        """Returns the case settings, or None after setting the failure text."""
        case_file = CASES / f"{self.name}.json"
        if not case_file.is_file():
            self.text = f"no case file {case_file.relative_to(ROOT)}"
            return None
        try:
            case = json.loads(case_file.read_text())
        except json.JSONDecodeError as error:
            self.text = f"bad case file: {error}"
            return None
        generator = GENERATORS.get(case.get("generator"), GENERATOR)
        # Generators give way to the build, which holds up every simulation
        code, output, self.gen_seconds, cpu = self.pool.run(
            generator, ["--case", case_file, "--out", self.vectors], self.logs / f"{self.name}.gen.log",
            self.args.gen_timeout, nice=5)
        self.model_cpu += cpu
        if code != 0:
            reason = "timed out" if code is None else f"exit {code}"
            first = last_line(output, ("Error", "error", "Traceback")) or output[-200:]
            self.text = f"generator {reason}: {first}"
            return None
        return case

    def simulate(self, binary, case):
        args = self.args
        plusargs = [
            f"+vectors={self.vectors}", f"+seed={args.seed}", f"+case={self.name}",
            f"+in_gap={case.get('in_gap', 'none')}", f"+out_ready={case.get('out_ready', 'high')}",
            "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
        ] + [f"+{plusarg}" for plusarg in args.plusarg]
        if args.coverage:
            self.coverage_file.unlink(missing_ok=True)
            plusargs.append(f"+verilator+coverage+file+{self.coverage_file}")
        code, output, self.sim_seconds = run([str(binary)] + plusargs, args.sim_timeout,
                                             self.logs / f"{self.name}.sim.log")
        self.output = output
        summary = last_line(output, ("PASS ", "FAIL "))
        if code is None:
            self.text = f"simulation timed out after {args.sim_timeout} s"
            return
        if code != 0 or not summary.startswith("PASS "):
            first_error = ""
            for line in output.splitlines():
                if "ERROR" in line or "%Error" in line or "%Fatal" in line:
                    first_error = line
                    break
            self.text = f"{summary or f'exit {code}'}  first: {first_error}"
            # The checker's output of a known failure goes to its listed reason
            if self.known and CHECKERS.get(case.get("checker")):
                self.check(case)
            return
        if args.coverage and not self.coverage_file.is_file():
            self.text = f"no coverage data written to {self.coverage_file}"
            return

        # Cases that leave a port trace are judged by their own checker
        if "checker" in case:
            if case["checker"] not in CHECKERS:
                self.text = f"unknown checker {case['checker']}"
                return
            code, output = self.check(case)
            verdict = last_line(output, ("PASS ", "FAIL "))
            if code != 0 or not verdict.startswith("PASS "):
                first_error = next((line for line in output.splitlines() if "ERROR" in line), "")
                reason = "timed out" if code is None else verdict or f"exit {code}"
                self.text = f"checker: {reason}  first: {first_error}"
                return
            summary = f"{summary}; {verdict}"
        self.ok = True
        self.text = summary

    def check(self, case):
        code, output, _, cpu = self.pool.run(CHECKERS[case["checker"]], ["--vectors", self.vectors],
                                             self.logs / f"{self.name}.check.log", self.args.gen_timeout)
        self.model_cpu += cpu
        self.output += output
        return code, output

    def times(self):
        return f"(gen {self.gen_seconds:.0f} s, sim {self.sim_seconds:.0f} s)"


def codewords(name):
    """Rough size of a case. Listed jobs count more, because each one is searched for."""
    try:
        case = json.loads((CASES / f"{name}.json").read_text())
        return case.get("codewords", 0) + 10 * len(case.get("jobs", []))
    except (OSError, json.JSONDecodeError, AttributeError, TypeError):
        return 0


def run_case(case, slots, built, report):
    try:
        run_case_steps(case, slots, built)
    except Exception as error:  # a runner crash fails the case instead of losing it
        case.ok = False
        case.text = f"runner error: {type(error).__name__}: {error}"
    report(case)


def run_case_steps(case, slots, built):
    # The longest cases are generated first, by the times of earlier runs or their size
    slots.acquire(case.history.get("gen", 0) + case.history.get("sim", 0) or codewords(case.name))
    try:
        settings = case.generate()
    finally:
        slots.release()
    if settings is not None:
        built.wait()
        binary = built.binary
        if binary is None:
            case.text = built.info
        else:
            # Earlier runs give the expected time, else the size of the vectors
            slots.acquire(case.history.get("sim") or vector_size(case.vectors) / 1e6)
            try:
                case.simulate(binary, settings)
            finally:
                slots.release()


def is_case(path):
    """Case files name their case; other JSON files in the folder are data."""
    try:
        return "name" in json.loads(path.read_text())
    except (OSError, json.JSONDecodeError):
        return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names, default every case file")
    parser.add_argument("--known-fail", action="append", default=[], metavar="NAME[=REGEX]",
                        help="report this case separately when it fails, and with a regular "
                             "expression only when its output matches it")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plusarg", action="append", default=[], metavar="ARG",
                        help="extra simulator plusarg without the '+', e.g. script_trace")
    parser.add_argument("--build", default=str(ROOT / "build"), help="build directory")
    parser.add_argument("--jobs", type=int, default=0,
                        help="generators and simulations run at once, and build jobs, default one "
                             "per core within the free memory")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage, one data file per case")
    parser.add_argument("--netlist", metavar="DIR",
                        help="run on the synthesized netlist in DIR/<part>/netlist.v instead of the RTL")
    parser.add_argument("--cell-models", action="append", default=[], metavar="FILE",
                        help="cell models of a --netlist build")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--gen-timeout", type=int, default=1800)
    parser.add_argument("--sim-timeout", type=int, default=3600)
    args = parser.parse_args()
    args.jobs = args.jobs if args.jobs > 0 else default_jobs()
    if args.netlist and args.coverage:
        parser.error("--netlist and --coverage cannot be combined")

    names = args.cases or [path.stem for path in sorted(CASES.glob("*.json")) if is_case(path)]
    if not names:
        print("no cases found")
        print("0 passed, 1 failed")
        return 1

    build_dir = Path(args.build).resolve()
    (build_dir / "logs").mkdir(parents=True, exist_ok=True)
    (build_dir / "coverage").mkdir(exist_ok=True)
    history_file = build_dir / ("case_times_gate.json" if args.netlist else
                                "case_times_cov.json" if args.coverage else "case_times.json")
    try:
        history = {name: times for name, times in json.loads(history_file.read_text()).items()
                   if isinstance(times, dict)}
    except (OSError, json.JSONDecodeError, AttributeError):
        history = {}

    # The build runs beside the generators, the simulations wait for it
    built = threading.Event()
    built.binary, built.info = None, "build not run"

    def do_build():
        try:
            built.binary, built.info = build(build_dir, args)
        finally:
            built.set()

    start = time.monotonic()
    builder = threading.Thread(target=do_build)
    builder.start()

    lock = threading.Lock()
    passed, failed, known = [], [], []
    reasons = dict((entry.split("=", 1) + [None])[:2] for entry in args.known_fail)

    def report(case):
        with lock:
            reason = reasons.get(case.name)
            if case.ok:
                passed.append(case.name)
                note = "  (listed as a known failure)" if case.name in reasons else ""
                print(f"PASS {case.name}: {case.text}  {case.times()}{note}", flush=True)
            elif case.name in reasons and reason and not re.search(reason, case.output):
                # A known failure must fail for its listed reason, or it hides a new one
                failed.append(case.name)
                print(f"FAIL {case.name}: {case.text}, not for its listed reason '{reason}'  "
                      f"{case.times()}", flush=True)
            elif case.name in reasons:
                known.append(case.name)
                print(f"KNOWN-FAIL {case.name}: {case.text}  {case.times()}", flush=True)
            else:
                failed.append(case.name)
                print(f"FAIL {case.name}: {case.text}  {case.times()}", flush=True)

    pool = ModelPool(build_dir / "logs" / "model_pool.log")
    cases = [Case(name, args, build_dir, history, pool) for name in names]
    slots = Slots(args.jobs)
    threads = [threading.Thread(target=run_case, args=(case, slots, built, report)) for case in cases]
    for thread in threads:
        thread.start()
    builder.join()
    print(f"build: {built.info}", flush=True)
    for thread in threads:
        thread.join()
    pool.close()

    for case in cases:
        if case.ok:
            history[case.name] = {"gen": round(case.gen_seconds, 1), "sim": round(case.sim_seconds, 1)}
    history_file.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")

    if known:
        print(f"{len(known)} known failures: {' '.join(known)}")
    print(f"top-level cases took {time.monotonic() - start:.0f} s with {args.jobs} jobs, "
          f"{sum(case.model_cpu for case in cases):.0f} s of CPU in the model")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
