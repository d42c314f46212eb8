# =============================================================================
# test_dbsm.py : tdbs_dbsm unit tests against the pass-2 reference model
# =============================================================================

import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import ROOT, common_files, run
from dv.common.tb import reset, start_clock
from dv.model import pass2
from dv.model.config import Config
from dv.units.dbsm import dbsm_points

RTL = [
    "rtl/tdbs_dbsm_pkg.sv",
    "rtl/tdbs_dbsm_asin_lut.sv",
    "rtl/tdbs_dbsm_trig_rom.sv",
    "rtl/tdbs_dbsm_reader.sv",
    "rtl/tdbs_dbsm_unwrap.sv",
    "rtl/tdbs_dbsm_asin_stage.sv",
    "rtl/tdbs_dbsm_asin.sv",
    "rtl/tdbs_dbsm_classify.sv",
    "rtl/tdbs_dbsm_splat.sv",
    "rtl/tdbs_dbsm_rowbuf.sv",
    "rtl/tdbs_dbsm.sv",
]
HERE = "dv/units/dbsm"
CMAP_BASE = 0x12_3400_0000
WATCHDOG = 400_000
ASIN_LATENCY = 22
DEG = 65536 / 360


# =============================================================================
# Scenes
# =============================================================================
def bin_angle(deg):
    return int(round(deg * DEG)) & 0xFFFF


def ego_result(speed_ms, heading_deg, good=True, vel_span=0x20_7230):
    """Ego result of a sensor moving at speed_ms in direction heading_deg."""
    speed = int(round(speed_ms * 65536))
    psi = math.radians(heading_deg)
    vx = int(round(speed_ms * math.cos(psi) * 65536))
    vy = int(round(speed_ms * math.sin(psi) * 65536))
    in_range = pass2.SPEED_MIN <= speed <= pass2.SPEED_MAX
    return pass2.EgoResult(vx, vy, speed, bin_angle(heading_deg), 0x1C | good | in_range << 1,
                           good, in_range, 0)


def alias_code(k):
    return {0: 0, 1: 1, -1: 3}[k]


