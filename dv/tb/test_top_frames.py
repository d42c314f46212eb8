# =============================================================================
# test_top_frames.py : whole frames and frame invariants against the model
# =============================================================================

import os

import cocotb
import pytest

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.config import REG
from dv.tb import harness
from dv.tb.checks import Report, check_all, check_records, check_record_order
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, load_cases, make_config, make_samples, make_stream
from dv.tb.units import known, long_case, FULL, needs

CASE_FILE = "frames.json"
CASES = load_cases(CASE_FILE)


def latency_target(cfg):
    return int(1.4 * cfg.cube_samples) + 150_000


async def run_frames(env, case, cfg, samples, scene, frames=None, can_speed=None):
    """Reset, configure, stream the frames and collect every record."""
    stream = make_stream(case, cfg, samples, frames)
    cycles = stream.arrays()[0]
    env.watchdog(int(cycles[-1]) + 900_000 * max(1, case.get("frames", 1)), case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], 0x3F)
    await env.host.setup()
    await env.configure(cfg)
    can = scene.can(0)
    now = env.time_of(env.cycle())
    ts = now - case.get("can_age_ns", 0)
    await env.can(can["speed"] if can_speed is None else can_speed, can["yaw"], ts, ts)
    await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    return env.build_model()


@cocotb.test()
async def frames(dut):
    """One case of frames.json per run, selected by TDBS_CASE."""
    case = next(c for c in CASES if c["name"] == os.environ["TDBS_CASE"])
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    model = await run_frames(env, case, cfg, samples, scene)
    report = Report(env)
    check_all(env, model, report, BASES)
    if len(model.kept()) != case.get("frames", 1):
        report.fail(f"{len(model.kept())} frames kept, expected {case.get('frames', 1)}")
    for frame in model.kept():
        lat = env.latency(frame.end_cycle)
        target = latency_target(cfg)
        dut._log.info(f"frame {frame.seq}: last beat to interrupt {lat} cycles, target {target} "
                      f"({cfg.cube_samples} cube samples)")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@cocotb.test()
async def record_conservation(dut):
    """Drops of every start-time kind still give exactly one record per started frame."""
    case = {"name": "conservation", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 31, "frames": 1, "road": False}
    env = TopEnv(dut, seed=31, ring_size=4)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(3_000_000, "record conservation")
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], 0x3F)
    env.host.auto_return = False
    await env.host.setup(count=2)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    # two kept frames, then two NO_DESCRIPTOR drops while the ring is empty
    for _ in range(4):
        await env.send(make_stream(case, cfg, samples, 1))
        await env.idle(20_000)
    await env.wait_records(2, 900_000)
    env.host.auto_return = True
    for cap in env.host.captures:
        env.host.put_descriptor(cap.index, env.host.slot_descriptor(cap.index))
    await env.host.give(len(env.host.captures))
    await env.wait_records(4, 200_000)

    # a bad configuration, then a frame that misses too many chirps
    bad = cfg.copy(n_s=100)
    await env.configure(bad)
    await env.send(make_stream(case, bad, samples, 1))
    await env.idle(5_000)
    # scattered, so no gap is long enough to end the frame early
    miss = dict(case, missing=[[l, 0] for l in range(5, 25, 3)])
    await env.configure(cfg.copy(max_missing=3))
    await env.send(make_stream(miss, cfg, samples, 1))
    await env.idle(5_000)
    await env.send(make_stream(case, cfg, samples, 1))
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    model = env.build_model()

    report = Report(env)
    reasons = [f.drop for f in model.started()]
    want = [0, 0, ing.DROP_NO_DESCRIPTOR, ing.DROP_NO_DESCRIPTOR, ing.DROP_BAD_CONFIG, ing.DROP_MISSING, 0]
    if reasons != want:
        report.fail(f"model outcomes {reasons}, scenario expects {want}")
    check_all(env, model, report, BASES)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@cocotb.test()
async def health_gate(dut):
    """Health is never good while CAN and the radar fit disagree beyond EGO_GATE."""
    case = {"name": "gate", "n_s": 128, "n_l": 64, "n_tx": 2, "seed": 41, "speed": 10.0, "frames": 1}
    env = TopEnv(dut, seed=41)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    # the radar sees 10 m/s, CAN says 14 m/s: beyond the 0.5 m/s gate
    model = await run_frames(env, case, cfg, samples, scene, can_speed=14 << 16)
    report = Report(env)
    check_records(env, model, report)
    check_record_order(env, report)
    for cap in env.host.captures:
        if cap.record["ego_health"] & p2.H_GOOD:
            report.fail(f"frame {cap.record['seq']}: health GOOD while the speed sources disagree")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
@known("records")
@pytest.mark.parametrize("name", [
    pytest.param(c["name"], marks=long_case(c["slow"])) if c.get("slow") else c["name"] for c in CASES])
def test_frames(name):
    harness.run("dv.tb.test_top_frames", "frames", extra_env={"TDBS_CASE": name}, name=f"frames_{name}")


@needs(FULL)
@known("records")
@long_case("seven frames with drops, about 250,000 cycles")
def test_record_conservation():
    harness.run("dv.tb.test_top_frames", "record_conservation", name="conservation")


@needs(FULL)
@long_case("expected to fail until the radar fit is specified")
@pytest.mark.xfail(reason="the radar fit (interface specification section 9.5) is not specified, and the "
                          "first form of tdbs_ego trusts CAN alone, so disagreement cannot be seen",
                   strict=False)
def test_health_gate():
    harness.run("dv.tb.test_top_frames", "health_gate", name="health_gate")
