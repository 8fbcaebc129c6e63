"""Direct loads and same-cycle reach of the input bits of a flattened Yosys netlist."""

import json
import re
import sys
from collections import defaultdict, deque

CLOCK_OR_RESET = re.compile(r"(^|_)(clk|rst_n)$")


def is_state(cell_type):
    # Flops, latches and black-box macros end a same-cycle path
    return "DFF" in cell_type or "DLATCH" in cell_type or "SR_" in cell_type or not cell_type.startswith("$")


def load_table(module):
    loads = defaultdict(list)
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        outputs = [
            bit
            for pin, bits in cell["connections"].items()
            if directions.get(pin) == "output"
            for bit in bits
            if isinstance(bit, int)
        ]
        for pin, bits in cell["connections"].items():
            if directions.get(pin) != "input":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    loads[bit].append((name, cell["type"], outputs))
    return loads


def reach_of(loads, start):
    seen_bits = {start}
    seen_pins = set()
    queue = deque([start])
    while queue:
        bit = queue.popleft()
        for name, cell_type, outputs in loads[bit]:
            if is_state(cell_type):
                seen_pins.add((name, bit))
                continue
            for output in outputs:
                if output not in seen_bits:
                    seen_bits.add(output)
                    queue.append(output)
    return len(seen_pins)


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: unit_loads.py NETLIST_JSON TOP PORT_REGEX")
    netlist, top, pattern = sys.argv[1], sys.argv[2], re.compile(sys.argv[3])
    with open(netlist) as handle:
        modules = json.load(handle)["modules"]
    if top not in modules:
        sys.exit(f"unit_loads: {top} is not in {netlist}")
    module = modules[top]
    loads = load_table(module)

    # LARGEST BIT OF EACH PORT
    rows = []
    for port_name, port in module["ports"].items():
        if port["direction"] != "input" or CLOCK_OR_RESET.search(port_name):
            continue
        if not pattern.search(port_name):
            continue
        best = None
        for index, bit in enumerate(port["bits"]):
            if not isinstance(bit, int):
                continue
            key = (reach_of(loads, bit), len(loads[bit]), index)
            if best is None or key[:2] > best[:2]:
                best = key
        if best is not None:
            rows.append((port_name, best[2], best[1], best[0]))

    for port_name, index, direct, reach in sorted(rows, key=lambda row: (-row[3], -row[2])):
        print(f"{port_name}[{index}]\tdirect {direct}\treach {reach}")


if __name__ == "__main__":
    main()
