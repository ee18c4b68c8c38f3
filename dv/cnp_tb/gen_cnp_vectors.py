#!/usr/bin/env python3
"""Vector files for the vy_ecn and vy_cnp testbenches, with expected values from the model."""

import argparse
import multiprocessing
import random
import sys
from dataclasses import dataclass
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

NM = 6
LANES = 16
GROUPS = 4
LLR_MAX = 63
LIST_DIGITS = 14
EDGE_DIGITS = 14

# Offsets of the check-node streams from the layer issue start
V2C_LEAD = 11
RET_LEAD = 21


def load_model(model_dir):
    sys.path.insert(0, str(model_dir))
    from vy_model import ems
    return ems


# Packing

def pack_list(sym, llr):
    if len(sym) != NM or len(llr) != NM:
        raise ValueError("a list has exactly 6 entries")
    if llr[0] != 0:
        raise ValueError(f"entry 0 of a list must have LLR 0, got {llr[0]}")
    word = 0
    for k in range(NM):
        word |= (sym[k] & 0xF) << (4 * k)
    for k in range(1, NM):
        word |= (llr[k] & 0x3F) << (24 + 6 * (k - 1))
    return word


def list_hex(sym, llr):
    return f"{pack_list(sym, llr):0{LIST_DIGITS}x}"


def lanes_hex(lists):
    word = 0
    for k, (sym, llr) in enumerate(lists):
        word |= pack_list(sym, llr) << (54 * k)
    return f"{word:0{LANES * 54 // 4}x}"


# edge_t fields from the most significant one down, with their widths
EDGE_FIELDS = [
    ("col", 6), ("win", 6), ("grp", 2), ("edge_idx", 5), ("deg", 5), ("layer", 3),
    ("coef", 4), ("lpar", 1), ("first_touch", 1), ("last_touch", 1), ("iter_first", 1),
    ("iter_last_edge", 1), ("dpar", 1), ("cpage", 1), ("slot", 8), ("c2v_addr", 10),
]


def pack_edge(fields):
    word = 0
    for name, width in EDGE_FIELDS:
        value = fields[name]
        if not 0 <= value < (1 << width):
            raise ValueError(f"edge field {name} = {value} does not fit {width} bits")
        word = (word << width) | value
    return f"{word:0{EDGE_DIGITS}x}"


# Lists

def is_valid_list(sym, llr):
    return (len(set(sym)) == NM and llr[0] == 0
            and all(llr[k] <= llr[k + 1] for k in range(NM - 1))
            and all(0 <= v <= LLR_MAX for v in llr))


def shuffle_ties(rng, sym, llr):
    """Reorder entries of equal LLR, which any list consumer must accept."""
    sym = list(sym)
    start = 0
    while start < NM:
        end = start
        while end + 1 < NM and llr[end + 1] == llr[start]:
            end += 1
        block = sym[start:end + 1]
        rng.shuffle(block)
        sym[start:end + 1] = block
        start = end + 1
    return sym, list(llr)


def list_from_values(rng, values, shuffle):
    """trunc() of a 16-entry vector whose minimum is 0."""
    sym = sorted(range(16), key=lambda x: (values[x], x))[:NM]
    llr = [min(values[x], LLR_MAX) for x in sym]
    if shuffle:
        sym, llr = shuffle_ties(rng, sym, llr)
    return sym, llr


def random_list(rng, flavor="random", shuffle=None):
    if shuffle is None:
        shuffle = rng.random() < 0.3
    hard = rng.randrange(16)
    if flavor == "random":
        scale = rng.choice([8, 20, 40, 127])
        low = 0 if rng.random() < 0.15 else 1
        values = [rng.randint(low, scale) for _ in range(16)]
    elif flavor == "ties":
        values = [rng.randint(0, 3) for _ in range(16)]
    elif flavor == "saturated":
        values = [rng.randint(28, 127) for _ in range(16)]
    elif flavor == "zero":
        values = [0] * 16
    elif flavor == "max":
        values = [127] * 16
    else:
        raise ValueError(flavor)
    values[hard] = 0
    if flavor == "zero":
        sym = rng.sample(range(16), NM)
        return (sym if shuffle else sorted(sym)), [0] * NM
    if flavor == "max":
        rest = rng.sample([x for x in range(16) if x != hard], NM - 1)
        if not shuffle:
            rest.sort()
        return [hard] + rest, [0] + [LLR_MAX] * (NM - 1)
    return list_from_values(rng, values, shuffle)


def subspace_list(rng, dim):
    """List with symbols in a small subspace, so that many ECN sums share a symbol."""
    basis = rng.sample([1, 2, 4, 8], dim)
    space = sorted({sum(b for i, b in enumerate(basis) if mask >> i & 1) for mask in range(1 << dim)})
    sym = rng.sample(space, NM)
    llr = [0] + sorted(rng.randint(0, 40) for _ in range(NM - 1))
    return sym, llr


