# =============================================================================
# test_top_ports.py : black-box cases on CAN timing, drops and ring wraps
# =============================================================================

import os

import cocotb
from cocotb.triggers import RisingEdge
import numpy as np
import pytest

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.top import EGO_START_SLACK, staged_writes
from dv.scene.stream import Defects, Stream, chirp_period
from dv.tb import harness
from dv.tb.checks import Report, check_all, drop_name, ego_start_cycles, split_cellmap_writes
from dv.tb.clock import cycles
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import CTRL_COMMIT, CTRL_ENABLE, IRQ_ALL, REG, SLVERR, STAGE_EGO, STAGE_PASS1, STAGE_PASS2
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
    the model at the end, when a doorbell of one more descriptor must be
    refused."""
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
    # every descriptor is back with the block, so one more is refused
    await env.write(REG["RING_DOORBELL"], 1, expect=SLVERR)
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
    """A ring of 256 descriptors, the largest, wrapped once by 270 frames, a
    kept frame at each end and two-chirp frames between. With TDBS_CASE
    "drained" the two-chirp frames follow once the first frame's record is
    collected. With "queued" they follow the first frame at once. Frames
    dropped with MISSING then hold the four contexts while their records wait
    behind the first frame's, the starts after them are BUSY until 16 drop
    records are queued, and later starts are counted as NO_DESCRIPTOR until
    the counted records are written.
    Every frame start must yield exactly one record in descriptor seq mod 256,
    as the model gives it."""
    queued = os.environ.get("TDBS_CASE") == "queued"
    env = TopEnv(dut, seed=307, ring_size=256)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(3_000_000, "ring of 256")
    report = Report(env)
    await start(env, cfg, scene)
    await env.send(make_stream(POINT, cfg, samples, 1, gap=chirp_period(128)))
    if not queued:
        await env.wait_records(1, 400_000)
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
    if queued and not any(f.counted for f in frames):
        report.fail("no record counted past the queue: the case missed its point")
    for frame in frames:
        if frame.desc_index is not None and frame.desc_index != frame.seq % 256:
            report.fail(f"frame {frame.seq}: model descriptor {frame.desc_index}")
            break
    if len(env.host.history) != len(frames):
        report.fail(f"{len(env.host.history)} records collected for {len(frames)} frame starts")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_ring_256_wrap():
    harness.run("dv.tb.test_top_ports", "ring_256_wrap", name="ports_ring_256",
                extra_env={"TDBS_CASE": "drained"})


@needs(FULL)
@long_case("270 frames through a ring of 256, drop records queued behind a kept frame")
def test_ports_ring_256_queued():
    harness.run("dv.tb.test_top_ports", "ring_256_wrap", name="ports_ring_256_queued",
                extra_env={"TDBS_CASE": "queued"})


# =============================================================================
# ENABLE toggled between and inside radar frames
# =============================================================================
async def drive_marks(env, offset, marks):
    """Write CTRL at each (stream cycle, value) of `marks`, in order."""
    for when, value in sorted(marks):
        wait = offset + when - env.cycle()
        if wait > 0:
            await cycles(env.dut.clk, wait)
        await env.write(REG["CTRL"], value)


@cocotb.test()
async def enable_toggle(dut):
    """ENABLE gates frame starts only (interface specification, section 5.1).
    Radar frame 0 is kept. ENABLE falls after it, so radar frame 1 is discarded
    without a record. ENABLE rises 200 cycles after the chirp start of loop 10
    of radar frame 2, which then begins a frame at loop 11 with 11 positions
    missing. ENABLE falls at loop 20 of radar frame 3, which keeps acquiring
    until the (0, 0) of radar frame 4 ends it with 7 positions missing; that
    (0, 0) and the rest of frame 4 are discarded. ENABLE rises before radar
    frame 5, which is kept. Four records must match the model."""
    env = TopEnv(dut, seed=313)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(900_000, "ENABLE toggle")
    report = Report(env)
    await start(env, cfg, scene)

    stream = Stream(start_cycle=0, seed=313)
    marks = []
    stream.frame(samples, 1, period)
    stream.idle(4 * period)
    marks.append((stream.cycle - 2 * period, 0))
    stream.frame(samples, 1, period)
    stream.idle(4 * period)
    marks.append((stream.cycle + 10 * period + 200, CTRL_ENABLE))
    stream.frame(samples, 1, period)
    stream.idle(40_000)
    marks.append((stream.cycle + 20 * period + 200, 0))
    stream.frame(samples, 1, period, Defects(lose_last=7))
    stream.frame(samples, 1, period)
    stream.idle(40_000)
    marks.append((stream.cycle - 2 * period, CTRL_ENABLE))
    stream.frame(samples, 1, period)
    stream.idle(8 * period)

    offset = env.cycle() + 50
    sender = cocotb.start_soon(env.send(stream, offset=offset))
    await drive_marks(env, offset, marks)
    await sender
    model = env.build_model()
    await env.wait_records(len(model.started()), 400_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}, missing {[f.missing for f in model.started()]}")
    want = [(True, 0), (True, 11), (True, 7), (True, 0)]
    if [(f.kept, f.missing) for f in model.started()] != want:
        report.fail(f"model frames (kept, missing) {[(f.kept, f.missing) for f in model.started()]}, "
                    f"expected {want}, so the case missed its point")
    count, _ = await env.read(REG["FRAME_COUNT"])
    if count != len(model.started()):
        report.fail(f"FRAME_COUNT {count}, model {len(model.started())}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_enable_toggle():
    harness.run("dv.tb.test_top_ports", "enable_toggle", name="ports_enable_toggle")


# =============================================================================
# Soft reset while drop records wait for descriptors
# =============================================================================
@cocotb.test()
async def soft_reset_waiting(dut):
    """Frame 0 takes the only descriptor and four two-chirp frames find none, so
    their drop records wait. A soft reset in frame 0's processing abandons all
    five without a record (interface specification, section 10). After the
    ring is set up again, no record of the old frames may be written into the
    new ring, and the next frame must be kept as sequence 0 and match the
    model."""
    from dv.tb.test_top_probe import soft_reset_live
    env = TopEnv(dut, seed=315)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(900_000, "soft reset with records waiting")
    report = Report(env)
    await start(env, cfg, scene, count=1)
    await env.send(make_stream(POINT, cfg, samples, 1, gap=chirp_period(cfg.n_s)))
    await env.send(two_chirp_frames(cfg, samples, 4, 6))
    ring, _ = await env.read(REG["RING_STATUS"])
    drops, _ = await env.read(REG["DROP_COUNT"])
    status, _ = await env.read(REG["STATUS"])
    env.note(f"before the soft reset: RING_STATUS {ring:#x} DROP_COUNT {drops} STATUS {status:#x}")
    if ring >> 16 or drops != 4 or env.host.captures or not status & (1 << 6):
        report.fail(f"RING_STATUS {ring:#x}, DROP_COUNT {drops}, STATUS {status:#x}, "
                    f"{len(env.host.captures)} records: frame 0 is not processing with four records waiting")

    soft_at = env.cycle()
    await soft_reset_live(env, report, "records waiting")
    for name, want in (("FRAME_COUNT", 0), ("DROP_COUNT", 0), ("RING_STATUS", 0)):
        got, _ = await env.read(REG[name])
        if got != want:
            report.fail(f"{name} = {got:#x} after the soft reset, expected {want:#x}")
    status, _ = await env.read(REG["STATUS"])
    if status & ((7 << 8) | (1 << 11) | (1 << 6) | (1 << 5)):
        report.fail(f"STATUS {status:#x} after the soft reset: frames live or ring ready")
    # the model restarts at the end of the soft reset, so the set is staged again
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await cycles(dut.clk, 20_000)
    await env.host.setup()
    await env.send(make_stream(POINT, cfg, samples, 1))
    model = env.build_model()
    await env.wait_records(len(model.started()), 400_000)
    await env.idle(5_000)
    model = env.build_model()
    env.note(f"after the soft reset: {outcomes(model)}")
    records = [b for b in env.dram.write_history if b.awid == 5 and b.aw_cycle > soft_at]
    first_new = min((f.start_cycle for f in model.started()), default=None)
    stale = [b for b in records if first_new is None or b.aw_cycle < first_new]
    if stale:
        report.fail(f"{len(stale)} record writes after the soft reset before the next frame started, "
                    f"first at {stale[0].addr:#x} cycle {stale[0].aw_cycle}")
    if [(f.seq, f.kept) for f in model.started()] != [(0, True)]:
        report.fail(f"model frames after the soft reset {outcomes(model)}, expected frame 0 kept")
    if len(env.host.captures) != 1:
        report.fail(f"{len(env.host.captures)} records after the soft reset, expected 1: "
                    f"{[c.record['seq'] for c in env.host.captures]}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_soft_reset_waiting():
    harness.run("dv.tb.test_top_ports", "soft_reset_waiting", name="ports_soft_reset_waiting")


# =============================================================================
# Chirp faults at the frame edges
# =============================================================================
def edge_defects():
    return [
        # CRC on the first beat of the first chirp and the last beat of the last,
        # and the first chirp sent twice
        Defects(crc={(0, 0): 0, (31, 0): 127}, duplicate={(0, 0)}),
        # first and last position lost, so the gap ends the frame
        Defects(lose_first=1, lose_last=1),
        # last chirp short, ended by the gap
        Defects(short={(31, 0): 60}),
        # last chirp long, then its index again after the frame
        Defects(long={(31, 0): 200}, repeat_last=True),
        # counts that repeat as a duplicate
        Defects(),
    ]


@cocotb.test()
async def chirp_edges(dut):
    """Chirp faults on the first and last positions of a frame (interface
    specification, sections 5.1 and 5.3): CRC on the first and last beat, a
    repeated first chirp, lost first and last positions, a short and a long
    last chirp and a repeat of the last index after the frame, which counts as
    a duplicate of the next frame. Every frame must be kept and match the
    model, and the model's counts must show each fault."""
    env = TopEnv(dut, seed=317)
    case = dict(POINT, max_missing=4)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(1_000_000, "chirp faults at the frame edges")
    report = Report(env)
    await start(env, cfg, scene)
    stream = Stream(start_cycle=0, seed=317)
    for defects in edge_defects():
        stream.frame(samples, 1, period, defects)
        stream.idle(40_000)
    await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 400_000)
    model = env.build_model()
    counts = [(f.kept, f.crc, f.duplicate, f.missing, f.short_long) for f in model.started()]
    env.note(f"outcomes {outcomes(model)}, (kept, crc, duplicate, missing, short_long) {counts}")
    want = [(True, 2, 1, 0, 0), (True, 0, 0, 2, 0), (True, 0, 0, 0, 1), (True, 0, 0, 0, 0), (True, 0, 1, 0, 0)]
    if counts != want:
        report.fail(f"model counts {counts}, expected {want}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_chirp_edges():
    harness.run("dv.tb.test_top_ports", "chirp_edges", name="ports_chirp_edges")


# =============================================================================
# Detection cap
# =============================================================================
@cocotb.test()
async def detection_cap(dut):
    """CFAR offsets of zero with the lowest OS rank and no guard cells give a
    field scene with noise on every ADC sample more than 1,024 detections.
    The record must show DET_CAPPED with DET_COUNT 1,024 and match the model,
    whose ego stage runs on the 1,024 kept detections."""
    env = TopEnv(dut, seed=319)
    case = dict(FIELD, cfar_os_alpha=0, cfar_ca_alpha=0)
    cfg = make_config(case).copy(cfar_rank=1, cfar_guard=0)
    samples, scene = make_samples(case, cfg)
    # noise on every sample, so that few cells tie with their neighbours
    rng = np.random.default_rng(319)
    samples = np.clip(samples + rng.integers(-2_000, 2_001, size=samples.shape), -32_768, 32_767)
    env.watchdog(1_200_000, "detection cap")
    report = Report(env)
    await start(env, cfg, scene)
    await env.send(make_stream(case, cfg, samples, 1))
    await env.wait_records(1, 900_000)
    model = env.build_model()
    check_all(env, model, report, BASES)
    rec = record_of(env, 0)
    if rec is not None:
        env.note(f"record: det_count {rec['det_count']} quality {rec['quality']:#06x}")
        if rec["dropped"] or rec["det_count"] != 1024 or not rec["quality"] >> ing.Q_DET_CAPPED & 1:
            report.fail(f"record dropped {rec['dropped']} DET_COUNT {rec['det_count']} quality "
                        f"{rec['quality']:#06x}, expected kept, 1,024 and DET_CAPPED")
    finish(env, report)


@needs(FULL)
def test_ports_detection_cap():
    harness.run("dv.tb.test_top_ports", "detection_cap", name="ports_detection_cap")


# =============================================================================
# Long memory latency and heavy stalls
# =============================================================================
@cocotb.test()
async def slow_memory(dut):
    """1,500-cycle memory latency with 70 % stalls on every channel, two frames
    back to back with chirps 2,000 cycles apart, which the cube writes can
    follow with 16 bursts outstanding: both records, cubes, cell maps and
    outputs must match the model."""
    env = TopEnv(dut, seed=321, latency=1_500, stall=0.7)
    case = dict(FIELD, period=2_000, chirp_gap=8_000)
    cfg = make_config(case)
    samples, scene = make_samples(FIELD, cfg)
    env.watchdog(2_000_000, "slow memory")
    report = Report(env)
    await start(env, cfg, scene)
    await env.send(make_stream(case, cfg, samples, 2, gap=2_000))
    model = env.build_model()
    await env.wait_records(len(model.started()), 1_200_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}, outstanding at most {env.dram.stats.max_reads} reads "
             f"and {env.dram.stats.max_writes} writes")
    if len(model.kept()) != 2:
        report.fail(f"model outcomes {outcomes(model)}, expected two kept frames")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_slow_memory():
    harness.run("dv.tb.test_top_ports", "slow_memory", name="ports_slow_memory")


