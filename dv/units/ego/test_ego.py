# =============================================================================
# test_ego.py : tdbs_ego against the radar-fit model and the scene truth
# =============================================================================

import math
import os
import random
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, with_timeout
from cocotb.utils import get_sim_time

from dv.common.runner import ROOT, common_files, run
from dv.common.tb import CLOCK_NS, reset, start_clock
from dv.model import pass2
from dv.units.ego import ego_fit_model as fitmodel
from dv.units.ego import ego_scene as scene

T_LAST = 5_000_000_000
MAX_AGE = scene.MAX_AGE
BUDGET = 40_000
FLUSH_CYCLES = 32
RMS_FRAMES = int(os.environ.get("EGO_RMS_FRAMES", "200"))
JAM_FRAMES = 40
JAM_STALE_FRAMES = 20
TURN_FRAMES = 20
STALE_YAW_FRAMES = 30
QUEUE_FRAMES = 12
QUEUE_HEADING_BOUND = 0.5
# grid heading bound of the stale-yaw turn, degrees
TURN_HEADING_BOUND = 0.5
# speed bias beside a crawling jam, held to the ego speed target (m/s RMS)
SLOW_JAM_BIAS = 0.10

INPUTS = ("i_flush", "i_soft_reset", "i_det_valid", "i_start", "i_start_tag", "i_time",
          "i_can_speed", "i_can_speed_ts", "i_can_yaw", "i_can_yaw_ts", "i_det_range",
          "i_det_dop", "i_det_word", "i_mount_x", "i_mount_y", "i_mount_yaw", "i_can_max_age",
          "i_seq", "i_n_tx", "i_log2_nd", "i_vel_span", "i_ego_gate")


def s24(value):
    value &= 0xFFFFFF
    return value - (1 << 24) if value >> 23 else value


async def setup(dut):
    start_clock(dut)
    for name in INPUTS:
        getattr(dut, name).value = 0
    await reset(dut)


async def ego_frame(dut, cfg, seq, can, t_last, dets, tag=0, now=False):
    """Send the detections, start the stage and return the result fields.

    With `now` the first detection is offered in the current cycle."""
    if not now:
        await FallingEdge(dut.i_clk)
    dut.i_mount_x.value = cfg.mount_x & 0xFFFF
    dut.i_mount_y.value = cfg.mount_y & 0xFFFF
    dut.i_mount_yaw.value = cfg.mount_yaw
    dut.i_can_max_age.value = cfg.can_max_age
    dut.i_seq.value = seq
    dut.i_n_tx.value = cfg.n_tx
    dut.i_log2_nd.value = cfg.log2_nd
    dut.i_vel_span.value = cfg.vel_span
    dut.i_ego_gate.value = cfg.ego_gate
    for det in dets:
        dut.i_det_valid.value = 1
        dut.i_det_range.value = det[0]
        dut.i_det_dop.value = det[1]
        dut.i_det_word.value = det[2]
        assert int(dut.o_det_ready.value), "detection refused"
        await FallingEdge(dut.i_clk)
    dut.i_det_valid.value = 0
    dut.i_start.value = 1
    dut.i_start_tag.value = tag
    dut.i_time.value = t_last
    dut.i_can_speed.value = can["speed"]
    dut.i_can_speed_ts.value = can["speed_ts"]
    dut.i_can_yaw.value = can["yaw"]
    dut.i_can_yaw_ts.value = can["yaw_ts"]
    start = get_sim_time(unit="ns")
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    await with_timeout(RisingEdge(dut.o_ego_valid), 2 * BUDGET * CLOCK_NS, "ns")
    await ReadOnly()
    cycles = int(round((get_sim_time(unit="ns") - start) / CLOCK_NS))
    result = dict(tag=int(dut.o_ego_tag.value), vx=s24(int(dut.o_ego_vx.value)),
                  vy=s24(int(dut.o_ego_vy.value)), speed=int(dut.o_ego_speed.value),
                  heading=int(dut.o_ego_heading.value), health=int(dut.o_ego_health.value),
                  yaw=s24(int(dut.o_ego_yaw.value)), good=int(dut.o_ego_good.value),
                  in_range=int(dut.o_ego_in_range.value),
                  pose_src=int(dut.o_ego_pose_src.value),
                  pose_speed=int(dut.o_ego_pose_speed.value),
                  pose_heading=int(dut.o_ego_pose_heading.value),
                  pose_yaw=s24(int(dut.o_ego_pose_yaw.value)), cycles=cycles)
    await FallingEdge(dut.i_clk)
    return result


def compare(got, want, label):
    for name in ("vx", "vy", "speed", "heading", "health", "yaw", "pose_src", "pose_speed",
                 "pose_heading", "pose_yaw"):
        assert got[name] == getattr(want, name), (label, name, got, want)
    assert got["good"] == int(want.good) and got["in_range"] == int(want.in_range), (label, got)


class Bench:
    """Drives frames into the unit and the model side by side."""

    def __init__(self, dut):
        self.dut = dut
        self.model = fitmodel.EgoModel()
        self.worst = 0

    async def frame(self, cfg, seq, can, t_last, dets, label, tag=0, now=False):
        got = await ego_frame(self.dut, cfg, seq, can, t_last, dets, tag, now)
        want, info = self.model.frame(cfg, seq, can, t_last, dets)
        compare(got, want, label)
        self.worst = max(self.worst, got["cycles"])
        return got, info


# =============================================================================
# First-form behaviour with random CAN values
# =============================================================================
def random_case(rng):
    age = rng.choice([0, 1000, MAX_AGE, MAX_AGE + 1, -5, 3 * MAX_AGE])
    yaw_age = rng.choice([0, 50_000_000, MAX_AGE + 1])
    return dict(mount_x=rng.randint(-1200, 1200), mount_y=rng.randint(-600, 600),
                mount_yaw=rng.randrange(65536),
                speed=scene.q16(rng.choice([0.0, 1.2, 1.5, 10.0, 16.2, 39.99, 45.0,
                                            rng.uniform(-5, 60), -130.0, 200.0])),
                yaw=scene.q16(rng.choice([0.0, 0.3, -0.6, rng.uniform(-1.5, 1.5), 150.0])),
                speed_ts=(T_LAST - age) & (2 ** 64 - 1), yaw_ts=T_LAST - yaw_age)


