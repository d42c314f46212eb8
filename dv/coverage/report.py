#!/usr/bin/env python3
# =============================================================================
# report.py : merge and print code and functional coverage
# =============================================================================

import json
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.tb import fcov  # noqa: E402

# the coverage folder of make coverage, or the one named on the command line;
# --functional FOLDER prints only the bins of the JSON files in FOLDER, and
# --code [FOLDER] only the code coverage
FUNCTIONAL_ONLY = len(sys.argv) > 2 and sys.argv[1] == "--functional"
CODE_ONLY = len(sys.argv) > 1 and sys.argv[1] == "--code"
ARGUMENTS = sys.argv[2:] if FUNCTIONAL_ONLY or CODE_ONLY else sys.argv[1:]
ARGUMENT = ARGUMENTS[0] if ARGUMENTS else None
COVERAGE = Path(ARGUMENT).resolve() if ARGUMENT else ROOT / "build" / "coverage"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
UNITS = ("ingest", "itfm", "rfft", "cube", "dfft", "cfar", "dbf", "ego", "dbsm", "grid", "dma", "ctl",
         "common")
# tdbs_top.sv only connects the units, so its row may be empty
OPTIONAL = ("top",)
GOAL = 90.0

# Arms of every if and case. Verilator marks an if's arms as branch points, a
# case item as a line point named "case", and the taken arm of an if whose else
# holds another if as a line point named "elsif".
ARM_COMMENTS = ("case", "elsif")

POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


class ReportError(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================
def unit_of(path):
    """The unit of an RTL file, or None for macro models and testbench files."""
    if "rtl" not in Path(path).parts:
        return None
    sub = rtl_path(path).split("/")[1:]
    if sub[0] in ("common", "pkg"):
        return "common"
    if sub[0] != Path(path).name:
        return None
    match = re.match(r"tdbs_([a-z0-9]+)", Path(path).stem)
    if match and match.group(1) in UNITS + OPTIONAL:
        return match.group(1)
    raise ReportError(f"{path}: no unit for this RTL file")


def rtl_path(path):
    """The path from rtl/ on, the same for every worktree or snapshot."""
    parts = Path(path).parts
    start = len(parts) - 1 - parts[::-1].index("rtl")
    return "/".join(parts[start:])


def read_points(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = POINT.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line {line[:80]!r}")
        keys = {}
        for field in match.group("keys").split("\x01")[1:]:
            key, _, value = field.partition("\x02")
            keys[key] = value
        for key in ("f", "l", "t"):
            if key not in keys:
                raise ReportError(f"{path}:{number}: coverage point without '{key}'")
        points.append((keys, int(match.group("count"))))
    return points


def span_lines(keys):
    """Source lines of a point: its S list (e.g. 4-5,9), or its own line."""
    text = keys.get("S")
    if not text:
        return [int(keys["l"])]
    lines = []
    for part in text.split(","):
        low, _, high = part.partition("-")
        lines.extend(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions():
    """{file: [(first, last, reason)]} from the exclusion list."""
    if not EXCLUSIONS.exists():
        raise ReportError(f"{EXCLUSIONS} is missing")
    table = defaultdict(list)
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)$", line)
        if not match:
            raise ReportError(f"{EXCLUSIONS.name}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason'")
        name, first, last, reason = match.group(1), int(match.group(2)), match.group(3), match.group(4)
        last = int(last) if last else first
        source = ROOT / name
        if not source.exists() or last < first or last > len(source.read_text().splitlines()):
            raise ReportError(f"{EXCLUSIONS.name}:{number}: {name}:{first}-{last} is not in the RTL")
        table[name].append((first, last, reason))
    return table


# =============================================================================
# Code coverage
# =============================================================================
def code_coverage():
    data = sorted((COVERAGE / "data").glob("*.dat"))
    if not data:
        raise ReportError(f"no coverage files in {COVERAGE / 'data'}")
    runs = COVERAGE / "runs.txt"
    if not runs.exists():
        raise ReportError(f"{runs} is missing")
    if not runs.read_text().split():
        raise ReportError(f"{runs} lists no simulation")
    lost = [Path(line).name for line in runs.read_text().split() if not Path(line).exists()]
    if lost:
        raise ReportError(f"simulations without a coverage file: {', '.join(lost)}")
    merged = COVERAGE / "merged.dat"
    run = subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data],
                         capture_output=True, text=True)
    if run.returncode != 0 or not merged.exists():
        raise ReportError(f"verilator_coverage merge failed: {run.stderr.strip()[:400]}")

    seen = set()
    lines = defaultdict(dict)           # unit -> {(file, line): count}
    arms = defaultdict(dict)            # unit -> {(file, line, column, comment): count}
    for keys, count in read_points(merged):
        unit = unit_of(keys["f"])
        if unit is None:
            continue
        rel = rtl_path(keys["f"])
        seen.add(rel)
        kind = keys["t"]
        # assertion cover points and toggles have no goal in these figures
        if kind in ("user", "toggle"):
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"{rel}:{keys['l']}: coverage point of unknown type {kind}")
        for number in span_lines(keys):
            key = (rel, number, int(keys["l"]))
            lines[unit][key] = max(lines[unit].get(key, 0), count)
        if kind == "branch" or keys.get("o") in ARM_COMMENTS:
            key = (rel, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))
            arms[unit][key] = arms[unit].get(key, 0) + count
    absent = [rel for rel in design_files() if rel not in seen]
    if absent:
        raise ReportError(f"RTL files without coverage data: {', '.join(absent)}")
    return fold_lines(lines), arms


