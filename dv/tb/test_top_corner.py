# =============================================================================
# test_top_corner.py : ego speed across the Doppler alias limit
# =============================================================================

import cocotb

from dv.model import pass2 as p2
from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.units import FULL, needs

CROSSING = {"name": "crossing", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 111, "field": True}
# speeds on both sides of the 16.2 m/s unambiguous limit, one frame each
SPEEDS = (15.0, 17.5)
SPEED_TOL = 0.3


async def start(env, cfg):
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@cocotb.test()
async def alias_crossing(dut):
    """The ego speed crosses 16.2 m/s between two frames with fresh CAN. Both
    frames match the model, and each record's speed is the scene's, not its
    alias, with health GOOD."""
    env = TopEnv(dut, seed=111)
    cfg = make_config(CROSSING)
    env.watchdog(1_200_000, "alias crossing")
    await start(env, cfg)
    truths = []
    for n, speed in enumerate(SPEEDS):
        case = dict(CROSSING, speed=speed)
        samples, scene = make_samples(case, cfg)
        truths.append(scene.can(0)["speed"])
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        await env.send(make_stream(case, cfg, samples, 1))
        await env.wait_records(n + 1, 600_000)
    model = env.build_model()
    report = Report(env)
    check_all(env, model, report, BASES)
    if len(model.kept()) != len(SPEEDS):
        report.fail(f"{len(model.kept())} frames kept, expected {len(SPEEDS)}")
    for cap, speed, truth in zip(env.host.captures, SPEEDS, truths):
        seen = cap.record["ego_speed"] / 65536
        health = cap.record["ego_health"]
        if abs(seen - truth / 65536) > SPEED_TOL or not health & p2.H_GOOD:
            report.fail(f"frame {cap.record['seq']} at {speed} m/s: record speed {seen:.3f} m/s health "
                        f"{health:#06x}, expected {truth / 65536:.3f} m/s within {SPEED_TOL} and GOOD")
    finish(env, report)


@needs(FULL)
def test_alias_crossing():
    harness.run("dv.tb.test_top_corner", "alias_crossing", name="corner_alias_crossing")
