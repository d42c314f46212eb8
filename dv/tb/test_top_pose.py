# =============================================================================
# test_top_pose.py : grid pose sources and CAN-speed prediction at the top
# =============================================================================

import dataclasses
import math

import cocotb
import numpy as np

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.scene.objects import point
from dv.scene.scene import Scene, Ego, field_scene, quantize
from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_stream
from dv.tb.test_top_ego import MOUNT, FrameClock, finish, record_of
from dv.tb.units import FULL, needs

STALE_NS = 2_000_000_000
CAN_OFF = 4 << 16                  # CAN speed error that fails the ego gate, Q16.16 m/s
ALIGN_CELLS = 2.0                  # grid alignment bound, section 9.13
POSE_CELLS = 1.0                   # pose bound against the true sensor position, section 9.13
TARGET_RANGE = 15.0                # largest target range of the alignment bound, m
SPEED_ERROR = 0.1                  # ego speed target, m/s
SEARCH_CELLS = 10                  # half width of the window searched for the target's peak
SHIFT_CELLS = 8                    # largest window move between two frames that is searched

CASES = {
    "aligned": dict(MOUNT, name="pose_grid_aligned", n_s=512, n_l=32, n_tx=1, seed=72,
                    speed=10.0, frames=6, not_good=(2, 3, 4), range_bin=0x6400,
                    grid_decay=0x0400, target=(10.0, 35.0), target_rcs=3.0, points=48,
                    convoy=40, convoy_speed=4.0),
    "fast": dict(MOUNT, name="pose_fast_yaw_stale", n_s=128, n_l=128, n_tx=1, seed=81,
                 speed=25.0, frames=4, stale_yaw=0.2),
    "restart": dict(MOUNT, name="pose_none_restart", n_s=128, n_l=32, n_tx=1, seed=91,
                    speed=10.0, frame_ms=(0, 50, 100, 1200, 1250, 1300), stale=(0, 2, 3), blind=(2, 3),
                    sparse=2, can_off=(5,), sources=("NONE", "RESULT", "KEPT", "NONE", "RESULT", "CAN"),
                    grid_starts=(0, 3)),
    "can_start": dict(MOUNT, name="pose_can_grid_start", n_s=128, n_l=32, n_tx=1, seed=93,
                      speed=10.0, frame_ms=(0, 50, 100), can_off=(0, 1),
                      sources=("CAN", "CAN", "RESULT"), grid_starts=(0,)),
}
POSE_QUALITY = (1 << ing.Q_POSE_CAN) | (1 << ing.Q_POSE_KEPT)
SOURCE_BIT = {"NONE": 0, "RESULT": 0, "CAN": 1 << ing.Q_POSE_CAN, "KEPT": 1 << ing.Q_POSE_KEPT}


# =============================================================================
# Scenes
# =============================================================================
def sensor_point(scene, rho, azimuth_deg):
    """Vehicle-frame position of a point at range and azimuth from the sensor."""
    c, s = math.cos(scene.mount.yaw), math.sin(scene.mount.yaw)
    px = rho * math.cos(math.radians(azimuth_deg))
    py = rho * math.sin(math.radians(azimuth_deg))
    return scene.mount.x + c * px - s * py, scene.mount.y + s * px + c * py


def aligned_world(case):
    """A strong fixed target, stationary points around it and a convoy of movers.

    The stationary points are hidden on the frames meant to be not good, which
    leaves the convoy to win the consensus against the CAN reference.
    """
    rng = np.random.default_rng(case["seed"])
    scene = Scene(ego=Ego(case["speed"], 0.0), seed=case["seed"])
    target = sensor_point(scene, *case["target"])
    field = []
    while len(field) < case["points"]:
        x, y = sensor_point(scene, rng.uniform(8.0, 60.0), rng.uniform(-55.0, 55.0))
        if math.hypot(x - target[0], y - target[1]) > 3.0:
            field += point(x, y, rcs=float(rng.uniform(0.5, 1.5)))
    convoy = []
    for _ in range(case["convoy"]):
        x, y = sensor_point(scene, rng.uniform(10.0, 60.0), rng.uniform(-55.0, 5.0))
        convoy += point(x, y, vx=case["convoy_speed"])
    return scene, target, point(*target, rcs=case["target_rcs"]), field, convoy


