# =============================================================================
# test_top_regs.py : register reset values, access rules and reset behaviour
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dv.model.top import TopModel
from dv.tb.regs import (CTRL_COMMIT, CTRL_ENABLE, CTRL_RING_SETUP, CTRL_SOFT_RESET, IRQ_ALL, OKAY, REG, RESET,
                         SLVERR, STAGED_MASK)
from dv.tb import harness
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.units import REGISTERS, needs

READY_VALID_IN_RESET = ("s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready", "m_axi_bready",
                        "m_axi_rready", "s_axil_bvalid", "s_axil_rvalid", "m_axi_awvalid", "m_axi_wvalid",
                        "m_axi_arvalid", "irq")
def port(dut, name):
    """Value at the DUT's own port, ahead of the wrapper's stall gates."""
    if name.startswith("m_axi_"):
        prefix = "o_" if name.endswith(("valid", "bready", "rready")) else "i_"
        return int(getattr(dut.u_dut, prefix + name).value)
    return int(getattr(dut, name).value)


UNMAPPED = (0x07C, 0x0B8, 0x0FC, 0x118, 0x200, 0x0FFC, 0x1C30, 0x1FFC, 0x8000, 0xFFFC)
MAX_RESPONSE = 4


async def reset_checked(env, cycles=4):
    """Hold reset and check that no port accepts or offers a transfer."""
    dut = env.dut
    env.in_reset = True
    dut.rst_n.value = 0
    env.dram.reset_state()
    for edge in range(cycles):
        await RisingEdge(dut.clk)
        # values seen at the first edge predate the reset
        bad = [n for n in READY_VALID_IN_RESET if port(dut, n)] if edge else []
        if bad:
            env.fail(f"in reset: {', '.join(bad)} high")
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    env.in_reset = False


async def raw_first_cycle_access(env):
    """Offer a read and a write in the first cycle after reset, without the bus model."""
    dut = env.dut
    for name in ("s_axil_arvalid", "s_axil_awvalid", "s_axil_wvalid"):
        getattr(dut, name).value = 0
    dut.s_axil_bready.value = 1
    dut.s_axil_rready.value = 1
    await reset_checked(env)
    # first cycle with rst_n high
    dut.s_axil_araddr.value = REG["ID"]
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awaddr.value = REG["IRQ_ENABLE"]
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x15
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    ar_done = aw_done = w_done = False
    rdata = None
    bresp = None
    for cycle in range(3 * MAX_RESPONSE + 4):
        await RisingEdge(dut.clk)
        if not ar_done and int(dut.s_axil_arready.value):
            ar_done = True
        if not aw_done and int(dut.s_axil_awready.value):
            aw_done = True
        if not w_done and int(dut.s_axil_wready.value):
            w_done = True
        if int(dut.s_axil_rvalid.value) and rdata is None:
            rdata = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
        if int(dut.s_axil_bvalid.value) and bresp is None:
            bresp = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.clk)
        dut.s_axil_arvalid.value = int(not ar_done)
        dut.s_axil_awvalid.value = int(not aw_done)
        dut.s_axil_wvalid.value = int(not w_done)
        if rdata is not None and bresp is not None:
            break
    if cycle == 0 and not (ar_done and aw_done and w_done):
        pass
    if rdata != (RESET["ID"], OKAY):
        env.fail(f"first-cycle read of ID returned {rdata}")
    if bresp != OKAY:
        env.fail(f"first-cycle write of IRQ_ENABLE returned {bresp}")
    if cycle > 2 * MAX_RESPONSE + 2:
        env.fail(f"first-cycle accesses took {cycle + 1} cycles")


async def check_reads(env, model, names_or_addrs, what):
    for item in names_or_addrs:
        addr = REG[item] if isinstance(item, str) else item
        want = model.reg_read(addr)
        if want is None:
            continue
        got, resp = await env.read(addr)
        if resp != OKAY or got != want:
            env.fail(f"{what}: read {addr:#06x} = {got:#010x} resp {resp}, expected {want:#010x}")


async def write_checked(env, model, addr, data):
    want = model.reg_write(env.cycle(), addr, data)
    await env.write(addr, data, expect=want)