PROCEDURAL = re.compile(r"^\s*(always|always_ff|always_comb|always_latch|initial|final|function|task)\b",
                        re.MULTILINE)


def design_files():
    """RTL files of the simulation list that hold logic (macro models and packages left out).

    A file of instances and continuous assignments alone has no line or branch
    point in any build, so it is left out too.
    """
    listed = (ROOT / "rtl" / "tdbs.f").read_text().splitlines()
    names = [line.split("//")[0].strip() for line in listed]
    return [name for name in names if name.startswith("rtl/") and not name.endswith("_pkg.sv")
            and not name.startswith(("rtl/macros/", "rtl/pkg/")) and unit_of(ROOT / name) not in OPTIONAL
            and PROCEDURAL.search((ROOT / name).read_text())]


def fold_lines(points):
    """{unit: {(file, line, owner): count}} with the line of the owning point kept for exclusions."""
    folded = defaultdict(dict)
    for unit, table in points.items():
        for (rel, number, owner), count in table.items():
            key = (rel, number)
            previous = folded[unit].get(key, (0, set()))
            folded[unit][key] = (max(previous[0], count), previous[1] | {owner})
    return folded


def apply_exclusions(lines, arms, exclusions):
    """Counted lines and arms after the exclusion list, and the listed ranges that matched nothing.

    A line is dropped when it or the line of a point that spans it is listed,
    and an arm when its own line is listed.
    """
    used = set()

    def listed(rel, number):
        for first, last, _ in exclusions.get(rel, ()):
            if first <= number <= last:
                used.add((rel, first, last))
                return True
        return False

    kept_lines = defaultdict(dict)
    kept_arms = defaultdict(dict)
    for unit, table in lines.items():
        for (rel, number), (count, owners) in table.items():
            if listed(rel, number) or all(listed(rel, owner) for owner in owners):
                continue
            kept_lines[unit][(rel, number)] = count
    for unit, table in arms.items():
        for key, count in table.items():
            if not listed(key[0], key[1]):
                kept_arms[unit][key] = count
    stale = [f"{rel}:{first}-{last}" for rel, ranges in exclusions.items()
             for first, last, _ in ranges if (rel, first, last) not in used]
    return kept_lines, kept_arms, stale


def percent(table):
    hit = sum(1 for c in table.values() if c)
    return hit, len(table), 100.0 * hit / len(table) if table else 0.0


def raw_counts(lines):
    return {unit: {key: count for key, (count, _) in table.items()} for unit, table in lines.items()}


