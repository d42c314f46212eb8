# =============================================================================
# harness.py : build the top-level wrapper once and run cocotb tests
# =============================================================================

import fcntl
import hashlib
import os
import zlib
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

from dv.common.runner import BUILD_ARGS, COVERAGE, COVERAGE_DIR, ROOT, read_filelist


def _path(name, default):
    """A directory from the environment, relative to the repository root."""
    value = os.environ.get(name)
    return (ROOT / value).resolve() if value else default


# TDBS_RTL_DIR points at a copy of rtl/ to simulate a fixed snapshot of the design.
RTL_DIR = _path("TDBS_RTL_DIR", ROOT / "rtl")
# TDBS_NETLIST names a synthesized netlist of tdbs_top, simulated in place of
# the RTL with the ASAP7 cell models.
NETLIST = _path("TDBS_NETLIST", None)
CELL_MODELS = (Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
               / "verilog" / "stdcell")
# TDBS_BUILD_DIR keeps a second build apart from the default one.
BUILD_DIR = _path("TDBS_BUILD_DIR", (COVERAGE_DIR if COVERAGE else ROOT / "build") / "dv"
                  / ("top_netlist" if NETLIST else
                     "top" if RTL_DIR == ROOT / "rtl" else "top_snapshot"))
WRAPPER = ROOT / "dv" / "tb" / "tdbs_tb_top.sv"
PUBLIC = ROOT / "dv" / "tb" / "tdbs_tb_top.vlt"
TOPLEVEL = "tdbs_tb_top"

# Simulation speed, without touching random initial state or assertions
SPEED_ARGS = os.environ.get("TDBS_SPEED_ARGS", "").split()

_built = {}


def sources():
    """The simulation list, plus unit files not yet listed in it (packages first)."""
    listed = [RTL_DIR / Path(s).relative_to(ROOT / "rtl") for s in read_filelist(RTL_DIR / "tdbs.f")]
    names = {p.resolve() for p in listed}
    extra = [p for p in sorted(RTL_DIR.glob("tdbs_*.sv")) if p.resolve() not in names]
    packages = [p for p in extra if p.name.endswith("_pkg.sv")]
    others = [p for p in extra if not p.name.endswith("_pkg.sv")]
    head = [p for p in listed if "/pkg/" in str(p) or "/common/" in str(p) or "/macros/" in str(p)]
    tail = [p for p in listed if p not in head]
    if NETLIST:
        head = [p for p in head if "/common/" not in str(p)]
        packages += [p for p in tail if p.name.endswith("_pkg.sv")]
        cells = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
        return [str(p) for p in head + packages + cells + [NETLIST]] + [str(WRAPPER)]
    return [str(p) for p in head + packages + tail + others] + [str(WRAPPER)]


def build(build_dir=BUILD_DIR):
    """Verilate the wrapper and the whole design (once a session)."""
    key = str(build_dir)
    if key in _built:
        return _built[key]
    files = sources()
    # The runner makes every signal public, which stops most of Verilator's
    # optimisation, so only the signals in the control file are kept visible.
    args = BUILD_ARGS + ["-j", "2", "-Wno-fatal", "--no-public-flat-rw", str(PUBLIC)] + SPEED_ARGS
    if NETLIST:
        args += ["-Wno-SPECIFYIGN", "-Wno-lint", "-Wno-style"]
    digest = hashlib.sha256(" ".join(args).encode())
    for name in files + [str(PUBLIC)]:
        digest.update(name.encode())
        digest.update(Path(name).read_bytes())
    stamp = Path(build_dir) / "sources.sha256"
    binary = Path(build_dir) / TOPLEVEL
    runner = get_runner("verilator")
    Path(build_dir).mkdir(parents=True, exist_ok=True)
    # Parallel pytest workers share this build, so one builds while the others wait
    with open(Path(build_dir) / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # Verilator rewrites its output on every call, which makes the C++ build
        # start over, so an unchanged design is not handed to the runner at all.
        if not (binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest()):
            if stamp.exists():
                stamp.unlink()
            runner.build(
                sources=files,
                hdl_toplevel=TOPLEVEL,
                build_args=args,
                build_dir=build_dir,
                timescale=("1ns", "1ps"),
                always=True,
            )
            stamp.write_text(digest.hexdigest())
    _built[key] = runner
    return runner


def run(test_module, testcase, seed=None, extra_env=None, name=None):
    """Run one cocotb test of `test_module` on the top-level wrapper."""
    runner = build()
    name = name or testcase
    if seed is None:
        seed = zlib.crc32(name.encode()) & 0x7FFFFFFF or 1
    test_dir = BUILD_DIR / "runs" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    env = {"PYTHONPATH": str(ROOT) + os.pathsep + os.environ.get("PYTHONPATH", ""), "TDBS_SEED": str(seed)}
    env.update(extra_env or {})
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module=test_module,
        testcase=testcase,
        build_dir=BUILD_DIR,
        test_dir=test_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=env,
        results_xml=str(test_dir / "results.xml"),
    )
    tests, failed = get_results(results)
    assert tests > 0, f"{name}: no cocotb test ran"
    assert failed == 0, f"{name}: {failed} of {tests} cocotb tests failed (log in {test_dir})"
    return results


def seed():
    return int(os.environ.get("TDBS_SEED", "1"))