@cocotb.test()
async def test_ego_against_model(dut):
    """Random mounts, speeds, yaw rates, ages and random detections match the model."""
    await setup(dut)
    bench = Bench(dut)
    rng = random.Random(31)
    for index in range(120):
        case = random_case(rng)
        cfg = scene.config(mount_x=case["mount_x"], mount_y=case["mount_y"],
                           mount_yaw=case["mount_yaw"])
        dets = [(rng.randrange(512), rng.randrange(256), rng.getrandbits(32) | 1 << 31)
                for _ in range(rng.choice([0, 3, 40]))]
        t_last = T_LAST + index * scene.FRAME_NS
        can = dict(speed=case["speed"], speed_ts=(case["speed_ts"] + index * scene.FRAME_NS)
                   & (2 ** 64 - 1), yaw=case["yaw"], yaw_ts=case["yaw_ts"] + index * scene.FRAME_NS)
        got, info = await bench.frame(cfg, index, can, t_last, dets, index, tag=index % 4)
        assert got["tag"] == index % 4

        # independent check of the geometry in double precision, with the lever-arm
        # yaw rate of the first form, which replaces a stale CAN yaw rate
        if got["health"] & fitmodel.H_SRC_CAN and 0 < got["speed"] < (100 << 16) \
                and abs(info.can.yaw) < (10 << 16):
            v = (case["speed"] - (1 << 32 if case["speed"] >> 31 else 0)) / 65536
            w = info.can.yaw / 65536
            sx, sy = scene.sensor_velocity(cfg, v, w)
            assert abs(got["speed"] / 65536 - math.hypot(sx, sy)) < 0.001
            if math.hypot(sx, sy) > 0.5:
                head = math.degrees(math.atan2(sy, sx))
                err = (got["heading"] * 360 / 65536 - head + 180) % 360 - 180
                assert abs(err) < 0.01, (index, err)
    dut._log.info("120 ego results match, at most %d cycles from start to result", bench.worst)


@cocotb.test()
async def test_ego_flush(dut):
    """A flush in mid-computation leaves the unit idle and the next result exact."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(32)
    cfg = scene.config()
    dets, _ = scene.frame(rng, cfg, 12.0, 0.05, 80)
    for delay in (30, 140, 300, 560, 3000):
        await FallingEdge(dut.i_clk)
        for det in dets:
            dut.i_det_valid.value = 1
            dut.i_det_range.value, dut.i_det_dop.value, dut.i_det_word.value = det
            await FallingEdge(dut.i_clk)
        dut.i_det_valid.value = 0
        dut.i_start.value = 1
        dut.i_time.value = T_LAST
        await FallingEdge(dut.i_clk)
        dut.i_start.value = 0
        for _ in range(delay):
            await FallingEdge(dut.i_clk)
        # an iterative divide in flight finishes before the unit reports idle
        dut.i_flush.value = 1
        for cycle in range(FLUSH_CYCLES + 1):
            await FallingEdge(dut.i_clk)
            if int(dut.o_idle.value):
                break
        assert cycle < FLUSH_CYCLES, "not idle under flush"
        await FallingEdge(dut.i_clk)
        dut.i_flush.value = 0
        for _ in range(40):
            await FallingEdge(dut.i_clk)
        await bench.frame(cfg, delay, scene.can_values(12.0, 0.05, T_LAST), T_LAST, dets,
                          ("flush", delay))


@cocotb.test()
async def test_ego_short_clear_first_cycle(dut):
    """Flushes and soft resets as short as ctl gives them (3 and 5 cycles, longer
    only until the unit is idle), in the detection stream and in the fit. The
    next frame's first detection is offered in the first cycle after, and its
    result is exact; a soft reset also forgets the last good result."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(33)
    cfg = scene.config()
    dets, _ = scene.frame(rng, cfg, 12.0, 0.05, 60)
    can = scene.can_values(12.0, 0.05, T_LAST)
    await bench.frame(cfg, 1, can, T_LAST, dets, "first")
    for kind, length in (("i_flush", 3), ("i_soft_reset", 5)):
        for cut in (-20, -1, 0, 30, 300, 2000):
            # a negative cut stops the detection stream that many entries early
            await FallingEdge(dut.i_clk)
            sent = dets[:cut] if cut < 0 else dets
            for det in sent:
                dut.i_det_valid.value = 1
                dut.i_det_range.value, dut.i_det_dop.value, dut.i_det_word.value = det
                await FallingEdge(dut.i_clk)
            if cut >= 0:
                dut.i_det_valid.value = 0
                dut.i_start.value = 1
                dut.i_time.value = T_LAST
                await FallingEdge(dut.i_clk)
                dut.i_start.value = 0
                for _ in range(cut):
                    await FallingEdge(dut.i_clk)

            # ctl ends the clear after its minimum length, in the cycle after
            # one in which the unit is idle
            getattr(dut, kind).value = 1
            cycles = 0
            while True:
                idle = int(dut.o_idle.value)
                await FallingEdge(dut.i_clk)
                cycles += 1
                if cycles >= length and idle:
                    break
                assert cycles < 100, "not idle under the clear"
            getattr(dut, kind).value = 0
            dut.i_det_valid.value = 0
            if kind == "i_soft_reset":
                bench.model = fitmodel.EgoModel()
            await bench.frame(cfg, 2, can, T_LAST, dets, (kind, cut), now=True)


