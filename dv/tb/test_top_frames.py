# =============================================================================
# test_top_frames.py : whole frames and frame invariants against the model
# =============================================================================

import os

import cocotb
import pytest

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.tb.regs import IRQ_ALL, REG
from dv.tb import harness
from dv.tb.clock import cycles
from dv.tb.checks import Report, check_all, drop_name
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, load_cases, make_config, make_samples, make_stream
from dv.scene.stream import chirp_period
from dv.tb.units import long_case, FULL, needs

CASE_FILE = "frames.json"
CASES = load_cases(CASE_FILE)


def latency_target(cfg):
    # 1.4 cycles a cube sample, rounded to the nearest cycle, plus 150,000
    return round(1.4 * cfg.cube_samples) + 150_000


async def run_frames(env, case, cfg, samples, scene, frames=None, can_speed=None):
    """Reset, configure, stream the frames and collect every record."""
    stream = make_stream(case, cfg, samples, frames)
    times = stream.arrays()[0]
    env.watchdog(int(times[-1]) + 900_000 * max(1, case.get("frames", 1)), case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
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
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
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
    case = {"name": "gate", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 41, "speed": 10.0, "field": True}
    env = TopEnv(dut, seed=41)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(1_500_000, "health gate")
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)

    # the radar sees 10 m/s; CAN says 14 m/s for the first frame and 10 m/s for the second
    for n, can_speed in enumerate((14 << 16, scene.can(0)["speed"])):
        await env.can(can_speed, scene.can(0)["yaw"])
        await env.send(make_stream(case, cfg, samples, 1))
        await env.wait_records(n + 1, 900_000)
    model = env.build_model()

    report = Report(env)
    check_all(env, model, report, BASES)
    gate = 256 * cfg.ego_gate
    expect_good = []
    for frame in model.kept():
        ego = frame._expect["pass2"]["ego"]
        if not ego.fit.valid:
            report.fail(f"frame {frame.seq}: the model's radar fit is not valid, so the gate is not exercised")
        expect_good.append(ego.good)
    if expect_good != [False, True]:
        report.fail(f"model GOOD per frame {expect_good}, scenario expects [False, True]")
    for cap, can_speed in zip(env.host.captures, (14 << 16, scene.can(0)["speed"])):
        health = cap.record["ego_health"]
        fit_speed = cap.record["ego_speed"]
        if (health & p2.H_FIT_VALID and health & p2.H_PRED_CAN and abs(fit_speed - can_speed) > gate
                and health & p2.H_GOOD):
            report.fail(f"frame {cap.record['seq']}: health GOOD ({health:#06x}) with the fit at "
                        f"{fit_speed / 65536:.2f} m/s and CAN at {can_speed / 65536:.2f} m/s")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@cocotb.test()
async def busy_discard(dut):
    """A radar frame dropped BUSY at its first chirp, with a cube buffer freed during
    its loop 5, still costs exactly one record, and the next radar frame is kept."""
    case = {"name": "busy", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 81, "road": False}
    env = TopEnv(dut, seed=81)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(2_000_000, "busy discard")
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    def cube_reads(base):
        return [b for b in env.dram.read_log if b.arid < 16 and base <= b.addr < base + cfg.cube_bytes]

    # one frame processing, one waiting with its cube, one acquiring into the freed buffer
    await env.send(make_stream(case, cfg, samples, 3, gap=period))
    first = cube_reads(BASES[0])
    pass1_span = max(b.done_cycle for b in first) - first[0].ar_cycle if first else 0

    # start the next radar frame so that the waiting frame's cube is read out during its loop 5
    waited = 0
    while not cube_reads(BASES[1]) and waited < 600_000:
        await cycles(dut.clk, 50)
        waited += 50
    reads = cube_reads(BASES[1])
    report = Report(env)
    if not reads or pass1_span < 6 * period:
        report.fail(f"no cube read of the waiting frame to time the BUSY frame by (span {pass1_span})")
    else:
        start = reads[0].ar_cycle + pass1_span - int(5.5 * period)
        await cycles(dut.clk, max(1, start - env.cycle()))
    busy_start = env.cycle()
    await env.send(make_stream(case, cfg, samples, 2, gap=period))
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    model = env.build_model()

    reasons = [c.record["reason"] for c in env.host.captures]
    if len(env.host.captures) != 5 or reasons[3] != ing.DROP_BUSY or any(reasons[:3]) or reasons[4]:
        report.fail(f"records {[(c.record['seq'], drop_name(r)) for c, r in zip(env.host.captures, reasons)]}, "
                    f"expected five radar frames with the fourth dropped BUSY")
    starts = [c for c, u, _ in env.beat_log if u & 1 and c >= busy_start]
    # the waiting frame's reads; the frame after the BUSY one reads the same buffer later
    next_start = starts[cfg.n_l] if len(starts) > cfg.n_l else env.cycle()
    freed = max((b.done_cycle for b in cube_reads(BASES[1]) if b.ar_cycle < next_start), default=0)
    loop = sum(1 for c in starts[:cfg.n_l] if c < freed) - 1
    env.note(f"cube buffer 1 freed in loop {loop} of the BUSY radar frame")
    if not 1 <= loop < cfg.n_l - 1:
        report.fail(f"the buffer was freed in loop {loop}, not inside the BUSY radar frame")
    check_all(env, model, report, BASES)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
@pytest.mark.parametrize("name", [
    pytest.param(c["name"], marks=long_case(c["slow"])) if c.get("slow") else c["name"] for c in CASES])
def test_frames(name):
    harness.run("dv.tb.test_top_frames", "frames", extra_env={"TDBS_CASE": name}, name=f"frames_{name}")


@needs(FULL)
def test_record_conservation():
    harness.run("dv.tb.test_top_frames", "record_conservation", name="conservation")


@needs(FULL)
def test_busy_discard():
    harness.run("dv.tb.test_top_frames", "busy_discard", name="busy_discard")


@needs(FULL)
def test_health_gate():
    harness.run("dv.tb.test_top_frames", "health_gate", name="health_gate")
