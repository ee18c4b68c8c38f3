#!/usr/bin/env python3
"""Read a finished layout's figures and fail on any violation or missing report."""
import json
import math
import pathlib
import re
import sys

PERIOD_PS = 2353.0
WHOLE_BLOCKS = ("vy_nbldpc", "vy_track")

# Counts of pnr_sta.tcl that must be zero, with what a nonzero count means
PORT_FINDINGS = {
    "NO_MIN_INPUT_DELAY": "inputs without a minimum input delay",
    "NO_MAX_INPUT_DELAY": "inputs without a maximum input delay",
    "NO_MIN_OUTPUT_DELAY": "outputs without a minimum output delay",
    "NO_MAX_OUTPUT_DELAY": "outputs without a maximum output delay",
    "SETUP_NO_INPUT_DELAY": "inputs without an input delay (check_setup)",
    "SETUP_NO_OUTPUT_DELAY": "outputs without an output delay (check_setup)",
    "SETUP_UNCONSTRAINED_ENDPOINTS": "unconstrained endpoints (check_setup)",
    "SETUP_NO_CLOCK": "unclocked register pins (check_setup)",
    "SETUP_MULTIPLE_CLOCK": "register pins with several clocks (check_setup)",
    "SETUP_LOOPS": "combinational loops (check_setup)",
    "SETUP_GENERATED_CLOCKS": "generated clocks without a source (check_setup)",
    "UNANNOTATED": "drivers of a loaded net without parasitics",
}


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


def single(text, key, sta):
    """The one VY_ line of a key, without the key."""
    found = re.findall(rf"^VY_{key}(?: (.*))?$", text, re.M)
    if len(found) != 1:
        fail(f"{len(found)} VY_{key} lines in {sta}, expected one")
    return found[0].strip()


def finding(text, key, sta):
    """A count and the names behind it, such as the ports that miss a delay."""
    value = single(text, key, sta)
    found = re.match(r"^(\d+)((?: \S+)*)$", value)
    if not found or (int(found.group(1)) == 0) != (found.group(2) == ""):
        fail(f"unparsed VY_{key} line in {sta}")
    return int(found.group(1)), found.group(2).split()


def clock_problems(text, design, sta):
    """Check the clocks of the layout's SDC against the one clock of the design."""
    count = single(text, "CLOCKS", sta)
    lines = re.findall(r"^VY_CLOCK (.*)$", text, re.M)
    if not count.isdigit() or int(count) != len(lines):
        fail(f"unparsed clock list in {sta}")
    clocks = {}
    for line in lines:
        found = re.match(r"^(\S+) period (-?[\d.]+) waveform ([-\d.,]+) generated ([01]) "
                         r"sources(?: (\S*))?$", line)
        if not found or found.group(1) in clocks:
            fail(f"unparsed clock {line} in {sta}")
        name, period, waveform, generated, sources = found.groups()
        clocks[name] = (float(period), [float(edge) for edge in waveform.split(",")],
                        generated == "1", sorted(sources.split(",")) if sources else [])

    problems = []
    allowed = {"clk"} if design in WHOLE_BLOCKS else {"clk", "clk_ports"}
    on_port = sorted(name for name, (_, _, _, sources) in clocks.items() if "clk_i" in sources)
    if on_port != ["clk"]:
        problems.append(f"clocks on clk_i: {', '.join(on_port) or 'none'}, expected clk alone")
    for name in sorted(set(clocks) - allowed):
        problems.append(f"clock {name} besides {' and '.join(sorted(allowed))}")
    for name in sorted(allowed):
        if name not in clocks:
            problems.append(f"no clock {name}")
            continue
        period, waveform, generated, sources = clocks[name]
        expected = ["clk_i"] if name == "clk" else []
        if sources != expected:
            problems.append(f"clock {name} on {', '.join(sources) or 'no port'}, "
                            f"expected {', '.join(expected) or 'a virtual clock'}")
        if abs(period - PERIOD_PS) > 1e-3:
            problems.append(f"clock {name} period {period:.3f} ps, expected {PERIOD_PS:.0f} ps")
        if len(waveform) != 2 or abs(waveform[0]) > 1e-3 \
                or abs(waveform[1] - PERIOD_PS / 2) > 1e-3:
            problems.append(f"clock {name} waveform {waveform}, expected 0 and {PERIOD_PS / 2} ps")
        if generated:
            problems.append(f"clock {name} is a generated clock")
    return problems