class Scene:
    """Cell-map words with background cells and placed targets."""

    def __init__(self, rng, cfg, noise=(2200, 3000)):
        self.rng = rng
        self.cfg = cfg
        self.n_r, self.n_d = cfg.n_r, cfg.n_d
        nr, nd = self.n_r, self.n_d
        power = rng.integers(noise[0], noise[1], size=(nr, nd))
        sine = rng.integers(-1056, 993, size=(nr, nd))
        if cfg.n_tx == 3:
            code = rng.choice([0, 1, 3], size=(nr, nd))
        elif cfg.n_tx == 2:
            code = rng.choice([0, 1], size=(nr, nd))
        else:
            code = np.zeros((nr, nd), dtype=np.int64)
        conf = rng.integers(0, 2, size=(nr, nd)) if cfg.n_tx > 1 else np.zeros((nr, nd), np.int64)
        det = (rng.random((nr, nd)) < 0.01).astype(np.int64)
        self.words = (power | (sine & 0xFFF) << 16 | code << 28 | conf << 30 | det << 31)
        self.targets = []

    def dv(self):
        return self.cfg.vel_span / 65536 / self.n_d

    def place(self, r, theta_deg, v_r, power=6000, det=1, alias_ok=True, conf=None):
        """Put a target at range bin r, azimuth theta_deg and radial velocity v_r (m/s)."""
        n = int(round(v_r / self.dv()))
        k = (n + self.n_d // 2) // self.n_d
        k = max(-1, min(1, k))
        d_s = n - k * self.n_d
        d = d_s % self.n_d
        n_tx = self.cfg.n_tx
        if n_tx == 1:
            k_s, conf_bit = 0, 0
        else:
            if alias_ok:
                k_s = k if n_tx == 3 else (1 if k % 2 else 0)
            else:
                choices = [c for c in ((-1, 0, 1) if n_tx == 3 else (0, 1))
                           if c != (k if n_tx == 3 else k % 2)]
                k_s = int(self.rng.choice(choices))
            conf_bit = (1 if alias_ok else 0) if conf is None else conf
        # beam seen under the stored hypothesis
        shift = 0.0
        if n_tx > 1:
            dk = k - k_s
            if n_tx == 3:
                dk = ((dk + 4) % 3) - 1
            else:
                dk %= 2
            shift = dk / (2 * n_tx)
        sine = int(round(1024 * (math.sin(math.radians(theta_deg)) + shift)))
        sine = ((sine + 1024) % 2048) - 1024
        word = (power | (sine & 0xFFF) << 16 | alias_code(k_s) << 28 | conf_bit << 30
                | det << 31)
        self.words[r, d] = word
        self.targets.append(dict(r=r, d=d, theta=theta_deg, v_r=v_r, k=k))
        return r, d

    def beats(self):
        flat = self.words.reshape(-1).astype(np.uint64)
        beats = []
        for i in range(0, flat.size, 4):
            value = 0
            for c in range(4):
                value |= int(flat[i + c]) << (32 * c)
            beats.append(value)
        return beats


def stationary_scene(rng, cfg, ego, count, fov=(-70, 70), **kw):
    scene = Scene(rng, cfg)
    psi = ego.heading / DEG
    speed = ego.speed / 65536
    rows = rng.permutation(cfg.n_r)[:count]
    for r in rows:
        theta = float(rng.uniform(*fov))
        scene.place(int(r), theta, -speed * math.cos(math.radians(theta - psi)), **kw)
    return scene


# =============================================================================
# Bench
# =============================================================================
class Bench:
    def __init__(self, dut, seed, p_ready=0.7, latency=(20, 120)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p_ready = p_ready
        self.p_stream = {}          # per-stream ready probability, p_ready otherwise
        self.latency = latency
        self.driven = {}
        self.pending = {}
        self.cycle = 0
        self.flush = 0
        self.soft_reset = 0
        self.ar_hold = False
        self.ar_taken = []
        self.err_beat = None        # R beat index answered with an error

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def later(self, name, value):
        """Drive at the next falling edge."""
        self.pending[name] = value

    async def start(self):
        start_clock(self.dut)
        for name in ("i_soft_reset", "i_flush", "i_start", "i_start_tag", "i_ar_ready",
                     "i_r_valid", "i_r_data", "i_r_err", "i_img_ready", "i_list_ready",
                     "i_pt_ready", "i_n_tx", "i_log2_nr", "i_log2_nd", "i_cmap_base", "i_vtol",
                     "i_atol", "i_xtol", "i_vel_span", "i_seq", "i_ego_vx", "i_ego_vy", "i_ego_speed",
                     "i_ego_heading", "i_ego_good", "i_ego_in_range"):
            self.set(name, 0)
        self.set("i_rst_n", 0)
        await reset(self.dut)
        self.driven["i_rst_n"] = 1

    def configure(self, cfg, ego, seq, words):
        self.cfg = cfg
        self.later("i_n_tx", cfg.n_tx)
        self.later("i_log2_nr", cfg.n_r.bit_length() - 1)
        self.later("i_log2_nd", cfg.n_d.bit_length() - 1)
        self.later("i_cmap_base", CMAP_BASE)
        self.later("i_vtol", cfg.dbs_vtol)
        self.later("i_atol", cfg.dbs_atol)
        self.later("i_xtol", cfg.dbs_xtol)
        self.later("i_vel_span", cfg.vel_span)
        self.later("i_seq", seq)
        self.later("i_ego_vx", ego.vx & 0xFFFFFF)
        self.later("i_ego_vy", ego.vy & 0xFFFFFF)
        self.later("i_ego_speed", ego.speed)
        self.later("i_ego_heading", ego.heading)
        self.later("i_ego_good", int(ego.good))
        self.later("i_ego_in_range", int(ego.in_range))
        flat = np.asarray(words, dtype=np.int64).reshape(-1) & 0xFFFFFFFF
        self.beats = [sum(int(flat[i + c]) << (32 * c) for c in range(4))
                      for i in range(0, flat.size, 4)]
        self.reset_outputs()

    def reset_outputs(self):
        self.ar_queue = []          # (time, first beat index)
        self.ar_taken = []
        self.r_burst = None
        self.outstanding = 0
        self.img_rows = {}
        self.img_order = []
        self.list_beats = []
        self.points = []
        self.done = []
        self.errors = []
        self.start_pending = None

    async def tick(self):
        d = self.dut
        rng = self.rng
        await FallingEdge(d.i_clk)
        for name, value in self.pending.items():
            self.set(name, value)
        self.pending = {}

        start = self.start_pending is not None
        self.set("i_start", int(start))
        self.set("i_start_tag", self.start_pending or 0)
        self.start_pending = None
        self.set("i_flush", self.flush)
        self.set("i_soft_reset", self.soft_reset)

        ar_ready = rng.random() < self.p_stream.get("ar", self.p_ready) and not self.ar_hold
        img_ready = rng.random() < self.p_stream.get("img", self.p_ready)
        list_ready = rng.random() < self.p_stream.get("list", self.p_ready)
        pt_ready = rng.random() < self.p_stream.get("pt", self.p_ready)
        self.set("i_ar_ready", int(ar_ready))
        self.set("i_img_ready", int(img_ready))
        self.set("i_list_ready", int(list_ready))
        self.set("i_pt_ready", int(pt_ready))

        # R beats in order, with gaps
        r_valid = 0
        if self.r_burst is None and self.ar_queue and self.ar_queue[0][0] <= self.cycle:
            self.r_burst = [self.ar_queue.pop(0)[1], 0]
        if self.r_burst is not None and rng.random() < self.p_stream.get("r", self.p_ready):
            index = self.r_burst[0] + self.r_burst[1]
            self.set("i_r_data", self.beats[index] if index < len(self.beats) else 0)
            self.set("i_r_err", int(index == self.err_beat))
            r_valid = 1
            self.r_burst[1] += 1
            if self.r_burst[1] == 16:
                self.r_burst = None
                self.outstanding -= 1
        self.set("i_r_valid", r_valid)

        await ReadOnly()

        if ar_ready and int(d.o_ar_valid.value):
            addr = int(d.o_ar_addr.value)
            if int(d.o_ar_len.value) != 15 or (addr - CMAP_BASE) % 256:
                self.errors.append(f"AR {addr:#x} len {int(d.o_ar_len.value)}")
            self.ar_queue.append((self.cycle + rng.randint(*self.latency),
                                  (addr - CMAP_BASE) // 16))
            self.outstanding += 1
            self.ar_taken.append((self.cycle, addr))
            if self.outstanding > 4:
                self.errors.append("more than four reads outstanding")

        if img_ready and int(d.o_img_valid.value):
            row = int(d.o_img_row.value)
            data = int(d.o_img_data.value)
            pix = [(data >> (16 * k)) & 0xFFFF for k in range(8)]
            self.img_rows.setdefault(row, []).extend(pix)
            self.img_order.append((row, int(d.o_img_last.value)))

        if list_ready and int(d.o_list_valid.value):
            self.list_beats.append((int(d.o_list_entry.value), int(d.o_list_last.value),
                                    int(d.o_list_data.value), int(d.o_list_tag.value)))

        if pt_ready and int(d.o_pt_valid.value):
            self.points.append((int(d.o_pt_range.value), int(d.o_pt_azimuth.value),
                                int(d.o_pt_power.value), int(d.o_pt_last.value),
                                int(d.o_pt_tag.value)))

        if int(d.o_done_valid.value):
            self.done.append(dict(cycle=self.cycle, tag=int(d.o_done_tag.value),
                                  err=int(d.o_done_err.value),
                                  list_count=int(d.o_done_list_count.value),
                                  dbs_cells=int(d.o_done_dbs_cells.value)))
        self.idle = int(d.o_idle.value)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"

    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            await self.tick()
            if cond():
                return
        raise AssertionError(f"timeout waiting for {what} at cycle {self.cycle}")

    async def frame(self, cfg, ego, words, seq=0x1234, tag=1):
        """Run one pass 2 and return the captured outputs."""
        self.configure(cfg, ego, seq, words)
        await self.run_until(lambda: self.idle, 2000, "idle before the frame")
        self.start_pending = tag
        begin = self.cycle
        await self.run_until(lambda: self.done, cfg.n_r * cfg.n_d * 4 + 20_000, "p2 done")
        cycles = self.cycle - begin
        for _ in range(4):
            await self.tick()
        assert len(self.done) == 1, f"{len(self.done)} done pulses"
        return cycles


# =============================================================================
# Checks
# =============================================================================
def check_frame(bench, cfg, ego, words, seq, tag):
    """Compare every output of the frame with the reference model."""
    expect = pass2.map_cells(cfg, words, ego, seq)
    assert not bench.errors, bench.errors[:8]

    # image rows in order, 75 beats each, last on the final beat
    rows = [row for row, _ in bench.img_order[::75]]
    assert rows == list(range(cfg.n_r)), f"image rows out of order: {rows[:8]}"
    lasts = [i for i, (_, last) in enumerate(bench.img_order) if last]
    assert lasts == [75 * cfg.n_r - 1], f"image last at {lasts}"
    image = np.array([bench.img_rows[r] for r in range(cfg.n_r)], dtype=np.int64)
    bad = np.argwhere(image != expect.image)
    assert bad.size == 0, (f"{len(bad)} image pixels differ, first (row, pixel) {bad[:4].tolist()}"
                           f" got {[int(image[tuple(b)]) for b in bad[:4]]}"
                           f" expect {[int(expect.image[tuple(b)]) for b in bad[:4]]}")

    # polar cells
    n = cfg.n_r * cfg.n_d
    assert len(bench.points) == n, f"{len(bench.points)} polar cells, expected {n}"
    power = np.asarray(words, dtype=np.int64) & 0xFFFF
    got = np.array([p[:3] for p in bench.points], dtype=np.int64).reshape(cfg.n_r, cfg.n_d, 3)
    assert np.all(got[:, :, 0] == np.arange(cfg.n_r)[:, None]), "polar range bins"
    az_expect = np.asarray(expect.theta_out, dtype=np.int64) & 0xFFFF
    bad = np.argwhere(got[:, :, 1] != az_expect)
    assert bad.size == 0, (f"{len(bad)} azimuths differ, first {bad[:4].tolist()} got "
                           f"{[int(got[r, c, 1]) for r, c in bad[:4]]} expect "
                           f"{[int(az_expect[r, c]) for r, c in bad[:4]]}")
    assert np.all(got[:, :, 2] == power), "polar power"
    assert [p[3] for p in bench.points].count(1) == 1 and bench.points[-1][3] == 1, "polar last"
    assert all(p[4] == tag for p in bench.points), "polar tag"

    # target list and terminator
    entries = [b for b in bench.list_beats if b[0]]
    assert bench.list_beats and bench.list_beats[-1][:2] == (0, 1), "list terminator"
    assert len(entries) == len(bench.list_beats) - 1, "entries after the terminator"
    got_entries = [e[2].to_bytes(16, "little") for e in entries]
    assert len(got_entries) == len(expect.entries), \
        f"{len(got_entries)} list entries, expected {len(expect.entries)}"
    for i, (g, e) in enumerate(zip(got_entries, expect.entries)):
        assert g == e, f"list entry {i}: got {g.hex()} expect {e.hex()}"

    # statistics
    done = bench.done[0]
    assert done["tag"] == tag and done["err"] == 0, done
    assert done["list_count"] == min(65535, len(expect.entries)), done
    assert done["dbs_cells"] == expect.dbs_cells, (done, expect.dbs_cells)
    return expect


async def run_checked(bench, cfg, ego, words, seq=0x2345, tag=1):
    cycles = await bench.frame(cfg, ego, words, seq, tag)
    expect = check_frame(bench, cfg, ego, words, seq, tag)
    return cycles, expect


def make_cfg(n_d, n_tx, n_r=128, **kw):
    base = dict(n_s=n_r, n_l=n_d, n_tx=n_tx, dbs_vtol=0x80, dbs_atol=0x0300, dbs_xtol=0x148)
    base.update(kw)
    return Config(**base)


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_random_frames(dut):
    """Frames at several sizes, TX counts and speeds, compared bit for bit."""
    bench = Bench(dut, 11)
    await bench.start()
    rng = np.random.default_rng(11)
    cases = [(32, 3, 12.0, 20.0, True), (64, 2, 25.0, -35.0, True), (32, 1, 8.0, 80.0, True),
             (128, 3, 33.0, 5.0, True), (32, 3, 20.0, 170.0, False), (64, 3, 0.0, 0.0, True),
             (64, 3, 15.0, -20.0, True)]
    for index, (n_d, n_tx, speed, heading, good) in enumerate(cases):
        # the last frame takes another velocity span from the context
        cfg = make_cfg(n_d, n_tx, vel_span=0x18_0000 if index == len(cases) - 1 else 0x20_7230)
        ego = ego_result(speed, heading, good)
        scene = stationary_scene(rng, cfg, ego, 40)
        for _ in range(10):
            scene.place(int(rng.integers(cfg.n_r)), float(rng.uniform(-70, 70)),
                        float(rng.uniform(-15, 15)))
        cycles, expect = await run_checked(bench, cfg, ego, scene.words)
        dut._log.info("n_d %d n_tx %d speed %.1f: %d cycles, %d listed, %d DBS cells",
                      n_d, n_tx, speed, cycles, len(expect.entries), expect.dbs_cells)
        bench.reset_outputs()


@cocotb.test()
async def test_unwrap_across_span(dut):
    """Stationary points at speeds on both sides of 16.2 m/s land at their true azimuth."""
    bench = Bench(dut, 12)
    await bench.start()
    rng = np.random.default_rng(12)
    for speed, n_tx, alias_ok in ((14.0, 3, True), (16.2, 3, False), (17.5, 2, True),
                                  (24.0, 3, False), (31.0, 1, True), (38.0, 3, True)):
        cfg = make_cfg(64, n_tx, dbs_atol=0x0800)
        ego = ego_result(speed, 10.0)
        scene = stationary_scene(rng, cfg, ego, 60, fov=(-55, 75), alias_ok=alias_ok)
        _, expect = await run_checked(bench, cfg, ego, scene.words)
        psi = ego.heading / DEG
        span = cfg.vel_span / 65536
        worst = 0.0
        mapped = 0
        usable = 0
        for t in scene.targets:
            r, d = t["r"], t["d"]
            got = bench.points[r * cfg.n_d + d][1]
            # azimuth implied by the Doppler bin under the true alias, in double precision
            d_s = d if d < cfg.n_d // 2 else d - cfg.n_d
            v_q = (d_s + t["k"] * cfg.n_d) * span / cfg.n_d
            c = max(-1.0, min(1.0, -v_q / (ego.speed / 65536)))
            cands = [psi + math.degrees(math.acos(c)), psi - math.degrees(math.acos(c))]
            ideal = min(cands, key=lambda a: abs((a - t["theta"] + 180) % 360 - 180))
            if abs(math.sin(math.radians(t["theta"] - psi))) > 0.3:
                usable += 1
                if expect.dbs[r, d]:
                    mapped += 1
                    err = ((got / DEG - ideal) + 180) % 360 - 180
                    worst = max(worst, abs(err))
        dut._log.info("speed %.1f m/s n_tx %d alias %s: %d of %d mapped, worst error %.4f deg",
                      speed, n_tx, alias_ok, mapped, usable, worst)
        assert worst < 0.02, f"azimuth error {worst:.4f} deg at {speed} m/s"
        assert mapped >= 0.9 * usable, f"only {mapped} of {usable} points mapped by DBS"
        bench.reset_outputs()


@cocotb.test()
async def test_velocity_direction(dut):
    """Points on the velocity direction (x = +1 and x = -1) map to the heading."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = np.random.default_rng(13)
    for heading, theta in ((12.0, 12.0), (-170.0, 10.0), (180.0, 0.0)):
        cfg = make_cfg(32, 3, dbs_atol=0x0600)
        # a speed of exactly ten Doppler bins puts x on +-1
        speed = 10 * cfg.vel_span / 32 / 65536
        ego = ego_result(speed, heading)
        scene = Scene(rng, cfg)
        x = 1.0 if heading == theta else -1.0
        placed = [scene.place(int(r), theta, -speed * x) for r in (5, 40, 77, 120)]
        _, expect = await run_checked(bench, cfg, ego, scene.words)
        for r, d in placed:
            assert expect.dbs[r, d], f"cell ({r}, {d}) not mapped by DBS"
            got = bench.points[r * cfg.n_d + d][1]
            truth = bin_angle(theta)
            err = ((got - truth + 32768) % 65536 - 32768) / DEG
            dut._log.info("x = %+d heading %.0f: azimuth %.3f deg, error %.3f deg", x, heading,
                          got / DEG if got < 32768 else got / DEG - 360, err)
            assert abs(err) < 0.5, f"azimuth error {err:.3f} deg at x = {x}"
        bench.reset_outputs()


@cocotb.test()
async def test_standstill_movers(dut):
    """At a standstill every detection with |v_r| above VTOL is listed as a mover."""
    bench = Bench(dut, 14)
    await bench.start()
    rng = np.random.default_rng(14)
    for n_tx in (1, 3):
        cfg = make_cfg(64, n_tx)
        ego = ego_result(0.0, 0.0)
        scene = Scene(rng, cfg)
        scene.words &= ~np.int64(1 << 30)     # no confident alias
        scene.words &= ~np.int64(3 << 28)     # stored alias 0
        for r in range(0, cfg.n_r, 3):
            scene.place(r, float(rng.uniform(-60, 60)), float(rng.uniform(-12, 12)),
                        alias_ok=True, conf=0)
        for r in range(1, cfg.n_r, 9):
            scene.place(r, float(rng.uniform(-60, 60)), 0.0, conf=0)
        _, expect = await run_checked(bench, cfg, ego, scene.words)

        # independent expectation: k = 0, v_r from the Doppler bin alone
        words = np.asarray(scene.words, dtype=np.int64)
        det = (words >> 31) & 1
        d = np.arange(cfg.n_d)
        d_s = np.where(d < cfg.n_d // 2, d, d - cfg.n_d)
        span = cfg.vel_span
        n_bits = cfg.n_d.bit_length() - 1
        v_r = (d_s * span + (1 << (n_bits - 1))) >> n_bits
        moving = np.abs(v_r) > 256 * cfg.dbs_vtol
        want = [(int(r), int(c)) for r, c in np.argwhere((det == 1) & moving[None, :])]
        got = []
        for entry in [b for b in bench.list_beats if b[0]]:
            data = entry[2]
            got.append((data & 0xFFFF, (data >> 16) & 0xFFFF))
            assert (data >> 96) & 0xFF & 0x3 == 1, "standstill entry not flagged as mover"
        assert got == want, f"listed {len(got)} cells, expected {len(want)}"
        dut._log.info("standstill n_tx %d: %d movers listed", n_tx, len(got))
        bench.reset_outputs()


def dbs_azimuth(ego, v_r, near):
    """DBS azimuth of a stationary point with radial velocity v_r (m/s), the solution nearer
    to near (degrees), in double precision."""
    psi = ego.heading / DEG
    c = max(-1.0, min(1.0, -v_r / (ego.speed / 65536)))
    cands = [psi + math.degrees(math.acos(c)), psi - math.degrees(math.acos(c))]
    return min(cands, key=lambda a: abs((a - near + 180) % 360 - 180))


@cocotb.test()
async def test_mover_band(dut):
    """Stationary points with coarse angles off by up to 0.7 ATOL' are mapped by DBS and not
    listed; movers outside the stationary band are listed; slower movers inside it are not."""
    bench = Bench(dut, 20)
    await bench.start()
    rng = np.random.default_rng(20)
    for n_tx, speed, heading in ((1, 12.0, 30.0), (3, 12.0, -20.0), (3, 30.0, 160.0)):
        cfg = make_cfg(128, n_tx)
        ego = ego_result(speed, heading)
        scene = Scene(rng, cfg)
        psi = ego.heading / DEG
        v_s = ego.speed / 65536
        dv = scene.dv()
        delta = pass2.angle_tolerance(cfg) * 2 * math.pi / 65536
        vtol = cfg.dbs_vtol / 256

        def bearing(least):
            while True:
                theta = float(rng.uniform(-60, 60))
                if abs(math.sin(math.radians(theta - psi))) >= least:
                    return theta, math.radians(theta - psi)

        # band half-width in double precision: VTOL, the slope over ATOL' and its curvature
        def band(alpha):
            return vtol + v_s * abs(math.sin(alpha)) * delta + v_s * delta ** 2 / 2

        # stationary points whose coarse angle is off the DBS azimuth of their Doppler bin
        stationary = []
        for r in range(0, cfg.n_r, 4):
            theta, alpha = bearing(0.5)
            v_q = round(-v_s * math.cos(alpha) / dv) * dv
            ideal = dbs_azimuth(ego, v_q, theta)
            error = math.degrees(delta) * float(rng.uniform(-0.7, 0.7))
            stationary.append((scene.place(r, ideal + error, v_q), ideal))

        # movers at their own coarse angle, beyond the band or, slower, inside it
        fast, slow = [], []
        for r in range(1, cfg.n_r, 4):
            theta, alpha = bearing(0.5)
            own = float(rng.uniform(1.3 * band(alpha) + dv, 1.3 * band(alpha) + 3.0))
            fast.append(scene.place(r, theta, -v_s * math.cos(alpha) + own * rng.choice([-1, 1])))
        for r in range(3, cfg.n_r, 8):
            theta, alpha = bearing(0.85)
            own = float(rng.uniform(vtol + dv, band(alpha) - dv))
            slow.append(scene.place(r, theta, -v_s * math.cos(alpha) + own * rng.choice([-1, 1])))

        _, expect = await run_checked(bench, cfg, ego, scene.words)
        listed = {}
        for entry in [b for b in bench.list_beats if b[0]]:
            data = entry[2]
            listed[(data & 0xFFFF, (data >> 16) & 0xFFFF)] = (data >> 96) & 0xFF
        worst = 0.0
        for (r, d), ideal in stationary:
            assert (r, d) not in listed, f"stationary point ({r}, {d}) listed"
            got = bench.points[r * cfg.n_d + d][1]
            worst = max(worst, abs(((got / DEG - ideal) + 180) % 360 - 180))
        for r, d in fast:
            assert listed.get((r, d), 0) & 0x9 == 0x1, f"mover ({r}, {d}) not listed as a mover"
        for r, d in slow:
            assert (r, d) not in listed, f"mover ({r}, {d}) inside the band listed"
        dut._log.info("n_tx %d, %.0f m/s: %d stationary points, worst azimuth error %.4f deg; "
                      "%d movers listed, %d inside the band not listed", n_tx, speed,
                      len(stationary), worst, len(fast), len(slow))
        assert worst < 0.02, f"azimuth error {worst:.4f} deg"
        bench.reset_outputs()


@cocotb.test()
async def test_flush_and_soft_reset(dut):
    """A flush or soft reset in mid-frame leaves the next frame exact."""
    bench = Bench(dut, 15)
    await bench.start()
    rng = np.random.default_rng(15)
    cfg = make_cfg(64, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 50)
    for kind in ("flush", "soft_reset"):
        bench.configure(cfg, ego, 7, scene.words)
        await bench.run_until(lambda: bench.idle, 2000, "idle")
        bench.start_pending = 2
        for _ in range(int(rng.integers(1500, 5000))):
            await bench.tick()
        setattr(bench, kind, 1)
        await bench.tick()
        await bench.tick()
        assert not bench.dut.o_img_valid.value and not bench.dut.o_pt_valid.value
        await bench.run_until(lambda: bench.idle and bench.outstanding == 0
                              and bench.r_burst is None, 5000, "idle after " + kind)
        setattr(bench, kind, 0)
        await bench.tick()
        assert not bench.done, "done pulse from a flushed frame"
        bench.reset_outputs()
        await run_checked(bench, cfg, ego, scene.words, seq=8, tag=3)
        bench.reset_outputs()


@cocotb.test()
async def test_short_flush_first_cycle(dut):
    """Flushes and soft resets as short as ctl gives them (3 and 5 cycles, longer only
    until the unit and its reads are idle), at points across a frame. The next pass
    starts in the first cycle after, and every output of it is exact."""
    bench = Bench(dut, 17)
    await bench.start()
    rng = np.random.default_rng(17)
    cfg = make_cfg(64, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 50)
    for kind, length in (("flush", 3), ("soft_reset", 5)):
        for cut in (1, 4, 30, 400, 3000, 7000):
            bench.configure(cfg, ego, 7, scene.words)
            await bench.run_until(lambda: bench.idle, 2000, "idle")
            bench.start_pending = 2
            for _ in range(cut):
                await bench.tick()

            # ctl ends the clear after its minimum length, in the cycle after
            # one in which the unit and the dma are idle
            setattr(bench, kind, 1)
            cycles = 0
            while True:
                await bench.tick()
                cycles += 1
                quiet = bench.outstanding == 0 and bench.r_burst is None and not bench.ar_queue
                if cycles >= length and bench.idle and quiet:
                    break
                assert cycles < 5000, f"no idle under the {kind}"
            setattr(bench, kind, 0)
            assert len(bench.done) <= 1, "done pulses of a flushed frame"
            bench.configure(cfg, ego, 8, scene.words)
            bench.start_pending = 3
            await bench.run_until(lambda: bench.done, cfg.n_r * cfg.n_d * 4 + 20_000, "p2 done")
            for _ in range(4):
                await bench.tick()
            assert len(bench.done) == 1, f"{len(bench.done)} done pulses"
            check_frame(bench, cfg, ego, scene.words, 8, 3)
            bench.reset_outputs()


@cocotb.test()
async def test_large_span(dut):
    """Velocity spans beyond 128 m/s: the alias candidates keep their full range."""
    bench = Bench(dut, 18)
    await bench.start()
    rng = np.random.default_rng(18)

    # v_0 = 93.75 m/s and v_p0 = -30 m/s, so k = -1 with v_r = -106.25 m/s wins
    # over k = +1 at 293.75 m/s
    cfg = make_cfg(32, 3, vel_span=0xC8_0000)
    ego = ego_result(30.0, 0.0)
    scene = Scene(rng, cfg)
    row, dop = 17, 15
    scene.words[row, dop] = 6000 | 1 << 31
    _, expect = await run_checked(bench, cfg, ego, scene.words)
    assert expect.k[row, dop] == -1 and expect.v_r[row, dop] == -int(106.25 * 65536)
    cell = [e[2] for e in bench.list_beats
            if e[0] and (e[2] & 0xFFFF, (e[2] >> 16) & 0xFFFF) == (row, dop)]
    assert len(cell) == 1, "directed cell not listed"
    v_r8 = (cell[0] >> 32) & 0xFFFF
    flags = (cell[0] >> 96) & 0xFF
    assert v_r8 == -27200 & 0xFFFF and flags & 0x30 == 0x20, \
        f"directed cell: v_r {v_r8:#06x} flags {flags:#04x}, expected 0x9580 with k = -1"
    bench.reset_outputs()

    # whole frames at 200 m/s and the largest span, movers across three spans
    cases = [(0xC8_0000, 32, 3, 30.0, 0.0, True), (0xC8_0000, 64, 2, 12.0, -40.0, True),
             (0xFF_FFFF, 32, 3, 38.0, 20.0, True), (0xFF_FFFF, 64, 1, 25.0, 150.0, True),
             (0xFF_FFFF, 32, 3, 20.0, -10.0, False)]
    saturated = 0
    for span, n_d, n_tx, speed, heading, good in cases:
        cfg = make_cfg(n_d, n_tx, vel_span=span)
        ego = ego_result(speed, heading, good)
        scene = stationary_scene(rng, cfg, ego, 40)
        width = 1.4 * span / 65536
        for _ in range(30):
            scene.place(int(rng.integers(cfg.n_r)), float(rng.uniform(-70, 70)),
                        float(rng.uniform(-width, width)))
        _, expect = await run_checked(bench, cfg, ego, scene.words)
        wide = int(np.count_nonzero(np.abs(expect.v_r) >= 128 * 65536))
        clipped = sum(e[4:6] in (b"\xff\x7f", b"\x00\x80") for e in expect.entries)
        dut._log.info("span %#08x n_d %d n_tx %d good %d: %d cells beyond 128 m/s, %d listed, "
                      "%d with v_r saturated", span, n_d, n_tx, good, wide, len(expect.entries),
                      clipped)
        assert wide > 0, "no cell beyond 128 m/s"
        saturated += clipped
        bench.reset_outputs()
    assert saturated > 0, "no list entry with a saturated v_r"


@cocotb.test()
async def test_velocity_limits(dut):
    """Ego velocities at the ends of the signed Q8.16 range: vx10 and vy10 are rnd_6 of them
    without wrapping, so the alias choice, the mover test and the list match the model."""
    bench = Bench(dut, 20)
    await bench.start()
    rng = np.random.default_rng(20)
    top, bottom = (1 << 23) - 1, -(1 << 23)
    cases = [(top, 0, 3), (0, top, 2), (top - 31, bottom, 3), (bottom, top - 32, 1)]
    for vx, vy, n_tx in cases:
        cfg = make_cfg(32, n_tx)
        speed = min((1 << 24) - 1, int(math.hypot(vx, vy)))
        heading = bin_angle(math.degrees(math.atan2(vy, vx)))
        # good but outside the DBS speed range, as a fresh CAN speed at the limit gives
        ego = pass2.EgoResult(vx, vy, speed, heading, 0x1D, True, False, 0)
        scene = Scene(rng, cfg)
        for _ in range(40):
            scene.place(int(rng.integers(cfg.n_r)), float(rng.uniform(-70, 70)),
                        float(rng.uniform(-30, 30)))
        _, expect = await run_checked(bench, cfg, ego, scene.words)
        dut._log.info("v (%d, %d) n_tx %d: %d listed", vx, vy, n_tx, len(expect.entries))
        bench.reset_outputs()


@cocotb.test()
async def test_stream_stalls(dut):
    """One stream at a time held back to 10 % ready while the others run free, with every
    cell a detection, so each queue and the admission limits fill."""
    bench = Bench(dut, 21, p_ready=1.0, latency=(0, 300))
    await bench.start()
    rng = np.random.default_rng(21)
    cfg = make_cfg(32, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 50)
    scene.words |= np.int64(1 << 31)
    for stream in ("img", "list", "pt", "ar", "r"):
        bench.p_stream = {stream: 0.1}
        bench.configure(cfg, ego, 6, scene.words)
        await bench.run_until(lambda: bench.idle, 2000, "idle")
        bench.start_pending = 2
        await bench.run_until(lambda: bench.done, 200_000, "p2 done")
        for _ in range(4):
            await bench.tick()
        check_frame(bench, cfg, ego, scene.words, 6, 2)
        dut._log.info("%s held back: frame exact", stream)
        bench.reset_outputs()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """A hardware reset at points across a frame, with the read port reset alongside. The
    next pass starts in the first cycle after the reset and every output of it is exact."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = np.random.default_rng(22)
    cfg = make_cfg(64, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 50)
    for cut in (3, 50, 900, 4000):
        bench.configure(cfg, ego, 7, scene.words)
        await bench.run_until(lambda: bench.idle, 3000, "idle")
        bench.start_pending = 2
        for _ in range(cut):
            await bench.tick()
        bench.later("i_rst_n", 0)
        for _ in range(3):
            await bench.tick()
        bench.ar_queue = []
        bench.r_burst = None
        bench.outstanding = 0
        bench.later("i_rst_n", 1)
        bench.configure(cfg, ego, 8, scene.words)
        await bench.tick()
        bench.start_pending = 3
        await bench.run_until(lambda: bench.done, cfg.n_r * cfg.n_d * 4 + 20_000, "p2 done")
        for _ in range(4):
            await bench.tick()
        assert len(bench.done) == 1, f"{len(bench.done)} done pulses"
        check_frame(bench, cfg, ego, scene.words, 8, 3)
        bench.reset_outputs()


@cocotb.test()
async def test_word_corners(dut):
    """Cell words at the corners of their fields: every alias code (10 reads as 0, 11 with
    two TX), the whole 12-bit sine range and the smallest and largest POWER."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = np.random.default_rng(23)
    for n_tx in (2, 1, 3):
        cfg = make_cfg(64, n_tx)
        ego = ego_result(20.0, 15.0)
        scene = stationary_scene(rng, cfg, ego, 40)
        shape = (cfg.n_r, cfg.n_d)
        code = rng.choice([0, 1, 2, 3], size=shape)
        conf = rng.integers(0, 2, size=shape)
        sine = rng.integers(-2048, 2048, size=shape)
        power = rng.choice([0, 1, 255, 256, 4000, 8700, 34 * 256 + 255], size=shape)
        det = (rng.random(shape) < 0.3).astype(np.int64)
        words = power | (sine & 0xFFF) << 16 | code << 28 | conf << 30 | det << 31
        scene.words = np.where(rng.random(shape) < 0.5, words, scene.words)
        await run_checked(bench, cfg, ego, scene.words)
        bench.reset_outputs()


@cocotb.test()
async def test_full_size(dut):
    """One frame of 512 range bins by 256 Doppler bins."""
    bench = Bench(dut, 24, p_ready=0.9)
    await bench.start()
    rng = np.random.default_rng(24)
    cfg = make_cfg(256, 3, n_r=512)
    ego = ego_result(22.0, 40.0)
    scene = stationary_scene(rng, cfg, ego, 200)
    await run_checked(bench, cfg, ego, scene.words)


@cocotb.test()
async def test_read_error(dut):
    """An error on one cell-map beat is reported with the frame's done, and the next frame
    reports none."""
    bench = Bench(dut, 25)
    await bench.start()
    rng = np.random.default_rng(25)
    cfg = make_cfg(32, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 30)
    for err_beat, seq in ((517, 1), (None, 2)):
        bench.err_beat = err_beat
        await bench.frame(cfg, ego, scene.words, seq=seq, tag=seq)
        assert bench.done[0]["err"] == int(err_beat is not None), bench.done
        bench.reset_outputs()


@cocotb.test()
async def test_flush_held_request(dut):
    """A cell-map read raised before a flush stays raised until taken, and its beats are dropped."""
    bench = Bench(dut, 19)
    await bench.start()
    rng = np.random.default_rng(19)
    cfg = make_cfg(64, 3)
    ego = ego_result(18.0, 30.0)
    scene = stationary_scene(rng, cfg, ego, 50)
    for kind, delay, stall in (("flush", 0, 40), ("flush", 700, 5), ("soft_reset", 300, 25)):
        bench.configure(cfg, ego, 7, scene.words)
        await bench.run_until(lambda: bench.idle, 2000, "idle")
        bench.start_pending = 2
        for _ in range(delay):
            await bench.tick()

        # hold a read back, then flush while it is raised
        bench.ar_hold = True
        await bench.run_until(lambda: int(bench.dut.o_ar_valid.value), 2000, "a raised read")
        addr = int(bench.dut.o_ar_addr.value)
        taken = len(bench.ar_taken)
        setattr(bench, kind, 1)
        for _ in range(stall):
            await bench.tick()
            assert int(bench.dut.o_ar_valid.value), f"read withdrawn during the {kind}"
            assert int(bench.dut.o_ar_addr.value) == addr, f"read address changed during the {kind}"
            assert not bench.idle, f"idle with a read raised during the {kind}"

        # the read is taken, its beats return during the flush and are dropped
        bench.ar_hold = False
        await bench.run_until(lambda: len(bench.ar_taken) > taken, 200, "the held read")
        assert bench.ar_taken[taken][1] == addr
        for _ in range(5000):
            await bench.tick()
            owed = bench.outstanding > 0 or bench.r_burst is not None or bench.ar_queue
            assert not (bench.idle and owed), f"idle with read beats owed during the {kind}"
            if bench.idle and not owed:
                break
        else:
            raise AssertionError(f"no idle after the {kind}")
        assert not int(bench.dut.o_ar_valid.value), f"new read during the {kind}"
        setattr(bench, kind, 0)
        await bench.tick()
        assert not bench.done, "done pulse from a flushed frame"
        bench.reset_outputs()
        await run_checked(bench, cfg, ego, scene.words, seq=8, tag=3)
        bench.reset_outputs()


@cocotb.test()
async def test_throughput(dut):
    """A frame with ready outputs maps one cell a cycle."""
    bench = Bench(dut, 16, p_ready=1.0, latency=(60, 60))
    await bench.start()
    rng = np.random.default_rng(16)
    cfg = make_cfg(256, 3)
    ego = ego_result(22.0, 0.0)
    scene = stationary_scene(rng, cfg, ego, 100)
    cycles, _ = await run_checked(bench, cfg, ego, scene.words)
    cells = cfg.n_r * cfg.n_d
    dut._log.info("%d cells in %d cycles (%.3f cycles a cell)", cells, cycles, cycles / cells)
    assert cycles < cells * 1.05 + 400, f"{cycles} cycles for {cells} cells"


@cocotb.test()
async def test_azimuth_points(dut):
    """Isolated stationary points at 20 dB and 10 m/s: azimuth RMS error against truth."""
    bench = Bench(dut, 17, p_ready=1.0, latency=(60, 60))
    await bench.start()
    atol = int(os.environ.get("DBSM_ATOL", str(dbsm_points.ATOL)), 0)
    seed_base = int(os.environ.get("DBSM_SEED_BASE", str(dbsm_points.SEED_BASES[0])))
    errors = []
    for index, (n_tx, mount_yaw, yaw_rate) in enumerate(dbsm_points.FRAMES):
        frame = dbsm_points.point_frame(n_tx, mount_yaw, yaw_rate, seed=seed_base + index)
        frame.cfg.dbs_atol = atol
        await run_checked(bench, frame.cfg, frame.ego, frame.words)
        image = np.array([bench.img_rows[r] for r in range(frame.cfg.n_r)], dtype=np.int64)
        err = dbsm_points.azimuth_errors(image, frame.truth)
        dut._log.info("n_tx %d mount yaw %.0f heading %.2f: %d points, RMS %.4f deg, worst %.4f deg",
                      n_tx, mount_yaw, frame.heading, err.size, math.sqrt(np.mean(err ** 2)),
                      np.abs(err).max())
        errors.extend(err)
        bench.reset_outputs()
    errors = np.array(errors)
    rms = math.sqrt(np.mean(errors ** 2))
    dut._log.info("seeds %d to %d, ATOL %#06x, azimuth over %d points: RMS %.4f deg, worst %.4f deg "
                  "(target RMS %.2f deg)", seed_base, seed_base + len(dbsm_points.FRAMES) - 1, atol,
                  errors.size, rms, np.abs(errors).max(), dbsm_points.TARGET_RMS)
    assert errors.size >= 200, f"only {errors.size} points"
    assert rms <= dbsm_points.TARGET_RMS, f"azimuth RMS error {rms:.4f} deg"


# =============================================================================
# Arcsine harness
# =============================================================================
async def asin_sweep(dut, values):
    out = []
    for cycle in range(len(values) + ASIN_LATENCY + 4):
        await FallingEdge(dut.i_clk)
        if cycle < len(values):
            dut.i_valid.value = 1
            dut.i_xc.value = int(values[cycle]) & 0xFFFFFF
            dut.i_tag.value = cycle & 0xFFFF
        else:
            dut.i_valid.value = 0
        await ReadOnly()
        if int(dut.o_valid.value):
            angle = int(dut.o_angle.value)
            out.append((int(dut.o_tag.value), angle - (1 << 24) if angle >> 23 else angle))
    tags = [t for t, _ in out]
    assert tags == [i & 0xFFFF for i in range(len(values))], "arcsine outputs lost or reordered"
    return np.array([a for _, a in out], dtype=np.int64)


@cocotb.test()
async def test_arcsine(dut):
    """Bit-exact against the model; worst error against double-precision asin."""
    start_clock(dut)
    dut.i_valid.value = 0
    dut.i_xc.value = 0
    dut.i_tag.value = 0
    await reset(dut)
    rng = np.random.default_rng(21)
    one = 1 << 22
    inner = np.concatenate([rng.integers(-int(0.99 * one), int(0.99 * one) + 1, 20000),
                            np.round(np.linspace(-0.99, 0.99, 3961) * one).astype(np.int64)])
    outer = np.concatenate([np.arange(int(0.99 * one) + 1, one + 1, 97),
                            -np.arange(int(0.99 * one) + 1, one + 1, 97), [one, -one, 0]])
    for name, values, bound in (("|x| <= 0.99", inner, 0.01), ("0.99 < |x| <= 1", outer, 0.06)):
        got = await asin_sweep(dut, values)
        model = pass2.arcsine(values)
        mismatch = np.flatnonzero(got != model)
        assert mismatch.size == 0, (f"{mismatch.size} angles differ from the model, first "
                                    f"x={values[mismatch[0]]} got {got[mismatch[0]]} "
                                    f"model {model[mismatch[0]]}")
        err = np.abs(got * 360.0 / (1 << 24) - np.degrees(np.arcsin(values / one)))
        worst = int(np.argmax(err))
        dut._log.info("arcsine %s: worst error %.6f deg at x = %.6f over %d inputs", name,
                      err[worst], values[worst] / one, values.size)
        assert err[worst] < bound, f"arcsine error {err[worst]:.6f} deg over {bound}"


# =============================================================================
# Runners
# =============================================================================
def sources(harness):
    return common_files() + [ROOT / f for f in RTL] + [ROOT / HERE / harness]


def test_dbsm():
    run("tb_dbsm", name="dbsm_unit", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm",
        testcase=["test_random_frames", "test_unwrap_across_span", "test_velocity_direction",
                  "test_standstill_movers", "test_flush_and_soft_reset", "test_throughput"])


def test_dbsm_short_flush():
    run("tb_dbsm", name="dbsm_short_flush", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_short_flush_first_cycle"])


def test_dbsm_mover_band():
    run("tb_dbsm", name="dbsm_mover_band", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_mover_band"])


def test_dbsm_large_span():
    run("tb_dbsm", name="dbsm_span", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_large_span"])


def test_dbsm_velocity_limits():
    run("tb_dbsm", name="dbsm_velocity_limits", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_velocity_limits"])


def test_dbsm_corners():
    run("tb_dbsm", name="dbsm_corners", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm",
        testcase=["test_stream_stalls", "test_reset_mid_frame", "test_word_corners",
                  "test_full_size", "test_read_error"])


def test_dbsm_flush_request():
    run("tb_dbsm", name="dbsm_flush_request", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_flush_held_request"])


def test_dbsm_azimuth():
    run("tb_dbsm", name="dbsm_azimuth", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_azimuth_points"])


def test_dbsm_azimuth_reset_tolerance():
    run("tb_dbsm", name="dbsm_azimuth_reset", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_azimuth_points"],
        extra_env={"DBSM_ATOL": "0x0100"})


def test_dbsm_azimuth_second_seeds():
    run("tb_dbsm", name="dbsm_azimuth_seeds", sources=sources("tb_dbsm.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_azimuth_points"],
        extra_env={"DBSM_SEED_BASE": str(dbsm_points.SEED_BASES[1])})


def test_dbsm_arcsine():
    run("tb_dbsm_asin", name="dbsm_asin", sources=sources("tb_dbsm_asin.sv"),
        test_module="dv.units.dbsm.test_dbsm", testcase=["test_arcsine"])
