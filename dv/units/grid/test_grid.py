# =============================================================================
# test_grid.py : tdbs_grid unit tests against the section 9 grid model
# =============================================================================

import random
from collections import deque
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import ROOT, common_files, run
from dv.common.tb import reset, start_clock
from dv.model.pass2 import POSE_CAN, POSE_KEPT, POSE_NONE, POSE_RESULT, Grid, pose_of

RTL = [
    "rtl/tdbs_grid_mul_iter.sv",
    "rtl/tdbs_grid_pose.sv",
    "rtl/tdbs_grid_rot.sv",
    "rtl/tdbs_grid_store.sv",
    "rtl/tdbs_grid_out.sv",
    "rtl/tdbs_grid.sv",
]
HERE = "dv/units/grid"

BEATS = 256 * 32
MS = 1_000_000
DEG = 65536 / 360
# Pose update, decay pass and pipeline fill ahead of the first cell
DECAY_BOUND = BEATS + 200
FRAME_LIMIT = 200_000


def q816(value):
    return int(round(value * 65536))


def q88(value):
    return int(round(value * 256))


def angle16(deg):
    return int(round(deg * DEG)) & 0xFFFF


# =============================================================================
# Stimulus
# =============================================================================
def make_cells(rng, count, near=300):
    """Random cells, with runs that hit one cell or one word back to back."""
    cells = []
    while len(cells) < count:
        pick = rng.random()
        if pick < 0.2:
            r = rng.randrange(near)
            az = rng.randrange(65536)
            for _ in range(rng.randint(2, 6)):
                cells.append((r, (az + rng.randint(-40, 40)) & 0xFFFF, rng.randrange(65536)))
        elif pick < 0.3:
            # two cells alternating, so a word comes back every other cycle
            r0, r1 = rng.randrange(near), rng.randrange(near)
            a0, a1 = rng.randrange(65536), rng.randrange(65536)
            for i in range(rng.randint(3, 8)):
                r, az = (r0, a0) if i % 2 == 0 else (r1, a1)
                cells.append((r, az, rng.randrange(65536)))
        else:
            power = rng.randrange(0x4000) if rng.random() < 0.7 else rng.randrange(65536)
            cells.append((rng.randrange(512), rng.randrange(65536), power))
    return cells[:count]


def frame_spec(tag, time_ns, cells, speed=0.0, heading=0.0, yaw=0.0, good=True, restart=0,
               mount=(1.2, -0.6, 35.0), decay=0x40, range_bin=0.1, pose=None):
    """One grid frame. `pose` (POSE_SRC, m/s, degrees, rad/s) gives the ego result a pose
    velocity of its own; without it the model moves the pose by the result when good."""
    cfg = SimpleNamespace(mount_x=q88(mount[0]), mount_y=q88(mount[1]),
                          mount_yaw=angle16(mount[2]), grid_decay=decay,
                          range_bin=int(round(range_bin * 65536)))
    ego = SimpleNamespace(speed=min(q816(speed), (1 << 24) - 1), heading=angle16(heading),
                          yaw=q816(yaw), good=good)
    if pose is not None:
        ego.pose_src = pose[0]
        ego.pose_speed = min(q816(pose[1]), (1 << 24) - 1)
        ego.pose_heading = angle16(pose[2])
        ego.pose_yaw = q816(pose[3])
        # ctl restarts the grid on a frame without a pose velocity
        restart = restart or int(pose[0] == POSE_NONE)
    return SimpleNamespace(tag=tag, time=time_ns, cells=cells, cfg=cfg, ego=ego,
                           restart=restart)


