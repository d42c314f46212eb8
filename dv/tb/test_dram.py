# =============================================================================
# test_dram.py : the DRAM model's latency, reordering and data
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge
from cocotb_tools.runner import get_results, get_runner
from cocotbext.axi import AxiBus, AxiMaster

from dv.common.runner import BUILD_ARGS, ROOT
from dv.common.tb import start_clock
from dv.tb.dram import Dram


@cocotb.test()
async def dram_model(dut):
    start_clock(dut, 3.0, "clk")
    dut.rst_n.value = 0
    dram = Dram(dut, dut.clk, dut.rst_n, latency=200, stall=0.3, seed=3, prefix="m_axi", limit=64)
    master = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    rng = random.Random(4)

    # interleaved beats of different IDs on R
    interleaved = []

    async def watch():
        last = None
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                rid = int(dut.m_axi_rid.value)
                if last is not None and rid != last[0] and not last[1]:
                    interleaved.append(rid)
                last = (rid, int(dut.m_axi_rlast.value))
    cocotb.start_soon(watch())

    blocks = {}
    for i in range(32):
        addr = 0x1000 + 256 * i
        data = bytes(rng.getrandbits(8) for _ in range(256))
        blocks[addr] = data
    start = int(dut.cycle.value)
    await Combine(*[cocotb.start_soon(master.write(a, d, awid=i % 8)) for i, (a, d) in enumerate(blocks.items())])
    assert dram.stats.max_writes > 1
    assert int(dut.cycle.value) - start > 200

    reads = [cocotb.start_soon(master.read(a, 256, arid=i % 16)) for i, a in enumerate(blocks)]
    await Combine(*reads)
    for task, (addr, data) in zip(reads, blocks.items()):
        assert task.result().data == data, f"read-back differs at {addr:#x}"
    assert min(b.ready - b.ar_cycle for b in dram.read_log) == 200
    assert interleaved, "read data never interleaved across IDs"
    assert not dram.stats.errors, dram.stats.errors


def test_dram_model():
    build_dir = ROOT / "build" / "dv" / "dram"
    runner = get_runner("verilator")
    runner.build(sources=[str(ROOT / "dv" / "tb" / "tb_axi_loop.sv")], hdl_toplevel="tb_axi_loop",
                 build_args=BUILD_ARGS + ["-Wno-fatal"], build_dir=build_dir, timescale=("1ns", "1ps"))
    results = runner.test(hdl_toplevel="tb_axi_loop", test_module="dv.tb.test_dram", build_dir=build_dir,
                          test_dir=build_dir, seed=3, extra_env={"PYTHONPATH": str(ROOT)},
                          results_xml=str(build_dir / "results.xml"))
    tests, failed = get_results(results)
    assert tests == 1 and failed == 0
