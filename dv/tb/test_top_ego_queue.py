# =============================================================================
# test_top_ego_queue.py : CAN reference beside a queue with stale CAN yaw
# =============================================================================

import math

import cocotb
import numpy as np

from dv.model import pass2 as p2
from dv.scene.objects import point
from dv.scene.scene import Ego, Scene, quantize
from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_stream
from dv.tb.test_top_ego import MOUNT, FrameClock, finish, record_of
from dv.tb.units import FULL, needs

FRAME_NS = 50_000_000
HEADING_BOUND = 0.5                # degrees, ego heading target
QUEUE_SHARE = 0.5                  # smallest share of the fit list on the queue's band

# The queue's velocity over ground (m/s, vehicle frame) gives a fit whose forward speed at
# the reference point, with the radar yaw rate of the 3.7 m lever arm, equals the CAN speed.
CASE = dict(MOUNT, name="ego_queue_yaw_stale", n_s=128, n_l=128, n_tx=1, seed=104, speed=10.0,
            points=24, queue=36, queue_velocity=(0.97, -4.0), queue_rcs=(1.5, 3.0), frames=4)


# =============================================================================
# Scene
# =============================================================================
def sensor_point(scene, rho, azimuth_deg):
    """Vehicle-frame position of a point at range and azimuth from the sensor."""
    c, s = math.cos(scene.mount.yaw), math.sin(scene.mount.yaw)
    px = rho * math.cos(math.radians(azimuth_deg))
    py = rho * math.sin(math.radians(azimuth_deg))
    return scene.mount.x + c * px - s * py, scene.mount.y + s * px + c * py


def queue_world(case):
    """Stationary points and a queue of point movers, both over the field of view."""
    rng = np.random.default_rng(case["seed"])
    scene = Scene(ego=Ego(case["speed"], 0.0), seed=case["seed"])
    for _ in range(case["points"]):
        x, y = sensor_point(scene, rng.uniform(8.0, 60.0), rng.uniform(-55.0, 55.0))
        scene.add(point(x, y, rcs=float(rng.uniform(0.5, 1.5))))
    vx, vy = case["queue_velocity"]
    for _ in range(case["queue"]):
        x, y = sensor_point(scene, rng.uniform(8.0, 60.0), rng.uniform(-55.0, 55.0))
        scene.add(point(x, y, rcs=float(rng.uniform(*case["queue_rcs"])), vx=vx, vy=vy))
    return scene


def queue_sensor_velocity(world, case):
    """Sensor velocity that makes the queue look stationary, in the sensor frame."""
    c, s = math.cos(world.mount.yaw), math.sin(world.mount.yaw)
    qx, qy = case["queue_velocity"]
    vx, vy = world.sensor_velocity()
    return vx - (c * qx + s * qy), vy - (-s * qx + c * qy)


def band_count(entries, velocity):
    u_x, u_y = int(round(velocity[0] * 256)), int(round(velocity[1] * 256))
    return int(p2.residual_ok(entries, u_x, u_y, p2.tolerance(u_x, u_y)).sum())


def heading_error(heading, truth):
    """Degrees from a 16-bit heading to the heading of a velocity, wrapped."""
    return (heading * 360 / 65536 - math.degrees(math.atan2(truth[1], truth[0])) + 180) % 360 - 180


def without_reference(frame, speed):
    """The frame's fit with no reference, as before the CAN reference existed, and
    whether it would pass the CAN speed gate."""
    cfg = frame.cfg
    prediction = p2.can_velocity(cfg, {"speed": speed, "yaw": 0}, 0)[:2]
    entries = p2.fit_list(cfg, list(frame.expect_pass1().detections()), prediction)
    plain = p2.radar_fit(entries, frame.seq)
    if not plain.valid:
        return entries, None, False
    yaw = p2.radar_yaw(cfg, plain.vx, plain.vy)
    forward = p2.forward_speed(cfg, plain.vx, plain.vy, 0 if yaw is None else yaw)
    passes = abs(forward - p2.signed(speed, 32)) <= 256 * cfg.ego_gate
    return entries, plain, passes


