# =============================================================================
# harness.py : build the top-level wrapper once and run cocotb tests
# =============================================================================

import os
import zlib
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

from dv.common.runner import BUILD_ARGS, ROOT, read_filelist

BUILD_DIR = ROOT / "build" / "dv" / "top"
WRAPPER = ROOT / "dv" / "tb" / "tdbs_tb_top.sv"
TOPLEVEL = "tdbs_tb_top"

_built = {}


def build(build_dir=BUILD_DIR):
    """Verilate the wrapper and the whole design (once a session)."""
    key = str(build_dir)
    if key in _built:
        return _built[key]
    sources = [str(s) for s in read_filelist()] + [str(WRAPPER)]
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=TOPLEVEL,
        build_args=BUILD_ARGS + ["-j", "2", "-Wno-fatal"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=False,
    )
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
