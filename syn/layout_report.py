#!/usr/bin/env python3
# Marettimo-PTP unit layout table

import math
import pathlib
import re
import sys

UNITS = ["mto_rxts", "mto_txts", "mto_ddmtd", "mto_tod", "mto_regs", "mto_servo", "mto_exch"]
CLOCKS = {"mto_rxts": ["clk", "rx_clk"], "mto_ddmtd": ["clk", "hclk", "rx_clk"]}
GRAY_UNITS = ["mto_ddmtd"]
SAMPLER_UNITS = ["mto_ddmtd"]
VIOLATIONS = ["drc", "unrouted", "antenna", "max_slew", "max_capacitance", "max_fanout"]
COUNTS = ["cells", "flops", "hold_buffers"] + VIOLATIONS
FIGURES = ["area", "utilization"]


def fail(message):
    print(f"layout-report: {message}")
    sys.exit(1)


# Read one signoff.txt into a dictionary keyed by its words
def read_signoff(unit, path):
    if not path.is_file():
        fail(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            value = float(words[-1])
        except (IndexError, ValueError):
            fail(f"{path}:{number}: cannot parse '{line}'")
        figures[tuple(words[:-1])] = value
    keys = [(name,) for name in COUNTS + FIGURES + ["misses"]]
    for clock in CLOCKS.get(unit, ["clk"]):
        for check in ["setup", "hold"]:
            keys += [(check, corner, clock) for corner in ["WC", "BC"]]
        keys += [("insertion", bound, clock) for bound in ["min", "max"]]
    if unit in GRAY_UNITS:
        keys += [("bound", "gray_min"), ("bound", "gray_max")]
    if unit in SAMPLER_UNITS:
        keys += [("bound", "sampler_skew")]
        for corner in ["WC", "BC"]:
            if not any(key[:2] == ("sampler_skew", corner) for key in figures):
                fail(f"{path}: no figure for sampler_skew {corner}")
    for key in keys:
        if key not in figures:
            fail(f"{path}: no figure for {' '.join(key)}")
    return figures


# Largest sampler skew magnitude over corners and ports
def sampler_skew(figures):
    return max(abs(value) for key, value in figures.items() if key[0] == "sampler_skew")


# List what keeps a unit from sign-off
# A slack printed as -0.0 is negative.
def misses(unit, figures, check_file):
    if not check_file.is_file():
        fail(f"{check_file} is missing")
    found = ["unclocked or unconstrained points"] if check_file.stat().st_size else []
    for key, value in figures.items():
        if key[0] in ("setup", "hold", "bound") and math.copysign(1.0, value) < 0:
            found.append(" ".join(key))
    for name in VIOLATIONS:
        if figures[(name,)] > 0:
            found.append(name)
    if figures[("misses",)] != len(found):
        fail(f"{unit}: layout-sta counted {figures[('misses',)]:.0f} misses, the table {len(found)}")
    return found


def main():
    root = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build/layout")
    units = sys.argv[2:] or [unit for unit in UNITS if (root / unit / "orfs.log").is_file()]
    if not units:
        fail(f"no unit layout under {root}")
    print(f"layout-report: {len(units)} units under {root}: {' '.join(units)}")

    header = ["Unit", "Commit", "Cells", "Flops", "Area um2", "Util %", "Clock",
              "Insertion", "Setup WC", "Setup BC", "Hold WC", "Hold BC", "Gray min",
              "Gray max", "Sampler skew", "Hold buf", "DRC", "Unrouted", "Antenna", "Slew", "Cap",
              "Fanout"]
    rows = []
    verdicts = []
    for unit in units:
        commit_file = root / unit / "commit.txt"
        if not commit_file.is_file() or not re.fullmatch(r"[0-9a-f]{7,40}\s*", commit_file.read_text()):
            fail(f"{commit_file} is missing or has no commit")
        commit = commit_file.read_text().strip()
        retime_file = root / unit / "retime.txt"
        if retime_file.is_file():
            commit += " (STA " + retime_file.read_text().strip() + ")"
        figures = read_signoff(unit, root / unit / "signoff.txt")
        for index, clock in enumerate(CLOCKS.get(unit, ["clk"])):
            first = index == 0
            gray = unit in GRAY_UNITS and first
            sampler = unit in SAMPLER_UNITS and first
            none = "n/a" if first else ""
            rows.append([
                unit if first else "", commit if first else "",
                f"{figures[('cells',)]:.0f}" if first else "",
                f"{figures[('flops',)]:.0f}" if first else "",
                f"{figures[('area',)]:.1f}" if first else "",
                f"{figures[('utilization',)]:.1f}" if first else "",
                clock,
                f"{figures[('insertion', 'min', clock)]:.0f}-"
                f"{figures[('insertion', 'max', clock)]:.0f}",
                f"{figures[('setup', 'WC', clock)]:.1f}", f"{figures[('setup', 'BC', clock)]:.1f}",
                f"{figures[('hold', 'WC', clock)]:.1f}", f"{figures[('hold', 'BC', clock)]:.1f}",
                f"{figures[('bound', 'gray_min')]:.1f}" if gray else none,
                f"{figures[('bound', 'gray_max')]:.1f}" if gray else none,
                f"{sampler_skew(figures):.1f}" if sampler else none,
            ] + [f"{figures[(name,)]:.0f}" if first else "" for name in ["hold_buffers"] + VIOLATIONS])
        missed = misses(unit, figures, root / unit / "check.rpt")
        verdicts.append((unit, missed))

    # Print a reStructuredText simple table
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(text.ljust(width) for text, width in zip(header, widths)).rstrip())
    print(rule)
    for row in rows:
        print("  ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip())
    print(rule)
    for unit, missed in verdicts:
        print(f"layout-report: {unit}: " + ("misses " + ", ".join(missed) if missed else "signed off"))
    failed = [unit for unit, missed in verdicts if missed]
    if failed:
        fail(f"{len(failed)} of {len(units)} units miss sign-off")


if __name__ == "__main__":
    main()
