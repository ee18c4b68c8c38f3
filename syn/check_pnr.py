#!/usr/bin/env python3
"""Read a finished layout's figures and fail on any violation or missing report."""
import json
import pathlib
import re
import sys


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def seconds(stamp):
    """Turn a step time of the form [h:]min:sec into seconds."""
    total = 0.0
    for part in stamp.split(":"):
        total = total * 60 + float(part)
    return total


def flow_usage(logs):
    """Sum the step times and take the largest peak memory from the flow's step logs."""
    run_time = 0.0
    peak_kb = 0
    untimed = []
    for log in sorted(logs.glob("[0-9]_*.log")):
        text = log.read_text(errors="replace")
        stamps = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                            text, re.M)
        if not stamps:
            untimed.append(log.name)
            continue
        for stamp, memory in stamps:
            run_time += seconds(stamp)
            peak_kb = max(peak_kb, int(memory))
    return run_time, peak_kb, untimed


def drc_summary(report):
    """Count the router's violations by type and layer."""
    counts = {}
    kind = None
    for line in report.read_text(errors="replace").splitlines():
        found = re.match(r"^\s*violation type:\s*(.+?)\s*$", line)
        if found:
            kind = found.group(1)
            continue
        found = re.search(r"\bon Layer (\S+)", line)
        if found and kind is not None:
            counts[(kind, found.group(1))] = counts.get((kind, found.group(1)), 0) + 1
            kind = None
    return counts


def print_drc(design, counts):
    for (kind, layer), number in sorted(counts.items(), key=lambda item: -item[1]):
        print(f"{design}: DRC {number} {kind} on {layer}")


def hold_buffers(logs):
    """Hold buffers inserted by the flow's repairs, which must have run after CTS."""
    total = 0
    cts = logs / "4_1_cts.log"
    if not cts.is_file():
        fail(f"missing {cts}")
    text = cts.read_text(errors="replace")
    if not re.search(r"Inserted \d+ hold buffers|No hold violations found", text):
        fail(f"no hold repair result in {cts}")
    for log in sorted(logs.glob("[0-9]_*.log")):
        total += sum(int(n) for n in re.findall(r"Inserted (\d+) hold buffers",
                                                log.read_text(errors="replace")))
    return total


def tree_latency(report):
    """Clock arrival at the flops of the worst skew pair, from the CTS skew report."""
    text = report.read_text(errors="replace")
    section = re.search(r"report_clock_skew\n-+\nClock clk\n(.*?)\n\n", text, re.S)
    if not section:
        fail(f"no clock skew report for clk in {report}")
    latencies = [abs(float(value)) for value in
                 re.findall(r"^\s*(-?[\d.]+) (?:source|target) latency", section.group(1), re.M)]
    if not latencies:
        fail(f"unparsed clock skew report in {report}")
    return min(latencies), max(latencies)