# =============================================================================
# Radar fit, bit for bit
# =============================================================================
@cocotb.test()
async def test_fit_bit_exact(dut):
    """Synthetic sequences over TX counts, Doppler sizes, spans and CAN ages."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(41)
    t_last = T_LAST
    setups = [dict(n_tx=3, log2_nd=8), dict(n_tx=2, log2_nd=7), dict(n_tx=1, log2_nd=8),
              dict(n_tx=3, log2_nd=5, vel_span=0x1A0000), dict(n_tx=2, log2_nd=6),
              dict(n_tx=3, log2_nd=8, mount_yaw=65536 - 12000, ego_gate=0x20)]
    fits = 0
    for index, changes in enumerate(setups):
        cfg = scene.config(**changes)
        speed = float(rng.uniform(2, 30))
        stale = index % 2 == 1
        for step in range(6):
            speed = max(0.0, speed + float(rng.normal(0, 0.3)))
            yaw = float(rng.uniform(-0.2, 0.2))
            dets, _ = scene.frame(rng, cfg, speed, yaw, int(rng.integers(2, 120)),
                                  mover_share=float(rng.uniform(0.1, 0.5)))
            age = 3 * MAX_AGE if (stale and step > 0) else int(rng.integers(0, MAX_AGE))
            can = scene.can_values(speed + float(rng.normal(0, 0.2)), yaw, t_last, age=age)
            seq = int(rng.integers(0, 2 ** 32))
            _, info = await bench.frame(cfg, seq, can, t_last, dets, (index, step))
            fits += info.fit.valid
            t_last += scene.FRAME_NS
    assert fits > 20, fits
    dut._log.info("36 frames match, %d with a valid fit, at most %d cycles", fits, bench.worst)


@cocotb.test()
async def test_cycle_budget(dut):
    """1,024 detections, every one in the fit list, finish within the budget."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(43)
    cfg = scene.config()
    dets, truth = scene.frame(rng, cfg, 25.0, 0.1, 1024, mover_share=0.0, outlier_share=0.0,
                              fov=58.0)
    got, info = await bench.frame(cfg, 7, scene.can_values(25.0, 0.1, T_LAST), T_LAST,
                                  dets[:1024], "budget")
    dut._log.info("1,024 detections, %d in the fit list: %d cycles", info.fit.usable,
                  got["cycles"])
    assert info.fit.usable >= 1000, info.fit.usable
    assert got["cycles"] <= BUDGET, got["cycles"]
    speed_err, head_err = scene.errors(as_result(got), truth)
    assert abs(speed_err) < 0.05 and abs(head_err) < 0.2, (speed_err, head_err)


def as_result(got):
    return SimpleNamespace(**got)


# =============================================================================
# Corner cases
# =============================================================================
@cocotb.test()
async def test_alias_crossing(dut):
    """Ego speed crossing 16.2 m/s mid-sequence, with fresh and with stale CAN."""
    await setup(dut)
    rng = np.random.default_rng(44)
    cfg = scene.config()
    for stale in (False, True):
        bench = Bench(dut)
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 0
        t_last = T_LAST
        for step in range(24):
            speed = 13.0 + 0.3 * step
            dets, truth = scene.frame(rng, cfg, speed, 0.05, int(rng.integers(40, 100)))
            age = 3 * MAX_AGE if stale and step > 0 else 0
            got, info = await bench.frame(cfg, step, scene.can_values(speed, 0.05, t_last, age),
                                          t_last, dets, ("crossing", stale, step))
            speed_err, head_err = scene.errors(as_result(got), truth)
            assert got["good"] and info.fit.valid, (stale, step, hex(got["health"]))
            assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (stale, step, speed_err,
                                                                  head_err)
            t_last += scene.FRAME_NS


@cocotb.test()
async def test_stale_can_radar_good(dut):
    """Stale CAN with a good radar fit gives a good radar result once a result is kept."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(45)
    cfg = scene.config()
    t_last = T_LAST
    for step in range(10):
        speed = 22.0 - 0.2 * step
        dets, truth = scene.frame(rng, cfg, speed, -0.1, 60)
        if step == 0:
            can = scene.can_values(speed, -0.1, t_last)
        else:
            can = scene.can_values(3.0, 0.4, t_last, age=2 * MAX_AGE, yaw_age=MAX_AGE + 1)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("stale", step))
        assert got["good"] and got["health"] & fitmodel.H_SRC_RADAR
        if step > 0:
            assert not got["health"] & (fitmodel.H_SPEED_FRESH | fitmodel.H_YAW_FRESH)
        assert bool(got["health"] & fitmodel.H_PRED_PREV) == (step > 0)
        speed_err, head_err = scene.errors(as_result(got), truth)
        assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (step, speed_err, head_err)
        t_last += scene.FRAME_NS


@cocotb.test()
async def test_traffic_jam(dut):
    """60% movers beside a jam: a good result is always near the truth, with fresh CAN
    and with stale CAN, where the consensus holds to the last good result."""
    await setup(dut)
    rng = np.random.default_rng(46)
    cfg = scene.config()
    for stale in (False, True):
        bench = Bench(dut)
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 0
        t_last = T_LAST
        not_good = 0
        for step in range(10):
            jam = 5.0 if step >= 3 else None
            share = 0.6 if step >= 3 else 0.3
            dets, truth = scene.frame(rng, cfg, 20.0, 0.0, int(rng.integers(40, 80)),
                                      mover_share=share, jam=jam)
            age = 3 * MAX_AGE if stale and step > 0 else 0
            got, info = await bench.frame(cfg, step, scene.can_values(20.0, 0.0, t_last, age),
                                          t_last, dets, ("jam", stale, step))
            speed_err, _ = scene.errors(as_result(got), truth)
            if got["good"]:
                assert abs(speed_err) < 0.5, (stale, step, speed_err)
            if stale and step in (3, 4):
                assert got["good"] and got["health"] & fitmodel.H_PRED_PREV, (step, got)
            not_good += not got["good"]
            t_last += scene.FRAME_NS
        dut._log.info("jam, stale CAN %s: %d of 10 frames not good", stale, not_good)


@cocotb.test()
async def test_disagreement_invariant(dut):
    """Health is never good while the fit and fresh CAN differ beyond the gate."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(47)
    t_last = T_LAST
    seen = dict(good=0, disagree=0)
    for step in range(40):
        gate = int(rng.choice([0x20, 0x80, 0x100]))
        cfg = scene.config(ego_gate=gate)
        speed = float(rng.uniform(3, 35))
        yaw = float(rng.uniform(-0.2, 0.2))
        dets, truth = scene.frame(rng, cfg, speed, yaw, int(rng.integers(40, 120)))
        bias = float(rng.uniform(-3, 3)) * gate / 256
        can = scene.can_values(speed + bias, yaw, t_last)
        got, info = await bench.frame(cfg, step, can, t_last, dets, ("gate", step))
        can_vx, can_vy = scene.sensor_velocity(cfg, speed + bias, yaw)
        if got["good"] and info.fit.valid:
            fit = (got["vx"] / 65536, got["vy"] / 65536)
            assert abs(fit[0] - can_vx) + abs(fit[1] - can_vy) <= gate / 256 + 0.001, step
            assert abs(math.hypot(*fit) - math.hypot(can_vx, can_vy)) <= gate / 256 + 0.001
        seen["good"] += got["good"]
        seen["disagree"] += bool(got["health"] & fitmodel.H_DISAGREE)
        assert not (got["good"] and got["health"] & fitmodel.H_DISAGREE)
        t_last += 3 * MAX_AGE
    assert seen["good"] > 5 and seen["disagree"] > 5, seen
    dut._log.info("gate sweep: %s", seen)


