# =============================================================================
# test_top_ego.py : ego corner cases through the whole block
# =============================================================================

import math

import cocotb
import numpy as np

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.scene.objects import point, vehicle
from dv.scene.scene import field_scene, quantize
from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import TIME_BASE, TIME_STEP, CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_stream
from dv.tb.units import FULL, needs

FRAME_NS = 50_000_000
STALE_NS = 1_000_000_000
AHEAD_NS = 20_000_000              # CAN timestamp after the write, beyond the frame end
HEADING_BOUND = 0.5                # degrees, section 9.5.7
MOVER_SHARE = 0.55

# The scene's mount is the scene generator's default (3.7 m, 0.9 m, 45 degrees)
MOUNT = {"mount_x": 947, "mount_y": 230, "mount_yaw": 8192}

CASES = {
    "stale_can": dict(MOUNT, name="ego_stale_can", n_s=128, n_l=64, n_tx=1, seed=61,
                      speed=10.0, yaw_rate=0.1, frames=3),
    "jam": dict(MOUNT, name="ego_jam_stale", n_s=128, n_l=32, n_tx=1, seed=62,
                speed=10.0, yaw_rate=0.0, jam_speed=4.0, points=12, cars=10, frames=3,
                frame_ms=(0, 50, 1050)),
    "turn": dict(MOUNT, name="ego_turn_yaw_stale", n_s=128, n_l=32, n_tx=1, seed=63,
                 speed=14.0, yaw_rate=0.2, frames=4),
    "jam_speed": dict(MOUNT, name="ego_jam_speed_fresh", n_s=128, n_l=32, n_tx=1, seed=65,
                      speed=10.0, yaw_rate=0.0, jam_speed=4.0, points=12, cars=0, jam_points=48,
                      frames=1),
    "can_ahead": dict(MOUNT, name="ego_can_ahead", n_s=128, n_l=32, n_tx=1, seed=65,
                      speed=10.0, yaw_rate=0.1, frames=1),
}


# =============================================================================
# Scenes
# =============================================================================
def make_scene(case):
    """Stationary points over the field of view; beside a jam, few points and many cars."""
    if "jam_speed" in case:
        scene = field_scene(seed=case["seed"], speed=case["speed"], yaw_rate=case["yaw_rate"],
                            points=case["points"], movers=0)
        rng = np.random.default_rng(case["seed"])
        for i in range(case["cars"]):
            scene.add(vehicle(6.0 + 6.5 * i, 4.0, vx=case["jam_speed"], vy=0.0, rng=rng))
        # point movers at the jam speed spread over the field of view
        c, s = math.cos(scene.mount.yaw), math.sin(scene.mount.yaw)
        for _ in range(case.get("jam_points", 0)):
            rho, theta = rng.uniform(8.0, 60.0), math.radians(rng.uniform(-55.0, 55.0))
            x = scene.mount.x + rho * (c * math.cos(theta) - s * math.sin(theta))
            y = scene.mount.y + rho * (s * math.cos(theta) + c * math.sin(theta))
            scene.add(point(float(x), float(y), rcs=1.0, vx=case["jam_speed"]))
    else:
        scene = field_scene(seed=case["seed"], speed=case["speed"], yaw_rate=case["yaw_rate"])
    return scene


def can_plan(case):
    """(speed age, yaw age) in ns of the CAN values written before each frame.

    A negative age puts the timestamp after the write.
    """
    frames = case["frames"]
    if case["name"] in ("ego_stale_can", "ego_jam_stale"):
        return [(0, 0)] + [(STALE_NS, STALE_NS)] * (frames - 1)
    if case["name"] == "ego_jam_speed_fresh":
        return [(0, STALE_NS)] * frames
    if case["name"] == "ego_can_ahead":
        return [(-AHEAD_NS, -AHEAD_NS)] * frames
    return [(0, 0)] + [(0, STALE_NS)] * (frames - 1)


def frame_times(case):
    """Frame start times in ns from the first frame; 50 ms apart unless the case says."""
    if "frame_ms" in case:
        return [ms * 1_000_000 for ms in case["frame_ms"]]
    return [k * FRAME_NS for k in range(case["frames"])]


def mover_share(frame, truth):
    """Share of the frame's fit list off the true stationary band."""
    cfg = frame.cfg
    prediction = (int(round(truth[0] * 65536)), int(round(truth[1] * 65536)))
    entries = p2.fit_list(cfg, list(frame.expect_pass1().detections()), prediction)
    if len(entries) == 0:
        return 0.0, 0
    u_x, u_y = int(round(truth[0] * 256)), int(round(truth[1] * 256))
    stationary = p2.residual_ok(entries, u_x, u_y, p2.tolerance(u_x, u_y))
    return 1.0 - float(stationary.mean()), len(entries)