def constraint_problems(text, design, sta):
    """Clocks, port delays and the lists of check_setup, each a line of pnr_sta.tcl."""
    problems = clock_problems(text, design, sta)
    if single(text, "MODES", sta) != "1":
        problems.append("more than one timing mode, so the port delays of one do not "
                        "cover every corner")
    ports = re.match(r"^(\d+) inputs (\d+) outputs$", single(text, "PORTS", sta))
    if not ports:
        fail(f"unparsed VY_PORTS line in {sta}")
    if int(ports.group(1)) == 0 or int(ports.group(2)) == 0:
        problems.append(f"{ports.group(1)} inputs and {ports.group(2)} outputs besides clk_i")
    for key, meaning in PORT_FINDINGS.items():
        count, names = finding(text, key, sta)
        if count:
            shown = ", ".join(names[:5]) + (", ..." if len(names) > 5 else "")
            problems.append(f"{count} {meaning}: {shown}")
    return problems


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
    route = logs / "5_2_route.json"
    if not route.is_file():
        fail(f"missing {route}")
    route_errors = json.loads(route.read_text()).get("detailedroute__route__drc_errors")
    if not isinstance(route_errors, int):
        fail(f"no detailedroute__route__drc_errors in {route}")
    violations = max(violations, route_errors)
    text = sta.read_text()

    # A script that stopped early leaves out the checks after the error
    errors = re.findall(r"^(?:.*\[ERROR .*|Error: .*)$", text, re.M)
    if errors:
        fail(f"{sta} reports {errors[0]}")
    if not re.search(r"^VY_DONE$", text, re.M):
        fail(f"{sta} ends before its last check")

    # Slack per corner and check. A slack printed as -0.000 is negative.
    slacks = {}
    paths = {}
    async_flops = re.search(r"^VY_ASYNC_FLOPS (\d+)$", text, re.M)
    if not async_flops:
        fail(f"no VY_ASYNC_FLOPS line in {sta}")
    no_async = int(async_flops.group(1)) == 0
    for block in re.split(r"^VY_CORNER ", text, flags=re.M)[1:]:
        head, _, body = block.partition("\n")
        if len(head.split()) != 2 or tuple(head.split()) in slacks:
            fail(f"unparsed or repeated VY_CORNER {head} in {sta}")
        corner, check = head.split()
        table, _, rest = body.partition("VY_")
        groups = []
        for line in table.splitlines():
            line = line.strip()
            if not line or line == "No paths found." or line.startswith("[WARNING ") \
                    or re.match(r"^(Group\s+Slack|-+)$", line):
                continue
            found = re.match(r"^(\S+)\s+(-?\d+\.\d+)$", line)
            if not found:
                fail(f"unparsed line '{line}' for {check} at {corner} in {sta}")
            groups.append((found.group(1), float(found.group(2))))

        # Recovery and removal are the group asynchronous, setup and hold the others
        if check in ("recovery", "removal"):
            groups = [(group, value) for group, value in groups if group == "asynchronous"]
        else:
            groups = [(group, value) for group, value in groups if group != "asynchronous"]
        if not groups and no_async and check in ("recovery", "removal") \
                and "No paths found." in table:
            slacks[(corner, check)] = None
            continue
        if not groups:
            fail(f"no slack for {check} at {corner} in {sta}")
        slacks[(corner, check)] = min((value for _, value in groups),
                                      key=lambda value: (value, math.copysign(1.0, value)))
        if rest.startswith("PATH"):
            paths[(corner, check)] = rest.partition("\n")[2].strip()
    for corner in ("WC", "BC"):
        for check in ("setup", "hold", "recovery", "removal"):
            if (corner, check) not in slacks:
                fail(f"no {check} slack at {corner} in {sta}")
    slacks = {key: value for key, value in slacks.items() if value is not None}
    unrouted = re.search(r"^VY_UNROUTED (\d+)$", text, re.M)
    instances = re.search(r"^VY_CELLS (\d+)$", text, re.M)
    parasitics = re.search(r"^VY_PARASITICS (\w+)$", text, re.M)
    if not (unrouted and instances and parasitics):
        fail(f"unparsed {sta}")
    if parasitics.group(1) != "spef":
        fail(f"{design} was timed with parasitics from {parasitics.group(1)}, not from "
             f"the SPEF of its routing")
    problems = constraint_problems(text, design, sta)
    ports = re.match(r"^(\d+) inputs (\d+) outputs$", single(text, "PORTS", sta))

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

    if not problems:
        print(f"{design}: clk on clk_i{'' if design in WHOLE_BLOCKS else ' and clk_ports'} at "
              f"{PERIOD_PS:.0f} ps, minimum and maximum delays on {ports.group(1)} inputs "
              f"and {ports.group(2)} outputs, no unconstrained endpoint")

    bad = [(corner, check) for (corner, check), value in slacks.items()
           if math.copysign(1.0, value) < 0]
    for corner, check in bad:
        print(f"{design}: worst {check} path at {corner}")
        print(paths.get((corner, check), "(no path in the log)"))
    if violations:
        print_drc(design, drc_summary(drc))
    for problem in problems:
        print(f"{design}: {problem}")
    if violations or int(unrouted.group(1)) or bad or problems:
        names = ", ".join(f"{check} at {corner}" for corner, check in bad) or "none"
        fail(f"{design} misses: {violations} DRC, {unrouted.group(1)} unrouted, "
             f"negative slack {names}, {len(problems)} constraint findings")
    return 0


if __name__ == "__main__":
    # With --drc REPORT DESIGN it summarizes one report of a layout still routing
    if sys.argv[1] == "--drc":
        print_drc(sys.argv[3], drc_summary(pathlib.Path(sys.argv[2])))
        sys.exit(0)
    sys.exit(main(sys.argv[1], sys.argv[2]))