def main(build, design):
    build = pathlib.Path(build)
    drc = build / f"reports/asap7/{design}/base/5_route_drc.rpt"
    sta = build / "pnr_sta.log"
    metrics = build / f"logs/asap7/{design}/base/6_report.json"
    logs = build / f"logs/asap7/{design}/base"
    for path in (drc, sta, metrics):
        if not path.is_file():
            fail(f"missing {path}")
    violations = len(re.findall(r"^\s*violation type", drc.read_text(), re.M))
    text = sta.read_text()

    # Slack per corner and check
    slacks = {}
    paths = {}
    async_flops = re.search(r"^VY_ASYNC_FLOPS (\d+)$", text, re.M)
    if not async_flops:
        fail(f"no VY_ASYNC_FLOPS line in {sta}")
    no_async = int(async_flops.group(1)) == 0
    for block in re.split(r"^VY_CORNER ", text, flags=re.M)[1:]:
        head, _, body = block.partition("\n")
        corner, check = head.split()
        table, _, rest = body.partition("VY_")
        groups = re.findall(r"^(\w+)\s+(-?[\d.]+)$", table, re.M)

        # Recovery and removal are the group asynchronous, setup and hold the others
        if check in ("recovery", "removal"):
            groups = [(group, value) for group, value in groups if group == "asynchronous"]
        else:
            groups = [(group, value) for group, value in groups if group != "asynchronous"]
        if not groups and no_async and check in ("recovery", "removal") \
                and "No paths found." in table:
            continue
        if not groups:
            fail(f"no slack for {check} at {corner} in {sta}")
        slacks[(corner, check)] = min(float(value) for _, value in groups)
        if rest.startswith("PATH"):
            paths[(corner, check)] = rest.partition("\n")[2].strip()
    for corner in ("WC", "BC"):
        for check in ("setup", "hold", "recovery", "removal"):
            if (corner, check) not in slacks and not (no_async and check in ("recovery", "removal")):
                fail(f"no {check} slack at {corner} in {sta}")
    unrouted = re.search(r"^VY_UNROUTED (\d+)$", text, re.M)
    instances = re.search(r"^VY_CELLS (\d+)$", text, re.M)
    parasitics = re.search(r"^VY_PARASITICS (\w+)$", text, re.M)
    if not (unrouted and instances and parasitics):
        fail(f"unparsed {sta}")

    # Size from the final report
    figures = json.loads(metrics.read_text())
    keys = ("finish__design__instance__count__stdcell", "finish__design__instance__count__macros",
            "finish__design__die__area", "finish__design__instance__utilization")
    missing = [key for key in keys if key not in figures]
    if missing:
        fail(f"no {', '.join(missing)} in {metrics}")
    cells, macros, die, utilization = (figures[key] for key in keys)

    run_time, peak_kb, untimed = flow_usage(logs)
    buffers = hold_buffers(logs)
    early, late = tree_latency(build / f"reports/asap7/{design}/base/4_cts_final.rpt")
    print(f"{design}: {cells} standard cells, {macros} macros, die {die:.0f} um2, "
          f"utilization {100 * utilization:.0f} %, {instances.group(1)} instances with fill")
    print(f"{design}: {unrouted.group(1)} unrouted nets, {violations} router DRC violations, "
          f"parasitics from {parasitics.group(1)}")
    print(f"{design}: {buffers} hold buffers inserted, clock tree latency {early:.1f} to "
          f"{late:.1f} ps at the worst skew pair")
    for (corner, check), value in sorted(slacks.items()):
        print(f"{design}: worst {check} slack at {corner} {value:.1f} ps")
    if no_async:
        print(f"{design}: no flop with an asynchronous clear, so no recovery or removal check")
    hours, rest = divmod(round(run_time), 3600)
    print(f"{design}: flow run time {hours}:{rest // 60:02d}:{rest % 60:02d}, "
          f"peak memory of a step {peak_kb / 2**20:.1f} GiB"
          + (f", no time in {', '.join(untimed)}" if untimed else ""))

    bad = [(corner, check) for (corner, check), value in slacks.items() if value < 0]
    for corner, check in bad:
        print(f"{design}: worst {check} path at {corner}")
        print(paths.get((corner, check), "(no path in the log)"))
    if violations:
        print_drc(design, drc_summary(drc))
    if violations or int(unrouted.group(1)) or bad:
        names = ", ".join(f"{check} at {corner}" for corner, check in bad) or "none"
        fail(f"{design} misses: {violations} DRC, {unrouted.group(1)} unrouted, "
             f"negative slack {names}")
    return 0


if __name__ == "__main__":
    # With --drc REPORT DESIGN it summarizes one report of a layout still routing
    if sys.argv[1] == "--drc":
        print_drc(sys.argv[3], drc_summary(pathlib.Path(sys.argv[2])))
        sys.exit(0)
    sys.exit(main(sys.argv[1], sys.argv[2]))
