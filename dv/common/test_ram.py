# =============================================================================
# test_ram.py : RAM wrapper random write and read tests
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

from dv.common.runner import common_files, run
from dv.common.tb import start_clock

CYCLES = 6000


def macro_scope(dut):
    """True when the wrapper elaborated its macro tiles."""
    try:
        dut.g_macros._discover_all()
        return True
    except AttributeError:
        return False


def tile_macro(dut, name):
    """True when the first tile holds the named macro."""
    tile = dut.g_macros.g_bank[0].g_slice[0].u_tile
    try:
        getattr(tile, f"g_{name}")._discover_all()
        return True
    except AttributeError:
        return False


@cocotb.test()
async def random_access(dut):
    """Random reads and writes checked against a dictionary model."""
    depth = int(os.environ["TB_DEPTH"])
    tiled = os.environ["TB_TILED"] == "1"
    one_port = os.environ["TB_KIND"] == "tdbs_ram_sp"
    width = len(dut.i_wdata)
    start_clock(dut)

    # hot region so that reads hit written words often
    hot = random.sample(range(depth), min(depth, 64))
    model = {}
    expect = None
    checked = 0

    def pick():
        return random.choice(hot) if random.random() < 0.8 else random.randrange(depth)

    if one_port:
        dut.i_en.value = 0
    else:
        dut.i_wen.value = 0
        dut.i_ren.value = 0
    await FallingEdge(dut.i_clk)
    assert macro_scope(dut) == tiled, "wrapper did not pick the expected implementation"
    if tiled:
        macro = os.environ["TB_MACRO"]
        assert tile_macro(dut, macro), f"wrapper did not tile from the {macro} macro"

    for _ in range(CYCLES):
        if expect is not None:
            got = int(dut.o_rdata.value)
            assert got == expect, f"read {got:#x} expected {expect:#x}"
            checked += 1
            expect = None

        data = random.getrandbits(width)
        if one_port:
            op = random.choice(("read", "write", "idle"))
            addr = pick()
            dut.i_en.value = int(op != "idle")
            dut.i_we.value = int(op == "write")
            dut.i_addr.value = addr
            dut.i_wdata.value = data
            if op == "write":
                model[addr] = data
            elif op == "read" and addr in model:
                expect = model[addr]
        else:
            write = random.random() < 0.6
            read = random.random() < 0.6
            waddr = pick()
            raddr = pick()
            if write and read and waddr == raddr:
                read = False
            dut.i_wen.value = int(write)
            dut.i_waddr.value = waddr
            dut.i_wdata.value = data
            dut.i_ren.value = int(read)
            dut.i_raddr.value = raddr
            if read and raddr in model:
                expect = model[raddr]
            if write:
                model[waddr] = data
        await FallingEdge(dut.i_clk)
    assert checked > CYCLES // 5, f"only {checked} reads checked"


# (toplevel, DEPTH, WIDTH, macro of the smallest cost or None for flops)
CONFIGS = [
    ("tdbs_ram_sp", 100, 24, None),
    ("tdbs_ram_sp", 600, 24, "256x32"),
    ("tdbs_ram_sp", 4096, 48, "2048x39"),
    ("tdbs_ram_sp", 1024, 64, "256x64"),
    ("tdbs_ram_sp", 256, 256, "256x256"),
    ("tdbs_ram_sp", 64, 200, "64x256"),
    ("tdbs_ram_sp", 512, 120, "256x128"),
    ("tdbs_ram_sp", 300, 64, "128x64"),
    ("tdbs_ram_sp", 2048, 39, "2048x39"),
    ("tdbs_ram_1r1w", 64, 32, None),
    ("tdbs_ram_1r1w", 600, 40, "128x64"),
    ("tdbs_ram_1r1w", 64, 100, "64x64"),
    ("tdbs_ram_1r1w", 32, 180, "32x46"),
]


@pytest.mark.parametrize("toplevel,depth,width,macro", CONFIGS)
def test_ram(toplevel, depth, width, macro):
    run(
        toplevel,
        sources=common_files(),
        parameters={"DEPTH": depth, "WIDTH": width},
        extra_env={
            "TB_DEPTH": str(depth),
            "TB_TILED": str(int(macro is not None)),
            "TB_MACRO": macro or "",
            "TB_KIND": toplevel,
        },
    )
