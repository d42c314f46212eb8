# =============================================================================
# test_top_ports.py : black-box cases on CAN timing, drops and ring wraps
# =============================================================================

import os

import cocotb
import pytest

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.top import EGO_START_SLACK, staged_writes
from dv.scene.stream import Stream, chirp_period
from dv.tb import harness
from dv.tb.checks import (WID_CMAP, Report, check_all, drop_name, ego_start_cycles, frame_writes,
                          split_cellmap_writes)
from dv.tb.clock import cycles
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import CTRL_COMMIT, CTRL_ENABLE, IRQ_ALL, REG, STAGE_EGO, STAGE_PASS1, STAGE_PASS2
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.units import FULL, long_case, needs

FIELD = {"name": "ports_field", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 91, "speed": 10.0, "field": True}
POINT = {"name": "ports_point", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 241, "road": False}

RID_CMAP = 16
# a CAN speed this far off the scene's disagrees with the radar fit beyond EGO_GATE
CAN_ERROR = 3 * 65536


async def start(env, cfg, scene, service=True, count=None):
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    if service:
        env.host.start()
    await env.host.setup(count)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


def outcomes(model):
    return [(f.seq, drop_name(f.drop) if f.drop else "kept") for f in model.started()]


async def wait_until(env, test, step=50, limit=1_000_000):
    """Wait until test() holds; False after `limit` cycles."""
    waited = 0
    while not test():
        if waited >= limit:
            return False
        await cycles(env.dut.clk, step)
        waited += step
    return True


async def stage_registers(env, cfg):
    """Staged registers only, then COMMIT with ENABLE kept."""
    for addr, value in staged_writes(cfg):
        if addr < 0x1000:
            await env.write(addr, value)
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)


def record_of(env, seq):
    return next((c.record for c in env.host.captures if c.record["seq"] == seq), None)