def jam_velocity(scene, jam_speed):
    """Sensor velocity that makes the jam look stationary, in the sensor frame (Q8.16 m/s)."""
    c, s = math.cos(scene.mount.yaw), math.sin(scene.mount.yaw)
    vx, vy = scene.sensor_velocity()
    return int(round((vx - c * jam_speed) * 65536)), int(round((vy + s * jam_speed) * 65536))


def heading_error(phi, phi_true):
    """Degrees between two 24-bit angles, wrapped."""
    return ((phi - phi_true + (1 << 23)) % (1 << 24) - (1 << 23)) * 360 / (1 << 24)


# =============================================================================
# Time
# =============================================================================
class FrameClock:
    """Moves the block's time input on between frames, as at 20 frames a second."""

    def __init__(self, env):
        self.env = env
        self.jumps = []            # (cycle, offset in ns after that cycle)
        env.time_of = self.time_of

    def time_of(self, cycle):
        offset = 0
        for when, total in self.jumps:
            if cycle > when:
                offset = total
        return TIME_BASE + TIME_STEP * cycle + offset

    async def advance_to(self, when):
        cycle = self.env.cycle()
        step = max(0, when - self.time_of(cycle))
        total = (self.jumps[-1][1] if self.jumps else 0) + step
        self.env.dut.time_base.value = TIME_BASE + total
        self.jumps.append((cycle, total))
        # nothing samples the time in the cycles around the jump
        await self.env.idle(8)


async def run_scene(env, case):
    """Frames of one scene, FRAME_NS apart, each after its CAN write."""
    cfg = make_config(case)
    scene = make_scene(case)
    samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
    clock = FrameClock(env)
    env.can_written = []
    env.watchdog(400_000 * case["frames"] + 200_000, case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    can = scene.can(0)
    start = None
    for k, (speed_age, yaw_age) in enumerate(can_plan(case)):
        if start is None:
            start = clock.time_of(env.cycle())
        else:
            await clock.advance_to(start + frame_times(case)[k])
        now = clock.time_of(env.cycle())
        await env.can(can["speed"], can["yaw"], now - speed_age, now - yaw_age)
        env.can_written.append((now - speed_age, now - yaw_age))
        await env.send(make_stream(dict(case, frames=1), cfg, samples, 1))
        await env.wait_records(k + 1, 900_000)
    model = env.build_model()
    return model, scene, cfg


def record_of(env, seq):
    return next(c.record for c in env.host.captures if c.record["seq"] == seq)


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


# =============================================================================
# Cases
# =============================================================================
@cocotb.test()
async def stale_can(dut):
    """CAN fresh on the first frame and stale after it while the radar fit is good: GOOD on every frame."""
    case = CASES["stale_can"]
    env = TopEnv(dut, seed=case["seed"])
    model, scene, cfg = await run_scene(env, case)
    report = Report(env)
    # pass 2 is expected after the cube check, which may rebase pass 1 on the block's cube
    check_all(env, model, report, BASES)
    truth = math.hypot(*scene.sensor_velocity())
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    for frame in kept:
        ego = frame._expect["pass2"]["ego"]
        if not (ego.fit.valid and ego.good):
            report.fail(f"frame {frame.seq}: the model's fit is not valid and good "
                        f"(health {ego.health:#06x}), so the scene does not show the case")
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        error = rec["ego_speed"] / 65536 - truth
        env.note(f"frame {frame.seq}: health {health:#06x}, speed error {error:+.3f} m/s")
        stale = frame is not kept[0]
        if not health & p2.H_GOOD or (stale and health & (p2.H_SPEED_FRESH | p2.H_YAW_FRESH)):
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected GOOD"
                        + (" with both CAN values stale" if stale else ""))
        if abs(error) * 256 > cfg.ego_gate:
            report.fail(f"frame {frame.seq}: GOOD with a speed error of {error:+.3f} m/s against the scene")
    finish(env, report)