def sensor_position(world, time):
    """World position of the sensor after `time` seconds, in metres."""
    x0, y0, heading = world.vehicle_pose(time)
    c, s = math.cos(heading), math.sin(heading)
    return x0 + c * world.mount.x - s * world.mount.y, y0 + s * world.mount.x + c * world.mount.y


def frame_ms(case):
    return case.get("frame_ms", tuple(50 * k for k in range(case.get("frames", 1))))


def frame_scenes(case):
    """The scene of every frame, moved on to the frame's time."""
    scenes = []
    if case["name"] == "pose_grid_aligned":
        world, _, target, field, convoy = aligned_world(case)
        for k, ms in enumerate(frame_ms(case)):
            scene = dataclasses.replace(world, scatterers=[])
            scene.add(target)
            if k not in case["not_good"]:
                scene.add(field)
            scene.add(convoy)
            scenes.append(scene.moved(ms / 1000, seed=case["seed"] + k))
        return world, scenes
    world = field_scene(seed=case["seed"], speed=case["speed"], yaw_rate=0.0)
    for k, ms in enumerate(frame_ms(case)):
        scene = world.moved(ms / 1000, seed=case["seed"] + k)
        # a sensor that sees almost nothing makes no valid fit
        if k in case.get("blind", ()):
            scene.scatterers = scene.scatterers[:case["sparse"]]
        scenes.append(scene)
    return world, scenes


def can_plan(case, world):
    """(speed, yaw, speed age, yaw age) of the CAN values written before each frame."""
    can = world.can(0)
    plan = []
    for k in range(len(frame_ms(case))):
        if case["name"] == "pose_fast_yaw_stale":
            yaw = int(round(case["stale_yaw"] * 65536)) & 0xFFFF_FFFF
            plan.append((can["speed"], yaw, 0, STALE_NS))
        elif k in case.get("stale", ()):
            plan.append((can["speed"], can["yaw"], STALE_NS, STALE_NS))
        elif k in case.get("can_off", ()):
            plan.append((can["speed"] + CAN_OFF, can["yaw"], 0, 0))
        else:
            plan.append((can["speed"], can["yaw"], 0, 0))
    return plan


