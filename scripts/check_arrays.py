#!/usr/bin/env python3
"""Array size check on an elaborated netlist."""
import json
import re
import sys

LIMIT = 4096
WRAPPER = re.compile(r"oui_ram_1r1w")


def main(path):
    design = json.load(open(path))
    failures = []
    checked = 0
    largest = ("none", 0)
    for name, module in design["modules"].items():
        if WRAPPER.search(name):
            continue
        # name every register bit after its net
        arrays = {}
        names = {}
        for net, info in module.get("netnames", {}).items():
            for bit in info["bits"]:
                if not info.get("hide_name") or bit not in names:
                    names[bit] = net

        # sum memories and registers per array
        for cell_name, cell in module.get("cells", {}).items():
            kind = cell["type"]
            params = cell.get("parameters", {})
            if kind.startswith("$mem"):
                bits = int(params["WIDTH"], 2) * int(params["SIZE"], 2)
                arrays[cell_name] = arrays.get(cell_name, 0) + bits
            elif "dff" in kind:
                net = names.get(cell["connections"]["Q"][0], cell_name)
                base = re.sub(r"\[\d+\]", "", net)
                arrays[base] = arrays.get(base, 0) + int(params["WIDTH"], 2)

        # check every array against the limit
        for array, bits in arrays.items():
            checked += 1
            if bits > largest[1]:
                largest = (f"{name}: {array}", bits)
            if bits > LIMIT:
                failures.append(f"{name}: {array} holds {bits} bits outside the RAM wrapper")

    # report
    print(f"array check: {checked} storage groups read, largest outside the wrapper {largest[1]} bits ({largest[0]})")
    for line in failures:
        print("FAIL", line)
    if not checked:
        print("FAIL no storage found, netlist not read")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