@cocotb.test()
async def test_jam_fresh_can(dut):
    """A jam of 60% movers travelling together, fresh CAN: good on every frame and
    within the speed and heading targets against truth."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(49)
    cfg = scene.config()
    t_last = T_LAST
    speed_errs, head_errs, good = [], [], 0
    for step in range(JAM_FRAMES):
        speed = 12.0 + 0.25 * step
        dets, truth = scene.frame(rng, cfg, speed, 0.0, int(rng.integers(40, 80)),
                                  mover_share=0.6, jam=float(rng.uniform(3.0, 6.0)))
        got, _ = await bench.frame(cfg, step, scene.can_values(speed, 0.0, t_last), t_last, dets,
                                   ("jam fresh", step))
        speed_err, head_err = scene.errors(as_result(got), truth)
        speed_errs.append(speed_err)
        head_errs.append(head_err)
        good += got["good"]
        t_last += scene.FRAME_NS
    speed_rms = float(np.sqrt(np.mean(np.square(speed_errs))))
    head_rms = float(np.sqrt(np.mean(np.square(head_errs))))
    dut._log.info("jam with fresh CAN, %d frames: %d good, speed RMS %.4f m/s, heading RMS "
                  "%.4f deg", JAM_FRAMES, good, speed_rms, head_rms)
    assert good == JAM_FRAMES
    assert speed_rms <= 0.1 and head_rms <= 0.5, (speed_rms, head_rms)


def age_units(t_last, t_prev):
    age = t_last - t_prev if t_prev <= t_last else 0
    return min(age >> 20, 65_535)


def jump_bound(t_last, t_prev):
    """Largest change from the last good result, m/s, from the acceleration limit."""
    return (131_072 + 825 * age_units(t_last, t_prev)) / 65536


def predicts(cfg, t_last, t_prev):
    """The kept result predicts while a quarter span covers its jump gate."""
    return 4 * (131_072 + 825 * age_units(t_last, t_prev)) < cfg.vel_span


def reference_gate(ego_gate, t_last, t_prev):
    """Gate around the last good result with stale CAN, m/s."""
    return min(65_535, ego_gate + ((825 * age_units(t_last, t_prev)) >> 8)) / 256


@cocotb.test()
async def test_jam_stale_can(dut):
    """Stale CAN and a last good result older than CAN_MAX_AGE, then 20 frames beside
    a jam 8 m/s away with 60% movers: no good result lies beyond the gate from the
    truth or beyond the acceleration bound from the last good result."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(50)
    cfg = scene.config()
    t_last = T_LAST
    last_good = None
    far, good = 0, 0
    for step in range(3 + JAM_STALE_FRAMES):
        jam = step >= 3
        if step == 3:
            t_last += MAX_AGE
        dets, truth = scene.frame(rng, cfg, 20.0, 0.0, int(rng.integers(40, 80)),
                                  mover_share=0.6 if jam else 0.3, jam=8.0 if jam else None)
        can = scene.can_values(20.0, 0.0, t_last, age=3 * MAX_AGE if jam else 0)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("jam stale", step))
        speed_err, _ = scene.errors(as_result(got), truth)
        if jam:
            assert bool(got["health"] & fitmodel.H_PRED_PREV) == predicts(cfg, t_last,
                                                                          last_good[2])
            if got["good"]:
                moved = (abs(got["vx"] - last_good[0]) + abs(got["vy"] - last_good[1])) / 65536
                assert moved <= jump_bound(t_last, last_good[2]), (step, moved)
                error = abs(got["vx"] / 65536 - truth[0]) + abs(got["vy"] / 65536 - truth[1])
                assert error <= reference_gate(cfg.ego_gate, t_last, last_good[2]), \
                    (step, error)
                good += 1
                far += abs(speed_err) > 1.0
        if got["good"]:
            last_good = (got["vx"], got["vy"], t_last)
        t_last += scene.FRAME_NS
    dut._log.info("jam with stale CAN, %d frames: %d good, %d of them more than 1 m/s off",
                  JAM_STALE_FRAMES, good, far)
    assert far == 0, far