async def run_pose(env, case):
    """Every frame after its own CAN write, at the case's frame times."""
    cfg = make_config(case)
    cfg.range_bin = case.get("range_bin", cfg.range_bin)
    cfg.grid_decay = case.get("grid_decay", cfg.grid_decay)
    world, scenes = frame_scenes(case)
    clock = FrameClock(env)
    env.watchdog(700_000 * len(scenes) + 200_000, case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    start = None
    for k, (scene, (speed, yaw, speed_age, yaw_age)) in enumerate(zip(scenes, can_plan(case, world))):
        if start is None:
            start = clock.time_of(env.cycle())
        else:
            await clock.advance_to(start + frame_ms(case)[k] * 1_000_000)
        now = clock.time_of(env.cycle())
        await env.can(speed, yaw, now - speed_age, now - yaw_age)
        samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
        await env.send(make_stream(dict(case, frames=1), cfg, samples, 1))
        await env.wait_records(k + 1, 900_000)
    model = env.build_model()
    return model, world, cfg


def check_pose_sources(env, report, case, kept):
    """POSE_CAN and POSE_KEPT of every record against the model, 0 on a grid start
    and naming the pose source on every frame whose grid pass moves the pose."""
    for n, (frame, source) in enumerate(zip(kept, case["sources"])):
        out = frame._expect["pass2"]
        ego = out["ego"]
        if ego.pose_src != getattr(p2, f"POSE_{source}"):
            report.fail(f"frame {frame.seq}: model POSE_SRC {ego.pose_src} (health {ego.health:#06x}), "
                        f"the case is meant to give {source}")
        start = n in case["grid_starts"]
        if out["pose_advanced"] == start:
            report.fail(f"frame {frame.seq}: the model {'moves' if out['pose_advanced'] else 'starts'} "
                        f"the grid pose, the case is meant to {'start' if start else 'move'} it")
        quality = record_of(env, frame.seq)["quality"]
        model_bits = frame.expect_record().quality & POSE_QUALITY
        want = 0 if start else SOURCE_BIT[source]
        env.note(f"frame {frame.seq}: pose {source}, {'grid start' if start else 'pose moved'}, "
                 f"quality {quality:#06x}")
        if quality & POSE_QUALITY != model_bits:
            report.fail(f"frame {frame.seq}: POSE_CAN and POSE_KEPT {quality & POSE_QUALITY:#06x}, "
                        f"the model's {model_bits:#06x}")
        if quality & POSE_QUALITY != want:
            report.fail(f"frame {frame.seq}: POSE_CAN and POSE_KEPT {quality & POSE_QUALITY:#06x}, expected "
                        f"{want:#06x} for pose {source} on a {'grid start' if start else 'frame that moves the pose'}")


def check_kept(model, report, count):
    kept = model.kept()
    if len(kept) != count:
        report.fail(f"{len(kept)} frames kept, expected {count}")
    return kept


def captured_grid(env, seq):
    capture = next(c for c in env.host.captures if c.record["seq"] == seq)
    return np.frombuffer(capture.grid, dtype="<u2").reshape(256, 256)


def origin(pose):
    return (pose[0] >> 16) - 128, (pose[1] >> 16) - 128


def window_move(before, after, decay):
    """Move of the grid window between two frames, found from the grids alone.

    The decayed content of the earlier grid must lie at or below the later grid
    at the right move, because a cell only rises by mapping. Returns the move
    and the number of cells that break this at the best and second-best move.
    """
    old = np.maximum(before.astype(np.int64) - decay, 0)
    new = after.astype(np.int64)
    tried = []
    for dy in range(-SHIFT_CELLS, SHIFT_CELLS + 1):
        for dx in range(-SHIFT_CELLS, SHIFT_CELLS + 1):
            a = old[max(0, dy):256 + min(0, dy), max(0, dx):256 + min(0, dx)]
            b = new[max(0, -dy):256 + min(0, -dy), max(0, -dx):256 + min(0, -dx)]
            tried.append((int((b < a).sum()), dx, dy))
    tried.sort()
    return (tried[0][1], tried[0][2]), tried[0][0], tried[1][0]


def peak_world_cell(rows, window, expected):
    """World cell of the highest grid value within SEARCH_CELLS of `expected`."""
    wx, wy = window
    x, y = expected[0] - wx, expected[1] - wy
    x0, y0 = max(0, x - SEARCH_CELLS), max(0, y - SEARCH_CELLS)
    window = rows[y0:y + SEARCH_CELLS + 1, x0:x + SEARCH_CELLS + 1]
    dy, dx = np.unravel_index(int(np.argmax(window)), window.shape)
    return wx + x0 + int(dx), wy + y0 + int(dy), int(window.max())


def held_pose_errors(model, expected):
    """Peak offsets with the pose held on frames that are not good, as before
    the pose velocity existed, to show the case can tell the two apart."""
    grid = p2.Grid()
    errors = []
    for frame in model.kept():
        out = frame._expect["pass2"]
        ego = out["ego"]
        if not ego.good:
            ego = dataclasses.replace(ego, pose_src=p2.POSE_RESULT, pose_speed=0, pose_yaw=0)
        n_r, n_d = out["map"].theta_out.shape
        cells = (np.repeat(np.arange(n_r), n_d), out["map"].theta_out.reshape(-1),
                 frame.expect_pass1().power.reshape(-1))
        rows, _ = grid.frame(frame.cfg, ego, frame.t_last, cells)
        i, j, _ = peak_world_cell(rows, origin((grid.px, grid.py)), expected)
        errors.append(math.hypot(i - expected[0], j - expected[1]))
    return errors


# =============================================================================
# Cases
# =============================================================================
@cocotb.test()
async def grid_aligned(dut):
    """CAN fresh, three frames not good in the middle: the grid pose moves by CAN and stays aligned."""
    case = CASES["aligned"]
    env = TopEnv(dut, seed=case["seed"])
    model, world, cfg = await run_pose(env, case)
    report = Report(env)
    check_all(env, model, report, BASES)
    kept = check_kept(model, report, case["frames"])
    _, target, *_ = aligned_world(case)
    expected = (math.floor(5 * target[0]), math.floor(5 * target[1]))
    flags = (1 << ing.Q_EGO_NOT_GOOD) | (1 << ing.Q_POSE_CAN)

    # the block's window from its grid start and the moves seen in its own grids
    window = origin((1280 * cfg.mount_x, 1280 * cfg.mount_y))
    before = None
    for n, frame in enumerate(kept):
        ego = frame._expect["pass2"]["ego"]
        meant = n not in case["not_good"]
        if ego.good != meant:
            report.fail(f"frame {frame.seq}: model health {ego.health:#06x}, the scene is meant to "
                        f"make it {'good' if meant else 'not good'}")
        quality = record_of(env, frame.seq)["quality"]
        want = 0 if meant else flags
        if quality & (flags | (1 << ing.Q_POSE_KEPT) | (1 << ing.Q_GRID_RESTART)) != want:
            report.fail(f"frame {frame.seq}: quality {quality:#06x}, expected EGO_NOT_GOOD and "
                        f"POSE_CAN {'clear' if meant else 'set'}, POSE_KEPT and GRID_RESTART clear")
        rows = captured_grid(env, frame.seq)
        if before is not None:
            move, bad, next_bad = window_move(before, rows, cfg.grid_decay)
            if bad or not next_bad:
                report.fail(f"frame {frame.seq}: no single window move explains the grid "
                            f"({bad} and {next_bad} cells break the best two)")
            window = (window[0] + move[0], window[1] + move[1])
        before = rows
        if window != origin(frame._expect["pass2"]["pose"]):
            report.fail(f"frame {frame.seq}: grid window at {window}, the model's at "
                        f"{origin(frame._expect['pass2']['pose'])}")
        i, j, peak = peak_world_cell(rows, window, expected)
        error = math.hypot(i - expected[0], j - expected[1])
        env.note(f"frame {frame.seq}: health {ego.health:#06x}, quality {quality:#06x}, target peak "
                 f"{peak:#06x} in world cell ({i}, {j}), true ({expected[0]}, {expected[1]}), "
                 f"{error:.2f} cells off")
        if error > ALIGN_CELLS:
            report.fail(f"frame {frame.seq}: target placed {error:.2f} cells from its true cell, "
                        f"bound {ALIGN_CELLS}")

        # pose and target range against the scene
        sensor = sensor_position(world, frame_ms(case)[n] / 1000)
        pose = frame._expect["pass2"]["pose"]
        pose_error = math.hypot(pose[0] / 65536 - 5 * sensor[0], pose[1] / 65536 - 5 * sensor[1])
        target_range = math.hypot(target[0] - sensor[0], target[1] - sensor[1])
        env.note(f"frame {frame.seq}: pose ({pose[0] / 65536:.3f}, {pose[1] / 65536:.3f}) cells, true "
                 f"({5 * sensor[0]:.3f}, {5 * sensor[1]:.3f}), {pose_error:.3f} cells off, "
                 f"target at {target_range:.2f} m")
        if pose_error > POSE_CELLS:
            report.fail(f"frame {frame.seq}: pose {pose_error:.3f} cells from the true sensor position, "
                        f"bound {POSE_CELLS}")
        if target_range > TARGET_RANGE:
            report.fail(f"frame {frame.seq}: target {target_range:.2f} m from the sensor, beyond the "
                        f"{TARGET_RANGE} m of the alignment bound")
    held = held_pose_errors(model, expected)
    env.note(f"peak offsets with the pose held while not good: {', '.join(f'{e:.1f}' for e in held)}")
    if max(held, default=0.0) <= ALIGN_CELLS:
        report.fail("a pose held on the frames that are not good also meets the bound, "
                    "so the case cannot detect it")
    finish(env, report)


@cocotb.test()
async def fast_yaw_stale(dut):
    """N_tx 1 at 25 m/s with CAN speed fresh and CAN yaw stale from reset: good, within 0.1 m/s."""
    case = CASES["fast"]
    env = TopEnv(dut, seed=case["seed"])
    model, world, cfg = await run_pose(env, case)
    report = Report(env)
    check_all(env, model, report, BASES)
    kept = check_kept(model, report, case["frames"])
    truth = math.hypot(*world.sensor_velocity())
    if truth * 65536 <= cfg.vel_span / 2:
        report.fail(f"the scene's {truth:.2f} m/s does not alias at N_tx 1")
    for n, frame in enumerate(kept):
        rec = record_of(env, frame.seq)
        health = rec["ego_health"]
        error = rec["ego_speed"] / 65536 - truth
        env.note(f"frame {frame.seq}: health {health:#06x}, quality {rec['quality']:#06x}, "
                 f"speed error {error:+.3f} m/s")
        if not health & p2.H_SPEED_FRESH or health & p2.H_YAW_FRESH or not health & p2.H_PRED_CAN:
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected CAN speed fresh, CAN yaw "
                        f"stale and the unwrap predicted from CAN")
        if n == 0:
            continue
        if not health & p2.H_GOOD:
            report.fail(f"frame {frame.seq}: health {health:#06x}, expected GOOD")
        if abs(error) > SPEED_ERROR:
            report.fail(f"frame {frame.seq}: speed error {error:+.3f} m/s, target {SPEED_ERROR} m/s")
    finish(env, report)