# =============================================================================
# CAN timestamps at the freshness limit
# =============================================================================
CAN_AGE = 1_000_000


@cocotb.test()
async def can_freshness_limit(dut):
    """CAN_MAX_AGE of 1 ms. After each frame's end the CAN values are written
    with timestamps set from the frame's T_LAST: on frame 0 the speed exactly
    CAN_MAX_AGE before T_LAST (fresh) and the yaw rate CAN_MAX_AGE + 1 after it
    (stale), on frame 1 the speed CAN_MAX_AGE + 1 before (stale) and the yaw
    rate exactly CAN_MAX_AGE after (fresh), as section 9.4 of the interface
    specification counts both sides alike. Records must match the model and
    show those freshness bits."""
    env = TopEnv(dut, seed=323)
    env.ego_timing = True
    cfg = make_config(FIELD)
    cfg.can_max_age = CAN_AGE
    samples, scene = make_samples(FIELD, cfg)
    can = scene.can(0)
    env.watchdog(600_000, "CAN at the freshness limit")
    report = Report(env)
    await start(env, cfg, scene)
    plan = [(-CAN_AGE, CAN_AGE + 1, True, False), (-CAN_AGE - 1, CAN_AGE, False, True)]
    for k, (speed_at, yaw_at, _, _) in enumerate(plan):
        await env.send(make_stream(FIELD, cfg, samples, 1, gap=200))
        frame_end = env.beat_log[-1][0]
        t_last = env.time_of(frame_end)
        if not await wait_until(env, lambda: any(r.arid < RID_CMAP and r.ar_cycle > frame_end
                                                 for r in env.dram.read_log)):
            report.fail(f"frame {k}: no cube read after the frame end")
        await env.can(can["speed"], can["yaw"], t_last + speed_at, t_last + yaw_at)
        env.note(f"frame {k}: T_LAST {t_last}, CAN speed at {speed_at:+} ns, yaw rate at {yaw_at:+} ns")
        await env.wait_records(k + 1, 400_000)
    model = env.build_model()
    check_all(env, model, report, BASES)
    for frame, (speed_at, yaw_at, speed_fresh, yaw_fresh) in zip(model.started(), plan):
        rec = record_of(env, frame.seq)
        if frame.end_cycle is None or env.time_of(frame.end_cycle) != frame.t_last:
            report.fail(f"frame {frame.seq}: T_LAST {frame.t_last} is not the time of its end")
        if rec is None:
            continue
        health = rec["ego_health"]
        seen = (bool(health & p2.H_SPEED_FRESH), bool(health & p2.H_YAW_FRESH))
        env.note(f"frame {frame.seq}: health {health:#06x}")
        if rec["t_last"] != frame.t_last:
            report.fail(f"frame {frame.seq}: record T_LAST {rec['t_last']}, the timestamps were set from "
                        f"{frame.t_last}, so the case missed its limit")
        if seen != (speed_fresh, yaw_fresh):
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected SPEED_FRESH {int(speed_fresh)} "
                        f"and YAW_FRESH {int(yaw_fresh)}")
    finish(env, report)


