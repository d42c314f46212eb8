#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : summary of one routed ASAP7 layout
# =============================================================================
"""Print timing by corner, size and DRC of a finished layout.

Usage: pnr_report.py FLOW_DIR DESIGN
Exits non-zero on a missing report or a line it cannot parse.
"""

import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
CLASSES = ("all", "pin", "port", "input", "output", "register")
SLACK_LINE = re.compile(r"^(setup|hold) (\w+) (all|pin|port|input|output|register) "
                        r"(?:(none)|(-?\d+\.\d) (-?\d+\.\d) (\d+))$")
AREA_LINE = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
VIOLATIONS_LINE = re.compile(r"Number of violations = (\d+)\.?$")
FLOW_SLACK_LINE = re.compile(r"^(tns|worst slack) (max|min) (-?[\d.]+(?:e[-+]?\d+)?)$")
MACRO_INSTANCE = re.compile(r"^\s*(fake\w+)\s+\S+\s*\(")
USAGE_MACRO_LINE = re.compile(r"^\s*Macros?\s+(\d+)\s+[\d.]+")
FLOW_DIGITS_PS = 0.5


def fail(message):
    sys.exit(f"pnr_report: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


# =============================================================================
# Readers
# =============================================================================
def parse_timing(lines):
    """6_timing.rpt from final_timing.tcl: slack by check, corner and class."""
    slack = {}
    for line in lines:
        if not line.strip():
            continue
        match = SLACK_LINE.match(line.strip())
        if not match:
            fail(f"cannot parse timing line: {line}")
        check, corner, kind, none, worst, tns, failing = match.groups()
        slack[check, corner, kind] = None if none else (float(worst), float(tns), int(failing))
    corners = sorted({corner for _, corner, _ in slack})
    for check in CHECKS:
        for corner in corners:
            for kind in CLASSES:
                if (check, corner, kind) not in slack:
                    fail(f"timing report has no {check} {corner} {kind} line")
    return slack, corners


def parse_flow_slack(lines):
    """report_tns and report_worst_slack of the flow's own final report."""
    found = {}
    for line in lines:
        match = FLOW_SLACK_LINE.match(line.strip())
        if match:
            found[match.group(1), match.group(2)] = float(match.group(3))
    for key in (("tns", "max"), ("worst slack", "max")):
        if key not in found:
            fail(f"6_finish.rpt has no '{key[0]} {key[1]}' line")
    return found


def parse_area(lines):
    matches = [AREA_LINE.match(line.strip()) for line in lines if line.startswith("Design area")]
    if not matches or not matches[-1]:
        fail("6_report.log has no parsable 'Design area' line")
    return float(matches[-1].group(1)), float(matches[-1].group(2))


def parse_violations(lines):
    counts = [int(m.group(1)) for m in map(VIOLATIONS_LINE.search, lines) if m]
    if not counts:
        fail("5_2_route.log has no 'Number of violations' line")
    return counts[-1]


def count_macros(netlist, report):
    macros = sum(1 for line in netlist if MACRO_INSTANCE.match(line))
    usage = [int(m.group(1)) for m in map(USAGE_MACRO_LINE.match, report) if m]
    if usage and usage[-1] != macros:
        fail(f"cell usage lists {usage[-1]} macros, the netlist holds {macros}")
    return macros


# =============================================================================
# Summary
# =============================================================================
def show(figures):
    if figures is None:
        return f"{'no path':>10} {'':>12} {'':>8}"
    worst, tns, failing = figures
    return f"{worst:10.1f} {tns:12.1f} {failing:8d}"


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py FLOW_DIR DESIGN")
    flow, design = Path(sys.argv[1]), sys.argv[2]
    reports = flow / "reports" / "asap7" / design / "base"
    logs = flow / "logs" / "asap7" / design / "base"
    results = flow / "results" / "asap7" / design / "base"

    slack, corners = parse_timing(read(reports / "6_timing.rpt"))
    # The flow stops before writing the routed database if a net is unrouted
    for database in ("5_2_route.odb", "6_final.odb"):
        if not (results / database).is_file():
            fail(f"missing routed database {results / database}")
    flow_slack = parse_flow_slack(read(reports / "6_finish.rpt"))
    area, utilization = parse_area(read(logs / "6_report.log"))
    violations = parse_violations(read(logs / "5_2_route.log"))
    macros = count_macros(read(results / "6_final.v"), read(logs / "6_report.log"))

    # The flow reports the worst over all corners, which must match ours
    worst_setup = min(slack["setup", c, "all"][0] for c in corners if slack["setup", c, "all"])
    if abs(worst_setup - flow_slack["worst slack", "max"]) > FLOW_DIGITS_PS:
        fail(f"setup slack {worst_setup} ps differs from the flow's "
             f"{flow_slack['worst slack', 'max']} ps")

    for check, corner in (("setup", "WC"), ("setup", "BC"), ("hold", "BC"), ("hold", "WC")):
        if corner not in corners:
            fail(f"timing report has no {corner} corner")
        if slack[check, corner, "all"] is None:
            fail(f"no {check} path at {corner}")

    print(f"Design                  {design}")
    for corner in ("WC", "BC"):
        worst, tns, _ = slack["setup", corner, "all"]
        print(f"WNS at {corner} (ps)          {min(worst, 0.0):10.1f}")
        print(f"TNS at {corner} (ps)          {tns:10.1f}")
    for corner in ("BC", "WC"):
        print(f"Worst hold at {corner} (ps)   {slack['hold', corner, 'all'][0]:10.1f}")
    for corner in ("BC", "WC"):
        pin = slack["hold", corner, "pin"]
        shown = f"{pin[0]:10.1f}" if pin else f"{'no path':>10}"
        print(f"Hold from block pins at {corner} (ps) {shown}")
    print(f"Area (um2)              {area:10.1f}")
    print(f"Utilization (%)         {utilization:10.1f}")
    print(f"Macros                  {macros:10d}")
    print(f"Route DRC violations    {violations:10d}")
    print()
    print(f"{'Check':<6} {'Corner':<6} {'Paths':<9} {'Worst (ps)':>10} {'TNS (ps)':>12} "
          f"{'Failing':>8}")
    for check in CHECKS:
        for corner in corners:
            for kind in CLASSES:
                print(f"{check:<6} {corner:<6} {kind:<9} {show(slack[check, corner, kind])}")


if __name__ == "__main__":
    main()
