#!/usr/bin/env python3
"""Builds and runs every mutant of dv/mutants/mutants.csv, and every checker probe of
dv/mutants/probes.csv, on a copy of the tree, or runs the proof that a row names."""

import argparse
import csv
import filecmp
import importlib.util
import json
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
PROBES = ROOT / "dv" / "mutants" / "probes.csv"
# Every other table of the folder is a table of drawn mutants with the same columns
TABLES = sorted(path for path in (ROOT / "dv" / "mutants").glob("*.csv") if path != PROBES)
COPIED = ["rtl", "dv/tb", "dv/cnp_tb", "dv/formal", "dv/mutants/commit_tb"]
# The tracker's runner builds the testbench itself and checks each trace with the model
# of the source tree, so a tracker row only needs the mutated file list
TRACK_RUNNER = Path("dv/track_tb/run_track.py")
MAX_WAIVERS = 2

sys.path.insert(0, str(ROOT / "dv"))
from model_pool import ModelPool  # noqa: E402
from run_tests import make_flags  # noqa: E402

# A row's line may have moved since the draw: the old text is looked for this far
# around the recorded line first, then anywhere in its file, then in its unit folder
NEAR_LINES = 40

# Peak memory of one top-level mutant build with two compile jobs: Verilator takes
# 0.8 GB, and each compiler about 0.4 to 0.6 GB on one generated file
BUILD_MEMORY = 1.5 * 2**30