@cocotb.test()
async def test_jam_heading(dut):
    """A jam at 2 m/s with 60% movers, whose radial velocity crosses the stationary
    band, fresh CAN: good on every frame and within the speed and heading targets."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(54)
    cfg = scene.config()
    t_last = T_LAST
    speed_errs, head_errs, good = [], [], 0
    for step in range(JAM_FRAMES):
        speed = 12.0 + 0.25 * step
        dets, truth = scene.frame(rng, cfg, speed, 0.0, int(rng.integers(40, 80)),
                                  mover_share=0.6, jam=2.0)
        got, _ = await bench.frame(cfg, step, scene.can_values(speed, 0.0, t_last), t_last, dets,
                                   ("jam heading", step))
        speed_err, head_err = scene.errors(as_result(got), truth)
        speed_errs.append(speed_err)
        head_errs.append(head_err)
        good += got["good"]
        t_last += scene.FRAME_NS
    speed_rms = float(np.sqrt(np.mean(np.square(speed_errs))))
    head_rms = float(np.sqrt(np.mean(np.square(head_errs))))
    dut._log.info("jam at 2 m/s, %d frames: %d good, speed RMS %.4f m/s, heading RMS %.4f deg",
                  JAM_FRAMES, good, speed_rms, head_rms)
    assert good == JAM_FRAMES
    assert speed_rms <= 0.1 and head_rms <= 0.5, (speed_rms, head_rms)


@cocotb.test()
async def test_slow_jam(dut):
    """A jam crawling at about 1 m/s beside the stationary band, fresh CAN: speed bias."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(51)
    cfg = scene.config()
    t_last = T_LAST
    speed_errs = []
    for step in range(JAM_FRAMES):
        speed = 15.0 + 0.2 * step
        dets, truth = scene.frame(rng, cfg, speed, 0.0, int(rng.integers(40, 80)),
                                  mover_share=0.6, jam=1.0)
        got, _ = await bench.frame(cfg, step, scene.can_values(speed, 0.0, t_last), t_last, dets,
                                   ("slow jam", step))
        assert got["good"], (step, hex(got["health"]))
        speed_errs.append(scene.errors(as_result(got), truth)[0])
        t_last += scene.FRAME_NS
    bias = float(np.mean(speed_errs))
    dut._log.info("slow jam, %d frames: speed bias %.4f m/s, RMS %.4f m/s", JAM_FRAMES, bias,
                  float(np.sqrt(np.mean(np.square(speed_errs)))))
    assert abs(bias) <= SLOW_JAM_BIAS, bias


@cocotb.test()
async def test_stale_yaw_from_fit(dut):
    """CAN yaw stale while the radar fit is good: the yaw rate comes from the fit, or
    is held at 0 when the mount lies too near the reference point's lateral axis."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(52)
    t_last = T_LAST
    for step in range(12):
        stale = step % 2 == 1
        near_axis = step >= 8
        cfg = scene.config(mount_x=128) if near_axis else scene.config()
        dets, truth = scene.frame(rng, cfg, 14.0, 0.25, 60)
        can = scene.can_values(14.0, 0.25, t_last, yaw_age=2 * MAX_AGE if stale else 0)
        got, info = await bench.frame(cfg, step, can, t_last, dets, ("yaw", step))
        assert info.fit.valid and got["good"], (step, hex(got["health"]))
        held = bool(got["health"] & fitmodel.H_YAW_HELD)
        radar = bool(got["health"] & fitmodel.H_YAW_RADAR)
        if not stale:
            assert got["yaw"] == scene.q16(0.25) and not held and not radar, got
        elif near_axis:
            assert got["yaw"] == 0 and held and not radar, got
        else:
            assert radar and not held, got
            assert abs(got["yaw"] / 65536 - 0.25) < 0.05, (step, got["yaw"] / 65536)
        speed_err, head_err = scene.errors(as_result(got), truth)
        assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (step, speed_err, head_err)
        t_last += scene.FRAME_NS


@cocotb.test()
async def test_turn_stale_yaw(dut):
    """A turn of 70 m radius with CAN yaw stale for 20 frames: the grid heading,
    advanced from the result's yaw rate, stays within the bound of the true turn."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(53)
    cfg = scene.config()
    speed, yaw = 14.0, 0.2
    t_last = T_LAST
    phi, worst = 0, 0.0
    for step in range(3 + TURN_FRAMES):
        stale = step >= 3
        dets, truth = scene.frame(rng, cfg, speed, yaw, 60)
        can = scene.can_values(speed, yaw, t_last, yaw_age=3 * MAX_AGE if stale else 0)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("turn", step))
        speed_err, head_err = scene.errors(as_result(got), truth)
        assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (step, speed_err, head_err)
        if stale:
            assert got["good"] and got["health"] & fitmodel.H_YAW_RADAR, (step, got)
            tau = pass2.pose_tau(t_last, t_last - scene.FRAME_NS)
            phi += pass2.pose_turn(got["yaw"], tau)
            turn = math.degrees(yaw * (step - 2) * scene.FRAME_NS * 1e-9)
            error = phi * 360 / 2 ** 24 - turn
            worst = max(worst, abs(error))
        t_last += scene.FRAME_NS
    dut._log.info("turn with stale CAN yaw, %d frames: grid heading error at most %.3f deg "
                  "(bound %.1f)", TURN_FRAMES, worst, TURN_HEADING_BOUND)
    assert worst <= TURN_HEADING_BOUND, worst


async def soft_reset(dut):
    await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 0