@cocotb.test()
async def none_restart(dut):
    """No pose velocity (CAN speed stale, nothing kept that predicts) restarts and clears the grid."""
    case = CASES["restart"]
    env = TopEnv(dut, seed=case["seed"])
    model, world, cfg = await run_pose(env, case)
    report = Report(env)
    check_all(env, model, report, BASES)
    kept = check_kept(model, report, len(frame_ms(case)))
    bits = {"NONE": 1 << ing.Q_GRID_RESTART, "KEPT": 1 << ing.Q_POSE_KEPT, "CAN": 1 << ing.Q_POSE_CAN,
            "RESULT": 0}
    pose_bits = sum(bits.values())
    check_pose_sources(env, report, case, kept)
    for n, (frame, source) in enumerate(zip(kept, case["sources"])):
        out = frame._expect["pass2"]
        ego = out["ego"]
        quality = record_of(env, frame.seq)["quality"]
        env.note(f"frame {frame.seq}: health {ego.health:#06x}, quality {quality:#06x}, pose {source}")
        if quality & pose_bits != bits[source]:
            report.fail(f"frame {frame.seq}: quality {quality:#06x}, expected GRID_RESTART, POSE_KEPT "
                        f"and POSE_CAN as {bits[source]:#06x} for pose {source}")
        if source != "NONE" or n == 0:
            continue

        # the grid holds this frame's cells alone, placed from the mount pose
        n_r, n_d = out["map"].theta_out.shape
        cells = (np.repeat(np.arange(n_r), n_d), out["map"].theta_out.reshape(-1),
                 frame.expect_pass1().power.reshape(-1))
        alone, _ = p2.Grid().frame(frame.cfg, ego, frame.t_last, cells)
        rows = captured_grid(env, frame.seq)
        if not np.array_equal(rows, alone):
            report.fail(f"frame {frame.seq}: {int((rows != alone).sum())} grid cells differ from a "
                        f"grid started on this frame")
        earlier = kept[n - 1]._expect["pass2"]["grid"]
        if not (earlier > alone).any():
            report.fail(f"frame {frame.seq}: the frame before leaves nothing that a clear removes")
    finish(env, report)


