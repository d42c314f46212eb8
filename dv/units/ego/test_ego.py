# =============================================================================
# test_ego.py : tdbs_ego first form against the reference model
# =============================================================================

import math
import random
from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import ROOT, common_files, run
from dv.common.tb import reset, start_clock
from dv.model import pass2

T_LAST = 5_000_000_000
MAX_AGE = 100_000_000


def q16(value):
    return int(round(value * 65536)) & 0xFFFFFFFF


def s24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value >> 23 else value


async def ego_frame(dut, case, tag, dets=0):
    """Send detections, start the ego stage and return the result fields."""
    rng = case["rng"]
    await FallingEdge(dut.i_clk)
    dut.i_mount_x.value = case["mount_x"] & 0xFFFF
    dut.i_mount_y.value = case["mount_y"] & 0xFFFF
    dut.i_mount_yaw.value = case["mount_yaw"]
    dut.i_can_max_age.value = MAX_AGE
    for _ in range(dets):
        dut.i_det_valid.value = 1
        dut.i_det_range.value = rng.randrange(512)
        dut.i_det_dop.value = rng.randrange(256)
        dut.i_det_word.value = rng.getrandbits(32) | 1 << 31
        await FallingEdge(dut.i_clk)
        assert int(dut.o_det_ready.value), "detection refused"
    dut.i_det_valid.value = 0
    dut.i_start.value = 1
    dut.i_start_tag.value = tag
    dut.i_time.value = T_LAST
    dut.i_can_speed.value = case["speed"]
    dut.i_can_speed_ts.value = case["speed_ts"]
    dut.i_can_yaw.value = case["yaw"]
    dut.i_can_yaw_ts.value = case["yaw_ts"]
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    for cycle in range(400):
        await ReadOnly()
        if int(dut.o_ego_valid.value):
            result = dict(tag=int(dut.o_ego_tag.value), vx=s24(int(dut.o_ego_vx.value)),
                          vy=s24(int(dut.o_ego_vy.value)), speed=int(dut.o_ego_speed.value),
                          heading=int(dut.o_ego_heading.value),
                          health=int(dut.o_ego_health.value), yaw=s24(int(dut.o_ego_yaw.value)),
                          good=int(dut.o_ego_good.value),
                          in_range=int(dut.o_ego_in_range.value), cycles=cycle)
            await FallingEdge(dut.i_clk)
            return result
        await FallingEdge(dut.i_clk)
    raise AssertionError("no ego result")


def random_case(rng):
    age = rng.choice([0, 1000, MAX_AGE, MAX_AGE + 1, -5, 3 * MAX_AGE])
    yaw_age = rng.choice([0, 50_000_000, MAX_AGE + 1])
    return dict(rng=rng, mount_x=rng.randint(-1200, 1200), mount_y=rng.randint(-600, 600),
                mount_yaw=rng.randrange(65536),
                speed=q16(rng.choice([0.0, 1.2, 1.5, 10.0, 16.2, 39.99, 45.0,
                                      rng.uniform(-5, 60), -130.0, 200.0])),
                yaw=q16(rng.choice([0.0, 0.3, -0.6, rng.uniform(-1.5, 1.5), 150.0])),
                speed_ts=(T_LAST - age) & (2 ** 64 - 1), yaw_ts=T_LAST - yaw_age)


def expected(case):
    cfg = SimpleNamespace(mount_x=case["mount_x"], mount_y=case["mount_y"],
                          mount_yaw=case["mount_yaw"], can_max_age=MAX_AGE)
    can = dict(speed=case["speed"], speed_ts=case["speed_ts"], yaw=case["yaw"],
               yaw_ts=case["yaw_ts"])
    return pass2.ego(cfg, can, T_LAST)


@cocotb.test()
async def test_ego_against_model(dut):
    """Random mounts, speeds, yaw rates and ages match the model bit for bit."""
    start_clock(dut)
    for name in ("i_flush", "i_det_valid", "i_start", "i_start_tag", "i_time", "i_can_speed",
                 "i_can_speed_ts", "i_can_yaw", "i_can_yaw_ts", "i_det_range", "i_det_dop",
                 "i_det_word", "i_mount_x", "i_mount_y", "i_mount_yaw", "i_can_max_age"):
        getattr(dut, name).value = 0
    await reset(dut)
    rng = random.Random(31)
    worst = 0
    for index in range(120):
        case = random_case(rng)
        got = await ego_frame(dut, case, index % 4, dets=rng.choice([0, 3, 40]))
        want = expected(case)
        for field in ("vx", "vy", "speed", "heading", "health", "yaw"):
            assert got[field] == getattr(want, field), (index, field, got, want)
        assert got["good"] == int(want.good) and got["in_range"] == int(want.in_range)
        assert got["tag"] == index % 4
        worst = max(worst, got["cycles"])

        # independent check of the geometry in double precision
        if want.good and 0 < want.speed < (100 << 16) and abs(case["yaw"]) < (10 << 16):
            v = (case["speed"] - (1 << 32 if case["speed"] >> 31 else 0)) / 65536
            w = (case["yaw"] - (1 << 32 if case["yaw"] >> 31 else 0)) / 65536
            ux = v - w * case["mount_y"] / 256
            uy = w * case["mount_x"] / 256
            g = case["mount_yaw"] * 2 * math.pi / 65536
            sx = ux * math.cos(g) + uy * math.sin(g)
            sy = -ux * math.sin(g) + uy * math.cos(g)
            assert abs(got["speed"] / 65536 - math.hypot(sx, sy)) < 0.001
            if math.hypot(sx, sy) > 0.5:
                head = math.degrees(math.atan2(sy, sx))
                err = (got["heading"] * 360 / 65536 - head + 180) % 360 - 180
                assert abs(err) < 0.01, (index, err)
    dut._log.info("120 ego results match, at most %d cycles from start to result", worst)


@cocotb.test()
async def test_ego_flush(dut):
    """A flush in mid-computation leaves the unit idle and the next result exact."""
    start_clock(dut)
    await reset(dut)
    rng = random.Random(32)
    case = random_case(rng)
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 1
    dut.i_time.value = T_LAST
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    for _ in range(30):
        await FallingEdge(dut.i_clk)
    dut.i_flush.value = 1
    await FallingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    await ReadOnly()
    assert int(dut.o_idle.value), "not idle under flush"
    await FallingEdge(dut.i_clk)
    dut.i_flush.value = 0
    got = await ego_frame(dut, case, 2)
    want = expected(case)
    assert (got["speed"], got["heading"], got["health"]) == (want.speed, want.heading,
                                                              want.health)


def test_ego():
    sources = common_files() + [ROOT / "rtl/tdbs_ego.sv", ROOT / "dv/units/ego/tb_ego.sv"]
    run("tb_ego", name="ego_unit", sources=sources, test_module="dv.units.ego.test_ego")
