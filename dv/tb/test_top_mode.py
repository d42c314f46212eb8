# =============================================================================
# test_top_mode.py : size change at a frame boundary under traffic
# =============================================================================

import cocotb

from dv.tb.regs import IRQ_ALL, REG
from dv.model.top import staged_writes
from dv.tb import harness
from dv.tb.clock import cycles
from dv.tb.checks import Report, check_all
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, make_config, make_samples
from dv.scene.stream import Stream, chirp_period
from dv.tb.units import FULL, needs

SMALL = {"name": "small", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 51, "speed": 9.0}
LARGE = {"name": "large", "n_s": 128, "n_l": 256, "n_tx": 3, "seed": 52, "speed": 9.0}


@cocotb.test()
async def mode_change(dut):
    """32 loops, 1 TX to 256 loops, 3 TX: staged and committed while a frame acquires."""
    env = TopEnv(dut, seed=51)
    small = make_config(SMALL)
    large = make_config(LARGE)
    large.range_window = small.range_window
    small_samples, scene = make_samples(SMALL, small)
    large_samples, _ = make_samples(LARGE, large)
    period = chirp_period(128, margin=32)

    stream = Stream(start_cycle=0, seed=51)
    stream.frame(small_samples, 1, period)
    boundary = stream.cycle
    stream.frame(large_samples, 3, period)
    env.watchdog(int(stream.cycle) + 1_500_000, "mode change")

    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    # all tables hold the large frame's windows, so the commit carries registers only
    small.doppler_window = large.doppler_window
    await env.configure(small)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    start = env.cycle() + 20
    sender = cocotb.start_soon(env.send(stream, offset=start))

    # stage the large set while the small frame is acquiring
    await cycles(dut.clk, boundary // 3)
    regs = [(a, v) for a, v in staged_writes(large) if a < 0x1000]
    for addr, value in regs:
        await env.write(addr, value)
    await env.write(REG["CTRL"], 0x3)
    if env.cycle() >= start + boundary - period:
        env.fail("staging did not finish inside the small frame")
    await sender

    model = env.build_model()
    await env.wait_records(len(model.started()), 1_200_000)
    model = env.build_model()
    report = Report(env)
    sizes = [(f.cfg.n_l, f.cfg.n_tx) for f in model.started()]
    if sizes != [(32, 1), (256, 3)]:
        report.fail(f"model frame sizes {sizes}")
    check_all(env, model, report, BASES)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
def test_mode_change():
    harness.run("dv.tb.test_top_mode", "mode_change", name="mode_change")
