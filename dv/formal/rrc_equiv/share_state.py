#!/usr/bin/env python3
"""Makes the two copies of the vy_rrc_equiv netlist share their state (yosys JSON in, JSON out)."""

import json
import re
import sys

NEW, OLD = "u_new.", "u_old."


def is_flop(cell):
    return re.fullmatch(r"\$_?[a-z]*dff[a-z]*_?|\$ff|\$_FF_", cell["type"]) is not None


def main():
    source, target = sys.argv[1:3]
    design = json.load(open(source))
    module = design["modules"]["vy_rrc_equiv"]
    cells = module["cells"]
    nets = module["netnames"]

    # Name and index of every bit that a flop holds
    flop_bits = set()
    for cell in cells.values():
        if is_flop(cell):
            flop_bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
    names = {}
    for name, net in nets.items():
        for index, bit in enumerate(net["bits"]):
            if bit in flop_bits and name.startswith((NEW, OLD)):
                names.setdefault(bit, []).append((name, index))

    # Each bit of an old flop whose register has a flop bit of the same name and index
    # in the new copy
    partner = {}
    matched = set()
    unmatched = set()
    for bit, places in names.items():
        for name, index in places:
            if not name.startswith(OLD):
                continue
            twin = nets.get(NEW + name[len(OLD):])
            if twin and index < len(twin["bits"]) and twin["bits"][index] in flop_bits:
                partner[bit] = twin["bits"][index]
                matched.add(name[len(OLD):])
                break
        else:
            if any(name.startswith(OLD) for name, _ in places):
                unmatched.update(name for name, _ in places if name.startswith(OLD))

    # The old flops keep their next state on fresh bits, and everything that read them
    # reads the new copy's state instead
    next_bit = max(bit for net in nets.values() for bit in net["bits"] if isinstance(bit, int)) + 1
    fresh = {}
    for cell in cells.values():
        if is_flop(cell):
            q = cell["connections"]["Q"]
            for position, bit in enumerate(q):
                if bit in partner:
                    fresh[bit] = next_bit
                    q[position] = next_bit
                    next_bit += 1
    for cell in cells.values():
        for port, bits in cell["connections"].items():
            if cell["port_directions"].get(port) == "output":
                continue
            cell["connections"][port] = [partner.get(bit, bit) for bit in bits]
    for name, net in nets.items():
        net["bits"] = [partner.get(bit, bit) for bit in net["bits"]]

    # One step from any shared state: both next states and both outputs agree. The
    # fresh bits hold the old next state from the second cycle on.
    old_next = [fresh[bit] for bit in sorted(partner)]
    new_next = [partner[bit] for bit in sorted(partner)]
    first = nets["first_q"]["bits"]
    width = len(old_next)
    nets["old_next_state"] = {"hide_name": 0, "bits": old_next, "attributes": {}}
    same, later = next_bit, next_bit + 1
    cells["next_state_eq"] = {
        "hide_name": 0, "type": "$eq", "attributes": {},
        "parameters": {"A_SIGNED": 0, "B_SIGNED": 0, "A_WIDTH": width, "B_WIDTH": width, "Y_WIDTH": 1},
        "port_directions": {"A": "input", "B": "input", "Y": "output"},
        "connections": {"A": old_next, "B": new_next, "Y": [same]},
    }
    cells["next_state_later"] = {
        "hide_name": 0, "type": "$not", "attributes": {},
        "parameters": {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1},
        "port_directions": {"A": "input", "Y": "output"},
        "connections": {"A": first, "Y": [later]},
    }
    cells["a_next_state"] = {
        "hide_name": 0, "type": "$assert", "attributes": {},
        "parameters": {},
        "port_directions": {"A": "input", "EN": "input"},
        "connections": {"A": [same], "EN": [later]},
    }

    json.dump(design, open(target, "w"))
    print(f"{width} register bits shared")
    if unmatched:
        print("Registers of the old copy with no twin, left apart: " + " ".join(sorted(unmatched)))
    return 0 if matched else 1


if __name__ == "__main__":
    sys.exit(main())
