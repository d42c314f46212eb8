#!/usr/bin/env python3
# =============================================================================
# run.py : run the mutants of the campaign table
# =============================================================================
"""Apply each mutant of dv/mutants/mutants.csv to a copy and run its test.

Every row gets its own copy of rtl/, dv/, sw/ and pytest.ini under
build/mutants/<id>/, so the test's own ROOT, file lists and build folders
point into the copy and the product tree is never changed. The unchanged
copy of each test is run first (baseline), and a test that fails there
leaves its mutants unclassified. A mutant's simulation ends at its first
failing cocotb test.

Results:
  killed       the test failed in simulation (check, assertion or watchdog)
  survived     the test passed
  build error  the mutant did not build (not a kill, the row must leave)
  line gone    the old text is neither on its line nor on exactly one
               other line of the file (the row must leave)
  time-out     the wall-clock limit ran out (not a kill)
  error        the test did not start for another reason (not a kill)
  no baseline  the unchanged copy failed its test

The exit status is zero only when every selected row is killed or has an
accepted disposition in dv/mutants/dispositions.csv (equivalent, or one of
at most two waivers, each with a reason).
"""

import argparse
import concurrent.futures
import csv
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
DISPOSITIONS = HERE / "dispositions.csv"
MAX_WAIVED = 2
MAX_JOBS = 3
COPY = ("rtl", "dv", "sw", "pytest.ini")

REPORT_FIELDS = ["id", "unit", "class", "operator", "file", "line", "test", "result", "seconds",
                 "detail"]
BUILD_ERROR_RE = re.compile(r"%Error(?!.*Assertion failed)|Exiting due to|make(\[\d+\])?: \*\*\*|"
                            r"error: |CalledProcessError")

# cocotb's message for the tests left after COCOTB_MAX_FAILURES is reached
STOPPED = "Regression stopped after"

print_lock = threading.Lock()


def log(message):
    with print_lock:
        print(message, flush=True)


# =============================================================================
# Table
# =============================================================================
def read_csv(path):
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(lines) + "\n")))


def read_dispositions():
    if not DISPOSITIONS.exists():
        return {}
    rows = {r["id"]: r for r in read_csv(DISPOSITIONS)}
    waived = [i for i, r in rows.items() if r["disposition"] == "waived"]
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{len(waived)} waivers, at most {MAX_WAIVED} allowed")
    for i, r in rows.items():
        if r["disposition"] not in ("equivalent", "waived") or not r["reason"].strip():
            raise SystemExit(f"{i}: a disposition is 'equivalent' or 'waived' and has a reason")
    return rows


# =============================================================================
# Copies
# =============================================================================
def make_copy(dest, rev):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    if rev:
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", rev] + list(COPY),
                                 check=True, capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(dest)], input=archive, check=True)
        return
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", ".pytest_cache")
    for name in COPY:
        src = ROOT / name
        if src.is_dir():
            shutil.copytree(src, dest / name, ignore=ignore)
        else:
            shutil.copy2(src, dest / name)


def apply_mutant(dest, row, strict):
    """Change the one line and return its number, or None when the line is gone.

    A line that only moved (its old text is on exactly one other line of the
    same file) is followed unless strict is set.
    """
    path = dest / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        hits = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if strict or len(hits) != 1:
            return None
        index = hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return index + 1