# =============================================================================
# Run
# =============================================================================
async def run_queue(env, case):
    """Frames FRAME_NS apart; only the CAN speed pair is written, so CAN yaw stays stale."""
    cfg = make_config(case)
    world = queue_world(case)
    clock = FrameClock(env)
    env.watchdog(700_000 * case["frames"] + 200_000, case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    speed = world.can(0)["speed"]
    start = None
    for k in range(case["frames"]):
        if start is None:
            start = clock.time_of(env.cycle())
        else:
            await clock.advance_to(start + k * FRAME_NS)
        now = clock.time_of(env.cycle())
        await env.write(REG["CAN_SPEED_TS_LO"], now & 0xFFFF_FFFF)
        await env.write(REG["CAN_SPEED_TS_HI"], now >> 32)
        await env.write(REG["CAN_SPEED"], speed)
        scene = world.moved(k * FRAME_NS * 1e-9, seed=case["seed"] + k)
        samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
        await env.send(make_stream(dict(case, frames=1), cfg, samples, 1))
        await env.wait_records(k + 1, 900_000)
    return env.build_model(), world, cfg


# =============================================================================
# Case
# =============================================================================
@cocotb.test()
async def queue_yaw_stale(dut):
    """CAN speed fresh and CAN yaw stale from reset beside a queue that matches the CAN
    speed at the reference point: no frame is GOOD with a heading beyond 0.5 degrees."""
    case = CASE
    env = TopEnv(dut, seed=case["seed"])
    model, world, cfg = await run_queue(env, case)
    report = Report(env)
    check_all(env, model, report, BASES)
    truth = world.sensor_velocity()
    queue_truth = queue_sensor_velocity(world, case)
    kept = model.kept()
    if len(kept) != case["frames"]:
        report.fail(f"{len(kept)} frames kept, expected {case['frames']}")
    for n, frame in enumerate(kept):
        ego = frame._expect["pass2"]["ego"]
        entries, plain, passes = without_reference(frame, world.can(0)["speed"])
        on_queue = band_count(entries, queue_truth)
        plain_error = None if plain is None else heading_error(p2.speed_heading(plain.vx, plain.vy)[1], truth)
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        error = heading_error(rec["ego_heading"], truth)
        env.note(f"frame {frame.seq}: health {health:#06x}, heading error {error:+.3f} deg, "
                 f"{on_queue} of {len(entries)} fit entries on the queue, fit without a reference "
                 f"{'invalid' if plain is None else f'{plain_error:+.2f} deg'}"
                 f"{', within the CAN speed gate' if passes else ''}")

        # the scene shows the case
        if n == 0 and (ego.health & (p2.H_SPEED_FRESH | p2.H_YAW_FRESH | p2.H_PRED_CAN)
                       != p2.H_SPEED_FRESH | p2.H_PRED_CAN or not ego.good or not ego.fit.near[0]):
            report.fail(f"frame {frame.seq}: model health {ego.health:#06x}, expected a GOOD result "
                        f"against the CAN reference with CAN speed fresh and CAN yaw stale")
        if n == 0 and not (passes and abs(plain_error) > HEADING_BOUND):
            report.fail(f"frame {frame.seq}: without a reference no fit on the queue passes the CAN "
                        f"speed gate, so the case cannot show the fault")
        if on_queue < QUEUE_SHARE * len(entries):
            report.fail(f"frame {frame.seq}: {on_queue} of {len(entries)} fit entries on the queue, "
                        f"below {QUEUE_SHARE:.0%}")

        # record against the scene
        if not health & p2.H_SPEED_FRESH or health & p2.H_YAW_FRESH:
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected CAN speed fresh and CAN yaw stale")
        if health & p2.H_GOOD and abs(error) > HEADING_BOUND:
            report.fail(f"frame {frame.seq}: GOOD ({health:#06x}) with a heading error of {error:+.3f} deg, "
                        f"bound {HEADING_BOUND} deg")
    finish(env, report)


# =============================================================================
# pytest entry
# =============================================================================
@needs(FULL)
def test_ego_queue_yaw_stale():
    harness.run("dv.tb.test_top_ego_queue", "queue_yaw_stale", name="ego_queue_yaw_stale")