# =============================================================================
# Bench
# =============================================================================
class Bench:
    def __init__(self, dut, seed, p_valid=0.8, p_ready=0.7):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p_valid = p_valid
        self.p_ready = p_ready
        self.driven = {}
        self.pending = {}
        self.cycle = 0
        self.cells = deque()
        self.current = None
        self.start_next = None
        self.beats = []
        self.done = []
        self.accepted = 0
        self.first_accept = None
        self.start_cycle = None
        self.beat_cycles = []
        self.stopped_beats = 0
        self.stopped_ready = 0
        self.stop_cycles = 0
        self.hold_cells = 0

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def later(self, name, value):
        self.pending[name] = value

    async def start(self):
        start_clock(self.dut)
        for name in ("i_cfg_tag", "i_mount_x", "i_mount_y", "i_mount_yaw", "i_grid_decay",
                     "i_range_bin", "i_ego_pose_src", "i_ego_pose_speed", "i_ego_pose_heading",
                     "i_ego_pose_yaw",
                     "i_soft_reset", "i_flush", "i_start", "i_start_tag", "i_grid_restart",
                     "i_frame_time", "i_pt_valid", "i_pt_tag", "i_pt_range", "i_pt_azimuth",
                     "i_pt_power", "i_pt_last", "i_grid_ready"):
            self.set(name, 0)
        await self.hard_reset()

    async def hard_reset(self, cycles=4):
        self.set("i_rst_n", 0)
        await reset(self.dut, cycles=cycles)
        self.driven["i_rst_n"] = 1
        self.cells.clear()
        self.current = None

    def begin(self, frame):
        """Present the frame's start, configuration and cells from the next edge."""
        cfg, ego = frame.cfg, frame.ego
        self.later("i_cfg_tag", frame.tag)
        self.later("i_mount_x", cfg.mount_x & 0xFFFF)
        self.later("i_mount_y", cfg.mount_y & 0xFFFF)
        self.later("i_mount_yaw", cfg.mount_yaw)
        self.later("i_grid_decay", cfg.grid_decay)
        self.later("i_range_bin", cfg.range_bin)
        source, speed, heading, yaw = pose_of(ego)
        self.later("i_ego_pose_src", source)
        self.later("i_ego_pose_speed", speed)
        self.later("i_ego_pose_heading", heading)
        self.later("i_ego_pose_yaw", yaw & 0xFFFFFF)
        self.later("i_frame_time", frame.time & ((1 << 64) - 1))
        self.start_next = frame
        self.beats = []
        self.beat_cycles = []
        self.accepted = 0
        self.first_accept = None
        n = len(frame.cells)
        for i, (r, az, power) in enumerate(frame.cells):
            self.cells.append((frame.tag, r, az, power, int(i == n - 1)))

    async def tick(self, wait=True):
        """Drive at a falling edge, sample before the next rising edge."""
        d = self.dut
        rng = self.rng
        if wait:
            await FallingEdge(d.i_clk)
        for name, value in self.pending.items():
            self.set(name, value)
        self.pending = {}

        start = self.start_next
        self.set("i_start", int(start is not None))
        if start is not None:
            self.set("i_start_tag", start.tag)
            self.set("i_grid_restart", start.restart)
            self.start_cycle = self.cycle
            self.start_next = None
        else:
            # restart is only sampled with the start, so it gets junk elsewhere
            self.set("i_grid_restart", rng.randint(0, 1))

        if self.hold_cells:
            self.hold_cells -= 1
        elif self.current is None and self.cells and rng.random() < self.p_valid:
            self.current = self.cells.popleft()
        if self.current is not None:
            tag, r, az, power, last = self.current
            self.set("i_pt_valid", 1)
            self.set("i_pt_tag", tag)
            self.set("i_pt_range", r)
            self.set("i_pt_azimuth", az)
            self.set("i_pt_power", power)
            self.set("i_pt_last", last)
        else:
            self.set("i_pt_valid", 0)
        ready = int(rng.random() < self.p_ready)
        self.set("i_grid_ready", ready)

        await ReadOnly()
        stopping = self.driven.get("i_flush", 0) or self.driven.get("i_soft_reset", 0)
        if self.current is not None and int(d.o_pt_ready.value):
            self.current = None
            self.accepted += 1
            if self.first_accept is None:
                self.first_accept = self.cycle
        if stopping:
            self.stop_cycles += 1
            self.stopped_ready += int(d.o_pt_ready.value)
        if ready and int(d.o_grid_valid.value):
            if stopping:
                self.stopped_beats += 1
            self.beats.append((int(d.o_grid_tag.value), int(d.o_grid_row.value),
                               int(d.o_grid_last.value), int(d.o_grid_data.value)))
            self.beat_cycles.append(self.cycle)
        if int(d.o_done_valid.value):
            self.done.append((int(d.o_done_tag.value), self.cycle))
        self.cycle += 1

    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            await self.tick()
            if cond():
                return
        raise AssertionError(f"timeout waiting for {what} at cycle {self.cycle}")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def rows(self, tag):
        assert len(self.beats) == BEATS, f"{len(self.beats)} beats instead of {BEATS}"
        rows = np.zeros((256, 256), dtype=np.int64)
        for i, (beat_tag, row, last, data) in enumerate(self.beats):
            assert beat_tag == tag, f"beat {i} tag {beat_tag}, frame tag {tag}"
            assert row == i // 32, f"beat {i} row {row}"
            assert last == int(i == BEATS - 1), f"beat {i} last {last}"
            for k in range(8):
                rows[i // 32, 8 * (i % 32) + k] = (data >> (16 * k)) & 0xFFFF
        return rows


# =============================================================================
# Frame runs
# =============================================================================
async def run_frame(bench, model, frame, log, now=False):
    """Run one whole frame and compare its grid with the model, bit for bit.

    With `now`, the start is driven at the current falling edge.
    """
    if frame.restart:
        model.restart()
    done_before = len(bench.done)
    bench.begin(frame)
    if now:
        await bench.tick(wait=False)
    await bench.run_until(lambda: len(bench.done) > done_before, FRAME_LIMIT, "grid_done")
    assert bench.done[-1][0] == frame.tag, f"done tag {bench.done[-1][0]}"
    assert bench.accepted == len(frame.cells), f"{bench.accepted} cells taken"
    wait = bench.first_accept - bench.start_cycle
    assert BEATS <= wait <= DECAY_BOUND, f"first cell taken {wait} cycles after the start"
    got = bench.rows(frame.tag)
    cells = tuple(np.array(v, dtype=np.int64) for v in zip(*frame.cells))
    want, _ = model.frame(frame.cfg, frame.ego, frame.time, cells)
    bad = np.argwhere(got != want)
    if bad.size:
        y, x = bad[0]
        raise AssertionError(f"tag {frame.tag}: {len(bad)} grid cells differ, first row {y} "
                             f"column {x}: got {got[y, x]:#06x}, model {want[y, x]:#06x}")
    check_pose(bench.dut, model)
    inside = np.count_nonzero(want)
    log.info("frame tag %d at %.3f s: %d cells, %d grid cells set, origin %s", frame.tag,
             frame.time / 1e9, len(frame.cells), inside, model.origin())
    return got


def check_pose(dut, model):
    """The pose registers hold the model's pose modulo 256 cells and a turn."""
    pose = dut.u_grid.u_pose
    got = [int(pose.pos_x_r.value), int(pose.pos_y_r.value), int(pose.phi_r.value)]
    want = [model.px & 0xFFFFFF, model.py & 0xFFFFFF, model.phi & 0xFFFFFF]
    assert got == want, f"pose {[hex(v) for v in got]}, model {[hex(v) for v in want]}"


async def stop_frame(bench, frame, name, when, log):
    """Start a frame and raise a flush or soft reset once `when` holds, until idle."""
    bench.begin(frame)
    await bench.run_until(when, FRAME_LIMIT, f"{name} point")
    bench.later(name, 1)
    await bench.tick()
    bench.stopped_beats = 0
    bench.stopped_ready = 0
    bench.stop_cycles = 0
    await bench.run_until(lambda: int(bench.dut.o_idle.value), 200, f"idle after {name}")
    await bench.idle(5)
    assert bench.stopped_beats == 0, f"{bench.stopped_beats} beats sent during {name}"
    assert bench.stopped_ready >= bench.stop_cycles - 2, "cells not consumed during the stop"
    bench.later(name, 0)
    bench.cells.clear()
    bench.current = None
    await bench.idle(3)
    assert not any(t == frame.tag and c > bench.start_cycle for t, c in bench.done), \
        f"grid_done after {name}"
    log.info("%s of tag %d at cycle %d done", name, frame.tag, bench.cycle)


def motion_frames(rng, t0, cells_per_frame):
    """Frames at 20 Hz with speed, heading and yaw changes."""
    frames = []
    t = t0
    plan = [
        dict(speed=15.0, heading=-5.0, yaw=0.20),
        dict(speed=22.5, heading=10.0, yaw=-0.35),
        dict(speed=31.0, heading=80.0, yaw=0.60),
        dict(speed=8.0, heading=-120.0, yaw=-1.20),
        dict(speed=40.0, heading=178.0, yaw=0.05),
        dict(speed=12.0, heading=-91.0, yaw=0.9, good=False),
    ]
    for i, step in enumerate(plan):
        t += 50 * MS + rng.randrange(-2 * MS, 2 * MS)
        frames.append(frame_spec(i % 4, t, make_cells(rng, cells_per_frame), **step))
    return frames, t


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_motion(dut):
    """Scrolling with speed, heading and yaw changes, time steps that clamp or run back,
    window jumps, and a restart with a new mount."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = random.Random(12)
    model = Grid()
    frames, t = motion_frames(rng, 5_000 * MS, 1200)
    for frame in frames:
        await run_frame(bench, model, frame, dut._log)

    # time runs back: no movement
    await run_frame(bench, model, frame_spec(2, t - 7 * MS, make_cells(rng, 600), speed=30.0,
                                             yaw=0.5), dut._log)
    # 0.4 s at 40 m/s: about 80 cells of scroll
    t += 400 * MS
    await run_frame(bench, model, frame_spec(3, t, make_cells(rng, 800), speed=40.0,
                                             heading=37.0, yaw=0.3), dut._log)
    # a step past 2^30 ns at 120 m/s leaves the whole window
    t += 3_000 * MS
    before = model.origin()
    await run_frame(bench, model, frame_spec(0, t, make_cells(rng, 800), speed=120.0,
                                             heading=-60.0, yaw=-0.4), dut._log)
    moved = [new - old for new, old in zip(model.origin(), before)]
    assert max(moved) >= 256, f"window moved {moved} cells"

    # the same step back, with the 24.6 degree turn of that frame undone
    t += 3_000 * MS
    before = model.origin()
    await run_frame(bench, model, frame_spec(3, t, make_cells(rng, 800), speed=120.0,
                                             heading=144.6), dut._log)
    moved = [new - old for new, old in zip(model.origin(), before)]
    assert min(moved) <= -256, f"window moved {moved} cells"
    # restart with another mount, then motion again
    t += 50 * MS
    await run_frame(bench, model, frame_spec(1, t, make_cells(rng, 800), speed=10.0, restart=1,
                                             mount=(-2.5, 3.75, -140.0), decay=0x123,
                                             range_bin=0.05), dut._log)
    t += 50 * MS
    await run_frame(bench, model, frame_spec(2, t, make_cells(rng, 800), speed=25.0,
                                             heading=-30.0, yaw=-0.7, mount=(-2.5, 3.75, -140.0),
                                             decay=0x123, range_bin=0.05), dut._log)
    await bench.idle(5)
    assert int(dut.o_idle.value), "o_idle low after the frames"


@cocotb.test()
async def test_pose_sources(dut):
    """Frames that are not good move the pose by the CAN or the kept velocity, and a frame
    without a pose velocity starts the grid again at the mount."""
    bench = Bench(dut, 41)
    await bench.start()
    rng = random.Random(42)
    model = Grid()
    t = 2_000 * MS
    mount = (3.6, 0.8, 45.0)
    plan = [
        (POSE_RESULT, 14.0, 20.0, 0.2),
        (POSE_CAN, 14.5, 18.0, 0.25),
        (POSE_CAN, 15.0, 16.5, -0.1),
        (POSE_KEPT, 14.0, 20.0, 0.2),
        (POSE_RESULT, 13.0, -30.0, 0.4),
        (POSE_NONE, 0.0, 0.0, 0.0),
        (POSE_KEPT, 22.0, 95.0, -0.6),
        (POSE_NONE, 0.0, 0.0, 0.0),
        (POSE_NONE, 0.0, 0.0, 0.0),
        (POSE_CAN, 31.0, -170.0, 0.05),
    ]
    for index, pose in enumerate(plan):
        t += 50 * MS + rng.randrange(-MS, MS)
        # the result velocity of a frame that is not good must not move the pose
        frame = frame_spec(index % 4, t, make_cells(rng, 700), speed=39.0, heading=-90.0,
                           yaw=1.5, good=pose[0] == POSE_RESULT, mount=mount, pose=pose)
        before = (model.px, model.py, model.phi) if model.started else None
        await run_frame(bench, model, frame, dut._log)
        after = (model.px, model.py, model.phi)
        if pose[0] == POSE_NONE:
            assert after == (1280 * frame.cfg.mount_x, 1280 * frame.cfg.mount_y,
                             256 * frame.cfg.mount_yaw), f"frame {index}: pose {after}"
        elif before is not None:
            assert after[:2] != before[:2], f"frame {index}: pose did not move"
    await bench.idle(5)
    assert int(dut.o_idle.value), "o_idle low after the frames"


@cocotb.test()
async def test_full_rate(dut):
    """One cell every other cycle in, one beat a cycle out, and a decay pass of about 8,192 cycles."""
    bench = Bench(dut, 21, p_valid=1.0, p_ready=1.0)
    await bench.start()
    rng = random.Random(22)
    model = Grid()
    t = 100 * MS
    for i in range(3):
        t += 50 * MS
        cells = make_cells(rng, 3000)
        frame = frame_spec(i, t, cells, speed=20.0, heading=3.0 * i, yaw=0.1)
        await run_frame(bench, model, frame, dut._log)
        span = bench.beat_cycles[-1] - bench.beat_cycles[0] + 1
        merge = bench.done[-1][1] - bench.start_cycle - span
        dut._log.info("write-out %d cycles for %d beats, start to write-out %d cycles",
                      span, BEATS, merge)
        assert span <= BEATS + 2, f"write-out took {span} cycles"
        assert merge <= DECAY_BOUND + 2 * len(cells) + 60, f"decay and merge took {merge} cycles"


@cocotb.test()
async def test_flush_and_resets(dut):
    """Flush in each pass, soft reset and hardware reset in mid-frame; every frame after
    one starts the grid again."""
    bench = Bench(dut, 31, p_valid=0.9, p_ready=0.6)
    await bench.start()
    rng = random.Random(32)
    model = Grid()
    t = 900 * MS

    def next_frame(tag, restart=0, count=700, **kw):
        nonlocal t
        t += 50 * MS
        kw.setdefault("speed", 18.0)
        kw.setdefault("heading", rng.uniform(-180, 180))
        kw.setdefault("yaw", rng.uniform(-1, 1))
        return frame_spec(tag, t, make_cells(rng, count), restart=restart, **kw)

    await run_frame(bench, model, next_frame(0), dut._log)
    await run_frame(bench, model, next_frame(1), dut._log)

    # flush during the decay pass
    frame = next_frame(2)
    await stop_frame(bench, frame, "i_flush",
                     lambda: bench.start_cycle is not None
                     and bench.cycle - bench.start_cycle > 3000, dut._log)
    await run_frame(bench, model, next_frame(3, restart=1), dut._log)
    await run_frame(bench, model, next_frame(0), dut._log)

    # flush during the merge
    await stop_frame(bench, next_frame(1, count=2000), "i_flush",
                     lambda: bench.accepted > 700, dut._log)
    await run_frame(bench, model, next_frame(2, restart=1), dut._log)

    # flush during the write-out
    await stop_frame(bench, next_frame(3), "i_flush", lambda: len(bench.beats) > 2000, dut._log)
    await run_frame(bench, model, next_frame(0, restart=1), dut._log)
    await run_frame(bench, model, next_frame(1), dut._log)

    # soft reset in the merge: the next frame starts the grid without a restart from ctl
    await stop_frame(bench, next_frame(2, count=2000), "i_soft_reset",
                     lambda: bench.accepted > 300, dut._log)
    model.restart()
    await run_frame(bench, model, next_frame(3, mount=(0.5, 0.25, 90.0)), dut._log)
    await run_frame(bench, model, next_frame(0, mount=(0.5, 0.25, 90.0)), dut._log)

    # hardware reset in the write-out, then a start in the first cycle after it
    bench.begin(next_frame(1))
    await bench.run_until(lambda: len(bench.beats) > 100, FRAME_LIMIT, "write-out")
    await FallingEdge(dut.i_clk)
    await bench.hard_reset(cycles=3)
    model = Grid()
    await run_frame(bench, model, next_frame(2), dut._log, now=True)
    await run_frame(bench, model, next_frame(3), dut._log)
    await bench.idle(5)
    assert int(dut.o_idle.value), "o_idle low after the frames"


@cocotb.test()
async def test_short_stop_first_cycle(dut):
    """Flushes and soft resets as short as ctl gives them (3 and 5 cycles, longer only
    until the unit is idle) in each pass. The next frame starts in the first cycle
    after, with its cells from the cycle after that, as dbsm holds its valid low to
    then, and its grid is exact."""
    bench = Bench(dut, 33, p_valid=0.9, p_ready=0.6)
    await bench.start()
    rng = random.Random(34)
    model = Grid()
    t = 900 * MS

    def next_frame(tag, restart=0, count=700):
        nonlocal t
        t += 50 * MS
        return frame_spec(tag, t, make_cells(rng, count), restart=restart, speed=18.0,
                          heading=rng.uniform(-180, 180), yaw=rng.uniform(-1, 1))

    await run_frame(bench, model, next_frame(0), dut._log)
    tag = 1
    points = [
        lambda: bench.start_cycle is not None and bench.cycle - bench.start_cycle > 2,
        lambda: bench.start_cycle is not None and bench.cycle - bench.start_cycle > 3000,
        lambda: bench.accepted > 300,
        lambda: len(bench.beats) > 1000,
    ]
    for name, length in (("i_flush", 3), ("i_soft_reset", 5)):
        for when in points:
            bench.begin(next_frame(tag, count=1500))
            tag = (tag + 1) % 4
            await bench.run_until(when, FRAME_LIMIT, f"{name} point")

            # ctl ends the stop after its minimum length, in the cycle after one
            # in which the unit is idle
            bench.later(name, 1)
            cycles = 0
            while True:
                await bench.tick()
                cycles += 1
                if cycles >= length and int(dut.o_idle.value):
                    break
                assert cycles < 200, f"not idle under the {name}"
            bench.later(name, 0)
            bench.cells.clear()
            bench.current = None
            bench.hold_cells = 1

            # a pass-2 flush comes with a grid restart from ctl; after a soft reset
            # the grid starts again by itself
            frame = next_frame(tag, restart=int(name == "i_flush"))
            tag = (tag + 1) % 4
            if name == "i_soft_reset":
                model.restart()
            first = bench.cycle
            await run_frame(bench, model, frame, dut._log)
            assert bench.start_cycle == first, "start not in the first cycle after the stop"


@cocotb.test()
async def test_field_extremes(dut):
    """Every field at its largest and smallest value: mount at the corners of its range,
    GRID_DECAY and RANGE_BIN at 0 and 0xFFFF, the largest speed and yaw rates of both
    signs over the clamped time step and over one nanosecond, and cells of the largest
    range and power."""
    bench = Bench(dut, 51)
    await bench.start()
    rng = random.Random(52)
    model = Grid()
    top = 65535 / 65536

    def cells(count):
        out = make_cells(rng, count)
        out += [(511, rng.randrange(65536), 0xFFFF), (0, 0, 0xFFFF), (511, 0x8000, 0),
                (1, 0x4000, 0xFFFF)]
        return out

    corner = (32767 / 256, -128.0, -180.0)
    t = (1 << 63) + 12_345
    plan = [
        dict(speed=0.0, restart=1, mount=corner, decay=0xFFFF, range_bin=top),
        dict(speed=256.0, heading=-180.0, yaw=127.99, mount=corner, decay=0, range_bin=0.0,
             step=1 << 31),
        dict(speed=256.0, heading=179.99, yaw=-128.0, mount=corner, decay=0xFFFF,
             range_bin=top, step=1),
        dict(speed=256.0, heading=90.0, yaw=-128.0, mount=corner, decay=1, range_bin=top,
             step=(1 << 30) - 1),
        dict(speed=0.01, heading=-90.0, yaw=0.0, mount=corner, decay=0x40, range_bin=0.05,
             step=50 * MS),
    ]
    for index, step in enumerate(plan):
        t += step.pop("step", 50 * MS)
        frame = frame_spec(index % 4, t, cells(600), **step)
        await run_frame(bench, model, frame, dut._log)
    await bench.idle(5)
    assert int(dut.o_idle.value), "o_idle low after the frames"


# =============================================================================
# Runner
# =============================================================================
def test_grid():
    sources = common_files() + [ROOT / f for f in RTL] + [ROOT / HERE / "tb_grid.sv"]
    run("tb_grid", name="grid_unit", sources=sources, test_module="dv.units.grid.test_grid",
        build_args=["-j", "2"])
