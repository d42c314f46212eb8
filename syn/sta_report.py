#!/usr/bin/env python3
# =============================================================================
# sta_report.py : summary of the slow-corner timing and size reports
# =============================================================================
"""Print the summary of the reports that syn/sta.tcl writes.

Usage: sta_report.py REPORT_DIR
Exits non-zero on a missing report or a line it cannot parse.
"""

import re
import sys
from collections import Counter, defaultdict
from pathlib import Path

PATH_LINE = re.compile(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?\d+(?:\.\d+)?)$")
PATH_COUNT = 20
TOTALS = ("worst_slack_ps", "tns_ps", "failing_endpoints", "reg_worst_slack_ps")


def fail(message):
    sys.exit(f"sta_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


def unit_of(pin, kind):
    """Child instance of the top that holds a path's start or end pin."""
    if kind in ("input", "output"):
        return "port"
    parts = pin.split("/")
    return parts[0] if len(parts) > 2 else "top"


def parse_summary(lines):
    totals, cells = {}, []
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] in TOTALS and len(fields) == 2:
            totals[fields[0]] = float(fields[1])
        elif fields[0] == "cell" and len(fields) == 6 and fields[3] in "01" and fields[4] in "01":
            cells.append((fields[1], fields[2], fields[3] == "1", fields[4] == "1",
                          float(fields[5])))
        else:
            fail(f"cannot parse summary line: {line}")
    for key in TOTALS:
        if key not in totals:
            fail(f"summary has no {key}")
    if not cells:
        fail("summary lists no cells")
    return totals, cells


def parse_paths(lines):
    paths, header = [], False
    for line in lines:
        if not line.strip() or set(line.strip()) == {"-"}:
            continue
        if line.split() == ["Startpoint", "Endpoint", "Slack"]:
            header = True
            continue
        match = PATH_LINE.match(line.strip())
        if not match:
            fail(f"cannot parse path line: {line}")
        start, start_kind, end, end_kind, slack = match.groups()
        paths.append((float(slack), unit_of(start, start_kind), unit_of(end, end_kind), start, end))
    if not header or not paths:
        fail("path report has no paths")
    return paths


def main():
    if len(sys.argv) != 2:
        fail("usage: sta_report.py REPORT_DIR")
    folder = Path(sys.argv[1])
    totals, cells = parse_summary(read(folder / "sta_summary.txt"))
    paths = parse_paths(read(folder / "sta_paths.txt"))
    reg_paths = parse_paths(read(folder / "sta_reg_paths.txt"))

    units = defaultdict(lambda: [0, 0, 0.0])
    macros = Counter()
    for unit, ref, flop, macro, area in cells:
        units[unit][0] += 1
        units[unit][1] += flop
        units[unit][2] += area
        if macro:
            macros[ref] += 1

    print(f"WNS (ps)               {min(0.0, totals['worst_slack_ps']):10.1f}")
    print(f"Worst slack (ps)       {totals['worst_slack_ps']:10.1f}")
    print(f"TNS (ps)               {totals['tns_ps']:10.1f}")
    print(f"Failing endpoints      {int(totals['failing_endpoints']):10d}")
    print(f"Reg-to-reg slack (ps)  {totals['reg_worst_slack_ps']:10.1f}")
    print(f"Cells                  {len(cells):10d}")
    print(f"Flops                  {sum(c[2] for c in cells):10d}")
    print(f"Area (um2)             {sum(c[4] for c in cells):10.1f}")
    print()
    print("Macros")
    for ref, count in sorted(macros.items()):
        print(f"  {ref:<24} {count:5d}")
    if not macros:
        print("  none")
    print()
    width = max(len(unit) for unit in units)
    print(f"{'Unit':<{width}} {'Cells':>9} {'Flops':>8} {'Area (um2)':>12}")
    for unit, (count, flops, area) in sorted(units.items(), key=lambda item: -item[1][2]):
        print(f"{unit:<{width}} {count:9d} {flops:8d} {area:12.1f}")
    print()
    print(f"{PATH_COUNT} worst paths")
    print(f"{'Slack (ps)':>10}  {'From':<10} {'To':<10} Startpoint -> Endpoint")
    for slack, start_unit, end_unit, start, end in sorted(paths)[:PATH_COUNT]:
        print(f"{slack:10.1f}  {start_unit:<10} {end_unit:<10} {start} -> {end}")
    print()
    print(f"{PATH_COUNT} worst register-to-register paths")
    for slack, start_unit, end_unit, start, end in sorted(reg_paths)[:PATH_COUNT]:
        print(f"{slack:10.1f}  {start_unit:<10} {end_unit:<10} {start} -> {end}")


if __name__ == "__main__":
    main()