# ECN vectors

def ecn_pairs(name, rng):
    pairs = []
    if name == "ecn_random":
        for _ in range(3000):
            a = random_list(rng, rng.choice(["random", "random", "ties", "saturated"]))
            b = random_list(rng, rng.choice(["random", "random", "ties", "saturated"]))
            pairs.append((a, b))
            if rng.random() < 0.1:
                pairs.append((b, a))
    elif name == "ecn_ties":
        for _ in range(1500):
            pairs.append((random_list(rng, "ties", True), random_list(rng, "ties", True)))
    elif name == "ecn_saturate":
        for _ in range(1500):
            a = random_list(rng, "saturated")
            b = random_list(rng, rng.choice(["saturated", "random", "max"]))
            if rng.random() < 0.5:
                a, b = b, a
            pairs.append((a, b))
    elif name == "ecn_identical":
        for _ in range(800):
            a = random_list(rng, rng.choice(["random", "ties", "saturated"]))
            b = shuffle_ties(rng, *a) if rng.random() < 0.5 else a
            pairs.append((a, b))
    elif name == "ecn_zero_llr":
        for _ in range(600):
            a = random_list(rng, "zero", True)
            b = random_list(rng, rng.choice(["zero", "random", "ties", "max"]), True)
            if rng.random() < 0.5:
                a, b = b, a
            pairs.append((a, b))
    elif name == "ecn_max_llr":
        for _ in range(600):
            a = random_list(rng, "max")
            b = random_list(rng, rng.choice(["max", "random", "zero", "saturated"]))
            if rng.random() < 0.5:
                a, b = b, a
            pairs.append((a, b))
    elif name == "ecn_subspace":
        for _ in range(800):
            dim = rng.choice([3, 3, 4])
            pairs.append((subspace_list(rng, dim), subspace_list(rng, dim)))
    else:
        raise ValueError(name)
    return pairs


ECN_TESTS = {
    "ecn_random": 101,
    "ecn_ties": 102,
    "ecn_saturate": 103,
    "ecn_identical": 104,
    "ecn_zero_llr": 105,
    "ecn_max_llr": 106,
    "ecn_subspace": 107,
}


def write_ecn(path, name, seed, ems):
    """One line per cycle after the count: valid, A, B and the expected C, lists in hex."""
    rng = random.Random(seed)
    pairs = ecn_pairs(name, rng)
    lines = []
    for a, b in pairs:
        for lst in (a, b):
            if not is_valid_list(*lst):
                raise AssertionError(f"{name}: invalid stimulus list {lst}")
        c_sym, c_llr = ems.ecn(a[0], a[1], b[0], b[1])
        if not is_valid_list(c_sym, c_llr):
            raise AssertionError(f"{name}: model returned an invalid list {c_sym} {c_llr}")

        # idle cycles between some pairs, back to back elsewhere
        if name == "ecn_random" and rng.random() < 0.2:
            for _ in range(rng.randint(1, 5)):
                lines.append(f"0 {rng.getrandbits(54):014x} {rng.getrandbits(54):014x} {0:014x}")
        lines.append(f"1 {list_hex(*a)} {list_hex(*b)} {list_hex(c_sym, c_llr)}")
    path.write_text(f"{len(lines)}\n" + "\n".join(lines) + "\n")
    return len(pairs)


# Check-node scenarios

@dataclass
class Row:
    degree: int
    coefs: list
    cols: list
    shifts: list


@dataclass
class Decode:
    rows: list
    layers: int
    extra_stall: tuple = (0, 0)
    flavors: tuple = ("random",)
    squash_at: tuple = None  # (layer, cycle offset from its issue start)
    gap_after: int = 3  # cycles from the squash to the next layer start


@dataclass
class Event:
    cycle: int
    squash: bool = None
    v2c: tuple = None  # (edge fields, 16 lists)
    ret: tuple = None  # (edge fields, 16 expected lists)


# End decision after the last retire of a decode, which squashes the speculative layers
END_DECISION_LAG = 12


def make_row(rng, degree):
    cols = rng.sample(range(36), degree)
    return Row(degree, [rng.randint(1, 15) for _ in range(degree)], cols,
               [rng.randrange(64) for _ in range(degree)])


def edge_fields(row, layer, e, g, lpar, iter_first, iter_last, issue_slot, m, dpar):
    return {
        "col": row.cols[e],
        "win": (16 * g + row.shifts[e]) % 64,
        "grp": g,
        "edge_idx": e,
        "deg": row.degree,
        "layer": layer,
        "coef": row.coefs[e],
        "lpar": lpar,
        "first_touch": int(iter_first and layer == 0),
        "last_touch": int(layer == m - 1),
        "iter_first": int(iter_first),
        "iter_last_edge": int(iter_last),
        "dpar": dpar,
        "cpage": 0,
        "slot": issue_slot % 192,
        "c2v_addr": 4 * (18 * layer + e) + g,
    }