@cocotb.test()
async def registers(dut):
    env = TopEnv(dut, seed=5, axil=False)
    env.watchdog(60_000, "register test")

    # hardware reset, access in the first cycle after it
    await raw_first_cycle_access(env)
    env.attach_axil()
    model = TopModel(env.time_of)
    model.reg_write(0, REG["IRQ_ENABLE"], 0x15)
    await check_reads(env, model, [n for n in RESET if n != "RING_DOORBELL"], "after reset")
    await check_reads(env, model, UNMAPPED + (0x1000, 0x17FC, 0x1800, 0x1C00), "unmapped or table")

    # staged registers read back their fields
    for name, mask in STAGED_MASK.items():
        await write_checked(env, model, REG[name], 0x5A5A_A5A5 & mask)
    await check_reads(env, model, list(STAGED_MASK), "staged")
    for name in STAGED_MASK:
        await write_checked(env, model, REG[name], RESET[name])

    # a doorbell before RING_SETUP and a set-up with RING_SIZE 0 are refused
    await write_checked(env, model, REG["RING_DOORBELL"], 1)
    await write_checked(env, model, REG["CTRL"], CTRL_RING_SETUP)
    await check_reads(env, model, ["RING_STATUS", "CTRL", "STATUS"], "refused ring set-up")

    # live registers
    await write_checked(env, model, REG["FATAL_TIMEOUT"], 0x00AB_CDEF)
    await write_checked(env, model, REG["IRQ_ENABLE"], IRQ_ALL)
    await write_checked(env, model, REG["RING_BASE_LO"], 0x0012_3400)
    await write_checked(env, model, REG["RING_BASE_HI"], 0x3)
    await write_checked(env, model, REG["RING_SIZE"], 4)
    await check_reads(env, model, ["FATAL_TIMEOUT", "IRQ_ENABLE", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE",
                                   "RING_DOORBELL", "IRQ_STATUS"], "live")

    # ring set-up and doorbell limits
    await write_checked(env, model, REG["CTRL"], CTRL_RING_SETUP)
    await write_checked(env, model, REG["RING_DOORBELL"], 3)
    await write_checked(env, model, REG["RING_DOORBELL"], 2)
    await check_reads(env, model, ["RING_STATUS", "CTRL"], "ring")

    # CAN pairs become visible at the value write
    for pair in ("SPEED", "YAW"):
        await write_checked(env, model, REG[f"CAN_{pair}_TS_LO"], 0x1111_2222)
        await write_checked(env, model, REG[f"CAN_{pair}_TS_HI"], 0x3333_4444)
        await check_reads(env, model, [f"CAN_{pair}_TS_LO", f"CAN_{pair}_TS_HI"], "CAN shadow")
        await write_checked(env, model, REG[f"CAN_{pair}"], 0x000A_8000)
        await check_reads(env, model, [f"CAN_{pair}_TS_LO", f"CAN_{pair}_TS_HI", f"CAN_{pair}"], "CAN visible")

    # interrupt follows IRQ_STATUS & IRQ_ENABLE one cycle after its cause
    if int(dut.irq.value):
        env.fail("irq high with IRQ_STATUS clear")
    await write_checked(env, model, REG["CTRL"], CTRL_COMMIT)
    await check_reads(env, model, ["CTRL", "STATUS"], "commit pending")
    await write_checked(env, model, REG["FRAME_SIZE"], 0x1020_0080)
    await write_checked(env, model, 0x1000, 0x1234)
    await check_reads(env, model, ["FRAME_SIZE", "IRQ_STATUS"], "refused staged write")
    await RisingEdge(dut.clk)
    if not int(dut.irq.value):
        env.fail("irq low with IRQ.TABLE_BUSY set and enabled")
    await write_checked(env, model, REG["IRQ_STATUS"], 1 << 5)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    if int(dut.irq.value):
        env.fail("irq still high after W1C")
    await check_reads(env, model, ["IRQ_STATUS"], "after W1C")

    # soft reset: the AXI4-Lite port keeps working, status clears
    got, _ = await env.read(REG["CTRL"])
    await env.write(REG["CTRL"], (got & CTRL_ENABLE) | CTRL_SOFT_RESET)
    for _ in range(2000):
        got, resp = await env.read(REG["CTRL"])
        if not got & CTRL_SOFT_RESET:
            break
    else:
        status, _ = await env.read(REG["STATUS"])
        env.fail(f"CTRL.SOFT_RESET never returned to 0 (CTRL {got:#x}, STATUS {status:#x})")
    got, resp = await env.read(REG["ID"])
    if got != RESET["ID"] or resp != OKAY:
        env.fail("ID read right after soft reset failed")
    await check_reads(env, model, ["FATAL_TIMEOUT", "IRQ_ENABLE", "RING_BASE_LO", "RING_SIZE"], "after soft reset")

    # second hardware reset in mid-traffic of the register port
    env.axil.init_write(REG["IRQ_ENABLE"], (0x3F).to_bytes(4, "little"))
    await RisingEdge(dut.clk)
    await raw_first_cycle_access(env)
    env.check()
    if env.errors:
        raise CheckFailure("; ".join(env.errors))


@needs(REGISTERS)
def test_registers():
    harness.run("dv.tb.test_top_regs", "registers", name="regs")
