# =============================================================================
# test_top_corner.py : Doppler alias crossing and points along the velocity
# =============================================================================

import math

import cocotb
import numpy as np

from dv.model import pass2 as p2
from dv.scene.objects import point
from dv.scene.scene import quantize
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


AHEAD = {"name": "ahead", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 113, "field": True}
# ranges along the vehicle x axis from the sensor, in metres
AHEAD_RANGES = (20.0, 45.0)
# A speed of exactly ten Doppler bins puts the points ahead on x = +1. A
# fitted speed below the true one puts them above 1, so DBS_XTOL is raised to
# 3 %, and DBS_ATOL is widened for the coarse azimuth of one TX.
AHEAD_BINS = 10
AHEAD_XTOL = 0x400
AHEAD_ATOL = 0x600
TURN = 65536
DEGREE = TURN / 360


@cocotb.test()
async def velocity_direction(dut):
    """Stationary points straight ahead of the sensor along the velocity
    (x = +1) beside a field of stationary points. The frame matches the
    model, and the points' cells are mapped by DBS close to the heading."""
    env = TopEnv(dut, seed=113)
    cfg = make_config(AHEAD)
    cfg.dbs_atol = AHEAD_ATOL
    cfg.dbs_xtol = AHEAD_XTOL
    speed = AHEAD_BINS * cfg.vel_span / cfg.n_d / 65536
    case = dict(AHEAD, speed=speed)
    _, scene = make_samples(case, cfg)
    for distance in AHEAD_RANGES:
        scene.add(point(scene.mount.x + distance, scene.mount.y, rcs=2.0))
    samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
    env.watchdog(800_000, "velocity direction")
    await start(env, cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(case, cfg, samples, 1))
    await env.wait_records(1, 600_000)
    model = env.build_model()
    report = Report(env)
    check_all(env, model, report, BASES)
    if len(model.kept()) != 1:
        report.fail(f"{len(model.kept())} frames kept, expected 1")

    # The velocity lies along the vehicle x axis, at -yaw in the sensor frame.
    # Near x = 1 the DBS angle moves by acos(v_true / v_fit), so the points may
    # lie that far from the heading, plus a degree.
    heading = -round(scene.mount.yaw / (2 * np.pi) * TURN)
    n_fft = 1 << (cfg.n_s - 1).bit_length()
    column = -AHEAD_BINS % cfg.n_d
    for frame in model.kept():
        mapped = frame._expect["pass2"]["map"]
        fit = frame._expect["pass2"]["ego"].speed / 65536
        bound = (math.degrees(math.acos(min(1.0, speed / fit))) + 1.0) * DEGREE
        det = (np.asarray(frame._expect["pass1"].words, dtype=np.int64) >> 31) & 1 == 1
        mapped_ahead = []
        for distance in AHEAD_RANGES:
            centre = round(scene.radar.range_bin(distance, n_fft))
            for row in range(centre - 1, centre + 2):
                if det[row, column] and mapped.dbs[row, column]:
                    off = (int(mapped.theta_out[row, column]) - heading + TURN // 2) % TURN - TURN // 2
                    mapped_ahead.append((row, off))
        env.note(f"fit {fit:.3f} m/s for {speed:.3f} m/s, bound {bound / DEGREE:.2f} degrees, "
                 f"DBS cells ahead (row, offset): {mapped_ahead}")
        if not mapped_ahead:
            report.fail("no cell of the points ahead was mapped by DBS, so x = +1 was not reached")
        wide = [(row, off) for row, off in mapped_ahead if abs(off) > bound]
        if wide:
            report.fail(f"points ahead mapped more than {bound / DEGREE:.2f} degrees from the heading: {wide}")
    for cap in env.host.captures:
        if not cap.record["ego_health"] & p2.H_GOOD:
            report.fail(f"ego health {cap.record['ego_health']:#06x} not GOOD, so no DBS azimuth was used")
    finish(env, report)


@needs(FULL)
def test_velocity_direction():
    harness.run("dv.tb.test_top_corner", "velocity_direction", name="corner_velocity_direction")