@cocotb.test()
async def can_grid_start(dut):
    """A first frame after reset that CAN disagrees with starts the grid with no pose bit."""
    case = CASES["can_start"]
    env = TopEnv(dut, seed=case["seed"])
    model, world, cfg = await run_pose(env, case)
    report = Report(env)
    check_all(env, model, report, BASES)
    kept = check_kept(model, report, len(frame_ms(case)))
    check_pose_sources(env, report, case, kept)
    for frame in kept[:1]:
        quality = record_of(env, frame.seq)["quality"]
        if quality & (1 << ing.Q_GRID_RESTART):
            report.fail(f"frame {frame.seq}: quality {quality:#06x}, GRID_RESTART set on the first frame "
                        f"after reset with a pose velocity")
    finish(env, report)


# =============================================================================
# pytest entries
# =============================================================================
@needs(FULL)
def test_pose_grid_aligned():
    harness.run("dv.tb.test_top_pose", "grid_aligned", name="pose_grid_aligned")


@needs(FULL)
def test_pose_fast_yaw_stale():
    harness.run("dv.tb.test_top_pose", "fast_yaw_stale", name="pose_fast_yaw_stale")


@needs(FULL)
def test_pose_none_restart():
    harness.run("dv.tb.test_top_pose", "none_restart", name="pose_none_restart")


@needs(FULL)
def test_pose_can_grid_start():
    harness.run("dv.tb.test_top_pose", "can_grid_start", name="pose_can_grid_start")
