#!/usr/bin/env python3
"""Check the unit port budgets of syn/constraint.sdc against the feed-through chains of the RTL."""
import argparse
import json
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
MACROS = ["fakeram_256x64", "fakeregfile_128x64"]
CLOCK = "clk_i"
BOARD_SHARE = 30
RESET = "rst_ni"
RESET_SHARE = 50
TOLERANCE = 1.0
STATE = re.compile(r"^\$(_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|DLATCHSR|SR|FF)_"
                   r"|((a|s|al)?dff(e|sr|sre)?|sdffc?e|a?dlatch|dlatchsr|sr|ff)$)")


class CheckError(Exception):
    pass


def bus(label):
    return re.sub(r"\[\d+\]$", "", label)


def bit_labels(name, port):
    width = len(port["bits"])
    if width == 1:
        return [name]
    offset = port.get("offset", 0)
    if port.get("upto"):
        return [f"{name}[{offset + width - 1 - i}]" for i in range(width)]
    return [f"{name}[{offset + i}]" for i in range(width)]


# Netlists from Yosys

def run_yosys(commands, folder):
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "run.ys").write_text("\n".join(commands + [f"write_json {folder / 'netlist.json'}", ""]))
    result = subprocess.run(["yosys", "-q", "-l", str(folder / "yosys.log"), "-s", str(folder / "run.ys")],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise CheckError(f"yosys failed in {folder}: {(result.stderr or result.stdout).strip()[-400:]}")
    return json.loads((folder / "netlist.json").read_text())["modules"]


# The layouts read the RAM wrappers with VY_ASAP7_MACROS, so arrays over 4,096 bits are
# macros there, whose read data is registered
def read_slang(top, params=(), blackboxes=()):
    words = ["read_slang -F rtl/vy_nbldpc.f", *(f"syn/models/{macro}.v" for macro in MACROS),
             f"--top {top} -DSYNTHESIS -DVY_ASAP7_MACROS --ignore-assertions"]
    words += [f"-G {name}={value}" for name, value in params]
    words += [f"--blackboxed-module {module}" for module in [*MACROS, *blackboxes]]
    return " ".join(words)


def top_params(unit, module):
    # Ask make, because syn/config.mk chooses the parameters by name and nickname
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    result = subprocess.run(["make", "-s", "--no-print-directory", "-f", "syn/config.mk",
                             "--eval", "vy-params: ; @echo '$(VERILOG_TOP_PARAMS)'", "vy-params",
                             f"DESIGN_NAME={module}", f"DESIGN_NICKNAME={unit}"],
                            cwd=ROOT, capture_output=True, text=True, env=env)
    words = result.stdout.split()
    if result.returncode != 0 or len(words) % 2:
        raise CheckError(f"no VERILOG_TOP_PARAMS of {unit} from syn/config.mk: {result.stderr.strip()}")
    return list(zip(words[0::2], words[1::2]))


def comb_paths(module, unit):
    """Input bits reaching each output bit through logic only, and which bits launch or capture."""
    inputs = []
    mask = {"state": 0}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for label, bit in zip(bit_labels(name, port), port["bits"]):
                if isinstance(bit, int):
                    mask[bit] = mask.get(bit, 0) | 1 << len(inputs)
                inputs.append(label)
    launch = 1 << len(inputs)
    mask["state"] = launch

    # Word-level logic counts every input bit of a cell towards every output bit
    fanin = {}
    captured = []
    for cell_name, cell in module["cells"].items():
        kind = cell["type"]
        connections = cell["connections"]
        directions = cell.get("port_directions", {})
        if connections and not directions:
            raise CheckError(f"{unit}: cell {cell_name} of type {kind} has no port directions")
        ins = [bit for port, way in directions.items() if way == "input" for bit in connections[port]
               if isinstance(bit, int)]
        outs = [bit for port, way in directions.items() if way == "output" for bit in connections[port]
                if isinstance(bit, int)]
        if STATE.match(kind) or kind in MACROS:
            captured += ins
            for bit in outs:
                mask[bit] = launch
        elif kind == "$mem_v2":
            width = int(cell["parameters"]["WIDTH"], 2)
            abits = int(cell["parameters"]["ABITS"], 2)
            clocked = cell["parameters"]["RD_CLK_ENABLE"][::-1]
            combinational = set()
            for index in range(int(cell["parameters"]["RD_PORTS"], 2)):
                address = [bit for bit in connections["RD_ADDR"][index * abits:(index + 1) * abits]
                           if isinstance(bit, int)]
                for bit in connections["RD_DATA"][index * width:(index + 1) * width]:
                    if clocked[index] == "1":
                        mask[bit] = launch
                    else:
                        fanin[bit] = address + ["state"]
                if clocked[index] != "1":
                    combinational.update(address)
            captured += [bit for bit in ins if bit not in combinational]
        elif kind.startswith("$"):
            for bit in outs:
                fanin[bit] = ins
        else:
            raise CheckError(f"{unit}: cell {cell_name} of type {kind} is neither logic nor state")

    active = set()

    def resolve(root):
        stack = [(root, False)]
        while stack:
            bit, expanded = stack.pop()
            if bit in mask:
                continue
            sources = fanin.get(bit)
            if sources is None:
                mask[bit] = 0
            elif expanded:
                value = 0
                for source in sources:
                    value |= mask[source]
                mask[bit] = value
                active.discard(bit)
            elif bit in active:
                raise CheckError(f"{unit}: combinational loop through net bit {bit}")
            else:
                active.add(bit)
                stack.append((bit, True))
                stack.extend((source, False) for source in sources if source not in mask)
        return mask[root]

    capture_mask = 0
    for bit in captured:
        capture_mask |= resolve(bit)
    unit_ports = {}
    paths = {}
    launches = set()
    for name, port in module["ports"].items():
        labels = bit_labels(name, port)
        unit_ports[name] = (port["direction"], labels)
        if port["direction"] == "output":
            for label, bit in zip(labels, port["bits"]):
                value = resolve(bit) if isinstance(bit, int) else 0
                paths[label] = [inputs[i] for i in range(len(inputs)) if value >> i & 1]
                if value & launch:
                    launches.add(label)
    captures = {inputs[i] for i in range(len(inputs)) if capture_mask >> i & 1}
    return {"ports": unit_ports, "paths": paths, "launches": launches, "captures": captures}


def read_unit(unit, module, build):
    params = top_params(unit, module)
    netlist = run_yosys([read_slang(module, params), f"hierarchy -top {module}", "opt_expr", "opt_clean",
                         "memory -nomap", "simplemap", "opt_expr", "opt_clean"], build / unit)
    return dict(comb_paths(netlist[module], unit), module=module, params=params)


def read_top(units, build):
    blackboxes = sorted({info["module"] for info in units.values()})
    return run_yosys([read_slang("vy_nbldpc", blackboxes=blackboxes), "opt_clean"], build / "vy_nbldpc")["vy_nbldpc"]


def read_budgets(units, build):
    """Maximum delay of every unit port in percent of the period, with its clock."""
    lines = ["set units {"]
    for unit, info in units.items():
        lists = {"input": [], "output": []}
        for direction, labels in info["ports"].values():
            lists[direction] += labels
        lines.append(f"  {unit} {info['module']} " + " ".join(
            "{" + " ".join("{" + label + "}" for label in lists[way]) + "}" for way in ("input", "output")))
    lines.append("}")
    (build / "ports.tcl").write_text("\n".join(lines) + "\n")
    env = dict(os.environ, VY_BUDGET_PORTS=str(build / "ports.tcl"), VY_SDC=str(ROOT / "syn/constraint.sdc"))
    result = subprocess.run(["yosys", "-q", "-Q", "-c", str(ROOT / "syn/sdc_budgets.tcl")], cwd=ROOT,
                            capture_output=True, text=True, env=env)
    (build / "sdc.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        raise CheckError(f"reading syn/constraint.sdc failed: {result.stderr.strip()[-400:]}")

    budgets = {unit: {} for unit in units}
    board = {}
    errors = []
    period = None
    for line in result.stdout.splitlines():
        words = line.split()
        if words[:1] == ["VY_ERROR"]:
            errors.append(f"{words[1]}: {' '.join(words[2:])}")
        elif words[:1] == ["VY_PERIOD"]:
            period = float(words[2])
        elif words[:1] == ["VY_BOARD"]:
            board[words[2]] = set(words[3:])
        elif words[:1] == ["VY_DELAY"] and words[4] != "-":
            unit, direction, label, clock, high = words[1:6]
            if label in budgets[unit]:
                errors.append(f"{unit}: {label} has delays on two clocks")
            if high == "-":
                errors.append(f"{unit}: {label} has no maximum delay")
            else:
                budgets[unit][label] = (clock, float(high) / period * 100)
    failed = {error.split(":")[0] for error in errors}
    for unit, info in units.items():
        if unit in failed:
            continue
        for name, (direction, labels) in info["ports"].items():
            errors += [f"{unit}: no delay on {direction} {label}" for label in labels
                       if label not in budgets[unit] and name != CLOCK]
    if errors or period is None or set(board) != {"in", "out"}:
        raise CheckError("syn/constraint.sdc gives no budgets:\n  " + "\n  ".join(errors or ["no period or board"]))
    return budgets, board


# Chains through the units at the top

def unit_of(cell_name, cell, units):
    params = {name: int(value, 2) for name, value in cell["parameters"].items() if set(value) <= {"0", "1"}}
    matches = [unit for unit, info in units.items() if info["module"] == cell["type"] and
               all(params.get(name) == int(value) for name, value in info["params"])]
    if len(matches) != 1:
        raise CheckError(f"cell {cell_name} ({cell['type']}) of the top is in {matches or 'no unit'} of the list")
    unit = matches[0]
    for port, bits in cell["connections"].items():
        if len(units[unit]["ports"].get(port, (None, []))[1]) != len(bits):
            raise CheckError(f"instance {cell_name} differs from the layout of {unit} at port {port}")
    return unit


def merge(options, more, via):
    for share, (count, _) in more.items():
        if share not in options or count > options[share][0]:
            options[share] = (count, via)


class Chains:
    """Units ahead of and after each instance port bit along paths through units. An option
    maps the share of the end of a chain (0, or the board's) to the most units, and the next
    port bit along that chain."""

    def __init__(self, top, units, board):
        self.units = units
        self.unit = {"": None}
        self.driver = {}
        self.receivers = {}
        for name, port in top["ports"].items():
            if name == CLOCK:
                continue
            for label, bit in zip(bit_labels(name, port), port["bits"]):
                if port["direction"] == "input":
                    if name != RESET and name not in board["in"]:
                        raise CheckError(f"block input {name} is no board input of the SDC")
                    self.driver[bit] = ("", label)
                elif name not in board["out"]:
                    raise CheckError(f"block output {name} is no board output of the SDC")
                else:
                    self.receivers.setdefault(bit, []).append(("", label))
        for cell_name, cell in top["cells"].items():
            unit = unit_of(cell_name, cell, units)
            self.unit[cell_name] = unit
            for port, bits in cell["connections"].items():
                direction, labels = units[unit]["ports"][port]
                for label, bit in zip(labels, bits):
                    if port == CLOCK or not isinstance(bit, int):
                        continue
                    if direction == "input":
                        self.receivers.setdefault(bit, []).append((cell_name, label))
                    elif bit in self.driver:
                        raise CheckError(f"net of {cell_name}.{label} has two drivers")
                    else:
                        self.driver[bit] = (cell_name, label)
        self.net = {node: bit for bit, node in self.driver.items()}
        self.net.update((node, bit) for bit, nodes in self.receivers.items() for node in nodes)
        self.reach = {unit: {} for unit in units}
        for unit, info in units.items():
            for output, inputs in info["paths"].items():
                for label in inputs:
                    self.reach[unit].setdefault(label, []).append(output)
        self.memo = {}
        self.active = set()

    def is_input(self, node):
        return self.units[self.unit[node[0]]]["ports"][bus(node[1])][0] == "input"

    def sources(self, node):
        source = self.driver.get(self.net.get(node))
        return [] if source is None else [source]

    def sinks(self, node):
        return self.receivers.get(self.net.get(node), [])

    def ahead(self, node):
        """Units ahead of the node's own unit."""
        key = ("ahead", node)
        if key not in self.memo:
            self.enter(key)
            instance, label = node
            options = {0: (0, None)}
            if self.is_input(node):
                for source in self.sources(node):
                    if source[0] == "":
                        options = {RESET_SHARE if source[1] == RESET else BOARD_SHARE: (0, source)}
                    else:
                        options = {share: (count + 1, source) for share, (count, _) in self.ahead(source).items()}
            else:
                for label_in in self.units[self.unit[instance]]["paths"][label]:
                    merge(options, self.ahead((instance, label_in)), (instance, label_in))
            self.leave(key, options)
        return self.memo[key]

    def after(self, node):
        """Units after the node's own unit."""
        key = ("after", node)
        if key not in self.memo:
            self.enter(key)
            instance, label = node
            options = {0: (0, None)}
            if self.is_input(node):
                for label_out in self.reach[self.unit[instance]].get(label, []):
                    merge(options, self.after((instance, label_out)), (instance, label_out))
            else:
                for sink in self.sinks(node):
                    if sink[0] == "":
                        merge(options, {BOARD_SHARE: (0, None)}, sink)
                    else:
                        merge(options, {share: (count + 1, None) for share, (count, _) in self.after(sink).items()},
                              sink)
            self.leave(key, options)
        return self.memo[key]

    def enter(self, key):
        if key in self.active:
            raise CheckError(f"combinational loop through units at {key[1][0]}.{key[1][1]}")
        self.active.add(key)

    def leave(self, key, options):
        self.active.discard(key)
        self.memo[key] = options

    def walk(self, way, node, share):
        nodes = []
        while node is not None:
            nodes.append(node)
            node = None if node[0] == "" else getattr(self, way)(node)[share][1]
        return nodes

    def describe(self, nodes):
        """Units of a chain in order, each with the ports the chain passes."""
        steps = []
        for instance, label in nodes:
            if steps and steps[-1][0] == instance and instance:
                steps[-1][2].append(bus(label))
            else:
                steps.append((instance, self.unit[instance], [bus(label)]))
        return " > ".join(f"board {names[0]}" if not instance else f"{unit} ({' > '.join(names)})"
                          for instance, unit, names in steps)


# Checks

def fair_share(ahead, after):
    """Equal share of a unit on the tightest chain through it, with the chain's ends."""
    best = None
    for start, (units_ahead, _) in ahead.items():
        for end, (units_after, _) in after.items():
            each = (100 - start - end) / (units_ahead + 1 + units_after)
            if best is None or each < best[0]:
                best = (each, start, end)
    return best


def check(chains, units, budgets):
    """Mismatches, keyed by what failed, and the chains through a combinational path of a unit."""
    mismatches = {}
    table = set()

    def report(problem, where, shares, needed, chain, bit):
        key = (problem, where, shares, needed)
        bits, first = mismatches.setdefault(key, (set(), chain))
        bits.add(bit)

    def share(unit, label):
        return budgets[unit][label][1]

    def name(node):
        return f"board {bus(node[1])}" if not node[0] else f"{chains.unit[node[0]]}.{bus(node[1])}"

    # Nets: the two sides add up to the period, and the board's ports keep its budgets
    for bit, source in chains.driver.items():
        for sink in chains.receivers.get(bit, []):
            if not source[0] and not sink[0]:
                continue
            if not source[0] or not sink[0]:
                node = sink if sink[0] else source
                clock, budget = ("clk_ports", RESET_SHARE) if source[1] == RESET else ("clk", BOARD_SHARE)
                got = budgets[chains.unit[node[0]]][node[1]]
                if got[0] != clock or abs(got[1] - budget) > TOLERANCE:
                    report("board port", f"{name(source)} > {name(sink)}", f"{got[1]:.0f} on {got[0]}",
                           f"{budget} on {clock}", "", node)
                continue
            out_clock, out_share = budgets[chains.unit[source[0]]][source[1]]
            in_clock, in_share = budgets[chains.unit[sink[0]]][sink[1]]
            if out_clock != "clk_ports" or in_clock != "clk_ports":
                report("clock", f"{name(source)} > {name(sink)}", f"{out_clock} and {in_clock}", "clk_ports", "",
                       sink)
            if abs(out_share + in_share - 100) > TOLERANCE:
                report("sum", f"{name(source)} > {name(sink)}", f"out {out_share:.0f} in {in_share:.0f}",
                       "sum 100", "", sink)

    # Chains at unit level, over every instance of the unit
    ahead = {}
    after = {}
    for instance, unit in chains.unit.items():
        if not instance:
            continue
        for direction, labels in units[unit]["ports"].values():
            for label in labels:
                node = (instance, label)
                if direction == "input" and chains.sources(node):
                    merge(ahead.setdefault((unit, label), {}), chains.ahead(node), node)
                elif direction == "output" and chains.sinks(node):
                    merge(after.setdefault((unit, label), {}), chains.after(node), node)

    # Every path of a unit gets at least the equal share of the tightest chain through it
    none = {0: (0, None)}
    for unit, info in units.items():
        segments = [(label, None) for label in info["captures"]]
        segments += [(None, label) for label in info["launches"]]
        segments += [(label_in, label_out) for label_out, labels in info["paths"].items() for label_in in labels]
        for label_in, label_out in segments:
            before = ahead.get((unit, label_in)) if label_in else none
            beyond = after.get((unit, label_out)) if label_out else none
            if before is None or beyond is None:
                continue
            each, start, end = fair_share(before, beyond)
            nodes = []
            if label_in:
                node = before[start][1]
                nodes += chains.walk("ahead", chains.ahead(node)[start][1], start)[::-1] + [node]
            if label_out:
                node = beyond[end][1]
                nodes += [node] + chains.walk("after", chains.after(node)[end][1], end)
            chain = chains.describe(nodes)
            if label_in and label_out:
                table.add((round(each, 1), chain))
            got = 100 - (share(unit, label_in) if label_in else 0) - (share(unit, label_out) if label_out else 0)
            # A path left no time fails, one left less than its equal share is only listed,
            # because with every net adding up the chain still fits in the period
            problem = "window" if got <= TOLERANCE else "tight"
            if got < each - TOLERANCE:
                where = f"{unit} " + (f"{bus(label_in)} > {bus(label_out)}" if label_in and label_out else
                                      f"{bus(label_in)} captured" if label_in else f"{bus(label_out)} launched")
                sides = []
                if label_in:
                    source = chains.sources(before[start][1])[0]
                    sides.append(f"in {share(unit, label_in):.0f} from {name(source)}" +
                                 (f" out {share(chains.unit[source[0]], source[1]):.0f}" if source[0] else ""))
                if label_out:
                    sides.append(f"out {share(unit, label_out):.0f}")
                report(problem, where, f"{got:.0f} ({', '.join(sides)})", f"{each:.0f}", chain,
                       (unit, label_in, label_out))
    return mismatches, table


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="layout units, as PNR_UNITS")
    parser.add_argument("--modules", default="", help="unit:module pairs, as PNR_MODULES")
    parser.add_argument("--build", default="build/budget")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    modules = dict(pair.split(":") for pair in args.modules.split())
    names = args.units.split()

    try:
        with ThreadPoolExecutor(args.jobs) as pool:
            jobs = {unit: pool.submit(read_unit, unit, modules.get(unit, unit), build) for unit in names}
            units = {unit: job.result() for unit, job in jobs.items()}
        budgets, board = read_budgets(units, build)
        chains = Chains(read_top(units, build), units, board)
        mismatches, table = check(chains, units, budgets)
    except (CheckError, OSError) as error:
        print(f"budget-check: {error}")
        return 1

    print("share  chain")
    for each, chain in sorted(table, key=lambda line: (line[0], line[1])):
        print(f"{each:5.1f}  {chain}")
    failures = 0
    for (problem, where, got, needed), (bits, chain) in sorted(mismatches.items()):
        labels = sorted({label for bit in bits for label in bit[1:] if label and "[" in label})
        which = f": {' '.join(labels)}" if 0 < len(labels) <= 4 else ""
        kind = "paths" if problem in ("tight", "window") else "nets"
        heading = "below equal share" if problem == "tight" else f"mismatch {problem}"
        failures += problem != "tight"
        print(f"\n{heading}: {where}: {got}, equal share {needed} ({len(bits)} {kind}{which})"
              if problem == "tight" else f"\n{heading}: {where}: {got}, needs {needed} ({len(bits)} {kind}{which})")
        if chain:
            print(f"  chain {chain}")
    tight = len(mismatches) - failures
    print(f"\nbudget-check: {len(names)} units, {len(table)} chains, {failures} mismatches, "
          f"{tight} paths below their equal share")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