@needs(FULL)
def test_ports_can_freshness_limit():
    harness.run("dv.tb.test_top_ports", "can_freshness_limit", name="ports_can_freshness_limit")


# =============================================================================
# Part of a table set changed between frames, COMMIT in the middle
# =============================================================================
async def table_write(env, addr, value, tries=200):
    """A table word, written again while its staging bank is referenced or refreshed."""
    for _ in range(tries):
        if await env.write(addr, value, expect=None) == 0:
            return True
        await cycles(env.dut.clk, 500)
    return False


@cocotb.test()
async def table_swap(dut):
    """Tables changed in part between frames (interface specification, section
    4.5). After frame 0, Doppler window entries 0 to 15 and calibration word 3
    are written and COMMIT is set. A table write and a staged-register write
    while COMMIT is pending must be refused with SLVERR and raise
    IRQ.TABLE_BUSY. Frame 1 must run with the new words and the old rest.
    While frame 1 is processed, range window entries 64 to 127 are written as
    soon as the block takes them, and COMMIT is set after frame 1's record;
    frame 2 must run with those and keep the Doppler and calibration words of
    frame 1. All three frames must match the model."""
    from dv.model.config import CALIBRATION, DOPPLER_WINDOW, RANGE_WINDOW
    env = TopEnv(dut, seed=325)
    cfg = make_config(FIELD)
    samples, scene = make_samples(FIELD, cfg)
    env.watchdog(900_000, "table swap")
    report = Report(env)
    await start(env, cfg, scene)
    await env.send(make_stream(FIELD, cfg, samples, 1))
    await env.wait_records(1, 400_000)

    for i in range(16):
        if not await table_write(env, DOPPLER_WINDOW + 4 * i, 20_000):
            report.fail(f"Doppler window word {i} refused 200 times")
    if not await table_write(env, CALIBRATION + 12, (15_000 & 0xFFFF) | ((-3_000 & 0xFFFF) << 16)):
        report.fail("calibration word 3 refused 200 times")
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    await env.write(DOPPLER_WINDOW + 4 * 20, 1_000, expect=SLVERR)
    await env.write(REG["ALIAS_MARGIN"], 0x40, expect=SLVERR)
    await cycles(dut.clk, 200)
    if not env.host.irq_causes >> 5 & 1:
        status, _ = await env.read(REG["IRQ_STATUS"])
        if not status >> 5 & 1:
            report.fail(f"IRQ_STATUS {status:#x}: no TABLE_BUSY after refused writes")

    sender = cocotb.start_soon(env.send(make_stream(FIELD, cfg, samples, 1)))
    await sender
    for i in range(64, 128):
        if not await table_write(env, RANGE_WINDOW + 4 * i, 16_000 + 100 * (i - 64)):
            report.fail(f"range window word {i} refused 200 times")
    await env.wait_records(2, 400_000)
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    await env.send(make_stream(FIELD, cfg, samples, 1))
    await env.wait_records(3, 400_000)

    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    frames = model.started()
    if len(frames) == 3:
        doppler = [f.cfg.doppler_window[:17] for f in frames]
        ranges = [f.cfg.range_window[63:129] for f in frames]
        cal = [f.cfg.calibration[3] for f in frames]
        if not (doppler[1][:16] == [20_000] * 16 and doppler[1][16] == doppler[0][16] == doppler[2][16]
                and doppler[2] == doppler[1] and cal[1] == cal[2] == (15_000, -3_000) != cal[0]
                and ranges[0] == ranges[1] != ranges[2] and ranges[2][0] == ranges[0][0]):
            report.fail("the model's tables do not show the partial swaps, so the case missed its point")
    if [f.kept for f in frames] != [True] * 3:
        report.fail(f"model outcomes {outcomes(model)}, expected three kept frames")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_table_swap():
    harness.run("dv.tb.test_top_ports", "table_swap", name="ports_table_swap")


