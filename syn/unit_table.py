#!/usr/bin/env python3
"""Cells, flops and area per unit from the Yosys stat of a synthesis run."""

import re
import sys

FLOP = re.compile(r"^(DFF|SDF)")
MACRO = re.compile(r"^fake")


def parse_sections(text):
    """Split the stat into module sections and the hierarchy summary."""
    sections = {}
    for match in re.finditer(r"^=== (.+?) ===$(.*?)(?=^=== |\Z)", text, re.M | re.S):
        sections[match.group(1)] = match.group(2)
    return sections


def module_figures(name, body):
    """Local cells, flops, macros and area of one module section."""
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", body, re.M)
    area = re.search(r"Chip area for module '\\?([^']+)': ([0-9.]+)", body)
    if not cells or not area:
        sys.exit(f"unit_table: no cell count or area for module {name}")
    flops = 0
    macros = 0
    for count, cell in re.findall(r"^\s*(\d+)\s+\S+\s+(\S+)$", body, re.M):
        if FLOP.match(cell):
            flops += int(count)
        elif MACRO.match(cell):
            macros += int(count)
    return {"cells": int(cells.group(1)), "flops": flops, "macros": macros,
            "area": float(area.group(2))}


def submodules(body):
    """Instance counts of the submodules of one module section."""
    part = re.search(r"^\s*\d+\s+\S+\s+submodules$(.*)", body, re.M | re.S)
    if part is None:
        return {}
    children = {}
    for line in part.group(1).lstrip("\n").splitlines():
        match = re.match(r"^\s*(\d+)\s+\S+\s+\\?(\S+)$", line)
        if match is None:
            break
        children[match.group(2)] = int(match.group(1))
    return children


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_table.py SYNTH_STAT")
    with open(sys.argv[1]) as stat_file:
        text = stat_file.read()

    # Read every module and the totals
    sections = parse_sections(text)
    hierarchy = sections.pop("design hierarchy", None)
    if hierarchy is None:
        sys.exit("unit_table: no design hierarchy section, was the synthesis flat?")
    total_cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", hierarchy, re.M)
    total_area = re.search(r"Chip area for top module '\\?[^']+': ([0-9.]+)", hierarchy)
    if not total_cells or not total_area:
        sys.exit("unit_table: no totals in the design hierarchy section")
    top = re.search(r"^\s*\d+\s+\S+\s+\\?(\S+)$", hierarchy, re.M)
    if top is None or top.group(1) not in sections:
        sys.exit("unit_table: no top module in the design hierarchy section")
    print(f"unit_table: {len(sections)} modules in {sys.argv[1]}, top {top.group(1)}")

    # Count the instances of every module from the top down
    local = {name: module_figures(name, body) for name, body in sections.items()}
    children = {name: submodules(body) for name, body in sections.items()}
    instances = {}

    def visit(name, count):
        if name not in sections:
            sys.exit(f"unit_table: no section for module {name}")
        instances[name] = instances.get(name, 0) + count
        for child, number in children[name].items():
            visit(child, count * number)

    visit(top.group(1), 1)

    # Sum the instances of each unit, the top level is the glue
    units = {}
    for name, figures in local.items():
        unit = "top-level glue" if name == top.group(1) else name.split("$")[0]
        row = units.setdefault(unit, {"instances": 0, "cells": 0, "flops": 0,
                                      "macros": 0, "area": 0.0})
        count = instances.get(name, 0)
        row["instances"] += count
        for key in ("cells", "flops", "macros", "area"):
            row[key] += count * figures[key]

    # Check the sums against the totals of the hierarchy
    cells = sum(row["cells"] for row in units.values())
    area = sum(row["area"] for row in units.values())
    if cells != int(total_cells.group(1)):
        sys.exit(f"unit_table: units sum to {cells} cells, hierarchy says {total_cells.group(1)}")
    if abs(area - float(total_area.group(1))) > 0.01 * max(area, 1.0) / 100:
        sys.exit(f"unit_table: units sum to {area:.1f} um2, hierarchy says {total_area.group(1)}")

    # Print the table, largest unit first
    rows = sorted(units.items(), key=lambda item: (item[0] == "top-level glue", -item[1]["area"]))
    print(f"{'Unit':<18} {'Inst':>4} {'Cells':>9} {'Flops':>8} {'Macros':>6} {'Area um2':>10} "
          f"{'Share %':>7}")
    for unit, row in rows:
        share = 100.0 * row["area"] / area if area > 0 else 0.0
        print(f"{unit:<18} {row['instances']:>4} {row['cells']:>9,} {row['flops']:>8,} "
              f"{row['macros']:>6} {row['area']:>10,.1f} {share:>7.1f}")
    flops = sum(row["flops"] for row in units.values())
    macros = sum(row["macros"] for row in units.values())
    print(f"{'Total':<18} {'':>4} {cells:>9,} {flops:>8,} {macros:>6} {area:>10,.1f} {100.0:>7.1f}")


if __name__ == "__main__":
    main()
