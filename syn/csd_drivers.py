#!/usr/bin/env python3
"""Lists undriven and multiply driven nets of a flattened Yosys JSON netlist."""

import json
import sys
from collections import defaultdict

SHOWN = 20

# Inputs where x is legal: the clock of an unclocked memory port, the write
# data of a memory, where proc leaves x on the fields that a write does not
# enable, the data inputs of multiplexers, where proc puts the don't-care of a
# case statement, and array selects, which read x past the last element. An
# undriven net on one of these is left to lint.
X_ALLOWED = {
    ("$memrd_v2", "CLK"),
    ("$memrd", "CLK"),
    ("$memwr_v2", "DATA"),
    ("$memwr", "DATA"),
    ("$mux", "A"),
    ("$mux", "B"),
    ("$pmux", "A"),
    ("$pmux", "B"),
    ("$bwmux", "A"),
    ("$bwmux", "B"),
    ("$bmux", "A"),
    ("$shiftx", "A"),
}


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: csd_drivers.py DESIGN.json TOP")
    with open(sys.argv[1]) as handle:
        design = json.load(handle)
    module = design["modules"].get(sys.argv[2])
    if module is None:
        sys.exit(f"module {sys.argv[2]} not in {sys.argv[1]}")

    # Yosys ties a net that nothing drives to the constant x, so an x on a
    # load is an undriven net as well
    drivers = defaultdict(int)
    loads = set()
    x_loads = []
    for name, port in module["ports"].items():
        for index, bit in enumerate(port["bits"]):
            if isinstance(bit, int):
                if port["direction"] == "input":
                    drivers[bit] += 1
                else:
                    loads.add(bit)
            elif bit in ("x", "z") and port["direction"] != "input":
                x_loads.append(f"output {name} bit {index}")
    for cell_name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for name, bits in cell["connections"].items():
            direction = directions.get(name)
            if direction is None:
                sys.exit(f"cell {cell['type']} has no direction for port {name}")
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    if (bit in ("x", "z") and direction == "input"
                            and (cell["type"], name) not in X_ALLOWED):
                        x_loads.append(f"cell {cell_name} ({cell['type']}) {name} bit {index}")
                    continue
                if direction in ("output", "inout"):
                    drivers[bit] += 1
                if direction in ("input", "inout"):
                    loads.add(bit)

    # One line per named net, with the bit indices that break the rule
    undriven = defaultdict(list)
    multiple = defaultdict(list)
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for index, bit in enumerate(net["bits"]):
            if not isinstance(bit, int):
                continue
            if drivers[bit] == 0 and bit in loads:
                undriven[name].append(index)
            elif drivers[bit] > 1:
                multiple[name].append(index)
    bad_bits = {b for b in loads if drivers[b] == 0}
    bad_bits |= {b for b, count in drivers.items() if count > 1}

    for title, nets in (("undriven", undriven), ("multiply driven", multiple)):
        print(f"{len(nets)} {title} nets with a load")
        for name in sorted(nets)[:SHOWN]:
            bits = nets[name]
            print(f"  {name} bits {bits[0]}..{bits[-1]} ({len(bits)})")
    print(f"{len(x_loads)} loads tied to x (undriven)")
    for text in x_loads[:SHOWN]:
        print("  " + text)
    return 1 if bad_bits or x_loads else 0


if __name__ == "__main__":
    sys.exit(main())