# The C++ is compiled without optimization: a mutant binary runs only one short case,
# so compile time matters far more than simulation speed. Loops are kept as loops
# (--unroll-count 1), which cuts the generated code of tb_top from 84 to 16 MB and
# Verilator's own time from about 90 s to 10 s. Every generated file is compiled on its
# own (--output-groups 0, as Verilator groups them by the job count otherwise), so that a
# mutant recompiles only the few files it changes and takes the rest from the cache.
# Verilator only writes the C++ here, and Builder.build runs make on it.
FAST_BUILD = ["-O1", "--unroll-count", "1", "--output-groups", "0"]
FAST_MAKEFLAGS = make_flags("-O0")[1].split()
# The precompiled header differs in every tree, so it makes the cache miss on every
# generated file, but it halves the compile time of a build that misses anyway
NO_PCH = ["VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]
TOP_FLAGS = ["--main", "--exe", "--timing", "--assert", *FAST_BUILD, "--x-assign", "unique",
             "--x-initial", "unique", "--timescale", "1ns/1ps", "-Wno-fatal",
             "--top-module", "tb_top", "-o", "tb_top", "-F", "rtl/vy_nbldpc.f", "-F", "dv/tb/tb_top.f"]
UNIT_BENCHES = {"ecn": "tb_ecn", "cnp": "tb_cnp", "commit": "tb_commit"}
# Proof properties that the check-node testbenches bind into the units
PROOF_CHECKERS = ["dv/formal/ecn/vy_ecn_invariants.sv", "dv/formal/sel/vy_sel6of16_contract.sv",
                  "dv/formal/sel/vy_sel6of16_ranks.sv"]
UNIT_SOURCES = {
    "ecn": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/common/*.sv", "rtl/cnp/*.sv",
            *PROOF_CHECKERS, "dv/cnp_tb/tb_ecn.sv"],
    "cnp": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/common/*.sv", "rtl/cnp/*.sv",
            *PROOF_CHECKERS, "dv/cnp_tb/tb_cnp.sv"],
    "commit": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/sched/vy_sched_commit.sv",
               "dv/mutants/commit_tb/tb_commit.sv"],
}
UNIT_GENERATORS = {"cnp": Path("dv/cnp_tb/gen_cnp_vectors.py"),
                   "ecn": Path("dv/cnp_tb/gen_cnp_vectors.py"),
                   "commit": Path("dv/mutants/commit_tb/gen_commit_vectors.py")}

# Results that fail the run unless the row carries a waiver
FAILING = {"survived", "missed", "not applied", "no build", "error"}

# Lines of a simulation log that show a check of the testbench or the design failing
CHECK_FAILED = re.compile(r"^(FAIL |RESULT \S+ FAIL)|ERROR|%Error|%Fatal|no progress", re.M)

# Messages of a testbench that could not read its vectors, which no mutant can cause
CANNOT_RUN = re.compile(r"cannot open|is required|unknown operation|unknown action|too few fields")

# A probe must be caught by the check its row names, so a failed assertion of the design
# must not end its run first
PROBE_PLUSARGS = ["+verilator+error+limit+100000"]


def log_tail(text, count=3):
    lines = [line for line in text.splitlines() if line.strip()]
    return " | ".join(lines[-count:])


def run(command, cwd, timeout, log, env=None):
    """Runs a command into a log file, returns (exit code or None on time-out, output)."""
    try:
        result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout, env=env)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = error.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        code = None
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(output)
    return code, output


# Memory of the whole run, sampled from /proc

class MemorySampler(threading.Thread):
    def __init__(self):
        super().__init__(daemon=True)
        self.peak = 0
        self.done = threading.Event()

    def total_rss(self):
        children = {}
        rss = {}
        for entry in Path("/proc").iterdir():
            if not entry.name.isdigit():
                continue
            try:
                fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
                children.setdefault(int(fields[1]), []).append(int(entry.name))
                rss[int(entry.name)] = int(fields[21]) * os.sysconf("SC_PAGE_SIZE")
            except (OSError, IndexError, ValueError):
                continue
        total, stack = 0, [os.getpid()]
        while stack:
            pid = stack.pop()
            total += rss.get(pid, 0)
            stack += children.get(pid, [])
        return total

    def run(self):
        while not self.done.wait(1.0):
            self.peak = max(self.peak, self.total_rss())


def available_memory():
    try:
        for line in Path("/proc/meminfo").read_text().splitlines():
            if line.startswith("MemAvailable:"):
                return int(line.split()[1]) * 1024
    except OSError:
        pass
    return 0


# Locating and applying a row

def unit_files(source, file):
    folder = (source / file).parent
    return sorted(path for path in folder.glob("*.sv") if path != source / file)


def locate(source, row):
    """Finds the row's old text: returns (file, line, note) or (None, None, reason)."""
    recorded = int(row["line"])
    old = row["old"]

    def matches(path):
        if not path.is_file():
            return []
        lines = path.read_text().split("\n")
        return [number for number, text in enumerate(lines, 1) if text.strip() == old]

    # A text on several lines is only taken when one of them is clearly the nearest
    def pick(numbers, limit):
        ranked = sorted(numbers, key=lambda found: abs(found - recorded))
        if len(ranked) == 1:
            return ranked[0]
        best, second = (abs(found - recorded) for found in ranked[:2])
        return ranked[0] if best <= limit and best < second else None

    own = matches(source / row["file"])
    if own:
        number = pick(own, NEAR_LINES)
        if number is None:
            lines = ", ".join(str(found) for found in own)
            return None, None, f"'{old}' is on lines {lines} of {row['file']}, none clearly the one"
        return row["file"], number, "" if number == recorded else f"moved to line {number}"
    found = {}
    for path in unit_files(source, row["file"]):
        numbers = matches(path)
        if numbers:
            found[str(path.relative_to(source))] = numbers
    if not found:
        return None, None, f"'{old}' is not in {row['file']} nor in its unit folder"
    if len(found) > 1 or len(next(iter(found.values()))) > 1:
        places = ", ".join(f"{file}:{number}" for file, numbers in sorted(found.items())
                           for number in numbers)
        return None, None, f"'{old}' is gone from {row['file']} and is on several lines: {places}"
    (file, (number,)), = found.items()
    return file, number, f"moved to {file}:{number}"


def apply_fault(tree, file, number, row):
    path = tree / file
    lines = path.read_text().split("\n")
    text = lines[number - 1]
    if text.strip() != row["old"]:
        return f"{file}:{number} no longer reads '{row['old']}'"
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return ""


def make_tree(source, tree):
    if tree.exists():
        shutil.rmtree(tree)
    for folder in COPIED:
        if (source / folder).is_dir():
            shutil.copytree(source / folder, tree / folder)


def bench_of(test):
    kind, name = test.split(":", 1)
    if kind == "top":
        return "top", name
    if kind == "cnp":
        return ("ecn" if name.startswith("ecn_") else "cnp"), name
    if kind == "commit":
        return "commit", name
    if kind == "track":
        return "track", name
    if kind == "formal":
        return "formal", name
    raise ValueError(f"unknown test kind in '{test}'")


# Builds

def build_env(build_dir):
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_dir / "ccache"))
        # Copies differ only in their folder, so hash relative paths and ignore the folder
        env["CCACHE_BASEDIR"] = str(build_dir)
        env["CCACHE_NOHASHDIR"] = "1"
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime,locale"
        env.setdefault("CCACHE_MAXSIZE", "20G")
    return env


class Builder:
    """Runs builds, at most `slots` at once, each through an optional command prefix."""

    def __init__(self, env, slots, make_jobs, prefix, timeout):
        self.env = env
        self.slots = threading.Semaphore(slots)
        self.make_jobs = make_jobs
        self.prefix = prefix
        self.timeout = timeout

    def command(self, tree, bench, jobs=0):
        make_jobs = ["-j", str(jobs or self.make_jobs)]
        if bench == "top":
            return [*make_jobs, *TOP_FLAGS, "-Mdir", "obj_top"], tree / "obj_top" / "tb_top"
        top = UNIT_BENCHES[bench]
        sources = [str(path.relative_to(tree)) for pattern in UNIT_SOURCES[bench]
                   for path in sorted(tree.glob(pattern))]
        command = [*make_jobs, "--main", "--exe", "--timing", "--assert", *FAST_BUILD,
                   "--timescale", "1ns/1ps", "-Wno-fatal", "--top-module", top, "-Mdir",
                   f"obj_{bench}", "-o", top, "+incdir+rtl/common", *sources]
        return command, tree / f"obj_{bench}" / top

    def track(self, source, tree, name, timeout, log):
        """Builds the tracker testbench on the tree's RTL and runs one case. Returns
        (status, detail, build seconds, test seconds) with status pass, fail, no build
        or error."""
        command = [sys.executable, str(source / TRACK_RUNNER), "--rtl", str(tree / "rtl" / "vy_track.f"),
                   "--build", str(tree / "track_build" / name), "--jobs", "1", "--quick-build", "--build-timeout",
                   str(self.timeout), "--timeout", str(timeout), name]
        with self.slots:
            start = time.monotonic()
            code, output = run(command, source, self.timeout + timeout, log, self.env)
            seconds = time.monotonic() - start
        # The tracker runner names the Blocks value of each build it makes
        built = re.search(r"^build(?: Blocks=\d+)?: built in (\d+) s", output, re.M)
        build_seconds = float(built.group(1)) if built else seconds
        if code is None:
            return "error", f"ran out of {self.timeout + timeout} s", build_seconds, 0.0
        if not built:
            build_logs = sorted((tree / "track_build" / name).glob("build*.log"))
            text = "".join(log.read_text(errors="replace") for log in build_logs) or output
            verilator_error = next((line for line in text.splitlines()
                                    if line.startswith("%Error") and "Exiting due to" not in line), "")
            if verilator_error:
                return "no build", verilator_error.strip()[:200], build_seconds, 0.0
            return "error", f"build failed: {log_tail(output, 1)[:200]}", build_seconds, 0.0
        summary = next((line for line in output.splitlines() if line.startswith(("PASS ", "FAIL "))), "")
        test_seconds = max(0.0, seconds - build_seconds)
        if code == 0 and summary.startswith("PASS "):
            return "pass", summary[:200], build_seconds, test_seconds
        if summary.startswith("FAIL ") and "timed out" not in summary:
            return "fail", summary[:200], build_seconds, test_seconds
        return "error", (summary or f"exit {code}: {log_tail(output, 1)}")[:200], build_seconds, test_seconds

    def prove(self, tree, name, timeout, log):
        """Runs the proof dv/formal/NAME.sby of the tree, only its prove task when it has
        tasks. Returns (status, detail, seconds) with status pass, fail, no build or error,
        and for fail the failed assertions as the detail."""
        sby = tree / "dv" / "formal" / f"{name}.sby"
        if not sby.is_file():
            return "error", f"no proof {name}", 0.0
        tasks = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", sby.read_text(), re.M | re.S)
        task = ["prove"] if tasks and "prove" in tasks.group(1).split() else []
        workdir = tree / "formal_build" / name.replace("/", "_")
        command = [*self.prefix, "sby", "-f", "-j", "1", "--prefix", str(workdir), sby.name, *task]
        with self.slots:
            start = time.monotonic()
            # The solvers run in the proof's own process group, so a time-out ends them all
            proc = subprocess.Popen(command, cwd=sby.parent, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True, errors="replace",
                                    env=self.env, start_new_session=True)
            try:
                output, _ = proc.communicate(timeout=timeout)
                code = proc.returncode
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                output, _ = proc.communicate()
                code = None
            seconds = time.monotonic() - start
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text(output)
        if code is None:
            return "error", f"ran out of {timeout} s", seconds
        status = re.findall(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)", output)
        failed = sorted(set(re.findall(r"failed assertion (\S+)", output)))
        if status and set(status) == {"PASS"} and code == 0:
            return "pass", "proved", seconds
        if "FAIL" in status and failed:
            return "fail", " ".join(failed)[:200], seconds
        # The frontend's complaint about the mutated source is in the model's own log
        frontend = "".join(path.read_text(errors="replace")
                           for path in workdir.parent.glob(f"{workdir.name}*/model/design.log"))
        rejected = next((line for line in frontend.splitlines()
                         if re.search(r"\.sv:\d+:\d+: error:", line)), "")
        if rejected:
            return "no build", rejected.strip()[:200], seconds
        return "error", f"proof ended {' '.join(status) or 'without a result'}: {log_tail(output, 1)[:160]}", seconds

    def build(self, tree, bench, jobs=0, reference=None):
        """Returns (binary, status, detail, seconds) with status ok, no build or error.
        A mutant build whose generated headers all match those of the unchanged tree in
        reference is compiled without the precompiled header, so that the cache serves
        every file the mutant left the same. A changed header makes every file miss."""
        arguments, binary = self.command(tree, bench, jobs)
        folder = binary.parent
        log = tree / f"build_{bench}.log"
        with self.slots:
            start = time.monotonic()
            code, output = run([*self.prefix, "verilator", *arguments], tree, self.timeout, log, self.env)
            if code == 0:
                cached = reference is None or same_headers(folder, reference / folder.relative_to(tree))
                make = [*self.prefix, "make", "-C", str(folder), "-f", f"V{binary.name}.mk",
                        "-j", str(jobs or self.make_jobs), *FAST_MAKEFLAGS, *(NO_PCH if cached else [])]
                remaining = self.timeout - (time.monotonic() - start)
                code, made = (run(make, tree, remaining, tree / f"make_{bench}.log", self.env)
                              if remaining > 0 else (None, ""))
                output += made
                log.write_text(output)
            seconds = time.monotonic() - start
        if code is None:
            return None, "error", f"build ran out of {self.timeout} s", seconds
        if code == 0 and binary.is_file():
            return binary, "ok", "", seconds
        # Only Verilator's own complaint about the source counts as a mutant that does not
        # build; a compiler killed by the machine is an error of the run
        verilator_error = next((line for line in output.splitlines()
                                if line.startswith("%Error") and "Exiting due to" not in line), "")
        if verilator_error and code > 0:
            return None, "no build", verilator_error.strip()[:200], seconds
        first = next((line for line in output.splitlines() if "error" in line.lower()),
                     log_tail(output))
        return None, "error", f"build exit {code}: {first.strip()[:200]}", seconds


def same_headers(folder, reference):
    names = sorted(path.name for path in folder.glob("*.h"))
    return names == sorted(path.name for path in reference.glob("*.h")) and all(
        filecmp.cmp(folder / name, reference / name, shallow=False) for name in names)


# Vectors, made once from the unchanged model

def top_runner(source):
    spec = importlib.util.spec_from_file_location("run_top", source / "dv" / "tb" / "run_top.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def top_vectors(source, build_dir, name, timeout, models):
    case_file = source / "dv" / "tests" / "cases" / f"{name}.json"
    if not case_file.is_file():
        return None, f"no case file {case_file}"
    case = json.loads(case_file.read_text())
    runner = top_runner(source)
    generator = runner.GENERATORS.get(case.get("generator"), runner.GENERATOR)
    # A case that leaves a port trace is judged by the unchanged checker as well
    if "checker" in case:
        if case["checker"] not in runner.CHECKERS:
            return None, f"unknown checker {case['checker']}"
        case["checker_path"] = str(runner.CHECKERS[case["checker"]])
    out = build_dir / "vectors" / name
    code, output, _, _ = models.run(generator, ["--case", case_file, "--out", out],
                                    build_dir / "vectors" / f"{name}.gen.log", timeout)
    if code != 0:
        return None, f"vector generation failed: {log_tail(output, 1)}"
    return (out, case), ""


def unit_vectors(source, build_dir, bench, names, timeout):
    # One folder per bench, because the two check-node benches share a generator
    generator = UNIT_GENERATORS[bench]
    out = build_dir / "vectors" / bench
    out.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, str(source / generator), "--out", str(out), "--only", *sorted(names)]
    code, output = run(command, source, timeout, build_dir / "vectors" / f"{bench}.log")
    made = {name: (None, f"vector generation failed: {log_tail(output, 1)}") for name in names}
    if code == 0 and (out / "manifest.txt").is_file():
        for line in (out / "manifest.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and fields[1] in names:
                made[fields[1]] = ((out / f"{fields[1]}.vec", int(fields[2])), "")
    return made


# Tests

def run_until_check(command, cwd, timeout, log, stop=CHECK_FAILED):
    """Runs a simulation and stops it at its first line matching stop (by default the
    first failed check), since that decides the row and a mutant often leaves the
    testbench waiting out long bounds afterwards. Returns (exit code or None on
    time-out, output)."""
    # Line-buffered, so that the failing line arrives when it is printed
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", *command]
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, errors="replace")
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines = []
    for line in process.stdout:
        lines.append(line)
        if stop.search(line) and not CANNOT_RUN.search(line):
            process.kill()
            lines.append("(stopped at the first failed check)\n")
            break
    process.stdout.close()
    code = process.wait()
    timer.cancel()
    output = "".join(lines)
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(output)
    return (None if expired.is_set() else code), output


def run_test(binary, bench, name, vectors, seed, log, timeout, models, stop_early=False, probe=None):
    """Returns (outcome, detail): pass, fail (a check failed), crash or timeout. For a
    probe, given as the pattern of its check, fail means that check failed, and a run
    that failed only on other checks is missed."""
    if bench == "top":
        directory, case = vectors
        command = [str(binary), f"+vectors={directory}", f"+seed={seed}", f"+case={name}",
                   f"+in_gap={case.get('in_gap', 'none')}",
                   f"+out_ready={case.get('out_ready', 'high')}",
                   "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        # The vector folder is shared by every mutant, so each run writes its own trace
        trace = log.with_suffix(".trace.txt")
        if "checker_path" in case:
            trace.parent.mkdir(parents=True, exist_ok=True)
            trace.unlink(missing_ok=True)
            command.append(f"+trace={trace}")
    else:
        path, test_seed = vectors
        command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test_seed}",
                   f"+vectors={path}", f"+test={name}"]
    if probe:
        command += PROBE_PLUSARGS
        code, output = run_until_check(command, binary.parent, timeout, log, probe)
    elif stop_early:
        code, output = run_until_check(command, binary.parent, timeout, log)
    else:
        code, output = run(command, binary.parent, timeout, log)
    if code is None:
        return "timeout", f"ran out of {timeout} s"
    if bench == "top":
        summary = next((line for line in reversed(output.splitlines())
                        if line.startswith(("PASS ", "FAIL "))), "")
        passed = code == 0 and summary.startswith("PASS ")
        if passed and "checker_path" in case:
            code, checked, _, _ = models.run(case["checker_path"], ["--vectors", directory, "--trace", trace],
                                             log.with_suffix(".check.log"), timeout)
            if code is None:
                return "timeout", f"checker ran out of {timeout} s"
            output += checked
            summary = next((line for line in reversed(checked.splitlines())
                            if line.startswith(("PASS ", "FAIL "))), "")
            passed = code == 0 and summary.startswith("PASS ")
    else:
        match = re.search(rf"^RESULT {re.escape(name)} (PASS|FAIL) ?(.*)$", output, re.M)
        summary = match.group(0) if match else ""
        passed = code == 0 and bool(match) and match.group(1) == "PASS"
    check = CHECK_FAILED.search(output)
    first_error = next((line for line in output.splitlines()
                        if "ERROR" in line or "%Error" in line or "%Fatal" in line
                        or "no progress" in line), "")
    detail = (first_error.strip() or summary or f"exit {code}")[:200]
    if probe:
        caught = next((line for line in output.splitlines() if probe.search(line)), "")
        if caught:
            return "fail", caught.strip()[:200]
        if CANNOT_RUN.search(output):
            return "crash", f"the testbench cannot run: {detail}"
        if passed:
            return "pass", detail
        return "missed", f"failed on other checks only: {detail}"
    if passed:
        return "pass", detail
    if CANNOT_RUN.search(output):
        return "crash", f"the testbench cannot run: {detail}"
    if check:
        return "fail", detail
    return "crash", f"exit {code} without a failed check: {log_tail(output, 1)[:160]}"


def print_table(rows, results):
    print()
    print(f"{'id':4s}  {'test':28s}  {'result':11s}  {'build':>6s}  {'test':>6s}  detail")
    for row in rows:
        result, detail, build_seconds, test_seconds = results[row["id"]]
        print(f"{row['id']:4s}  {row['test']:28s}  {result:11s}  {build_seconds:5.0f}s  "
              f"{test_seconds:5.0f}s  {detail}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=Path("/tmp/vy_mutants"),
                        help="build folder, outside the repository")
    parser.add_argument("--source", type=Path, default=ROOT, help="tree to copy")
    parser.add_argument("--table", type=Path, action="append", default=[],
                        help="table of drawn mutants, may be given more than once, default "
                             "every table of dv/mutants but the probes")
    parser.add_argument("--probes", type=Path, default=PROBES,
                        help="table of checker probes, run after the drawn table")
    parser.add_argument("--no-probes", action="store_true", help="run the drawn table only")
    parser.add_argument("--jobs", type=int, default=0,
                        help="mutants in flight at once")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="builds at once, default from the cores and the free memory")
    parser.add_argument("--build-prefix", default="",
                        help="command that every build is run through, e.g. a slot lock")
    parser.add_argument("--only", nargs="*", default=[], help="row ids to run")
    parser.add_argument("--locate", action="store_true",
                        help="only report where each row's line is found in the source tree")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--gen-timeout", type=int, default=1800)
    parser.add_argument("--keep", action="store_true", help="keep the mutant trees")
    args = parser.parse_args()

    source = args.source.resolve()
    build_dir = args.build.resolve()
    start = time.monotonic()

    rows, waived = [], {}
    for table in args.table or TABLES:
        with table.open(newline="") as handle:
            drawn = list(csv.DictReader(handle))
        rows += drawn
        waived[table.name] = {row["id"] for row in drawn if (row.get("waiver") or "").strip()}
    if not args.no_probes:
        with args.probes.open(newline="") as handle:
            probes = list(csv.DictReader(handle))
        # A probe names the check that must catch it and can never be waived
        unfit = [row["id"] for row in probes
                 if not (row.get("check") or "").strip() or (row.get("waiver") or "").strip()]
        if unfit:
            print(f"probe rows without a check or with a waiver: {' '.join(unfit)}")
            print("0 passed, 1 failed")
            return 1
        rows += probes
    ids = [row["id"] for row in rows]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        print(f"row ids in more than one row: {' '.join(repeated)}")
        print("0 passed, 1 failed")
        return 1
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("no rows to run")
        print("0 passed, 1 failed")
        return 1

    # Where every row applies
    places = {row["id"]: locate(source, row) for row in rows}
    moved = [(row, places[row["id"]]) for row in rows if places[row["id"]][2]]
    for row, (file, number, note) in moved:
        where = f"{row['file']}:{row['line']}"
        print(f"{row['id']}: {where} {note}" if file else f"{row['id']}: {where} not found, {note}")
    if args.locate:
        lost = sum(1 for _, (file, _, _) in moved if file is None)
        print(f"{len(rows) - len(moved)} rows in place, {len(moved) - lost} moved, {lost} not found")
        print(f"{len(rows) - lost} passed, {lost} failed")
        return 1 if lost else 0

    copied = [source / folder for folder in COPIED]
    if build_dir == source or any(build_dir == folder or folder in build_dir.parents
                                  for folder in copied):
        print("the build folder must not be the source tree or inside a copied folder")
        print("0 passed, 1 failed")
        return 1
    selected = {row["id"] for row in rows}
    over = [f"{len(ids & selected)} in {name}" for name, ids in waived.items()
            if len(ids & selected) > MAX_WAIVERS]
    if over:
        print(f"waivers {', '.join(over)}, at most {MAX_WAIVERS} are allowed in a table")
        print(f"0 passed, {len(rows)} failed")
        return 1
    waived = set().union(*waived.values()) & selected
    build_dir.mkdir(parents=True, exist_ok=True)
    sampler = MemorySampler()
    sampler.start()

    cores = len(os.sched_getaffinity(0))
    args.jobs = args.jobs if args.jobs > 0 else cores
    # Verilator runs on one core for about a third of a build, so two builds per three
    # cores keep the machine busy
    build_jobs = args.build_jobs or max(1, min(cores * 2 // 3,
                                               int(available_memory() // BUILD_MEMORY)))
    builder = Builder(build_env(build_dir), build_jobs, max(2, cores // build_jobs),
                      shlex.split(args.build_prefix), args.build_timeout)
    print(f"{len(rows)} rows, {args.jobs} in flight, {build_jobs} builds at once "
          f"with {builder.make_jobs} compile jobs each", flush=True)

    tests = {}
    for row in rows:
        bench, name = bench_of(row["test"])
        tests.setdefault(bench, set()).add(name)

    # Vectors and the unchanged builds at the same time
    base = build_dir / "base"
    make_tree(source, base)
    pool = ThreadPoolExecutor(max(4, args.jobs + len(tests)))
    # Top-level vectors and checkers run on one warm model of the source tree
    models = (ModelPool(build_dir / "logs" / "model_pool.log", source / "dv" / "model")
              if "top" in tests else None)
    # The top-level mutants wait for the unchanged tb_top, so it takes every core
    base_builds = {bench: pool.submit(builder.build, base, bench, cores if bench == "top" else 0)
                   for bench in sorted(tests, key=lambda bench: bench != "top")
                   if bench not in ("track", "formal")}
    vector_jobs = {("top", name): pool.submit(top_vectors, source, build_dir, name, args.gen_timeout, models)
                   for name in sorted(tests.get("top", ()))}
    unit_jobs = {bench: pool.submit(unit_vectors, source, build_dir, bench, names, args.gen_timeout)
                 for bench, names in tests.items() if bench not in ("top", "track", "formal")}

    # Mutant builds start while the model is still writing the vectors
    def vectors_of(bench, name):
        if bench == "top":
            return vector_jobs[(bench, name)].result()
        return unit_jobs[bench].result()[name]

    test_keys = [(bench, name) for bench, names in sorted(tests.items()) for name in sorted(names)]

    # Every named test must pass on the unchanged tree before a mutant can be judged
    def base_build(bench):
        binary, status, detail, seconds = base_builds[bench].result()
        with printed_lock:
            if bench not in printed:
                printed.add(bench)
                print(f"base build {bench}: {status} ({seconds:.0f} s) {detail}", flush=True)
        return binary, detail

    printed, printed_lock = set(), threading.Lock()

    def base_test(bench, name):
        if bench == "track":
            outcome, detail, _, took = builder.track(source, base, name, 3600,
                                                     build_dir / "logs" / f"base_track_{name}.log")
            print(f"base track:{name}: {outcome} ({took:.0f} s) {detail}", flush=True)
            return (took if outcome == "pass" else None), detail
        if bench == "formal":
            outcome, detail, took = builder.prove(base, name, 3600,
                                                  build_dir / "logs" / f"base_formal_{name.replace('/', '_')}.log")
            print(f"base formal:{name}: {outcome} ({took:.0f} s) {detail}", flush=True)
            return (took if outcome == "pass" else None), detail
        binary, detail = base_build(bench)
        item, problem = vectors_of(bench, name)
        if binary is None or item is None:
            return None, problem or detail
        test_start = time.monotonic()
        outcome, detail = run_test(binary, bench, name, item, args.seed,
                                   build_dir / "logs" / f"base_{bench}_{name}.log", 3600, models)
        took = time.monotonic() - test_start
        print(f"base {bench}:{name}: {outcome} ({took:.0f} s) {detail}", flush=True)
        return (took if outcome == "pass" else None), detail

    reference = {key: pool.submit(base_test, *key) for key in test_keys}

    def judge(row):
        bench, name = bench_of(row["test"])
        file, number, note = places[row["id"]]
        if file is None:
            return "not applied", note, 0.0, 0.0
        tree = build_dir / row["id"]
        make_tree(source, tree)
        problem = apply_fault(tree, file, number, row)
        if problem:
            return "not applied", problem, 0.0, 0.0
        if bench == "track":
            took, problem = reference[(bench, name)].result()
            if took is None:
                return "error", f"the unchanged tree fails {row['test']}: {problem}", 0.0, 0.0
            outcome, detail, build_seconds, test_seconds = builder.track(
                source, tree, name, int(max(600, 10 * took)), build_dir / "logs" / f"{row['id']}_{name}.log")
            if not args.keep:
                shutil.rmtree(tree, ignore_errors=True)
            result = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
            return result, detail, build_seconds, test_seconds
        if bench == "formal":
            took, problem = reference[(bench, name)].result()
            if took is None:
                return "error", f"the unchanged tree fails {row['test']}: {problem}", 0.0, 0.0
            outcome, detail, seconds = builder.prove(
                tree, name, int(max(600, 10 * took)),
                build_dir / "logs" / f"{row['id']}_{name.replace('/', '_')}.log")
            if not args.keep:
                shutil.rmtree(tree, ignore_errors=True)
            # A probe must fail the assertion that its row names
            if outcome == "fail" and row.get("check"):
                caught = [assertion for assertion in detail.split() if re.search(row["check"], assertion)]
                if not caught:
                    return "missed", f"failed other assertions only: {detail}", 0.0, seconds
                detail = " ".join(caught)
            result = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
            return result, detail, 0.0, seconds
        # The unchanged build fills the compiler cache first, so mutant builds wait for it
        base_builds[bench].result()
        binary, status, detail, build_seconds = builder.build(tree, bench, reference=base)
        took, problem = reference[(bench, name)].result()
        if binary is None and took is None:
            return "error", f"the unchanged tree fails {row['test']}: {problem}", build_seconds, 0.0
        if binary is None:
            return status, detail, build_seconds, 0.0
        if took is None:
            return "error", f"the unchanged tree fails {row['test']}: {problem}", build_seconds, 0.0
        limit = int(max(600, 10 * took))
        test_start = time.monotonic()
        probe = re.compile(row["check"]) if row.get("check") else None
        outcome, detail = run_test(binary, bench, name, vectors_of(bench, name)[0], args.seed,
                                   build_dir / "logs" / f"{row['id']}_{name}.log", limit, models,
                                   stop_early=True, probe=probe)
        shutil.copy(tree / f"build_{bench}.log", build_dir / "logs" / f"{row['id']}_build.log")
        if not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
        result = {"pass": "survived", "fail": "killed", "missed": "missed"}.get(outcome, "error")
        if outcome in ("crash", "timeout"):
            detail = f"{outcome}: {detail}"
        return result, detail, build_seconds, time.monotonic() - test_start

    # Top-level rows first, since their builds are the longest
    order = sorted(rows, key=lambda row: (bench_of(row["test"])[0] != "top", row["id"]))
    futures = {row["id"]: pool.submit(judge, row) for row in order}
    results = {}
    for row in order:
        status, detail, build_seconds, test_seconds = futures[row["id"]].result()
        if status == "survived" and row["id"] in waived:
            status, detail = "waived", f"{status}: {row['waiver']}"
        results[row["id"]] = (status, detail, build_seconds, test_seconds)
        print(f"{row['id']} {status}  {row['test']}  (build {build_seconds:.0f} s, test "
              f"{test_seconds:.0f} s)  {detail}", flush=True)
    pool.shutdown()
    if models:
        models.close()
    sampler.done.set()

    print_table(rows, results)
    counts = {}
    for status, *_ in results.values():
        counts[status] = counts.get(status, 0) + 1
    failed = sum(1 for status, *_ in results.values() if status in FAILING)
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"summary: {summary}; {time.monotonic() - start:.0f} s with {args.jobs} in flight and "
          f"{build_jobs} builds at once; peak memory {sampler.peak / 2**30:.1f} GiB")
    print(f"{len(rows) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
