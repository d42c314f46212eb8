#!/usr/bin/env python3
# =============================================================================
# gls.py : unit test on a gate netlist against RTL
# =============================================================================
"""Run a unit's own cocotb test on its netlist in Icarus and on its RTL.

Usage: gls.py DESIGN NETLIST (GLS_TESTCASE=a,b for some cases only)
The gate run starts from X with the ASAP7 cell models and the project's
macro models. It fails unless every test case of the RTL run also ran on the
netlist and both passed.
"""

import os
import re
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
import zlib
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT))

from cocotb_tools.runner import get_runner  # noqa: E402

CELL_MODELS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
GLS_BUILD = ROOT / "build" / "gls"
JOBS = int(os.environ.get("GLS_JOBS", "2"))


@dataclass
class Bench:
    toplevel: str
    test_module: str
    sources: tuple
    seed: int
    rtl_test: str
    rtl_results: str


# =============================================================================
# Unit benches
# =============================================================================
def runner_seed(name):
    """Seed that dv.common.runner.run gives a build of this name."""
    return zlib.crc32(name.encode()) & 0x7FFFFFFF or 1


BENCHES = {
    "tdbs_ingest": Bench(toplevel="tb_ingest",
                         test_module="dv.units.ingest.test_ingest",
                         sources=("dv/units/ingest/tb_ingest.sv",),
                         seed=7411,
                         rtl_test="dv/units/ingest/test_ingest.py::test_ingest",
                         rtl_results="build/acq/ingest/results.xml"),
    "tdbs_cube":   Bench(toplevel="tb_cube",
                         test_module="dv.units.cube.test_cube",
                         sources=("dv/units/cube/tb_cube.sv",),
                         seed=20261,
                         rtl_test="dv/units/cube/test_cube.py::test_cube",
                         rtl_results="build/cube/results.xml"),
    "tdbs_grid":   Bench(toplevel="tb_grid",
                         test_module="dv.units.grid.test_grid",
                         sources=("dv/units/grid/tb_grid.sv",),
                         seed=runner_seed("grid_unit"),
                         rtl_test="dv/units/grid/test_grid.py::test_grid",
                         rtl_results="build/sim/grid_unit/results.xml"),
    "tdbs_cfar":   Bench(toplevel="tb_cfar",
                         test_module="dv.units.cfar.test_cfar",
                         sources=("dv/units/cfar/tb_cfar.sv",),
                         seed=7412,
                         rtl_test="dv/units/cfar/test_cfar.py::test_cfar",
                         rtl_results="build/cfar/sim/results.xml"),
    "tdbs_dma":    Bench(toplevel="tdbs_dma",
                         test_module="dv.units.dma.test_dma",
                         sources=(),
                         seed=runner_seed("tdbs_dma_unit"),
                         rtl_test="dv/units/dma/test_dma.py::test_dma",
                         rtl_results="build/sim/tdbs_dma_unit/results.xml"),
    "tdbs_ctl":    Bench(toplevel="tdbs_ctl",
                         test_module="dv.units.ctl.test_ctl",
                         sources=(),
                         seed=runner_seed("tdbs_ctl"),
                         rtl_test="dv/units/ctl/test_ctl.py::test_ctl",
                         rtl_results="build/sim/tdbs_ctl/results.xml"),
}


def fail(message):
    sys.exit(f"gls: {message}")


def read_results(path):
    """Outcome of every test case in a cocotb results file."""
    if not path.is_file():
        fail(f"missing results {path}")
    outcomes = {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcomes[case.get("name")] = "skip" if skipped else "fail" if failed else "pass"
    if not outcomes:
        fail(f"no test case in {path}")
    return outcomes


# =============================================================================
# Runs
# =============================================================================
def run_rtl(bench):
    results = ROOT / bench.rtl_results
    results.unlink(missing_ok=True)
    subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", bench.rtl_test],
                   cwd=ROOT, check=False)
    return read_results(results)


def run_gate(design, bench, netlist, cases):
    build_dir = GLS_BUILD / design / netlist.stem

    cells = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
    package = [line for line in (ROOT / "rtl" / "tdbs.f").read_text().split()
               if line.startswith(("rtl/pkg/", "rtl/macros/")) or line.endswith("_pkg.sv")]
    sources = [ROOT / f for f in package] + cells + [netlist] + [ROOT / f for f in bench.sources]
    for source in sources:
        if not Path(source).is_file():
            fail(f"missing source {source}")

    get_runner("icarus").build(sources=[str(s) for s in sources], hdl_toplevel=bench.toplevel,
                               build_dir=build_dir, timescale=("1ns", "1ps"), always=True)

    # A gate-level case takes many minutes in Icarus, so the cases run as
    # separate simulations of the one build
    def run_case(case):
        results = build_dir / case / "results.xml"
        results.unlink(missing_ok=True)
        get_runner("icarus").test(hdl_toplevel=bench.toplevel, hdl_toplevel_lang="verilog",
                                  test_module=bench.test_module,
                                  test_filter=rf"\.{re.escape(case)}$", build_dir=build_dir,
                                  test_dir=build_dir / case, seed=bench.seed,
                                  results_xml=str(results))
        return read_results(results)

    outcomes = {}
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        for found in pool.map(run_case, sorted(cases)):
            outcomes.update(found)
    return outcomes


# =============================================================================
# Comparison
# =============================================================================
def main():
    if len(sys.argv) != 3:
        fail("usage: gls.py DESIGN NETLIST")
    design, netlist = sys.argv[1], Path(sys.argv[2]).resolve()
    if design not in BENCHES:
        fail(f"no unit bench for {design}, known: {', '.join(sorted(BENCHES))}")
    if not netlist.is_file():
        fail(f"missing netlist {netlist}")
    bench = BENCHES[design]

    rtl = run_rtl(bench)
    selected = os.environ.get("GLS_TESTCASE")
    if selected:
        names = selected.split(",")
        missing = [name for name in names if name not in rtl]
        if missing:
            fail(f"no such test case: {', '.join(missing)}")
        rtl = {name: rtl[name] for name in names}
    gate = run_gate(design, bench, netlist, rtl)

    width = max(len(name) for name in rtl | gate)
    print(f"\n{design} on {netlist.name}")
    print(f"{'Test':<{width}}  {'RTL':<5} {'Gate':<5}")
    for name in sorted(rtl | gate):
        print(f"{name:<{width}}  {rtl.get(name, '-'):<5} {gate.get(name, '-'):<5}")

    cases = set(rtl) | set(gate)
    passed = [name for name in cases if rtl.get(name) == "pass" and gate.get(name) == "pass"]
    print(f"{len(passed)} of {len(cases)} test cases pass on both")
    if len(passed) != len(cases):
        sys.exit(1)


if __name__ == "__main__":
    main()