@cocotb.test()
async def test_jam_stale_yaw_no_kept(dut):
    """No kept result, fresh CAN speed, stale CAN yaw, beside a queue at 3 m/s with 60%
    movers: a fit on the queue is never good, because the straight-line CAN velocity
    holds the consensus and the CAN speed gates the fit's forward speed. With both CAN
    values stale and no kept result nothing is good."""
    await setup(dut)
    rng = np.random.default_rng(55)
    cfg = scene.config()
    gate = cfg.ego_gate / 256
    t_last = T_LAST
    for speed_fresh in (True, False):
        bench = Bench(dut)
        await soft_reset(dut)
        queue_fits, free_fits, good = 0, 0, 0
        for step in range(12):
            dets, truth = scene.frame(rng, cfg, 10.0, 0.0, int(rng.integers(30, 50)),
                                      mover_share=0.60, outlier_share=0.05, jam=3.0)
            can = scene.can_values(10.0, 0.0, t_last, age=0 if speed_fresh else 3 * MAX_AGE,
                                   yaw_age=3 * MAX_AGE)
            got, info = await bench.frame(cfg, step, can, t_last, dets,
                                          ("queue", speed_fresh, step))
            speed_err, _ = scene.errors(as_result(got), truth)
            on_queue = info.fit.valid and abs(speed_err) > 1.0
            queue_fits += on_queue
            free_fits += free_fit_on_queue(info, step, truth)
            good += got["good"]
            if not speed_fresh:
                assert not got["good"], (step, hex(got["health"]))
            elif on_queue:
                assert not got["good"] and got["health"] & fitmodel.H_DISAGREE, \
                    (step, speed_err, hex(got["health"]))
            if got["good"]:
                assert abs(speed_err) <= gate + 0.05, (step, speed_err)
            t_last += scene.FRAME_NS
        dut._log.info("queue, CAN speed fresh %s: %d fits on the queue, %d without a "
                      "reference, %d good of 12", speed_fresh, queue_fits, free_fits, good)
        assert free_fits > 0, "the queue never outvoted the stationary world"
        if not speed_fresh:
            assert queue_fits > 0, "the queue never won the consensus"


def free_fit_on_queue(info, seq, truth, bound=1.0):
    """The frame's fit list without a reference settles on movers: speed error beyond
    bound (m/s) or heading error beyond ten times it (degrees)."""
    use = info.prep.usable
    free = fitmodel.radar_fit(info.prep.c[use], info.prep.s[use], info.prep.w[use], seq)
    if not free.valid:
        return False
    speed, heading = fitmodel.vectoring(free.vx, free.vy)
    speed_err, head_err = scene.errors(SimpleNamespace(speed=speed, heading=heading), truth)
    return abs(speed_err) > bound or abs(head_err) > 10 * bound


def queue_frame(rng, cfg, speed, stationary, queue, queue_velocity, fov=58.0):
    """Detections of a straight drive beside a queue moving at queue_velocity (m/s over
    ground, vehicle frame), and the true sensor velocity."""
    vx, vy = scene.sensor_velocity(cfg, speed, 0.0)
    g = cfg.mount_yaw * 2 * math.pi / 65536
    qx = queue_velocity[0] * math.cos(g) + queue_velocity[1] * math.sin(g)
    qy = -queue_velocity[0] * math.sin(g) + queue_velocity[1] * math.cos(g)
    dets = []
    for count, (ox, oy) in ((stationary, (0.0, 0.0)), (queue, (qx, qy))):
        for _ in range(count):
            theta = math.radians(rng.uniform(-fov, fov))
            v_r = -((vx - ox) * math.cos(theta) + (vy - oy) * math.sin(theta))
            dets.append(scene.cell_word(rng, cfg, v_r, math.sin(theta)))
    ranges = rng.integers(0, 512, len(dets))
    order = np.lexsort((np.array([d[0] for d in dets]), ranges))
    return [(int(ranges[i]), dets[i][0], dets[i][1]) for i in order], (vx, vy)


@cocotb.test()
async def test_queue_stale_yaw_no_kept(dut):
    """CAN speed fresh, CAN yaw stale and no kept result, 10 m/s straight beside a queue
    moving at (0.97, -4.0) m/s that outnumbers the stationary world. A fit on the queue
    has the CAN forward speed at the reference point and a heading 24 degrees off, so the
    straight-line CAN reference must keep it from being reported good."""
    await setup(dut)
    rng = np.random.default_rng(63)
    cfg = scene.config(mount_x=947, mount_y=230, mount_yaw=8192)
    t_last = T_LAST
    bench = Bench(dut)
    on_queue, good, worst = 0, 0, 0.0
    for step in range(QUEUE_FRAMES):
        # every frame from reset, then a run that keeps its results
        if step <= QUEUE_FRAMES // 2:
            await soft_reset(dut)
            bench.model.reset()
        dets, truth = queue_frame(rng, cfg, 10.0, 24, 36, (0.97, -4.0))
        can = scene.can_values(10.0, 0.0, t_last, yaw_age=3 * MAX_AGE)
        got, info = await bench.frame(cfg, step, can, t_last, dets, ("queue reference", step))
        assert got["health"] & fitmodel.H_SPEED_FRESH and \
            not got["health"] & fitmodel.H_YAW_FRESH, hex(got["health"])
        _, head_err = scene.errors(as_result(got), truth)
        if got["good"]:
            good += 1
            worst = max(worst, abs(head_err))
            assert abs(head_err) <= QUEUE_HEADING_BOUND, (step, head_err, hex(got["health"]))

        # the same fit list without a reference settles on the queue
        on_queue += free_fit_on_queue(info, step, truth)
        t_last += scene.FRAME_NS
    dut._log.info("queue beside a straight drive, CAN yaw stale: %d of %d good, heading error "
                  "at most %.3f deg; without a reference %d fits on the queue", good,
                  QUEUE_FRAMES, worst, on_queue)
    assert on_queue >= QUEUE_FRAMES // 2, on_queue
    assert good >= QUEUE_FRAMES // 2, good


@cocotb.test()
async def test_stale_yaw_no_kept(dut):
    """No kept result, fresh CAN speed and stale CAN yaw in a turn: the fit is gated on
    its forward speed at the reference point and is good from the first frame."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(56)
    cfg = scene.config()
    t_last = T_LAST
    for step in range(6):
        dets, truth = scene.frame(rng, cfg, 14.0, 0.2, 60)
        can = scene.can_values(14.0, 0.0, t_last, yaw_age=3 * MAX_AGE)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("yaw stale", step))
        assert got["good"] and got["health"] & fitmodel.H_YAW_RADAR, (step, hex(got["health"]))
        speed_err, head_err = scene.errors(as_result(got), truth)
        assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (step, speed_err, head_err)
        t_last += scene.FRAME_NS


@cocotb.test()
async def test_can_after_frame_end(dut):
    """CAN values received after the frame end and before the ego start are fresh, within
    CAN_MAX_AGE on either side of T_LAST."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(57)
    cfg = scene.config()
    t_last = T_LAST
    cases = [(-1_000_000, True), (-2_400_000, True), (-MAX_AGE, True), (-MAX_AGE - 1, False),
             (MAX_AGE, True), (MAX_AGE + 1, False)]
    for step, (age, fresh) in enumerate(cases):
        dets, truth = scene.frame(rng, cfg, 18.0, 0.05, 60)
        can = scene.can_values(18.0, 0.05, t_last, age=age)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("after end", age))
        flags = fitmodel.H_SPEED_FRESH | fitmodel.H_YAW_FRESH
        assert got["health"] & flags == (flags if fresh else 0), (age, hex(got["health"]))
        assert bool(got["health"] & fitmodel.H_PRED_CAN) == fresh, (age, hex(got["health"]))
        if fresh:
            assert got["good"], (age, hex(got["health"]))
            speed_err, head_err = scene.errors(as_result(got), truth)
            assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (age, speed_err, head_err)
        t_last += scene.FRAME_NS


