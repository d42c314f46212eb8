# =============================================================================
# test_top_reset.py : hardware and soft reset with traffic in flight
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dv.tb.regs import CTRL_SOFT_RESET, IRQ_ALL, REG, RESET
from dv.tb import harness
from dv.tb.clock import cycles
from dv.tb.checks import Report, check_all, check_cube
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.test_top_acq import settle_cube
from dv.tb.test_top_regs import READY_VALID_IN_RESET, port
from dv.tb.units import ACQUISITION, FULL, landed, needs

CASE = {"name": "reset", "n_s": 128, "n_l": 32, "n_tx": 2, "seed": 61, "speed": 11.0}


async def wait_mid_burst(env, limit=400_000):
    """Wait for a cycle inside a write burst with more writes outstanding."""
    dut = env.dut
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if (int(dut.m_axi_wvalid.value) and not int(dut.m_axi_wlast.value)
                and env.dram.outstanding_writes > 1):
            await FallingEdge(dut.clk)
            return True
    env.fail("no write burst in flight to reset into")
    return False


async def reset_with_checks(env, cycles=3):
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
    env.reset_log.append(env.cycle())
    dut.rst_n.value = 1
    env.in_reset = False


async def clean_frame(env, cfg, samples, scene, full):
    env.host.captures = []
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(CASE, cfg, samples, 1))
    await settle_cube(env)
    model = env.build_model()
    if full:
        await env.wait_records(len(model.started()), 900_000)
        model = env.build_model()
    return model


@cocotb.test()
async def reset_in_flight(dut):
    env = TopEnv(dut, seed=61)
    cfg = make_config(CASE)
    samples, scene = make_samples(CASE, cfg)
    full = set(FULL) <= landed()
    env.watchdog(3_000_000, "reset in flight")
    report = Report(env)

    # hardware reset in the middle of a cube write burst
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    sender = cocotb.start_soon(env.send(make_stream(CASE, cfg, samples, 1)))
    await wait_mid_burst(env)
    env.note("hardware reset in a cube write burst")
    sender.cancel()
    env.source.clear()
    await reset_with_checks(env)
    got, resp = await env.read(REG["ID"])
    if got != RESET["ID"] or resp:
        env.fail(f"ID read in the first cycles after reset: {got:#x} resp {resp}")
    for name in ("CTRL", "STATUS", "FRAME_COUNT", "RING_STATUS", "IRQ_STATUS", "FRAME_SIZE"):
        got, _ = await env.read(REG[name])
        if got != RESET[name]:
            env.fail(f"{name} = {got:#x} after reset, expected {RESET[name]:#x}")
    mark = len(env.dram.write_log)
    env.note("clean frame after the hardware reset")
    model = await clean_frame(env, cfg, samples, scene, full)
    env.dram.write_log = env.dram.write_log[mark:]
    check_all(env, model, report, BASES, cellmap=full, outputs=full) if full else \
        check_cube(env, model, report, BASES)

    # soft reset in the middle of a burst: no records for abandoned frames
    env.dram.write_log = []
    mark_caps = len(env.host.captures)
    sender = cocotb.start_soon(env.send(make_stream(CASE, cfg, samples, 1)))
    await wait_mid_burst(env)
    irq_enable, _ = await env.read(REG["IRQ_ENABLE"])
    env.note("soft reset in a cube write burst")
    # ENABLE is cleared with the soft reset: the rest of the radar frame would
    # otherwise start a frame with no ring, whose queued NO_DESCRIPTOR record
    # makes the next RING_SETUP refused
    await env.write(REG["CTRL"], CTRL_SOFT_RESET)
    for _ in range(5_000):
        got, _ = await env.read(REG["CTRL"])
        if not int(dut.s_axis_tready.value) or not got & CTRL_SOFT_RESET:
            break
    for _ in range(50_000):
        got, _ = await env.read(REG["CTRL"])
        if not got & CTRL_SOFT_RESET:
            break
        await cycles(dut.clk, 20)
    else:
        env.fail("soft reset did not end")
    # frame state is cleared, registers kept
    for name, want in (("FRAME_COUNT", 0), ("DROP_COUNT", 0), ("RING_STATUS", 0), ("STATUS", 0),
                       ("FRAME_SIZE", cfg.to_regs()["FRAME_SIZE"]), ("IRQ_ENABLE", irq_enable)):
        got, resp = await env.read(REG[name])
        if got != want or resp:
            env.fail(f"{name} = {got:#x} resp {resp} after the soft reset, expected {want:#x}")
    await sender
    if env.dram.outstanding_writes or env.dram.outstanding_reads:
        env.fail("soft reset ended with AXI responses outstanding")
    if len(env.host.captures) != mark_caps:
        env.fail("a record was written for a frame abandoned by soft reset")
    env.reset_log.append(env.cycle())
    env.dram.write_log = []
    await env.idle(2_000)
    env.note("clean frame after the soft reset")
    model = await clean_frame(env, cfg, samples, scene, full)
    check_all(env, model, report, BASES, cellmap=full, outputs=full) if full else \
        check_cube(env, model, report, BASES)

    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(ACQUISITION)
def test_reset_in_flight():
    harness.run("dv.tb.test_top_reset", "reset_in_flight", name="reset_in_flight")
