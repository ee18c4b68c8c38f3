#!/usr/bin/env python3
"""Draws one-line RTL faults into a block's mutant table, keeping the rows already there."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
MUTANTS = ROOT / "dv" / "mutants"
RANDOM_SOURCE = MUTANTS / "random_source.bin"

# The decoder's units are folders of rtl/, the tracker's are files of rtl/track. Each
# table has its own id prefix, because the runner takes every table at once.
BLOCKS = {
    "decoder": ("m", MUTANTS / "mutants.csv",
                ["regs", "ingest", "rrc", "sched", "mem", "vnp", "cnp", "synd", "common"]),
    "track": ("t", MUTANTS / "track_mutants.csv",
              ["vy_track_sense", "vy_track_pipe", "vy_track_lookup", "vy_track_alarm",
               "vy_track_regs"]),
}
PREFIX, TABLE, UNITS = BLOCKS["decoder"]
TRACK_TESTS = {
    "vy_track_sense": "track:mixed_tlc",
    "vy_track_pipe": "track:mixed_tlc",
    "vy_track_lookup": "track:full_load_lookups",
    "vy_track_alarm": "track:alarm_overflow",
    "vy_track_regs": "track:register_map",
}
COLUMNS = ["id", "file", "line", "old", "new", "operator", "kind", "test", "waiver"]
OPERATORS = ["invert", "eq", "rel", "const", "logic", "stuck", "drop", "ternary"]

ROWS = 30
PER_KIND = ROWS // 2
UNIT_CAP = 5

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|shortint|longint|localparam|parameter|typedef|"
    r"genvar|input|output|inout|import|string|real|var|const|struct|enum|automatic)\b"
    r"|^\s*(?!(assign|return|if|case|unique|else)\b)[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+"
    r"[A-Za-z_]\w*\s*(\[[^\]]*\]\s*)*[;,=]")
STRUCTURE = re.compile(
    r"^\s*(end|else|begin|endcase|endfunction|endtask|endgenerate|generate|endmodule|"
    r"always_comb|always_latch|default\s*:\s*;)\b")
SKIP = re.compile(r"\$(display|error|fatal|warning|info|finish|stop)\b|\bfor\s*\(|posedge|negedge"
                  r"|^\s*`|^\s*\w+\s*#\s*\(|^\s*\)\s*\w+\s*\(|^\s*\w+\s+u_\w+\s*\("
                  r"|^\s*\.\w+\s*\(|^\s*if\s*\(\s*!\s*rst_ni\s*\)")
ASSERTION = re.compile(r"`VY_(ASSERT|ASSUME|COVER)|\b(assert|assume|cover)\s+(property|final)?|"
                       r"\bproperty\b|\bsequence\b")

CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "fsm", "cnt", "count", "busy", "done", "start",
    "stall", "squash", "en", "enable", "flag", "last", "first", "iter", "ptr", "pending",
    "full", "empty", "idle", "req", "ack", "grant", "tag", "phase", "slot", "timer", "timeout",
    "epoch", "abort", "commit", "issue", "retire", "act", "active", "wait", "kill", "hs", "take",
    "free", "head", "tail", "we", "re", "wr", "sel", "irq", "err", "error", "load", "push",
    "pop", "lpar", "dpar", "page", "live", "step", "end", "stop", "beat", "addr", "raddr",
    "waddr", "seq", "emit", "tok", "handover", "owner", "held", "run", "go", "clear", "write",
    "read", "resp", "bvalid", "rvalid", "cycle", "ctr", "limit", "level", "wen", "ren", "lock",
    "st", "job", "create", "event", "ev", "changed", "out", "loop", "walk", "scan", "touch", "edge", "grp", "layer", "cpage", "discard", "status", "outcome", "success", "fail", "ok", "bad", "pend", "mark",
}
CONTROL_PARTS = ("valid", "ready", "state", "count", "busy", "done", "start", "stall", "squash",
                 "pend", "timeout", "abort", "commit", "epoch")

TOKEN = re.compile(r"""
    (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<sized>\d+\s*'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ?]+)
  | (?P<fill>'[01xXzZ])
  | (?P<cast>'\()
  | (?P<number>\d[\d_]*)
  | (?P<ident>[A-Za-z_$][\w$]*)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|::|\+\+|--|\*\*|[-+*/%&|^~!<>=?:;,.(){}\[\]@#'])
  | (?P<space>\s+)
""", re.X)

KEYWORDS = {
    "if", "else", "case", "unique", "unique0", "priority", "casez", "casex", "begin", "end",
    "assign", "return", "default", "inside", "for", "logic", "signed", "unsigned", "int",
    "always_ff", "always_comb", "function", "automatic", "void", "endcase", "or", "and",
}


def tokenize(code):
    tokens = []
    position = 0
    while position < len(code):
        match = TOKEN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        if kind != "space":
            tokens.append((kind, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comment(line):
    in_string = False
    for index, char in enumerate(line):
        if char == '"' and (index == 0 or line[index - 1] != "\\"):
            in_string = not in_string
        if not in_string and line.startswith("//", index):
            return line[:index]
    return line


def is_signal(name):
    return (name not in KEYWORDS and not name.startswith("$") and name[0].islower()
            and len(name) > 1 and not name.endswith("_t"))


# Eligible lines

def scan_file(path):
    """Yields (number, text, code) for every executable line of one source file."""
    lines = path.read_text().splitlines()
    functions = {}
    assertion_lines = set()
    candidates = []
    uses = []
    macro_depth = 0
    depth_stack = []
    region = None
    region_depth = 0
    in_comment = False
    current_function = None
    for number, text in enumerate(lines, 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_comment = False
        code = re.sub(r"/\*.*?\*/", " ", code)
        if "/*" in code:
            code, in_comment = code.split("/*", 1)[0], True
        code = strip_comment(code)
        stripped = code.strip()

        directive = re.match(r"^\s*`(ifdef|ifndef|else|elsif|endif)\b\s*(\w*)", code)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                # The ASIC macro branch and the assertion-only branch never simulate as design
                excluded = (word == "ifdef" and name == "VY_ASAP7_MACROS") or \
                           (word == "ifndef" and name == "SYNTHESIS")
                depth_stack.append(excluded)
            elif word in ("else", "elsif") and depth_stack:
                depth_stack[-1] = not depth_stack[-1] if word == "else" else True
            elif word == "endif" and depth_stack:
                depth_stack.pop()
            continue
        if any(depth_stack):
            assertion_lines.add(number)
            continue

        # The macro branch of the RAM wrappers is only built for synthesis
        if macro_depth == 0 and re.match(r"^\s*if\s*\(\s*UseMacro\s*\)\s*begin\b", code):
            macro_depth = 1
            continue
        if macro_depth > 0:
            for word in re.findall(r"\b(begin|end)\b", code):
                macro_depth += 1 if word == "begin" else -1
                if macro_depth == 0:
                    break
            continue
        if not stripped:
            continue

        balance = code.count("(") + code.count("{") - code.count(")") - code.count("}")
        if region is not None:
            region_depth += balance
            if region == "assert":
                assertion_lines.add(number)
            if region_depth <= 0 and (stripped.endswith(";") or stripped.endswith(")")
                                      or region != "header"):
                if region != "header" or stripped.endswith(";"):
                    region = None
            continue

        if re.match(r"^\s*module\b", code):
            region, region_depth = "header", balance
            if stripped.endswith(";") and region_depth <= 0:
                region = None
            continue
        if re.match(r"^\s*assign\s+unused\w*\s*=", code):
            # Lint sinks for unused inputs carry no function
            if not stripped.endswith(";"):
                region, region_depth = "decl", max(balance, 1)
            continue
        if ASSERTION.search(code):
            assertion_lines.add(number)
            if balance > 0 or not stripped.endswith((";", ")")):
                region, region_depth = "assert", balance
            continue
        function = re.match(r"^\s*function\b.*?(\w+)\s*\(", code)
        if function:
            current_function = function.group(1)
            functions[current_function] = []
            if balance > 0:
                region, region_depth = "decl", balance
            continue
        if re.match(r"^\s*endfunction\b", code):
            current_function = None
            continue
        if DECLARATION.search(code):
            if balance > 0 or not stripped.endswith(";"):
                region, region_depth = "decl", max(balance, 1)
                if stripped.endswith(";") and balance <= 0:
                    region = None
            continue
        if STRUCTURE.match(code) and not re.search(r"\bif\s*\(", code) and "=" not in code:
            continue
        statement = tokenize(code) or []
        at = assignment_index(statement)
        uses.append((number, code if at is None else code[statement[at][3]:]))
        if SKIP.search(code):
            continue
        if current_function is not None:
            functions[current_function].append(number)
        candidates.append((number, text, code))

    # Drop the bodies of functions that only the assertions call
    assertion_text = "\n".join(lines[n - 1] for n in sorted(assertion_lines))
    design_text = "\n".join(code for _, _, code in candidates)
    dropped = set()
    for name, body in functions.items():
        body_set = set(body)
        called = any(re.search(rf"\b{name}\s*\(", code) for n, _, code in candidates
                     if n not in body_set)
        if not called and re.search(rf"\b{name}\s*\(", assertion_text + design_text):
            dropped |= body_set
    # Drop the drivers of signals that only the assertions read
    for number, _, code in candidates:
        tokens = tokenize(code) or []
        at = assignment_index(tokens)
        if at is None:
            continue
        names = [token[1] for token in tokens[:at] if token[0] == "ident" and token[1] != "assign"]
        if not names or names[0].endswith("_o"):
            continue
        pattern = re.compile(rf"\b{re.escape(names[0])}\b")
        if not any(pattern.search(reads) for n, reads in uses if n != number) \
                and pattern.search(assertion_text):
            dropped.add(number)
    return [row for row in candidates if row[0] not in dropped]


# Fault sites

def find_close(tokens, index):
    pairs = {"(": ")", "'(": ")", "[": "]", "{": "}"}
    closer = pairs[tokens[index][1]]
    openers = {opener for opener, close in pairs.items() if close == closer}
    depth = 0
    for position in range(index, len(tokens)):
        if tokens[position][1] in openers:
            depth += 1
        elif tokens[position][1] == closer:
            depth -= 1
            if depth == 0:
                return position
    return None


def assignment_index(tokens):
    """Index of the assignment operator of a statement line, or None."""
    start = 0
    if tokens and tokens[0][1] == "assign":
        start = 1
    elif tokens and tokens[0][0] != "ident" and tokens[0][1] != "{":
        return None
    elif tokens and tokens[0][1] in KEYWORDS:
        return None
    position = start
    while position < len(tokens):
        kind, value = tokens[position][0], tokens[position][1]
        if value in ("=", "<="):
            return position
        if value in ("[", "{", "("):
            close = find_close(tokens, position)
            if close is None:
                return None
            position = close + 1
            continue
        if kind == "ident" or value in (".", "::"):
            position += 1
            continue
        return None
    return None


def primary_end(tokens, index):
    """End index (exclusive) of the operand that starts at tokens[index], or None."""
    position = index
    while position < len(tokens) and tokens[position][1] in ("~", "!", "-"):
        position += 1
    if position >= len(tokens):
        return None
    kind, value = tokens[position][0], tokens[position][1]
    if value in ("(", "{"):
        close = find_close(tokens, position)
        return None if close is None else close + 1
    if kind in ("sized", "fill"):
        return position + 1
    if kind in ("number", "ident"):
        position += 1
        if position < len(tokens) and tokens[position][1] == "'(":
            close = find_close(tokens, position)
            return None if close is None else close + 1
        if kind == "number":
            return position
        while position < len(tokens):
            value = tokens[position][1]
            if value in (".", "::") and position + 1 < len(tokens):
                position += 2
            elif value in ("[", "("):
                close = find_close(tokens, position)
                if close is None:
                    return None
                position = close + 1
            else:
                break
        return position
    return None


def splice(code, start, end, replacement):
    return code[:start] + replacement + code[end:]


def literal_off_by_one(text):
    sized = re.fullmatch(r"(\d+)\s*'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)", text)
    if sized:
        width, sign, base, digits = sized.groups()
        radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base.lower()]
        value = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) - 1
        value = value + 1 if value < limit else value - 1
        if base.lower() == "b":
            digits = format(value, "b")
        elif base.lower() == "h":
            digits = format(value, "X" if digits.isupper() else "x")
        elif base.lower() == "o":
            digits = format(value, "o")
        else:
            digits = str(value)
        return f"{width}'{sign}{base}{digits}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def fault_sites(code):
    """Every (operator, new code) that one fault operator makes of this line."""
    tokens = tokenize(code)
    if not tokens:
        return []
    sites = []
    assign_at = assignment_index(tokens)
    lhs_end = assign_at if assign_at is not None else 0

    # Case labels, "label: statement", count as expressions
    label_end = None
    depth = 0
    for position, token in enumerate(tokens):
        if token[1] in ("(", "'(", "[", "{"):
            depth += 1
        elif token[1] in (")", "]", "}"):
            depth -= 1
        elif token[1] == "?" and depth == 0:
            break
        elif token[1] == ":" and depth == 0:
            label_end = position
            break
    if label_end is not None and assign_at is None:
        rest = code[tokens[label_end][3]:]
        rest_tokens = tokenize(rest)
        inner = assignment_index(rest_tokens) if rest_tokens else None
        if inner is not None:
            lhs_range = (label_end + 1, label_end + 2 + inner)
        else:
            lhs_range = (0, 0)
    else:
        lhs_range = (0, lhs_end + 1 if assign_at is not None else 0)

    def in_lhs(position):
        return lhs_range[0] <= position < lhs_range[1]

    brace_depth = [0] * len(tokens)
    bracket_depth = [0] * len(tokens)
    depth = 0
    brackets = 0
    for position, token in enumerate(tokens):
        if token[1] == "{":
            depth += 1
        elif token[1] == "[":
            brackets += 1
        brace_depth[position] = depth
        bracket_depth[position] = brackets
        if token[1] == "}":
            depth -= 1
        elif token[1] == "]":
            brackets -= 1

    # Invert a condition
    if tokens[0][1] == "if" or (len(tokens) > 1 and tokens[0][1] == "else" and tokens[1][1] == "if"):
        open_at = 1 if tokens[0][1] == "if" else 2
        if open_at < len(tokens) and tokens[open_at][1] == "(":
            close = find_close(tokens, open_at)
            if close is not None:
                inner = code[tokens[open_at][3]:tokens[close][2]]
                sites.append(("invert", splice(code, tokens[open_at][3], tokens[close][2],
                                               f"!({inner})")))

    for position, (kind, value, start, end) in enumerate(tokens):
        if in_lhs(position) or (assign_at is not None and position == assign_at):
            continue
        previous = tokens[position - 1] if position else None
        after_operand = previous is not None and (
            previous[0] in ("ident", "number", "sized", "fill") or previous[1] in (")", "]", "}"))

        if value in ("==", "!="):
            sites.append(("eq", splice(code, start, end, "!=" if value == "==" else "==")))
        elif value in ("<", ">", "<=", ">=") and after_operand:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[value]
            sites.append(("rel", splice(code, start, end, swap)))
        elif value in ("&&", "||"):
            sites.append(("logic", splice(code, start, end, "||" if value == "&&" else "&&")))
        elif kind in ("sized", "number"):
            following = tokens[position + 1][1] if position + 1 < len(tokens) else ""
            if following == "'(" or (kind == "number" and following == "'"):
                continue
            changed = literal_off_by_one(value)
            if changed is not None:
                sites.append(("const", splice(code, start, end, changed)))
        elif value == "[" and after_operand:
            close = find_close(tokens, position)
            if close == position + 2 and tokens[position + 1][0] == "ident":
                index = tokens[position + 1]
                sites.append(("const", splice(code, index[2], index[3], f"{index[1]} + 1'b1")))
        elif kind == "ident" and is_signal(value) and brace_depth[position] == 0:
            if previous is not None and previous[1] in (".", "::", "'"):
                continue
            following = tokens[position + 1][1] if position + 1 < len(tokens) else ""
            if following == "(" or following == "::":
                continue
            end_at = primary_end(tokens, position)
            if end_at is None or end_at <= position:
                continue
            last = tokens[end_at - 1]
            for stuck in ("'0", "'1"):
                sites.append(("stuck", splice(code, start, last[3], stuck)))
        elif value in ("+", "-", "^") and after_operand:
            # Terms of a select bound only widen the select, which truncation mostly undoes
            if bracket_depth[position] > 0:
                continue
            end_at = primary_end(tokens, position + 1)
            if end_at is None:
                continue
            following = tokens[end_at][1] if end_at < len(tokens) else ";"
            allowed = {"+", "-", "^", "|", "||", "&&", "?", ":", ")", "]", "}", ",", ";",
                       "==", "!=", "<", ">", "<=", ">=", "&", "<<", ">>"}
            if value == "^":
                allowed = {"^", "|", "||", "&&", "?", ":", ")", "]", "}", ",", ";"}
            if following not in allowed:
                continue
            sites.append(("drop", splice(code, start, tokens[end_at - 1][3], "")))

    # Swap the branches of ?:
    for position, token in enumerate(tokens):
        if token[1] != "?" or in_lhs(position):
            continue
        depth = 0
        colon = None
        stop = None
        for scan in range(position + 1, len(tokens)):
            value = tokens[scan][1]
            if value in ("(", "'(", "[", "{"):
                depth += 1
            elif value in (")", "]", "}"):
                if depth == 0:
                    stop = scan
                    break
                depth -= 1
            elif value == "?" and depth == 0:
                break
            elif value == ":" and depth == 0 and colon is None:
                colon = scan
            elif value in (",", ";") and depth == 0:
                stop = scan
                break
        if colon is None or stop is None:
            continue
        first = code[tokens[position][3]:tokens[colon][2]].strip()
        second = code[tokens[colon][3]:tokens[stop][2]].strip()
        if not first or not second or first == second:
            continue
        new = code[:tokens[position][3]] + f" {second} : {first}" + \
            (" " if tokens[stop][1] not in (";", ")", "]", "}", ",") else "") + code[tokens[stop][2]:]
        sites.append(("ternary", new))
    return [(operator, new) for operator, new in sites if new.strip() != code.strip()]


def kind_of(code):
    tokens = tokenize(code) or []
    assign_at = assignment_index(tokens)
    if assign_at is not None and [token[1] for token in tokens[assign_at + 1:]] in \
            (["1'b0", ";"], ["1'b1", ";"]):
        return "control"
    if assign_at is not None:
        names = [value for kind, value, _, _ in tokens[:assign_at] if kind == "ident"]
    else:
        names = [value for kind, value, _, _ in tokens if kind == "ident"]
    for name in names:
        if set(name.lower().split("_")) & CONTROL_WORDS or \
                any(part in name.lower() for part in CONTROL_PARTS):
            return "control"
    return "datapath"


def unit_of(path):
    return path.stem if path.parent.name == "track" else path.parent.name


def test_for(path, code, kind):
    name = path.name
    if path.parent.name == "track":
        return TRACK_TESTS[path.stem]
    if name in ("vy_ecn.sv", "vy_sel6of16.sv"):
        return "cnp:ecn_random"
    if path.parent.name == "cnp":
        return "cnp:cnp_squash" if "squash" in code else "cnp:cnp_random_degrees"
    return "top:smoke"


# Draw

def shuffled(lines, count=None):
    command = ["shuf", f"--random-source={RANDOM_SOURCE}"]
    if count is not None:
        command += ["-n", str(count)]
    result = subprocess.run(command, input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def eligible():
    entries = {}
    for unit in UNITS:
        paths = [ROOT / "rtl" / "track" / f"{unit}.sv"] if unit.startswith("vy_track") \
            else sorted((ROOT / "rtl" / unit).glob("*.sv"))
        for path in paths:
            relative = path.relative_to(ROOT).as_posix()
            for number, text, code in scan_file(path):
                sites = fault_sites(code)
                if sites:
                    entries[f"{relative}:{number}"] = (path, number, text, code, sites)
    return entries


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the eligible lines and stop")
    parser.add_argument("--rows", type=int, default=ROWS, help="live rows wanted in the table")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="decoder")
    args = parser.parse_args()
    global PREFIX, TABLE, UNITS
    PREFIX, TABLE, UNITS = BLOCKS[args.block]

    entries = eligible()
    if args.list:
        for key, (_, _, _, code, sites) in entries.items():
            print(f"{key}\t{kind_of(code)}\t{len(sites)}\t{code.strip()}")
        print(f"{len(entries)} eligible lines", file=sys.stderr)
        return 0

    rows = []
    if TABLE.is_file():
        with TABLE.open(newline="") as handle:
            rows = list(csv.DictReader(handle))
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    counts = {"control": 0, "datapath": 0}
    units = {}
    for row in rows:
        counts[row["kind"]] += 1
        unit = unit_of(Path(row["file"]))
        units[unit] = units.get(unit, 0) + 1
    wanted = args.rows - len(rows)
    if wanted <= 0:
        print(f"{TABLE.relative_to(ROOT)} already holds {len(rows)} rows")
        return 0

    order = shuffled(sorted(entries))
    picked = []
    unit_cap = max(UNIT_CAP, -(-args.rows // len(UNITS)) + 1)

    def take(key):
        path, number, text, code, sites = entries[key]
        kind = kind_of(code)
        unit = unit_of(path)
        picked.append(key)
        counts[kind] += 1
        units[unit] = units.get(unit, 0) + 1

    # One line of every unit first, then fill both kinds up to half each
    for unit in UNITS:
        if units.get(unit) or len(picked) >= wanted:
            continue
        for key in order:
            path = entries[key][0]
            kind = kind_of(entries[key][3])
            if key not in taken and key not in picked and unit_of(path) == unit \
                    and counts[kind] < (args.rows + 1) // 2:
                take(key)
                break
    for key in order:
        if len(picked) >= wanted:
            break
        if key in taken or key in picked:
            continue
        path, _, _, code, _ = entries[key]
        if counts[kind_of(code)] >= (args.rows + 1) // 2 or units.get(unit_of(path), 0) >= unit_cap:
            continue
        take(key)

    # Every line takes the first operator that applies to it in one shuffle of all pairs,
    # then the first of that operator's sites in a second shuffle
    operators = {}
    for pair in shuffled(sorted({f"{key}#{operator}" for key in picked
                                 for operator, _ in entries[key][4]})):
        key, operator = pair.rsplit("#", 1)
        operators.setdefault(key, operator)
    choice = {}
    for site in shuffled(sorted(f"{key}#{index:03d}" for key in picked
                                for index, (operator, _) in enumerate(entries[key][4])
                                if operator == operators[key])):
        key, index = site.rsplit("#", 1)
        choice.setdefault(key, int(index))

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key in picked:
        path, number, text, code, sites = entries[key]
        operator, new_code = sites[choice[key]]
        indent = text[:len(text) - len(text.lstrip())]
        comment = text[len(code):] if text.startswith(code) else ""
        new_text = (indent + new_code.strip() + comment).rstrip()
        kind = kind_of(code)
        rows.append({
            "id": f"{PREFIX}{next_id:02d}", "file": path.relative_to(ROOT).as_posix(), "line": number,
            "old": text.strip(), "new": new_text.strip(), "operator": operator, "kind": kind,
            "test": test_for(path, code, kind), "waiver": "",
        })
        next_id += 1

    rows.sort(key=lambda row: int(row["id"][1:]))
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in {TABLE.relative_to(ROOT)} "
          f"({counts['control']} control, {counts['datapath']} datapath) "
          f"from {len(entries)} eligible lines")
    return 0


if __name__ == "__main__":
    sys.exit(main())
