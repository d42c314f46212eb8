# =============================================================================
# runner.py : build and run a cocotb testbench on Verilator
# =============================================================================

import inspect
import itertools
import os
import sys
import zlib
from pathlib import Path

from cocotb_tools import runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
SIM_FILELIST = ROOT / "rtl" / "tdbs.f"
SIM_BUILD = ROOT / "build" / "sim"

# Machine budget: two compile jobs per build
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

# Verilator's runtime sources are the same in every model, so their objects
# are compiled once and copied into later builds (OBJCACHE is read by its make
# rules). A build folder's own files are always compiled.
os.environ.setdefault("OBJCACHE", f"{sys.executable} {ROOT / 'dv' / 'common' / 'objcache.py'}")

# Random initial state: X assignments and uninitialised flops get random
# values, so nothing can rely on a power-up value.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]

# =============================================================================
# Coverage builds
# =============================================================================
# TDBS_COVERAGE=1 builds every testbench with line and branch coverage and
# the assertions' cover points, and every simulation writes its own counts
# file under build/coverage/data. Toggle coverage is left out, because it has
# no goal and makes the builds and runs slower.
# The Verilator class itself is wrapped, so that testbenches which call the
# cocotb runner directly get their own file too.
COVERAGE = bool(os.environ.get("TDBS_COVERAGE"))
COVERAGE_DIR = ROOT / "build" / "coverage"
COVERAGE_CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"
_coverage_runs = itertools.count()


def _coverage_file(kwargs):
    where = Path(kwargs.get("test_dir") or kwargs.get("build_dir") or ".")
    name = "-".join(where.resolve().parts[-2:])
    data = COVERAGE_DIR / "data"
    data.mkdir(parents=True, exist_ok=True)
    return data / f"{name}-{os.getpid()}-{next(_coverage_runs)}.dat"


if COVERAGE:
    BUILD_ARGS += ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG)]

    # gcc at Verilator's default -Os spent over 30 minutes on the 15,000-line
    # input function of the pass-1 coverage model, which -O1 compiles in
    # seconds. Only the fast files change, because the slow ones stay at -O0.
    os.environ["MAKEFLAGS"] = f"{os.environ.get('MAKEFLAGS', '')} OPT_FAST=-O1".strip()
    SIM_BUILD = COVERAGE_DIR / "sim"
    _plain_test = cocotb_runner.Verilator.test

    def _test_with_coverage(self, *args, plusargs=(), **kwargs):
        path = _coverage_file(kwargs)
        # listed first, so that a simulation that leaves no file is reported
        with open(COVERAGE_DIR / "runs.txt", "a") as runs:
            runs.write(f"{path}\n")
        plusargs = list(plusargs) + [f"+verilator+coverage+file+{path}"]
        return _plain_test(self, *args, plusargs=plusargs, **kwargs)

    cocotb_runner.Verilator.test = _test_with_coverage


# =============================================================================
# File lists
# =============================================================================
def read_filelist(path=SIM_FILELIST):
    """Return the absolute paths listed in a .f file (one path a line)."""
    files = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            files.append(ROOT / line)
    return files


def common_files():
    """Package, common primitives and macro models from the simulation list."""
    keep = ("rtl/pkg/", "rtl/common/", "rtl/macros/")
    return [f for f in read_filelist() if str(f.relative_to(ROOT)).startswith(keep)]


# =============================================================================
# Build and run
# =============================================================================
def _caller_module():
    frame = inspect.stack()[2]
    path = Path(frame.filename).resolve().relative_to(ROOT)
    return ".".join(path.with_suffix("").parts)


def run(
    toplevel,
    name=None,
    sources=None,
    parameters=None,
    defines=None,
    seed=None,
    test_module=None,
    testcase=None,
    build_args=(),
    plusargs=(),
    extra_env=None,
    waves=False,
):
    """Build `toplevel` under build/sim/<name> and run the cocotb tests.

    sources     list of HDL files; the whole simulation file list by default
    parameters  top-level parameter overrides
    defines     preprocessor defines
    seed        fixed seed for cocotb and Verilator; derived from name if None
    test_module dotted module with the cocotb tests; the caller's by default
    Raises AssertionError unless at least one test ran and none failed.
    """
    parameters = dict(parameters or {})
    if name is None:
        name = "_".join([toplevel] + [f"{k}{v}" for k, v in sorted(parameters.items())])
    if seed is None:
        seed = zlib.crc32(name.encode()) & 0x7FFFFFFF or 1
    if test_module is None:
        test_module = _caller_module()
    if sources is None:
        sources = read_filelist()

    build_dir = SIM_BUILD / name
    sim = get_runner("verilator")
    sim.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=parameters,
        defines=dict(defines or {}),
        build_args=BUILD_ARGS + list(build_args),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=waves,
        always=True,
    )
    results = sim.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs),
        extra_env=dict(extra_env or {}),
        waves=waves,
        results_xml=str(build_dir / "results.xml"),
    )
    tests, failed = get_results(results)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed"
    return results