def layer_events(rng, row, r, m, j, t_layer, flavors, slot_base, dpar, ems):
    """V2C and retire events of every slot of one layer, with the model's C2V lists."""
    d = row.degree
    flavor = rng.choice(flavors)
    inputs = [[[random_list(rng, flavor if rng.random() < 0.8 else "random")
                for _ in range(d)] for _ in range(LANES)] for _ in range(GROUPS)]
    outputs = [[ems.check_node(inputs[g][k], row.coefs) for k in range(LANES)]
               for g in range(GROUPS)]
    for g in range(GROUPS):
        for k in range(LANES):
            for sym, llr in outputs[g][k]:
                if not is_valid_list(sym, llr):
                    raise AssertionError(f"model returned an invalid list {sym} {llr}")

    events = []
    for e in range(d):
        for g in range(GROUPS):
            issue_last = r == m - 1 and e == d - 1 and g == 3
            fields = edge_fields(row, r, e, g, j % 2, j < m, issue_last,
                                 slot_base + 4 * e + g, m, dpar)
            events.append((t_layer + 4 * e + g + V2C_LEAD, "v2c",
                           (fields, [inputs[g][k][e] for k in range(LANES)])))
            ret_last = r == m - 1 and e == 0 and g == 3
            ret_fields = dict(fields, iter_last_edge=int(ret_last))
            events.append((t_layer + 8 * (d - 1) - 4 * e + g + RET_LEAD, "ret",
                           (ret_fields, [outputs[g][k][e] for k in range(LANES)])))
    return events


def build_scenario(rng, decodes, ems, start=6):
    """Events of a sequence of decodes, each ended by a squash.

    A decode without an explicit squash point ends like a real one: its layers run on
    speculatively and the squash comes END_DECISION_LAG cycles after the last retire.
    """
    events = {}
    layers_done = 0

    def add(cycle, kind, payload):
        ev = events.setdefault(cycle, Event(cycle))
        if getattr(ev, kind) is not None:
            raise AssertionError(f"two {kind} events in cycle {cycle}")
        setattr(ev, kind, payload)

    t_next = start
    for index, dec in enumerate(decodes):
        m = len(dec.rows)
        dpar = index % 2
        slot_base = 0
        prev_deg = None
        t_free = t_next
        squash = None
        pending = []
        j = 0
        while True:
            r = j % m
            row = dec.rows[r]
            d = row.degree
            stall = 0
            if prev_deg is not None:
                stall = max(0, 4 * (prev_deg - d)) + rng.randint(*dec.extra_stall)
            t_layer = t_free + stall
            if squash is not None and t_layer >= squash:
                break
            pending += layer_events(rng, row, r, m, j, t_layer, dec.flavors, slot_base, dpar, ems)
            last_retire = t_layer + 8 * (d - 1) + 3 + RET_LEAD
            if dec.squash_at is not None and dec.squash_at[0] == j:
                squash = t_layer + dec.squash_at[1]
            if dec.squash_at is None and j == dec.layers - 1:
                squash = last_retire + END_DECISION_LAG
            if squash is None or last_retire < squash:
                layers_done += 1
            slot_base += 4 * d
            prev_deg = d
            t_free = t_layer + 4 * d
            j += 1

        for cycle, kind, payload in pending:
            if cycle < squash:
                add(cycle, kind, payload)
        add(squash, "squash", True)
        t_next = squash + dec.gap_after
    return events, layers_done