# =============================================================================
# CAN written between the frame end and the ego start
# =============================================================================
@cocotb.test()
async def can_at_ego_start(dut):
    """The ego stage samples CAN at its start (interface specification, sections
    9.3 and 10). Frame 0 ends with a CAN speed 3 m/s off the scene. Once its
    pass 1 has begun the right speed is written, and once its pass 2 has begun
    a speed 3 m/s low. Frame 0 must take the right speed and be good, and
    frame 1 the low one and not be good. Both records must match the model,
    which samples CAN at the ego start seen on the port."""
    env = TopEnv(dut, seed=301)
    env.ego_timing = True
    cfg = make_config(FIELD)
    samples, scene = make_samples(FIELD, cfg)
    env.watchdog(600_000, "CAN at the ego start")
    report = Report(env)
    can = scene.can(0)
    await start(env, cfg, scene)
    await env.can(can["speed"] + CAN_ERROR, can["yaw"])

    stream = make_stream(FIELD, cfg, samples, 1, gap=200)
    await env.send(stream)
    frame_end = env.beat_log[-1][0]
    # pass 1 has begun at the first cube read after the frame end
    if not await wait_until(env, lambda: any(r.arid < RID_CMAP and r.ar_cycle > frame_end
                                             for r in env.dram.read_log)):
        report.fail("no cube read after the frame end")
    await cycles(dut.clk, 500)
    right_at = env.cycle()
    await env.can(can["speed"], can["yaw"])
    right_done = env.cycle()
    # pass 2 has begun at the first cell-map read
    if not await wait_until(env, lambda: any(r.arid == RID_CMAP and r.ar_cycle > right_done
                                             for r in env.dram.read_log)):
        report.fail("no cell-map read after the CAN write")
    low_at = env.cycle()
    await env.can(can["speed"] - CAN_ERROR, can["yaw"])
    await env.wait_records(1, 400_000)

    await env.send(make_stream(FIELD, cfg, samples, 1))
    await env.wait_records(2, 400_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    if [f.kept for f in model.started()] != [True, True]:
        report.fail(f"model outcomes {outcomes(model)}, expected two kept frames")
        finish(env, report)
    starts = ego_start_cycles(env, model)
    first = model.started()[0]
    ego0 = starts.get(0)
    env.note(f"frame 0 ends {first.end_cycle}, CAN right {right_at}-{right_done}, ego start {ego0}, "
             f"CAN low {low_at}")
    if ego0 is None:
        report.fail("frame 0: no ego start seen on the port")
    elif not (first.end_cycle < right_at and right_done + EGO_START_SLACK < ego0 < low_at - EGO_START_SLACK):
        report.fail(f"frame 0: CAN writes at {right_at} and {low_at} do not bracket the ego start {ego0} "
                    f"after the frame end {first.end_cycle}, so the case missed its point")
    check_all(env, model, report, BASES)

    # the specification alone: the right speed makes frame 0 good, the low one spoils frame 1
    for seq, good in ((0, True), (1, False)):
        rec = record_of(env, seq)
        if rec is None:
            continue
        health = rec["ego_health"]
        env.note(f"frame {seq}: health {health:#06x} speed {rec['ego_speed'] / 65536:.3f} m/s")
        if bool(health & p2.H_GOOD) != good or not health & p2.H_SPEED_FRESH:
            report.fail(f"frame {seq}: health {health:#06x}, expected GOOD {int(good)} with CAN speed fresh")
        if not good and not health & p2.H_DISAGREE:
            report.fail(f"frame {seq}: health {health:#06x}, expected DISAGREE from the low CAN speed")
    finish(env, report)


@needs(FULL)
def test_ports_can_at_ego_start():
    harness.run("dv.tb.test_top_ports", "can_at_ego_start", name="ports_can_at_ego_start")


# =============================================================================
# Frames dropped in pass 1, ego and pass 2 among kept frames
# =============================================================================
# Per frame: the watchdog to shorten, its value and the stage expected to drop it
DROP_PLAN = [
    ("wdog_pass1", 3_000, STAGE_PASS1),
    (None, None, None),
    ("wdog_ego", 32, STAGE_EGO),
    (None, None, None),
    ("wdog_pass2", 6_000, STAGE_PASS2),
    (None, None, None),
]


@cocotb.test()
async def processing_drops(dut):
    """Frames dropped by a pass-1, ego or pass-2 watchdog, each followed by a kept
    frame, with every frame staged and committed while the one before is live.
    The frame dropped in pass 1 leaves part of a cell map. No log is trimmed:
    every kept frame's cube, cell map, image, grid, list and record must match
    the model, with its cell-map bursts found by its buffers, and every
    record must carry the drop the plan sets."""
    plan = DROP_PLAN[:int(os.environ.get("TDBS_FRAMES", len(DROP_PLAN)))]
    env = TopEnv(dut, seed=303)
    base = make_config(FIELD)
    samples, scene = make_samples(FIELD, base)
    configs = [base.copy(**{field: value}) if field else base.copy() for field, value, _ in plan]
    env.watchdog(150_000 * len(plan) + 200_000, "processing drops")
    report = Report(env)
    await start(env, configs[0], scene)

    for k, cfg in enumerate(configs):
        if k >= 2:
            await env.wait_records(k - 1, 400_000)
        if k:
            await stage_registers(env, cfg)
        await env.send(make_stream(FIELD, cfg, samples, 1, gap=2 * chirp_period(cfg.n_s)))
    await env.wait_records(len(plan), 600_000)
    await env.idle(3_000)

    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    for frame, (field, _, stage) in zip(model.started(), plan):
        rec = record_of(env, frame.seq)
        if rec is None:
            continue
        seen = (rec["reason"], rec["stage"]) if rec["dropped"] else None
        want = (ing.DROP_WATCHDOG, stage) if field else None
        if seen != want:
            report.fail(f"frame {frame.seq}: record {seen}, expected {want}")
    kept = model.kept()
    _, where, bursts = split_cellmap_writes(env, model, kept)
    spare = len(bursts) - sum(len(v) for v in where.values())
    env.note(f"{len(bursts)} cell-map bursts, {spare} of dropped frames")
    if plan[0][2] == STAGE_PASS1 and spare == 0:
        report.fail("the frame dropped in pass 1 wrote no cell-map burst, so the case missed its point")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_processing_drops():
    harness.run("dv.tb.test_top_ports", "processing_drops", name="ports_processing_drops",
                extra_env={"TDBS_FRAMES": "4"})


@needs(FULL)
@long_case("six frames with three processing drops")
def test_ports_processing_drops_all():
    harness.run("dv.tb.test_top_ports", "processing_drops", name="ports_processing_drops_all")


# =============================================================================
# Small odd ring wrapped several times, descriptors returned late
# =============================================================================
def two_chirp_frames(cfg, samples, count, seed):
    """`count` radar frames of chirps (0, 0) and (1, 0) only: each is dropped
    with MISSING at its end and so costs a record without processing."""
    stream = Stream(start_cycle=0, seed=seed)
    period = chirp_period(cfg.n_s)
    for _ in range(count):
        for loop in range(2):
            stream.chirp(loop, 0, samples[loop, 0], period=period)
    stream.idle(2 * period)
    return stream


async def late_returns(env, state):
    """Hand collected descriptors back in batches, `state['delay']` cycles late."""
    host = env.host
    returned = 0
    while True:
        await cycles(env.dut.clk, state["delay"])
        waiting = host.captures[returned:]
        if not waiting:
            continue
        for cap in waiting:
            host.put_descriptor(cap.index, host.slot_descriptor(cap.index))
        returned += len(waiting)
        await host.give(len(waiting))


@cocotb.test()
async def odd_ring_wrap(dut):
    """A ring of TDBS_RING descriptors (3 or 5) wrapped several times. The
    interrupt handler collects records without returning them, and another
    task returns them in batches 3,000 cycles late, so records wait for
    descriptors and the handler meets collected descriptors when the ring
    wraps. Every frame start must yield exactly one record in the descriptor
    the model gives it, and RING_STATUS, FRAME_COUNT and DROP_COUNT must match
    the model at the end."""
    size = int(os.environ.get("TDBS_RING", "3"))
    env = TopEnv(dut, seed=305 + size, ring_size=size)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(2_500_000, "odd ring wrap")
    report = Report(env)
    env.host.auto_return = False
    await start(env, cfg, scene)
    state = {"delay": 3_000}
    cocotb.start_soon(late_returns(env, state))

    bursts = [two_chirp_frames(cfg, samples, 5, 1), make_stream(POINT, cfg, samples, 1, gap=chirp_period(128)),
              two_chirp_frames(cfg, samples, 2 * size + 1, 2), make_stream(POINT, cfg, samples, 1),
              two_chirp_frames(cfg, samples, size + 2, 3)]
    for stream in bursts:
        await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 800_000)
    await env.idle(2 * state["delay"] + 5_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    frames = len(model.started())
    if frames < 3 * size:
        report.fail(f"{frames} frames for a ring of {size}: the ring did not wrap three times")
    if len(model.kept()) < 1:
        report.fail("no kept frame among the wraps")
    if len(env.host.history) != frames:
        report.fail(f"{len(env.host.history)} records collected for {frames} frame starts")
    for name in ("RING_STATUS", "FRAME_COUNT", "DROP_COUNT"):
        got, _ = await env.read(REG[name])
        model.set_quiet()
        want = model.reg_read(REG[name])
        if want is not None and got != want:
            report.fail(f"{name} = {got:#x}, model {want:#x}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
@pytest.mark.parametrize("size", [3, 5])
def test_ports_odd_ring_wrap(size):
    harness.run("dv.tb.test_top_ports", "odd_ring_wrap", name=f"ports_odd_ring_{size}",
                extra_env={"TDBS_RING": str(size)})


# =============================================================================
# Full ring of 256 descriptors wrapped once
# =============================================================================
@cocotb.test()
async def ring_256_wrap(dut):
    """A ring of 256 descriptors, the largest, wrapped once by 270 two-chirp
    frames with a kept frame at each end. Every frame start must yield exactly
    one record in descriptor seq mod 256."""
    env = TopEnv(dut, seed=307, ring_size=256)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(3_000_000, "ring of 256")
    report = Report(env)
    await start(env, cfg, scene)
    await env.send(make_stream(POINT, cfg, samples, 1, gap=chirp_period(128)))
    await env.send(two_chirp_frames(cfg, samples, 268, 4))
    await env.send(make_stream(POINT, cfg, samples, 1))
    model = env.build_model()
    await env.wait_records(len(model.started()), 800_000)
    await env.idle(5_000)
    model = env.build_model()
    frames = model.started()
    env.note(f"{len(frames)} frames, {len(model.kept())} kept")
    if len(frames) <= 256:
        report.fail(f"{len(frames)} frames: the ring did not wrap")
    for frame in frames:
        if frame.desc_index is not None and frame.desc_index != frame.seq % 256:
            report.fail(f"frame {frame.seq}: model descriptor {frame.desc_index}")
            break
    if len(env.host.history) != len(frames):
        report.fail(f"{len(env.host.history)} records collected for {len(frames)} frame starts")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
@long_case("270 frames through a ring of 256")
def test_ports_ring_256_wrap():
    harness.run("dv.tb.test_top_ports", "ring_256_wrap", name="ports_ring_256")