# =============================================================================
# Random mixture of frame events on a small ring
# =============================================================================
def random_events(rng, cfg, samples, period):
    """A stream of full radar frames with random chirp faults, runs of two-chirp
    frames, radar frames sent while ENABLE is 0 and idle gaps, with the CTRL
    writes that go with it."""
    stream = Stream(start_cycle=0, seed=rng.randrange(1 << 16))
    marks = []
    full = 0
    while full < 5:
        kind = rng.choice(["full", "full", "short", "disabled", "idle"])
        if kind == "full":
            chirps = [(l, 0) for l in range(cfg.n_l)]
            defects = Defects(crc={rng.choice(chirps): rng.randrange(cfg.n_s)},
                              missing={rng.choice(chirps)} if rng.random() < 0.5 else set(),
                              duplicate={rng.choice(chirps)} if rng.random() < 0.3 else set())
            stream.frame(samples, 1, period, defects)
            stream.idle(rng.choice([2 * period, 5 * period, 20_000]))
            full += 1
        elif kind == "short":
            for _ in range(rng.randrange(1, 5)):
                for loop in range(2):
                    stream.chirp(loop, 0, samples[loop, 0], period=period)
            stream.idle(2 * period)
        elif kind == "disabled":
            marks.append((stream.cycle - period // 2, 0))
            stream.frame(samples, 1, period)
            stream.idle(2 * period)
            marks.append((stream.cycle - period, CTRL_ENABLE))
        else:
            stream.idle(rng.randrange(1_000, 30_000))
    stream.idle(8 * period)
    return stream, marks


@cocotb.test()
async def random_mixture(dut):
    """Five full radar frames with a random CRC chirp and sometimes a missing
    or duplicated chirp, mixed with runs of two-chirp frames, radar frames
    sent while ENABLE is 0 and idle gaps, on a ring of four descriptors that
    the host returns 2,000 cycles late. Every frame start must yield exactly
    one record, and every record and kept frame must match the model."""
    import random
    seed = int(os.environ.get("TDBS_CASE", "331"))
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, ring_size=4)
    cfg = make_config(dict(FIELD, max_missing=2))
    samples, scene = make_samples(FIELD, cfg)
    period = chirp_period(cfg.n_s)
    stream, marks = random_events(rng, cfg, samples, period)
    env.watchdog(int(stream.cycle) + 800_000, "random mixture")
    report = Report(env)
    env.host.auto_return = False
    await start(env, cfg, scene)
    state = {"delay": 2_000}
    cocotb.start_soon(late_returns(env, state))

    offset = env.cycle() + 50
    sender = cocotb.start_soon(env.send(stream, offset=offset))
    await drive_marks(env, offset, marks)
    await sender
    model = env.build_model()
    await env.wait_records(len(model.started()), 600_000)
    await env.idle(2 * state["delay"] + 5_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    if len(env.host.history) != len(model.started()):
        report.fail(f"{len(env.host.history)} records collected for {len(model.started())} frame starts")
    if not model.kept():
        report.fail("no frame kept, so the case missed its point")
    for name in ("FRAME_COUNT", "DROP_COUNT"):
        got, _ = await env.read(REG[name])
        model.set_quiet()
        want = model.reg_read(REG[name])
        if want is not None and got != want:
            report.fail(f"{name} = {got}, model {want}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ports_random_mixture():
    harness.run("dv.tb.test_top_ports", "random_mixture", name="ports_random_331", extra_env={"TDBS_CASE": "331"})


@needs(FULL)
@long_case("a second seed of the random mixture")
def test_ports_random_mixture_seed2():
    harness.run("dv.tb.test_top_ports", "random_mixture", name="ports_random_332", extra_env={"TDBS_CASE": "332"})


# =============================================================================
# ENABLE write at the cycle of a chirp start
# =============================================================================
@cocotb.test()
async def enable_edge(dut):
    """A CTRL write takes effect in the cycle before o_s_axil_bvalid rises for
    it (interface specification, section 5.1). With ENABLE at 0, ENABLE is
    written at one cycle after another around the (0, 0) chirp start of a
    two-chirp radar frame. When the chirp start falls in the cycle before
    BVALID rises or later, the frame must begin at (0, 0) (T_START of that
    beat, 31 positions missing), otherwise at (1, 0) (30 missing). Every
    record must also match the model."""
    env = TopEnv(dut, seed=333)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(400_000, "ENABLE at a chirp start")
    report = Report(env)
    await start(env, cfg, scene)
    await env.write(REG["CTRL"], 0)
    rises = []

    async def bvalid_watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axil_bvalid.value) and (not rises or rises[-1][1] != env.cycle() - 1):
                rises.append((env.cycle(), env.cycle()))
            elif int(dut.s_axil_bvalid.value):
                rises[-1] = (rises[-1][0], env.cycle())
    cocotb.start_soon(bvalid_watch())

    trials = []
    for lead in range(-8, 3):
        stream = Stream(start_cycle=0, seed=333)
        for loop in range(2):
            stream.chirp(loop, 0, samples[loop, 0], period=period)
        stream.idle(2 * period)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(stream, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        issued = env.cycle()
        await env.write(REG["CTRL"], CTRL_ENABLE)
        logged = env.cycle()
        await sender
        rise = next(first for first, _ in rises if first >= issued)
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        trials.append((beat, rise, logged))
        await env.write(REG["CTRL"], 0)
        await cycles(dut.clk, cfg.chirp_gap + 2 * period)
    model = env.build_model()
    await env.wait_records(len(trials), 200_000)
    model = env.build_model()
    env.note(f"(chirp start, BVALID rise, logged write) {trials}")
    by_start = {c.record["t_start"]: c.record for c in env.host.captures}
    for beat, rise, logged in trials:
        want = beat >= rise - 1
        begun = env.time_of(beat) in by_start
        if begun != want:
            report.fail(f"chirp start at cycle {beat}, BVALID rise at {rise}: frame begun at (0, 0) "
                        f"{begun}, expected {want}")
    offsets = sorted({rise - beat for beat, rise, _ in trials})
    if not {0, 1, 2} <= set(offsets):
        report.fail(f"BVALID rises {offsets} cycles after the chirp starts miss the boundary")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_ports_enable_edge():
    harness.run("dv.tb.test_top_ports", "enable_edge", name="ports_enable_edge")
