#!/usr/bin/env python3
"""Builds and runs every mutant of dv/mutants/mutants.csv on a copy of the tree."""

import argparse
import csv
import json
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
COPIED = ["rtl", "dv/tb", "dv/cnp_tb", "dv/mutants/commit_tb"]
MAX_WAIVERS = 2

# The C++ is compiled without optimization: a mutant build is run once on a short case,
# so compile time matters far more than simulation speed
FAST_BUILD = ["-O1", "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
TOP_FLAGS = ["--binary", "--timing", "--assert", *FAST_BUILD, "--x-assign", "unique",
             "--x-initial", "unique", "--timescale", "1ns/1ps", "-Wno-fatal",
             "--top-module", "tb_top", "-o", "tb_top", "-F", "rtl/vy_nbldpc.f", "-F", "dv/tb/tb_top.f"]
UNIT_BENCHES = {"ecn": "tb_ecn", "cnp": "tb_cnp", "commit": "tb_commit"}
UNIT_SOURCES = {
    "ecn": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/common/*.sv", "rtl/cnp/*.sv",
            "dv/cnp_tb/tb_ecn.sv"],
    "cnp": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/common/*.sv", "rtl/cnp/*.sv",
            "dv/cnp_tb/tb_cnp.sv"],
    "commit": ["rtl/pkg/vy_pkg.sv", "rtl/pkg/vy_gf_pkg.sv", "rtl/sched/vy_sched_commit.sv",
               "dv/mutants/commit_tb/tb_commit.sv"],
}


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


# Trees and builds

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


def make_tree(source, tree):
    if tree.exists():
        shutil.rmtree(tree)
    for folder in COPIED:
        if (source / folder).is_dir():
            shutil.copytree(source / folder, tree / folder)


def apply_fault(tree, row):
    path = tree / row["file"]
    if not path.is_file():
        return "line gone", f"{row['file']} does not exist"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone", f"line {number} no longer reads '{row['old']}'"
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None, ""


def bench_of(test):
    kind, name = test.split(":", 1)
    if kind == "top":
        return "top", name
    if kind == "cnp":
        return ("ecn" if name.startswith("ecn_") else "cnp"), name
    if kind == "commit":
        return "commit", name
    raise ValueError(f"unknown test kind in '{test}'")


def build(tree, bench, env, timeout, jobs):
    obj = tree / f"obj_{bench}"
    log = tree / f"build_{bench}.log"
    make_jobs = ["-j", str(jobs)]
    if bench == "top":
        command = ["verilator", *make_jobs, *TOP_FLAGS, "-Mdir", obj.name]
        binary = obj / "tb_top"
    else:
        top = UNIT_BENCHES[bench]
        sources = [str(path.relative_to(tree)) for pattern in UNIT_SOURCES[bench]
                   for path in sorted(tree.glob(pattern))]
        command = ["verilator", *make_jobs, "--binary", "--timing", "--assert", *FAST_BUILD,
                   "--timescale", "1ns/1ps", "-Wno-fatal", "--top-module", top, "-Mdir", obj.name,
                   "-o", top, "+incdir+rtl/common", *sources]
        binary = obj / top
    start = time.monotonic()
    code, output = run(command, tree, timeout, log, env)
    seconds = time.monotonic() - start
    if code is None:
        return None, f"build timed out after {timeout} s", seconds
    if code != 0 or not binary.is_file():
        first = next((line for line in output.splitlines() if "%Error" in line or "error:" in line),
                     log_tail(output))
        return None, first.strip(), seconds
    return binary, "", seconds


# Vectors, made once from the unchanged model

def top_vectors(source, build_dir, cases, timeout):
    made = {}
    for name in cases:
        case_file = source / "dv" / "tests" / "cases" / f"{name}.json"
        out = build_dir / "vectors" / name
        if not case_file.is_file():
            made[name] = (None, f"no case file {case_file}")
            continue
        command = [sys.executable, str(source / "dv" / "model" / "gen_vectors.py"),
                   "--case", str(case_file), "--out", str(out)]
        code, output = run(command, source, timeout, build_dir / f"gen_{name}.log")
        if code != 0:
            made[name] = (None, f"vector generation failed: {log_tail(output, 1)}")
            continue
        made[name] = ((out, json.loads(case_file.read_text())), "")
    return made


def unit_vectors(source, build_dir, generator, names, timeout):
    out = build_dir / f"{generator.stem}"
    out.mkdir(parents=True, exist_ok=True)
    if not names:
        return {}
    command = [sys.executable, str(source / generator), "--out", str(out), "--only", *sorted(names)]
    code, output = run(command, source, timeout, build_dir / f"{generator.stem}.log")
    made = {name: (None, f"vector generation failed: {log_tail(output, 1)}") for name in names}
    if code == 0 and (out / "manifest.txt").is_file():
        for line in (out / "manifest.txt").read_text().splitlines():
            fields = line.split()
            if len(fields) >= 3 and fields[1] in names:
                made[fields[1]] = ((out / f"{fields[1]}.vec", int(fields[2])), "")
    return made


# Tests

def run_test(binary, bench, name, vectors, seed, log, timeout):
    """Returns (passed, detail), or (None, detail) when the test ran out of time."""
    if bench == "top":
        directory, case = vectors
        command = [str(binary), f"+vectors={directory}", f"+seed={seed}", f"+case={name}",
                   f"+in_gap={case.get('in_gap', 'none')}",
                   f"+out_ready={case.get('out_ready', 'high')}",
                   "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    else:
        path, test_seed = vectors
        command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{test_seed}",
                   f"+vectors={path}", f"+test={name}"]
    code, output = run(command, binary.parent, timeout, log)
    if code is None:
        return None, f"ran out of {timeout} s"
    if bench == "top":
        summary = next((line for line in reversed(output.splitlines())
                        if line.startswith(("PASS ", "FAIL "))), "")
        passed = code == 0 and summary.startswith("PASS ")
    else:
        match = re.search(rf"^RESULT {re.escape(name)} (PASS|FAIL) ?(.*)$", output, re.M)
        summary = match.group(0) if match else ""
        passed = code == 0 and bool(match) and match.group(1) == "PASS"
    first_error = next((line for line in output.splitlines()
                        if "ERROR" in line or "%Error" in line or "%Fatal" in line
                        or "no progress" in line), "")
    detail = first_error.strip() or summary or f"exit {code}"
    return passed, detail[:200]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=Path("/tmp/vy_mutants"),
                        help="build folder, outside the repository")
    parser.add_argument("--source", type=Path, default=ROOT, help="tree to copy")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="mutants at once")
    parser.add_argument("--only", nargs="*", default=[], help="row ids to run")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--gen-timeout", type=int, default=1800)
    parser.add_argument("--keep", action="store_true", help="keep the mutant trees")
    parser.add_argument("--base-only", action="store_true",
                        help="only build and test the unchanged tree")
    args = parser.parse_args()

    source = args.source.resolve()
    build_dir = args.build.resolve()
    copied = [source / folder for folder in COPIED]
    if build_dir == source or any(build_dir == folder or folder in build_dir.parents
                                  for folder in copied):
        print("the build folder must not be the source tree or inside a copied folder")
        print("0 passed, 1 failed")
        return 1
    build_dir.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    sampler = MemorySampler()
    sampler.start()

    with args.table.open(newline="") as handle:
        rows = list(csv.DictReader(handle))
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("no rows to run")
        print("0 passed, 1 failed")
        return 1
    waived = [row["id"] for row in rows if row.get("waiver", "").strip()]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
        print(f"0 passed, {len(rows)} failed")
        return 1

    env = build_env(build_dir)
    tests = {}
    for row in rows:
        bench, name = bench_of(row["test"])
        tests.setdefault(bench, set()).add(name)
    top_names = sorted(tests.get("top", set()))
    cnp_names = tests.get("ecn", set()) | tests.get("cnp", set())
    vectors = {("top", name): item for name, item in
               top_vectors(source, build_dir, top_names, args.gen_timeout).items()}
    generators = [("cnp", Path("dv/cnp_tb/gen_cnp_vectors.py"), cnp_names),
                  ("commit", Path("dv/mutants/commit_tb/gen_commit_vectors.py"),
                   tests.get("commit", set()))]
    for kind, generator, names in generators:
        for name, item in unit_vectors(source, build_dir, generator, names, args.gen_timeout).items():
            vectors[bench_of(f"{kind}:{name}")] = item

    # Unchanged tree first: every named test must pass on it, and it fills the cache
    base = build_dir / "base"
    make_tree(source, base)
    reference = {}
    ready = True
    make_jobs = max(1, (os.cpu_count() or 1))
    with ThreadPoolExecutor(len(tests)) as pool:
        builds = {bench: pool.submit(build, base, bench, env, args.build_timeout, make_jobs)
                  for bench in tests}
        builds = {bench: future.result() for bench, future in builds.items()}
    def base_test(bench, name, binary, item):
        test_start = time.monotonic()
        passed, detail = run_test(binary, bench, name, item, args.seed,
                                  build_dir / f"base_{bench}_{name}.log", 3600)
        return passed, detail, time.monotonic() - test_start

    runs = {}
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        for bench, names in sorted(tests.items()):
            binary, error, seconds = builds[bench]
            print(f"base build {bench}: {'ok' if binary else error} ({seconds:.0f} s)", flush=True)
            for name in sorted(names):
                item, problem = vectors[(bench, name)]
                if binary is None or item is None:
                    print(f"base {bench}:{name}: cannot run, {problem or error}")
                    ready = False
                    continue
                runs[(bench, name)] = pool.submit(base_test, bench, name, binary, item)
        for (bench, name), future in sorted(runs.items()):
            passed, detail, took = future.result()
            reference[(bench, name)] = took
            print(f"base {bench}:{name}: {'PASS' if passed else 'FAIL'} ({took:.0f} s) {detail}",
                  flush=True)
            ready = ready and bool(passed)
    if not ready:
        print("the unchanged tree fails a named test, so no mutant can be judged")
        print(f"0 passed, {len(rows)} failed")
        return 1

    if args.base_only:
        print(f"base: every named test passes ({time.monotonic() - start:.0f} s)")
        print(f"{len(reference)} passed, 0 failed")
        return 0

    def judge(row):
        tree = build_dir / row["id"]
        bench, name = bench_of(row["test"])
        make_tree(source, tree)
        status, detail = apply_fault(tree, row)
        if status:
            return status, detail, 0.0
        mutant_start = time.monotonic()
        binary, error, _ = build(tree, bench, env, args.build_timeout, max(2, make_jobs // args.jobs))
        if binary is None:
            outcome = ("timeout" if "timed out" in error else "build error"), error
        else:
            limit = int(max(300, 20 * reference[(bench, name)]))
            passed, detail = run_test(binary, bench, name, vectors[(bench, name)][0], args.seed,
                                      tree / f"{name}.log", limit)
            outcome = {True: "survived", False: "killed", None: "timeout"}[passed], detail
        if not args.keep:
            shutil.rmtree(tree, ignore_errors=True)
        return outcome[0], outcome[1], time.monotonic() - mutant_start

    results = {}
    with ThreadPoolExecutor(max(1, args.jobs)) as pool:
        futures = {pool.submit(judge, row): row for row in rows}
        for future in as_completed(futures):
            row = futures[future]
            status, detail, seconds = future.result()
            results[row["id"]] = status
            waiver = "  (waived)" if row["id"] in waived and status != "killed" else ""
            print(f"{row['id']} {status:11s} {row['test']:28s} {seconds:5.0f} s  "
                  f"{row['file']}:{row['line']}  {detail}{waiver}", flush=True)

    sampler.done.set()
    counts = {}
    for status in results.values():
        counts[status] = counts.get(status, 0) + 1
    passed = sum(1 for row in rows if results[row["id"]] == "killed")
    waived_failures = [row["id"] for row in rows
                       if results[row["id"]] != "killed" and row["id"] in waived]
    failed = len(rows) - passed - len(waived_failures)
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"summary: {summary}; {len(waived_failures)} waived; "
          f"{time.monotonic() - start:.0f} s with {args.jobs} jobs; "
          f"peak memory {sampler.peak / 2**30:.1f} GiB")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