# =============================================================================
# Test runs
# =============================================================================
def run_test(dest, test, limit, python, first_failure=False):
    """Run one pytest node in a copy; return (status, seconds, detail)."""
    env = dict(os.environ)
    env["PYTHONDONTWRITEBYTECODE"] = "1"
    # every copy takes its Verilator runtime objects from the product's cache
    env.setdefault("TDBS_OBJCACHE_DIR", str(ROOT / "build" / "objcache"))
    # A mutant is killed by its first failing cocotb test, so the rest are
    # skipped. Baselines run every test to show that each one passes.
    if first_failure:
        env["COCOTB_MAX_FAILURES"] = "1"
    env.pop("PYTHONPATH", None)
    if test.startswith("dv/tb/"):
        env["TDBS_LANDED"] = "all"
    junit = dest / "pytest.xml"
    cmd = [python, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-x", test,
           f"--junitxml={junit}"]
    start = time.monotonic()
    with open(dest / "test.log", "w") as out:
        proc = subprocess.Popen(cmd, cwd=dest, env=env, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "time-out", time.monotonic() - start, f"over {limit:.0f} s"
    seconds = time.monotonic() - start
    text = (dest / "test.log").read_text(errors="replace")

    tests = failures = skipped = 0
    if junit.exists():
        for suite in ET.parse(junit).getroot().iter("testsuite"):
            tests += int(suite.get("tests", 0))
            failures += int(suite.get("failures", 0)) + int(suite.get("errors", 0))
            skipped += int(suite.get("skipped", 0))
    if proc.returncode == 0 and tests > 0 and failures == 0 and skipped == 0:
        return "passed", seconds, f"{tests} passed"

    # The simulation ran when a cocotb results file exists in the copy
    sim_results = [p for p in (dest / "build").rglob("results.xml")] if (dest / "build").exists() else []
    sim_failures = []
    for path in sim_results:
        try:
            for case in ET.parse(path).getroot().iter("testcase"):
                fail = case.find("failure")
                if fail is None:
                    fail = case.find("error")
                if fail is not None and STOPPED not in (fail.get("message") or ""):
                    message = (fail.get("message") or fail.text or "").strip().splitlines()
                    sim_failures.append(f"{case.get('name')}: {message[0] if message else 'failed'}")
        except ET.ParseError:
            sim_failures.append(f"{path.name}: unreadable")
    if sim_failures:
        return "failed", seconds, "; ".join(sim_failures)[:300]
    if sim_results and proc.returncode != 0:
        return "failed", seconds, "simulation ran, pytest failed"
    if skipped and not failures:
        return "error", seconds, "test skipped"
    match = BUILD_ERROR_RE.search(text)
    if match:
        line = next((l for l in text.splitlines() if BUILD_ERROR_RE.search(l)), match.group())
        return "build error", seconds, line.strip()[:300]
    tail = [l for l in text.splitlines() if l.strip()][-1:] or ["no output"]
    return "error", seconds, tail[0][:300]


def clean(dest, keep):
    if not keep and (dest / "build").exists():
        shutil.rmtree(dest / "build", ignore_errors=True)


def baseline(test, args, base):
    name = "baseline_" + re.sub(r"\W+", "_", test).strip("_")
    dest = base / name
    make_copy(dest, args.rev)
    status, seconds, detail = run_test(dest, test, args.timeout, args.python)
    clean(dest, args.keep)
    log(f"baseline {test}: {status} in {seconds:.0f} s")
    return status, seconds, detail


def run_mutant(row, args, base, base_future):
    dest = base / row["id"]
    result = dict(row, result="", seconds="", detail="")
    status, base_seconds, base_detail = base_future.result() if base_future else ("passed", None, "")
    if status != "passed":
        result.update(result="no baseline", detail=f"unchanged test {status}: {base_detail}"[:300])
        log(f"{row['id']} {row['unit']:6s} no baseline")
        return result
    make_copy(dest, args.rev)
    number = apply_mutant(dest, row, args.strict)
    if number is None:
        result.update(result="line gone", detail="old text not on its line nor on one other line")
        log(f"{row['id']} {row['unit']:6s} line gone")
        return result
    moved = "" if number == int(row["line"]) else f"line moved to {number}; "
    limit = args.timeout if base_seconds is None else max(300.0, args.factor * base_seconds)
    status, seconds, detail = run_test(dest, row["test"], limit, args.python, first_failure=True)
    clean(dest, args.keep)
    result.update(result={"failed": "killed", "passed": "survived"}.get(status, status),
                  seconds=f"{seconds:.0f}", detail=moved + detail)
    log(f"{row['id']} {row['unit']:6s} {result['result']:11s} {seconds:5.0f} s  {detail[:90]}")
    return result


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--unit", nargs="*", default=[], help="units whose rows run")
    parser.add_argument("--id", nargs="*", default=[], help="row ids to run")
    parser.add_argument("--jobs", type=int, default=2, help=f"parallel runs (at most {MAX_JOBS})")
    parser.add_argument("--timeout", type=float, default=1800.0, help="wall-clock limit of a run, s")
    parser.add_argument("--factor", type=float, default=4.0,
                        help="a mutant's limit is this many baseline durations (at least 300 s)")
    parser.add_argument("--rev", help="copy this git revision instead of the working tree")
    parser.add_argument("--no-baseline", action="store_true", help="skip the unchanged runs")
    parser.add_argument("--strict", action="store_true",
                        help="a line that moved counts as gone")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"), help="build folder")
    parser.add_argument("--keep", action="store_true", help="keep the simulator builds")
    parser.add_argument("--python", default=sys.executable, help="Python with cocotb and pytest")
    parser.add_argument("--table", default=str(TABLE), help="mutant table")
    args = parser.parse_args()
    if not 1 <= args.jobs <= MAX_JOBS:
        raise SystemExit(f"--jobs is 1 to {MAX_JOBS}")

    rows = read_csv(Path(args.table))
    dispositions = read_dispositions()
    if args.unit:
        rows = [r for r in rows if r["unit"] in args.unit]
    if args.id:
        rows = [r for r in rows if r["id"] in args.id]
    if not rows:
        raise SystemExit("no mutant selected")
    base = Path(args.build).resolve()
    base.mkdir(parents=True, exist_ok=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {}
        if not args.no_baseline:
            for test in dict.fromkeys(r["test"] for r in rows):
                baselines[test] = pool.submit(baseline, test, args, base)
        futures = [pool.submit(run_mutant, r, args, base, baselines.get(r["test"])) for r in rows]
        for future in futures:
            results.append(future.result())

    # Dispositions of survivors
    for r in results:
        d = dispositions.get(r["id"])
        if r["result"] == "survived" and d:
            r["detail"] = f"{d['disposition']}: {d['reason']}"[:300]

    report = base / "report.csv"
    with open(report, "w", newline="") as out:
        writer = csv.DictWriter(out, REPORT_FIELDS, lineterminator="\n")
        writer.writeheader()
        for r in results:
            writer.writerow({k: r.get(k, "") for k in REPORT_FIELDS})

    counts = {}
    for r in results:
        counts[r["result"]] = counts.get(r["result"], 0) + 1
    accepted = [r for r in results if r["result"] == "killed" or
                (r["result"] == "survived" and r["id"] in dispositions)]
    open_rows = [r for r in results if r not in accepted]
    units = sorted({r["unit"] for r in results})
    for unit in units:
        mine = [r for r in results if r["unit"] == unit]
        parts = ", ".join(f"{n} {k}" for k, n in sorted(
            {k: sum(r["result"] == k for r in mine) for k in {r["result"] for r in mine}}.items()))
        print(f"  {unit:7s} {parts}")
    killed = counts.get("killed", 0)
    survived = counts.get("survived", 0)
    summary = ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
    score = f"{killed}/{killed + survived}" if killed + survived else "n/a"
    print(f"mutants: {len(results)} run ({summary}), kill score {score}, "
          f"{len(accepted) - killed} survivors accepted, {len(open_rows)} open; report {report}")
    for r in open_rows:
        print(f"  open {r['id']} {r['unit']} {r['result']}: {r['detail']}")
    return 0 if not open_rows else 1


if __name__ == "__main__":
    sys.exit(main())
