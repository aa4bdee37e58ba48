#!/usr/bin/env python3
"""Copy a netlist with each flop given a random power-up value drawn from a seed."""

import argparse
import hashlib
import re
import sys

FLOP = "DFFHQx4_ASAP7_75t_R"
CELLS = ("oui_gate_dff_power_low", "oui_gate_dff_power_high")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("netlist")
    parser.add_argument("output")
    args = parser.parse_args()

    module = ""
    counts = [0, 0]
    instance = re.compile(r"^(\s*)" + FLOP + r"(\s+)(\S+)(\s*\()")
    # the platform has other sequential cells, which the copy would leave at X
    other = re.compile(r"^\s*((?:DFF|DHL|DLL|ICG|SDF|ASYNC)\w*ASAP7\w*)\s")
    with open(args.netlist) as source, open(args.output, "w") as target:
        for number, line in enumerate(source, 1):
            if line.startswith("module "):
                module = line.split()[1].split("(")[0]
            match = instance.match(line)
            if match:
                # draw the bit from the seed, the module and the instance name
                key = f"{args.seed}/{module}/{match.group(3)}".encode()
                value = hashlib.sha256(key).digest()[0] & 1
                counts[value] += 1
                line = match.group(1) + CELLS[value] + match.group(2) + match.group(3) + \
                    match.group(4) + line[match.end():]
            elif other.match(line):
                sys.exit(f"power_up.py: {args.netlist} line {number}: no power-up model for "
                         f"{other.match(line).group(1)}")
            target.write(line)

    print(f"power_up.py: seed {args.seed}, {counts[0]} flops start at 0 and {counts[1]} at 1")
    if counts == [0, 0]:
        sys.exit(f"power_up.py: no {FLOP} in {args.netlist}")


if __name__ == "__main__":
    main()