def cnp_decodes(name, rng):
    def rows(degrees):
        return [make_row(rng, d) for d in degrees]

    if name == "cnp_deg2":
        return [Decode(rows([2, 2, 2]), 9, flavors=("random", "ties"))]
    if name == "cnp_deg3":
        return [Decode(rows([3, 3, 3]), 9, flavors=("random", "ties"))]
    if name == "cnp_deg18":
        return [Decode(rows([18, 18, 18, 18]), 6)]
    if name == "cnp_random_degrees":
        return [Decode(rows([rng.randint(2, 18) for _ in range(8)]), 12)]
    if name == "cnp_random_stalls":
        return [
            Decode(rows([rng.randint(2, 18) for _ in range(6)]), 10, extra_stall=(1, 40)),
            Decode(rows([rng.randint(2, 18) for _ in range(3)]), 4, extra_stall=(60, 250)),
        ]
    if name == "cnp_18_then_3":
        return [Decode(rows([18, 3]), 6)]
    if name == "cnp_3_then_18":
        return [Decode(rows([3, 18]), 6)]
    if name == "cnp_deg_sweep":
        return [
            Decode(rows(list(range(18, 10, -1))), 9),
            Decode(rows(list(range(10, 2, -1))), 9),
            Decode(rows([2, 4, 6, 8, 10, 12, 14, 16]), 9),
        ]
    if name == "cnp_corner_lists":
        return [Decode(rows([18, 2, 7, 3, 12]), 8, flavors=("ties", "saturated", "zero", "max"))]
    if name == "cnp_squash":
        return [
            # V2C of layer 3 half in while layer 2 retires
            Decode(rows([9, 14, 5]), 6, squash_at=(3, 4 * 4 + 2 + V2C_LEAD)),
            # first retire of layer 3, with the squashed layer 4 on the parity of the next decode
            Decode(rows([18, 4]), 6, squash_at=(4, 17)),
            # V2C of layer 2 in flight while the degree-18 layer 1 retires
            Decode(rows([3, 18, 2]), 6, squash_at=(3, 5), gap_after=17),
            # halfway through the retire block of a degree-18 layer, then a degree-2 layer
            Decode(rows([18, 18]), 4, squash_at=(1, 4 * 18 + 40)),
            Decode(rows([2, 5]), 4),
            Decode(rows([6, 6]), 3),
        ]
    if name == "cnp_squash_random":
        decodes = []
        for _ in range(8):
            degrees = [rng.randint(2, 18) for _ in range(rng.randint(2, 4))]
            layer = rng.randint(0, 4)
            offset = rng.randint(1, 4 * degrees[layer % len(degrees)] + 60)
            decodes.append(Decode(rows(degrees), 6, squash_at=(layer, offset),
                                  gap_after=rng.choice([3, 3, 4, 9, 30])))
        return decodes
    raise ValueError(name)


CNP_TESTS = {
    "cnp_deg2": 201,
    "cnp_deg3": 202,
    "cnp_deg18": 203,
    "cnp_random_degrees": 204,
    "cnp_random_stalls": 205,
    "cnp_18_then_3": 206,
    "cnp_3_then_18": 207,
    "cnp_deg_sweep": 208,
    "cnp_corner_lists": 209,
    "cnp_squash": 210,
    "cnp_squash_random": 211,
}


def write_cnp(path, name, seed, ems):
    """Event count and end cycle, then one line per cycle with an event: cycle, squash,
    V2C valid, edge and 16 lists, retire valid, edge and the 16 expected C2V lists."""
    rng = random.Random(seed)
    events, layers = build_scenario(rng, cnp_decodes(name, rng), ems)
    end = max(events) + 48
    lines = []
    for cycle in sorted(events):
        ev = events[cycle]
        if ev.squash and (ev.v2c or ev.ret):
            raise AssertionError(f"stream event in the squash cycle {cycle}")
        if ev.v2c:
            v2c = f"1 {pack_edge(ev.v2c[0])} {lanes_hex(ev.v2c[1])}"
        else:
            v2c = f"0 {0:0{EDGE_DIGITS}x} {0:0{LANES * 54 // 4}x}"
        if ev.ret:
            ret = f"1 {pack_edge(ev.ret[0])} {lanes_hex(ev.ret[1])}"
        else:
            ret = f"0 {0:0{EDGE_DIGITS}x} {0:0{LANES * 54 // 4}x}"
        lines.append(f"{cycle} {int(bool(ev.squash))} {v2c} {ret}")
    path.write_text(f"{len(lines)} {end}\n" + "\n".join(lines) + "\n")
    return layers


def generate(task):
    kind, name, seed, out, model = task
    ems = load_model(model)
    if kind == "ecn":
        count = write_ecn(out / f"{name}.vec", name, seed, ems)
        return f"ecn {name} {seed} {count} pairs"
    layers = write_cnp(out / f"{name}.vec", name, seed, ems)
    return f"cnp {name} {seed} {layers} layers"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=REPO / "build" / "cnp_tb")
    parser.add_argument("--model", type=Path, default=REPO / "dv" / "model",
                        help="folder that holds the vy_model package")
    parser.add_argument("--only", nargs="*", help="generate these tests only")
    parser.add_argument("-j", "--jobs", type=int, default=8)
    args = parser.parse_args()

    load_model(args.model)
    args.out.mkdir(parents=True, exist_ok=True)
    tasks = [("ecn", name, seed, args.out, args.model) for name, seed in ECN_TESTS.items()]
    tasks += [("cnp", name, seed, args.out, args.model) for name, seed in CNP_TESTS.items()]
    if args.only:
        tasks = [t for t in tasks if t[1] in args.only]
    with multiprocessing.Pool(max(1, min(args.jobs, len(tasks)))) as pool:
        manifest = pool.map(generate, tasks)
    (args.out / "manifest.txt").write_text("\n".join(manifest) + "\n")
    print("\n".join(manifest))


if __name__ == "__main__":
    main()
