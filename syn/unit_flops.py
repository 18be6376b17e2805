#!/usr/bin/env python3
"""Flop bits per unit from a Yosys stat -width of the coarse netlist."""

import re
import sys

FLOP = re.compile(r"^\$_?(a?l?dff|dffe|sdff|sdffe|sdffce|adff|adffe|aldff|aldffe|dffsr|dffsre)"
                  r"_(\d+)$")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_flops.py STAT")
    with open(sys.argv[1]) as stat_file:
        text = stat_file.read()

    # Sum the flop bits of every module section
    units = {}
    top = None
    for match in re.finditer(r"^=== (.+?) ===$(.*?)(?=^=== |\Z)", text, re.M | re.S):
        name, body = match.group(1), match.group(2)
        if name == "design hierarchy":
            continue
        if "$" not in name:
            top = name
        bits = 0
        for count, cell in re.findall(r"^\s*(\d+)\s+(\$\S+)$", body, re.M):
            flop = FLOP.match(cell)
            if flop:
                bits += int(count) * int(flop.group(2))
        unit = "top-level glue" if "$" not in name else name.split("$")[0]
        row = units.setdefault(unit, [0, 0])
        row[0] += 1
        row[1] += bits
    if top is None or len(units) < 2:
        sys.exit("unit_flops: no unit hierarchy in the stat")

    # Print the table, largest unit first
    print(f"unit_flops: {sum(row[0] for row in units.values())} modules in {sys.argv[1]}")
    print(f"{'Unit':<18} {'Inst':>4} {'Flop bits':>10}")
    rows = sorted(units.items(), key=lambda item: (item[0] == "top-level glue", -item[1][1]))
    for unit, (instances, bits) in rows:
        print(f"{unit:<18} {instances:>4} {bits:>10,}")
    print(f"{'Total':<18} {'':>4} {sum(row[1] for row in units.values()):>10,}")


if __name__ == "__main__":
    main()