def print_code(raw_lines, raw_arms, lines, arms, exclusions):
    missing = [u for u in UNITS if not raw_lines.get(u) or not raw_arms.get(u)]
    print("Code coverage (RTL only, every testbench of the folder merged)")
    print("Raw counts every point, net leaves out the listed exclusions")
    print(f"{'unit':8s} {'lines raw':>18s} {'lines net':>18s} {'branches raw':>18s} {'branches net':>18s}"
          f" {'excluded':>8s}")
    below = []
    for unit in UNITS + tuple(u for u in OPTIONAL if u in raw_lines):
        if unit in missing:
            print(f"{unit:8s} {'no coverage data':>18s}")
            continue
        cells = [percent(table.get(unit, {})) for table in (raw_lines, lines, raw_arms, arms)]
        text = " ".join(f"{hit:6d}/{total:<6d}{share:5.1f}%" for hit, total, share in cells)
        mark = ""
        short = [f"{name} {cell[2]:.1f} %" for name, cell in (("lines", cells[1]), ("branches", cells[3]))
                 if cell[2] < GOAL]
        if unit in UNITS and short:
            mark = f"  below {GOAL:.0f} %"
            below.append(f"{unit} ({', '.join(short)})")
        listed = sum(len(ranges) for rel, ranges in exclusions.items() if unit_of(ROOT / rel) == unit)
        print(f"{unit:8s} {text} {listed:8d}{mark}")

    with open(COVERAGE / "uncovered.txt", "w") as out:
        for unit in UNITS + OPTIONAL:
            for (rel, number), count in sorted(lines[unit].items()):
                if not count:
                    out.write(f"line   {rel}:{number}\n")
            for (rel, number, column, comment), count in sorted(arms[unit].items()):
                if not count:
                    out.write(f"branch {rel}:{number} {comment} (point {column})\n")
    print(f"uncovered lines and branches after exclusions: {COVERAGE / 'uncovered.txt'}")
    return missing, below


# =============================================================================
# Functional coverage
# =============================================================================
def functional_coverage(folder=COVERAGE / "fcov"):
    files = sorted(folder.glob("*.json"))
    if not files:
        raise ReportError(f"no functional coverage files in {folder}")
    hits = {name: 0 for name in fcov.BINS}
    tests = set()
    for path in files:
        data = json.loads(path.read_text())
        tests.add(data["test"])
        for name, count in data["bins"].items():
            if name not in hits:
                raise ReportError(f"{path.name}: undeclared bin {name!r}")
            hits[name] += count

    # every top-level run that built an environment must have left its file;
    # the runs sit beside the folder (build/dv/top/runs for build/fcov)
    runs = folder.parent / "dv" / "top" / "runs"
    silent = [d.name for d in sorted(runs.glob("*")) if d.is_dir() and d.name not in tests] if runs.exists() else []
    return hits, silent


def print_functional(hits, silent):
    print("Functional coverage (top-level tests)")
    width = max(len(name) for name in hits)
    for name, count in hits.items():
        print(f"  {name:{width}s} {count:9d}")
    empty = [name for name, count in hits.items() if not count]
    print(f"{len(hits) - len(empty)} of {len(hits)} bins hit")
    if empty:
        print("never hit:")
        for name in empty:
            print(f"  {name}")
    return empty


def main():
    if FUNCTIONAL_ONLY:
        try:
            hits, silent = functional_coverage(COVERAGE)
            empty = print_functional(hits, silent)
        except ReportError as error:
            print(f"coverage: {error}", file=sys.stderr)
            return 1
        if silent:
            print(f"coverage: top-level runs without a functional coverage file: {', '.join(silent)}",
                  file=sys.stderr)
        return 1 if empty or silent else 0

    try:
        raw_lines, raw_arms = code_coverage()
        exclusions = read_exclusions()
        lines, arms, stale = apply_exclusions(raw_lines, raw_arms, exclusions)
        missing, below = print_code(raw_counts(raw_lines), raw_arms, lines, arms, exclusions)
        silent = []
        if not CODE_ONLY:
            print()
            hits, silent = functional_coverage()
            print_functional(hits, silent)
    except ReportError as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    status = 0
    if missing:
        print(f"coverage: no data for units {', '.join(missing)}", file=sys.stderr)
        status = 1
    if stale:
        print(f"coverage: exclusions that match no coverage point: {', '.join(stale)}", file=sys.stderr)
        status = 1
    if silent:
        print(f"coverage: top-level runs without a functional coverage file: {', '.join(silent)}",
              file=sys.stderr)
        status = 1
    if below:
        print(f"coverage: units below {GOAL:.0f} % of lines or branches after exclusions: {', '.join(below)}",
              file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