@cocotb.test()
async def jam_stale(dut):
    """Beside a jam of 60 % movers with CAN stale, no frame is GOOD with an error beyond the gate."""
    case = CASES["jam"]
    env = TopEnv(dut, seed=case["seed"])
    model, scene, cfg = await run_scene(env, case)
    report = Report(env)
    # pass 2 is expected after the cube check, which may rebase pass 1 on the block's cube
    check_all(env, model, report, BASES)
    truth = scene.sensor_velocity()
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    good_stale = 0
    for n, frame in enumerate(kept):
        share, entries = mover_share(frame, truth)
        if share < MOVER_SHARE:
            report.fail(f"frame {frame.seq}: {share:.0%} of {entries} fit entries are movers, "
                        f"below the scene's {MOVER_SHARE:.0%}")
        ego = frame._expect["pass2"]["ego"]
        good_stale += n > 0 and ego.good
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        speed = rec["ego_speed"] / 65536
        heading = rec["ego_heading"] * 2 * math.pi / 65536
        error = abs(speed * math.cos(heading) - truth[0]) + abs(speed * math.sin(heading) - truth[1])
        env.note(f"frame {frame.seq}: {share:.0%} movers of {entries}, health {health:#06x}, "
                 f"velocity error {error:.3f} m/s")
        if health & p2.H_GOOD and abs(speed - math.hypot(*truth)) * 256 > cfg.ego_gate:
            report.fail(f"frame {frame.seq}: GOOD ({health:#06x}) at {speed:.3f} m/s, "
                        f"the scene moves at {math.hypot(*truth):.3f} m/s")
    if not good_stale:
        report.fail("the model reports no stale frame GOOD, so the gate is not exercised")
    finish(env, report)


@cocotb.test()
async def jam_speed_fresh(dut):
    """Beside a jam with CAN speed fresh, CAN yaw stale and no kept result, no GOOD fit beyond the gate."""
    # imported here because the queue case imports this module
    from dv.tb.test_top_ego_queue import band_count, without_reference

    case = CASES["jam_speed"]
    env = TopEnv(dut, seed=case["seed"])
    model, scene, cfg = await run_scene(env, case)
    report = Report(env)
    # pass 2 is expected after the cube check, which may rebase pass 1 on the block's cube
    check_all(env, model, report, BASES)
    truth = scene.sensor_velocity()
    truth_speed = math.hypot(*truth)
    truth_q16 = (int(round(truth[0] * 65536)), int(round(truth[1] * 65536)))
    jam = jam_velocity(scene, case["jam_speed"])
    v_c = p2.signed(scene.can(0)["speed"], 32)
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    for frame in kept:
        share, entries = mover_share(frame, truth)
        if share < MOVER_SHARE:
            report.fail(f"frame {frame.seq}: {share:.0%} of {entries} fit entries are movers, "
                        f"below the scene's {MOVER_SHARE:.0%}")
        ego = frame._expect["pass2"]["ego"]
        beyond = ego.fit.valid and abs(ego.fit.forward - v_c) > 256 * cfg.ego_gate
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        speed = rec["ego_speed"] / 65536
        env.note(f"frame {frame.seq}: {share:.0%} movers of {entries}, health {health:#06x}, "
                 f"model f^F {ego.fit.forward and ego.fit.forward / 65536} m/s, speed {speed:.3f} m/s")
        if not health & p2.H_SPEED_FRESH or health & p2.H_YAW_FRESH:
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected CAN speed fresh and CAN yaw stale")
        if beyond and (ego.good or not ego.health & p2.H_DISAGREE):
            report.fail(f"frame {frame.seq}: model health {ego.health:#06x}, the fit's forward speed "
                        f"{ego.fit.forward / 65536:.3f} m/s is beyond the gate of the CAN speed")
        if health & p2.H_GOOD and abs(speed - truth_speed) * 256 > cfg.ego_gate:
            report.fail(f"frame {frame.seq}: GOOD ({health:#06x}) at {speed:.3f} m/s, "
                        f"the scene moves at {truth_speed:.3f} m/s")

        # the same fit list without a reference lands on the jam
        fit_entries, plain, _ = without_reference(frame, scene.can(0)["speed"])
        if plain is None:
            report.fail(f"frame {frame.seq}: the fit without a reference is not valid, "
                        f"so the jam does not win")
            continue
        to_jam = abs(plain.vx - jam[0]) + abs(plain.vy - jam[1])
        to_truth = abs(plain.vx - truth_q16[0]) + abs(plain.vy - truth_q16[1])
        env.note(f"frame {frame.seq}: fit without a reference ({plain.vx / 65536:+.3f}, "
                 f"{plain.vy / 65536:+.3f}) m/s, {to_jam / 65536:.3f} m/s from the jam and "
                 f"{to_truth / 65536:.3f} m/s from the scene, "
                 f"{band_count(fit_entries, (jam[0] / 65536, jam[1] / 65536))} of {len(fit_entries)} "
                 f"entries on the jam")
        if not (to_jam < to_truth and to_truth > 256 * p2.lever_gate(cfg)):
            report.fail(f"frame {frame.seq}: the fit without a reference lies {to_jam / 65536:.3f} m/s "
                        f"from the jam and {to_truth / 65536:.3f} m/s from the scene, so the jam "
                        f"does not win")
    finish(env, report)