@cocotb.test()
async def test_stale_can_alias_recovery(dut):
    """One TX, front mount, 25 m/s, CAN stale after a good result, then two frames missed
    or not good: the kept result still predicts the unwrap and the fit is good again. A
    gap whose jump gate exceeds a quarter span ends the prediction."""
    await setup(dut)
    rng = np.random.default_rng(58)
    cfg = scene.config(n_tx=1, mount_x=921, mount_y=0, mount_yaw=0)
    speed = 25.0
    for missed in ("dropped", "not good"):
        bench = Bench(dut)
        await soft_reset(dut)
        t_last = T_LAST
        last_good = None
        for step in range(10):
            stale = step >= 2
            if step in (3, 4):
                if missed == "dropped":
                    t_last += scene.FRAME_NS
                    continue
                dets = scene.frame(rng, cfg, speed, 0.0, 4)[0]
            else:
                dets, truth = scene.frame(rng, cfg, speed, 0.0, 60)
            can = scene.can_values(speed, 0.0, t_last, age=3 * MAX_AGE if stale else 0)
            got, _ = await bench.frame(cfg, step, can, t_last, dets, ("alias", missed, step))
            if step in (3, 4):
                assert not got["good"], (step, hex(got["health"]))
            else:
                if stale:
                    assert predicts(cfg, t_last, last_good)
                assert got["good"], (missed, step, hex(got["health"]))
                assert bool(got["health"] & fitmodel.H_PRED_PREV) == stale, hex(got["health"])
                speed_err, head_err = scene.errors(as_result(got), truth)
                assert abs(speed_err) < 0.3 and abs(head_err) < 1.0, (step, speed_err, head_err)
                last_good = t_last
            t_last += scene.FRAME_NS

    t_last += 600_000_000 - scene.FRAME_NS
    assert not predicts(cfg, t_last, last_good)
    dets, _ = scene.frame(rng, cfg, speed, 0.0, 60)
    can = scene.can_values(speed, 0.0, t_last, age=3 * MAX_AGE)
    got, _ = await bench.frame(cfg, 10, can, t_last, dets, ("alias", "lapsed"))
    assert not got["health"] & fitmodel.H_PRED_PREV, hex(got["health"])


