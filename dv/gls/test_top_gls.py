# =============================================================================
# test_top_gls.py : whole-block synthesized netlist from X
# =============================================================================

import os
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

from dv.common.tb import start_clock

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "gls" / "tdbs_top"
CELL_MODELS = (Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7"
               / "verilog" / "stdcell")
DEFAULT_NETLIST = ROOT / "build" / "syn" / "results" / "asap7" / "tdbs_top" / "base" / "1_2_yosys.v"

# The specification's shortest hardware reset
RESET_CYCLES = 2
CHECK_CYCLES = 100

INPUTS = ("i_rst_n", "i_time_ns",
          "i_s_axis_tvalid", "i_s_axis_tdata", "i_s_axis_tuser",
          "i_s_axil_awvalid", "i_s_axil_awaddr", "i_s_axil_awprot", "i_s_axil_wvalid",
          "i_s_axil_wdata", "i_s_axil_wstrb", "i_s_axil_bready", "i_s_axil_arvalid",
          "i_s_axil_araddr", "i_s_axil_arprot", "i_s_axil_rready",
          "i_m_axi_awready", "i_m_axi_wready", "i_m_axi_bvalid", "i_m_axi_bid", "i_m_axi_bresp",
          "i_m_axi_arready", "i_m_axi_rvalid", "i_m_axi_rid", "i_m_axi_rdata", "i_m_axi_rresp",
          "i_m_axi_rlast")
READY_VALID_IN_RESET = ("o_s_axis_tready", "o_s_axil_awready", "o_s_axil_wready",
                        "o_s_axil_arready", "o_m_axi_bready", "o_m_axi_rready",
                        "o_s_axil_bvalid", "o_s_axil_rvalid", "o_m_axi_awvalid",
                        "o_m_axi_wvalid", "o_m_axi_arvalid")
CONTROL = READY_VALID_IN_RESET + ("o_irq",)
# Idle after reset: no ring, so no frame and no memory traffic
LOW_AFTER_RESET = ("o_s_axil_bvalid", "o_s_axil_rvalid", "o_m_axi_awvalid", "o_m_axi_wvalid",
                   "o_m_axi_arvalid", "o_irq")
HIGH_AFTER_RESET = ("o_m_axi_bready", "o_m_axi_rready")


def level(dut, name):
    """'0', '1' or the unresolved value of a one-bit output."""
    return str(getattr(dut, name).value)


def unknown(dut, names):
    return [f"{name}={level(dut, name)}" for name in names if level(dut, name) not in ("0", "1")]


# =============================================================================
# Reset from X
# =============================================================================
@cocotb.test()
async def reset_from_x(dut):
    """Every control output is known and at its reset value from reset on."""
    start_clock(dut)
    for name in INPUTS:
        getattr(dut, name).value = 0

    for edge in range(RESET_CYCLES):
        await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        # values seen before the first edge predate the reset
        if edge:
            bad = unknown(dut, READY_VALID_IN_RESET)
            assert not bad, f"in reset, edge {edge}: {', '.join(bad)}"
            high = [name for name in READY_VALID_IN_RESET if level(dut, name) == "1"]
            assert not high, f"in reset, edge {edge}: {', '.join(high)} high"
    dut.i_rst_n.value = 1

    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.i_clk)
        bad = unknown(dut, CONTROL)
        assert not bad, f"cycle {cycle} after reset: {', '.join(bad)}"
        wrong = [name for name in LOW_AFTER_RESET if level(dut, name) != "0"]
        wrong += [name for name in HIGH_AFTER_RESET if level(dut, name) != "1"]
        assert not wrong, f"cycle {cycle} after reset: {', '.join(wrong)} not at reset value"
    dut._log.info(f"{len(CONTROL)} control outputs known for {CHECK_CYCLES} cycles after reset")


# =============================================================================
# pytest entry
# =============================================================================
def netlist():
    """The joined netlist, or a skip (a failure under make gls-top) when it is absent."""
    path = Path(os.environ.get("TDBS_TOP_NETLIST", DEFAULT_NETLIST))
    if not path.is_file():
        message = f"no synthesized netlist {path} (make synth first)"
        if os.environ.get("TDBS_GLS_REQUIRED"):
            pytest.fail(message)
        pytest.skip(message)
    return path.resolve()


def package_and_macros():
    files = []
    for line in (ROOT / "rtl" / "tdbs.f").read_text().split():
        if line.startswith(("rtl/pkg/", "rtl/macros/")) or line.endswith("_pkg.sv"):
            files.append(ROOT / line)
    return files


def test_top_reset_from_x():
    from cocotb_tools.runner import get_results, get_runner

    design = netlist()
    cells = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
    sources = package_and_macros() + cells + [design]
    missing = [str(s) for s in sources if not s.is_file()]
    assert not missing, f"missing sources: {', '.join(missing)}"

    build_dir = BUILD / "icarus"
    sim = get_runner("icarus")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tdbs_top", build_dir=build_dir,
              timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tdbs_top", hdl_toplevel_lang="verilog",
                       test_module="dv.gls.test_top_gls", testcase="reset_from_x",
                       build_dir=build_dir, test_dir=build_dir, seed=1,
                       results_xml=str(build_dir / "results.xml"))
    tests, failed = get_results(results)
    assert tests == 1, f"{tests} cocotb tests ran, expected 1"
    assert failed == 0, f"reset from X failed (log in {build_dir})"


# =============================================================================
# One top-level case on the netlist
# =============================================================================
# The smallest acquisition case by default, on the top-level testbench in
# Verilator, which reads the cell models' primitive tables
TOP_CASE = os.environ.get("TDBS_GLS_TOP_CASE",
                          "dv/tb/test_top_acq.py::test_acquisition[point_128x32x1]")


def test_top_case_on_netlist():
    import subprocess
    import sys

    design = netlist()
    env = dict(os.environ, TDBS_NETLIST=str(design))
    result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", TOP_CASE],
                            cwd=ROOT, env=env, check=False, capture_output=True, text=True)
    print(result.stdout[-4000:])
    assert result.returncode == 0, f"{TOP_CASE} failed on {design.name}"
    # a skip or expected failure is no pass
    assert "1 passed" in result.stdout, f"{TOP_CASE} did not pass on {design.name}"