@cocotb.test()
async def can_ahead(dut):
    """CAN written with a timestamp after the frame end is fresh: CAN_STALE clear and GOOD."""
    case = CASES["can_ahead"]
    env = TopEnv(dut, seed=case["seed"])
    model, scene, cfg = await run_scene(env, case)
    report = Report(env)
    # pass 2 is expected after the cube check, which may rebase pass 1 on the block's cube
    check_all(env, model, report, BASES)
    truth = math.hypot(*scene.sensor_velocity())
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    for frame, (ts_speed, ts_yaw) in zip(kept, env.can_written):
        if not frame.t_last < min(ts_speed, ts_yaw) <= max(ts_speed, ts_yaw) <= frame.t_last + cfg.can_max_age:
            report.fail(f"frame {frame.seq}: CAN timestamps {ts_speed}, {ts_yaw} not within "
                        f"CAN_MAX_AGE after the frame end {frame.t_last}")
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        error = rec["ego_speed"] / 65536 - truth
        env.note(f"frame {frame.seq}: CAN {ts_speed - frame.t_last} ns after the frame end, "
                 f"health {health:#06x}, quality {rec['quality']:#06x}, speed error {error:+.3f} m/s")
        if rec["quality"] & (1 << ing.Q_CAN_STALE):
            report.fail(f"frame {frame.seq}: CAN_STALE set with both timestamps within CAN_MAX_AGE")
        wanted = p2.H_GOOD | p2.H_SPEED_FRESH | p2.H_YAW_FRESH | p2.H_PRED_CAN
        if health & wanted != wanted:
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected GOOD, both CAN values "
                        f"fresh and the unwrap predicted from CAN")
        if abs(error) * 256 > cfg.ego_gate:
            report.fail(f"frame {frame.seq}: speed error {error:+.3f} m/s against the scene")
    finish(env, report)


@cocotb.test()
async def turn_yaw_stale(dut):
    """Constant-radius turn with CAN yaw stale: grid heading within 0.5 degrees of the turn."""
    case = CASES["turn"]
    env = TopEnv(dut, seed=case["seed"])
    model, scene, cfg = await run_scene(env, case)
    report = Report(env)
    # pass 2 is expected after the cube check, which may rebase pass 1 on the block's cube
    check_all(env, model, report, BASES)
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    t_first = kept[0].t_last if kept else 0
    for n, frame in enumerate(kept):
        out = frame._expect["pass2"]
        ego = out["ego"]
        phi_true = 256 * cfg.mount_yaw + round(case["yaw_rate"] * (frame.t_last - t_first) * 1e-9
                                               * (1 << 24) / (2 * math.pi))
        error = heading_error(out["pose"][2], phi_true)
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        env.note(f"frame {frame.seq}: health {health:#06x}, yaw {ego.yaw / 65536:+.4f} rad/s, "
                 f"grid heading error {error:+.3f} deg")
        if not ego.good:
            report.fail(f"frame {frame.seq}: the model's result is not GOOD ({ego.health:#06x})")
        if n and not health & p2.H_YAW_RADAR:
            report.fail(f"frame {frame.seq}: health {health:#06x} without YAW_RADAR while CAN yaw is stale")
        if abs(error) > HEADING_BOUND:
            report.fail(f"frame {frame.seq}: grid heading {error:+.3f} deg off the turn, "
                        f"bound {HEADING_BOUND} deg")
    finish(env, report)


# =============================================================================
# pytest entries
# =============================================================================
@needs(FULL)
def test_ego_stale_can():
    harness.run("dv.tb.test_top_ego", "stale_can", name="ego_stale_can")


@needs(FULL)
def test_ego_jam_stale():
    harness.run("dv.tb.test_top_ego", "jam_stale", name="ego_jam_stale")


@needs(FULL)
def test_ego_turn_yaw_stale():
    harness.run("dv.tb.test_top_ego", "turn_yaw_stale", name="ego_turn_yaw_stale")


@needs(FULL)
def test_ego_jam_speed_fresh():
    harness.run("dv.tb.test_top_ego", "jam_speed_fresh", name="ego_jam_speed_fresh")


@needs(FULL)
def test_ego_can_ahead():
    harness.run("dv.tb.test_top_ego", "can_ahead", name="ego_can_ahead")