@cocotb.test()
async def test_large_span(dut):
    """Velocity spans of 200 m/s and the register's largest: the unwrap candidates keep their
    full range, and every result matches the model."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(59)
    t_last = T_LAST
    frames = 0
    fits = 0
    for span in (0xC8_0000, 0xFF_FFFF):
        for n_tx, log2_nd, speed in ((3, 5, 30.0), (2, 6, 12.0), (1, 5, 38.0), (3, 8, 22.0)):
            cfg = scene.config(n_tx=n_tx, log2_nd=log2_nd, vel_span=span)
            dets, _ = scene.frame(rng, cfg, speed, 0.05, 60, outlier_share=0.3)
            can = scene.can_values(speed, 0.05, t_last)
            _, info = await bench.frame(cfg, frames, can, t_last, dets, ("span", span, n_tx))
            fits += info.fit.valid
            frames += 1
            t_last += scene.FRAME_NS
    assert fits >= frames // 2, f"only {fits} of {frames} fits valid"
    dut._log.info("%d frames at large spans match, %d with a valid fit", frames, fits)


@cocotb.test()
async def test_one_tx_stale_yaw(dut):
    """One TX, front mount, 25 m/s, CAN speed fresh and CAN yaw stale from reset: the fresh
    speed predicts the unwrap with the kept or a zero yaw rate, so every frame from the
    first good one is good and the speed stays within the RMS target."""
    await setup(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(61)
    cfg = scene.config(n_tx=1, mount_x=921, mount_y=0, mount_yaw=0)
    t_last = T_LAST
    speed_errs, first_good = [], None
    for step in range(STALE_YAW_FRAMES):
        speed = 25.0 + 0.05 * step
        dets, truth = scene.frame(rng, cfg, speed, 0.03, int(rng.integers(40, 100)))
        can = scene.can_values(speed, 0.3, t_last, yaw_age=3 * MAX_AGE)
        got, _ = await bench.frame(cfg, step, can, t_last, dets, ("one tx", step))
        assert got["health"] & fitmodel.H_PRED_CAN and not got["health"] & fitmodel.H_YAW_FRESH
        if got["good"] and first_good is None:
            first_good = step
        if first_good is not None:
            assert got["good"], (step, hex(got["health"]))
            speed_errs.append(scene.errors(as_result(got), truth)[0])
        t_last += scene.FRAME_NS
    assert first_good is not None, "no frame was good"
    speed_rms = float(np.sqrt(np.mean(np.square(speed_errs))))
    dut._log.info("one TX at 25 m/s, CAN yaw stale: first good frame %d, speed RMS %.4f m/s "
                  "over %d frames", first_good, speed_rms, len(speed_errs))
    assert speed_rms <= 0.1, speed_rms


@cocotb.test()
async def test_pose_sources(dut):
    """The pose velocity of each source: the result when good, the CAN velocity when the
    CAN speed is fresh, the kept result while it predicts, and none otherwise."""
    await setup(dut)
    await soft_reset(dut)
    bench = Bench(dut)
    rng = np.random.default_rng(62)
    cfg = scene.config()
    t_last = T_LAST
    stale = 3 * MAX_AGE
    # (label, CAN speed offset, CAN speed age, CAN yaw age, stationary count, extra gap, source)
    plan = [
        ("no velocity", 0.0, stale, stale, 60, 0, fitmodel.POSE_NONE),
        ("good", 0.0, 0, 0, 60, 0, fitmodel.POSE_RESULT),
        ("CAN disagrees", 3.0, 0, 0, 60, 0, fitmodel.POSE_CAN),
        ("kept", 0.0, stale, stale, 4, 0, fitmodel.POSE_KEPT),
        ("kept too old", 0.0, stale, stale, 4, 600_000_000, fitmodel.POSE_NONE),
        ("good in a turn", 0.0, 0, 0, 60, 0, fitmodel.POSE_RESULT),
        ("CAN, yaw stale", 3.0, 0, stale, 60, 0, fitmodel.POSE_CAN),
        ("kept in a turn", 0.0, stale, stale, 4, 0, fitmodel.POSE_KEPT),
        ("kept, CAN yaw fresh", 0.0, stale, 0, 4, 0, fitmodel.POSE_KEPT),
    ]
    kept = None
    for step, (label, offset, age, yaw_age, count, gap, source) in enumerate(plan):
        t_last += gap
        dets, _ = scene.frame(rng, cfg, 14.0, 0.2, count)
        # a stale yaw register holds a value far from the turn, which must never be used
        can = scene.can_values(14.0 + offset, 0.9 if yaw_age else 0.2, t_last, age=age,
                               yaw_age=yaw_age)
        got, info = await bench.frame(cfg, step, can, t_last, dets, ("pose", label))
        assert got["pose_src"] == source, (label, got)
        if source == fitmodel.POSE_RESULT:
            assert (got["pose_speed"], got["pose_heading"], got["pose_yaw"]) == \
                (got["speed"], got["heading"], got["yaw"]), (label, got)
            kept = got
        elif source == fitmodel.POSE_KEPT:
            # the kept result turns at the CAN yaw rate while that is fresh
            assert (got["pose_speed"], got["pose_heading"], got["pose_yaw"]) == \
                (kept["speed"], kept["heading"],
                 kept["yaw"] if yaw_age else scene.q16(0.2)), (label, got)
        elif source == fitmodel.POSE_CAN:
            # a stale CAN yaw rate gives way to the kept one
            assert got["pose_yaw"] == (kept["yaw"] if yaw_age else scene.q16(0.2)), (label, got)
            vx, vy = scene.sensor_velocity(cfg, 17.0, got["pose_yaw"] / 65536)
            assert abs(got["pose_speed"] / 65536 - math.hypot(vx, vy)) < 0.001, (label, got)
        else:
            assert got["pose_speed"] == got["pose_heading"] == got["pose_yaw"] == 0
        t_last += scene.FRAME_NS


# =============================================================================
# Target
# =============================================================================
@cocotb.test()
async def test_target_rms(dut):
    """Speed and heading RMS over synthetic frames against the scene truth."""
    await setup(dut)
    rng = np.random.default_rng(48)
    cfg = scene.config()
    length = 20
    results = {}
    for stale in (False, True):
        bench = Bench(dut)
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 1
        await FallingEdge(dut.i_clk)
        dut.i_soft_reset.value = 0
        t_last = T_LAST
        speed_errs, head_errs = [], []
        for index in range(RMS_FRAMES):
            if index % length == 0:
                speed = float(rng.uniform(2.0, 38.0))
                accel = float(rng.uniform(-3, 3))
                yaw = float(rng.uniform(-0.3, 0.3))
                t_last += 1_000_000_000
            speed = min(39.0, max(1.6, speed + 0.05 * accel))
            yaw = max(-0.4, min(0.4, yaw + float(rng.normal(0, 0.01))))
            dets, truth = scene.frame(rng, cfg, speed, yaw, int(rng.integers(40, 200)))
            age = 3 * MAX_AGE if stale else 0
            got, _ = await bench.frame(cfg, index, scene.can_values(speed, yaw, t_last, age),
                                       t_last, dets, ("rms", stale, index))
            speed_err, head_err = scene.errors(as_result(got), truth)
            speed_errs.append(speed_err)
            head_errs.append(head_err)
            t_last += scene.FRAME_NS
        speed_rms = float(np.sqrt(np.mean(np.square(speed_errs))))
        head_rms = float(np.sqrt(np.mean(np.square(head_errs))))
        results[stale] = (speed_rms, head_rms)
        dut._log.info("%d frames, CAN %s: speed RMS %.4f m/s, heading RMS %.4f deg, "
                      "worst %.3f m/s %.3f deg, at most %d cycles", RMS_FRAMES,
                      "stale" if stale else "fresh", speed_rms, head_rms,
                      max(map(abs, speed_errs)), max(map(abs, head_errs)), bench.worst)
        assert speed_rms <= 0.1 and head_rms <= 0.5, (stale, speed_rms, head_rms)


def test_ego():
    sources = common_files() + [ROOT / f"rtl/{name}.sv" for name in (
        "tdbs_ego_pkg", "tdbs_ego_cos_rom", "tdbs_ego_mul", "tdbs_ego_cordic",
        "tdbs_ego_kinematics", "tdbs_ego_lane", "tdbs_ego_sums", "tdbs_ego_solve", "tdbs_ego_pair",
        "tdbs_ego_prep", "tdbs_ego_fit", "tdbs_ego")] + [ROOT / "dv/units/ego/tb_ego.sv"]
    run("tb_ego", name="ego_unit", sources=sources, test_module="dv.units.ego.test_ego",
        extra_env=dict(EGO_RMS_FRAMES=os.environ.get("EGO_RMS_FRAMES", "200")))
