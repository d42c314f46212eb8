# =============================================================================
# runner.py : build and run a cocotb testbench on Verilator
# =============================================================================

import fcntl
import hashlib
import inspect
import itertools
import json
import os
import shutil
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
# Shared builds
# =============================================================================
# Some testbenches build one model under several names (the dbsm benches, the
# dma benches, dbf and p1 beside their flush benches). A build is recorded
# under its Verilator and make commands with the contents of every file
# Verilator read, and a later build that matches the record copies the binary
# instead of compiling again. A lock per command makes a second worker wait
# for a build in progress rather than start the same one.
SHARED_DIR = ROOT / "build" / "shared"
BUILD_ENV = ("MAKEFLAGS", "CXX", "CXXFLAGS", "CPPFLAGS", "LDFLAGS", "LDLIBS", "VERILATOR_ROOT")
_plain_execute = cocotb_runner.Verilator._execute


def _digest(parts):
    digest = hashlib.sha256()
    for part in parts:
        digest.update(part if isinstance(part, bytes) else str(part).encode())
        digest.update(b"\0")
    return digest.hexdigest()


def _inputs(build_dir, command):
    """Hash of every file Verilator read for a build, and of the files on its command."""
    text = (Path(build_dir) / "Vtop__ver.d").read_text().replace("\\\n", " ")
    names = set(text.partition(":")[2].split())
    names |= {arg for arg in command if os.path.isabs(arg) and os.path.isfile(arg)}
    return {name: _digest([Path(name).read_bytes()]) for name in sorted(names)}


def _still_valid(record):
    binary = Path(record["binary"])
    try:
        stat = binary.stat()
        if (stat.st_size, stat.st_mtime_ns) != (record["size"], record["mtime"]):
            return False
        inputs = record["inputs"].items()
        return all(_digest([Path(name).read_bytes()]) == value for name, value in inputs)
    except OSError:
        return False


def _execute_shared(self, cmds, cwd):
    command = [str(arg) for arg in cmds[0]] if cmds else []
    if "-Mdir" not in command:
        return _plain_execute(self, cmds, cwd)
    build_dir = Path(self.build_dir)
    binary = build_dir / self.hdl_toplevel
    generic = [[str(arg).replace(str(build_dir), "<build>") for arg in cmd] for cmd in cmds]
    tools = [shutil.which(name) or name for name in ("g++", "make")]
    env = [f"{name}={self.env.get(name, '')}" for name in BUILD_ENV]
    key = _digest([json.dumps(generic)] + env + tools)
    SHARED_DIR.mkdir(parents=True, exist_ok=True)
    record_path = SHARED_DIR / f"{key}.json"

    with open(SHARED_DIR / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        record = json.loads(record_path.read_text()) if record_path.exists() else None
        if record and record["build_dir"] != str(build_dir) and _still_valid(record):
            temporary = binary.with_name(f".{binary.name}.copy")
            shutil.copy2(record["binary"], temporary)
            os.replace(temporary, binary)
            self.log.info("Copied %s, built from the same command and files", record["binary"])
            return None

        _plain_execute(self, cmds, cwd)
        try:
            stat = binary.stat()
            inputs = _inputs(build_dir, command)
        except OSError:
            return None
        record = {"build_dir": str(build_dir), "binary": str(binary), "size": stat.st_size,
                  "mtime": stat.st_mtime_ns, "inputs": inputs}
        temporary = record_path.with_suffix(".tmp")
        temporary.write_text(json.dumps(record, indent=1))
        os.replace(temporary, record_path)
    return None


cocotb_runner.Verilator._execute = _execute_shared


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
