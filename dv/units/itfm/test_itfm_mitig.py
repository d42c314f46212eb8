# =============================================================================
# test_itfm_mitig.py : tdbs_itfm burst flags, taper, whole-chirp rule, count
# =============================================================================

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from dv.units.itfm.itfm_model import (NUM_RX, ON_CTRL, TOK_CHIRP_END, TOK_DATA,
                                      TOK_FRAME_END, TOK_MISSING, ItfmCtrl, ItfmModel)
from dv.scene.scene import quantize as quantize_scene
from dv.scene.scene import road_scene
from dv.units.itfm.itfm_scene import EDGE, long_burst_frame, pack_beats, quantize, scene_frame
from dv.units.itfm.test_itfm import NUM_CTX, ItfmBench

NOISE = 300


class MitigBench(ItfmBench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.ctrl = [ItfmCtrl() for _ in range(NUM_CTX)]
        self.np_rng = np.random.default_rng(seed)
        self.reference = None

    async def start(self):
        await super().start()

    def set_mitig(self, tag, ctrl):
        self.ctrl[tag] = ctrl
        self.apply_ctx()

    def apply_ctx(self):
        super().apply_ctx()
        dut = self.dut
        ctrl = getattr(self, "ctrl", [ItfmCtrl() for _ in range(NUM_CTX)])
        dut.i_ctx_enable.value = sum(c.enable << t for t, c in enumerate(ctrl))
        dut.i_ctx_dilate.value = sum(c.dilate << (2 * t) for t, c in enumerate(ctrl))
        dut.i_ctx_factor.value = sum(c.factor << (8 * t) for t, c in enumerate(ctrl))
        dut.i_ctx_whole.value = sum(c.whole << (4 * t) for t, c in enumerate(ctrl))

    def model(self):
        # one model for the whole test, so its running levels follow the RTL across runs
        if self.reference is None:
            self.reference = ItfmModel(self.samples, self.ntx, self.weight, self.ctrl)
        return self.reference

    def soft_reset_model(self):
        if self.reference is not None:
            self.reference.reset()

    def chirp_data(self, ns, bursts):
        """Noise on every RX plus bursts (rx, start, length, amplitude)."""
        rng = self.np_rng
        x = rng.normal(0, NOISE, (NUM_RX, ns)) + 1j * rng.normal(0, NOISE, (NUM_RX, ns))
        for rx, start, length, amplitude in bursts:
            stop = min(ns, start + length)
            n = np.arange(stop - start)
            x[rx, start:stop] += amplitude * np.exp(1j * (0.9 * n * n / max(length, 1) +
                                                          rng.uniform(0, 2 * np.pi)))
        return quantize(x)

    def frame_items(self, tag, chirps, plan, p_missing=0.2, p_zero=0.15, drop=False):
        """Items of one frame; plan(c) gives the bursts of chirp c."""
        rng = self.rng
        ns, ntx = self.samples[tag], self.ntx[tag]
        items = []
        loop, tx = 0, 0
        for c in range(chirps):
            if rng.random() < p_missing:
                count = rng.randrange(1, 4)
                items.append(dict(kind=TOK_MISSING, tag=tag, loop=loop, tx=tx, index=count))
                for _ in range(count):
                    tx += 1
                    if tx >= ntx:
                        tx, loop = 0, loop + 1
            re, im = self.chirp_data(ns, plan(c))
            zero = int(rng.random() < p_zero)
            beats = rng.randrange(10, ns) if zero and rng.random() < 0.5 else ns
            for index, word in enumerate(pack_beats(re, im)[:beats]):
                items.append(dict(kind=TOK_DATA, tag=tag, loop=loop, tx=tx, index=index,
                                  data=word))
            items.append(dict(kind=TOK_CHIRP_END, tag=tag, loop=loop, tx=tx, zero=zero,
                              rx_sat=rng.randrange(16) if rng.random() < 0.3 else 0))
            tx += 1
            if tx >= ntx:
                tx, loop = 0, loop + 1
        if drop:
            for index in range(rng.randrange(1, 40)):
                items.append(dict(kind=TOK_DATA, tag=tag, loop=loop, tx=tx, index=index,
                                  data=rng.getrandbits(128)))
        items.append(dict(kind=TOK_FRAME_END, tag=tag, drop=int(drop)))
        return items


def random_plan(rng, ns, amplitude):
    """Bursts of several lengths and positions, edges and near pairs included."""
    def plan(_chirp):
        bursts = []
        for _ in range(rng.randrange(0, 4)):
            length = rng.choice((1, 2, 3, 8, 17, 40, 100))
            where = rng.random()
            if where < 0.2:
                start = 0
            elif where < 0.4:
                start = ns - length
            else:
                start = rng.randrange(0, ns - length)
            rx = rng.randrange(NUM_RX)
            bursts.append((rx, start, length, amplitude))
            if rng.random() < 0.3 and start + length + 12 < ns:
                gap = rng.randrange(1, 12)
                bursts.append((rx, start + length + gap, rng.randrange(1, 6), amplitude))
        return bursts
    return plan


def frame_end_counts(outputs):
    return [(o[1], o[7]) for o in outputs if o[0] == TOK_FRAME_END]


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_bursts(dut):
    """Bursts of several lengths and positions, every DILATE, stalls, bit-exact."""
    bench = MitigBench(dut, 31)
    await bench.start()
    settings = [(0, 512, 3, 0x8000, ItfmCtrl(1, 2, 0x60, 8)),
                (1, 200, 2, 0x4000, ItfmCtrl(1, 0, 0x40, 4)),
                (2, 128, 1, 0x2345, ItfmCtrl(1, 3, 0x30, 15)),
                (3, 300, 3, 0x8000, ItfmCtrl(1, 1, 0x80, 0))]
    counts = []
    for p_valid, p_ready in ((1.0, 1.0), (0.7, 0.6)):
        items = []
        for tag, ns, ntx, weight, ctrl in settings:
            bench.set_ctx(tag, ns, ntx, weight)
            bench.set_mitig(tag, ctrl)
            plan = random_plan(bench.rng, ns, 12 * NOISE)
            items += bench.frame_items(tag, 5, plan, drop=bench.rng.random() < 0.25)
        expected = bench.model().run(items)
        counts += frame_end_counts(expected)
        await bench.run(items, expected, p_valid, p_ready)
    dut._log.info("frame counts (tag, bursts): %s", counts)
    assert any(count > 0 for _, count in counts), "no burst was mitigated"


@cocotb.test()
async def test_whole_chirp(dut):
    """A burst filling one RX's whole chirp zeroes that RX alone."""
    bench = MitigBench(dut, 37)
    await bench.start()
    ns = 256
    bench.set_ctx(0, ns, 1, 0x8000)
    bench.set_mitig(0, ON_CTRL)

    def plan(chirp):
        if chirp == 2:
            return [(1, 0, ns, 10 * NOISE)]
        if chirp == 3:
            return [(2, 50, 30, 10 * NOISE)]
        return []

    items = bench.frame_items(0, 5, plan, p_missing=0.0, p_zero=0.0)
    expected = bench.model().run(items)
    await bench.run(items, expected, 1.0, 0.8)

    # independent of the model: RX 1 of chirp 2 is all zero, its other RX are not
    chirp2 = [e for e in expected if e[0] == TOK_DATA and e[2] == 2]
    for rx in range(NUM_RX):
        values = [e[7] for e in chirp2 if e[4] == rx]
        assert len(values) == ns
        if rx == 1:
            assert all(v == 0 for v in values), "whole-chirp RX not zeroed"
        else:
            assert sum(v != 0 for v in values) > ns - 4, f"RX {rx} zeroed with RX 1"
    count = frame_end_counts(expected)[0][1]
    assert count == 2, f"whole-chirp RX and one burst give {count} bursts"


@cocotb.test()
async def test_chirp_end_without_beats_levels(dut):
    """A zeroed chirp with no DATA beat leaves the levels of the chirp being read alone."""
    bench = MitigBench(dut, 41)
    await bench.start()
    ns = 128
    bench.set_ctx(0, ns, 3, 0x8000)
    bench.set_mitig(0, ON_CTRL)
    bursts = {0: [(2, 40, 8, 12 * NOISE), (3, 90, 3, 12 * NOISE)], 1: [(0, 60, 17, 12 * NOISE)],
              3: [(1, 5, 2, 12 * NOISE)]}
    items = []
    for chirp, (loop, tx) in enumerate(((0, 0), (0, 1), (0, 2), (1, 0))):
        if chirp != 2:
            re, im = bench.chirp_data(ns, bursts.get(chirp, []))
            for index, word in enumerate(pack_beats(re, im)):
                items.append(dict(kind=TOK_DATA, tag=0, loop=loop, tx=tx, index=index,
                                  data=word))
        items.append(dict(kind=TOK_CHIRP_END, tag=0, loop=loop, tx=tx, zero=int(chirp == 2)))
    items.append(dict(kind=TOK_FRAME_END, tag=0, drop=0))
    expected = bench.model().run(items)
    assert frame_end_counts(expected)[0][1] > 0, "no burst in the case"
    await bench.run(items, expected, 1.0, 1.0)


@cocotb.test()
async def test_whole_chirp_all_rx(dut):
    """A burst over a whole chirp on all four RX is zeroed against the running level."""
    bench = MitigBench(dut, 43)
    await bench.start()
    ns = 256
    bench.set_ctx(0, ns, 1, 0x8000)
    bench.set_mitig(0, ON_CTRL)

    def quiet_then_burst(chirp):
        if chirp == 3:
            return [(rx, 0, ns, 10 * NOISE) for rx in range(NUM_RX)]
        return []

    # the next frame is loud from its first chirp and is judged against the level
    # carried over the frame end
    def loud(_chirp):
        return [(rx, 0, ns, 10 * NOISE) for rx in range(NUM_RX)]

    items = bench.frame_items(0, 6, quiet_then_burst, p_missing=0.0, p_zero=0.0)
    items += bench.frame_items(0, 3, loud, p_missing=0.0, p_zero=0.0)
    expected = bench.model().run(items)
    await bench.run(items, expected, 1.0, 0.9)

    # independent of the model: every RX of chirp 3 and of the loud frame is zero
    frame_end = next(i for i, e in enumerate(expected) if e[0] == TOK_FRAME_END)
    burst = [e for e in expected[:frame_end] if e[0] == TOK_DATA and e[2] == 3]
    loud_out = [e for e in expected[frame_end:] if e[0] == TOK_DATA]
    assert len(burst) == NUM_RX * ns and len(loud_out) == 3 * NUM_RX * ns
    assert all(e[7] == 0 for e in burst), "whole-chirp burst on all RX not zeroed"
    assert all(e[7] == 0 for e in loud_out), "loud frame after a frame end not zeroed"
    counts = [count for _, count in frame_end_counts(expected)]
    assert counts == [4, 3 * NUM_RX], f"burst counts {counts}"


@cocotb.test()
async def test_enable_off(dut):
    """With ENABLE = 0 strong bursts pass unchanged and nothing is counted."""
    bench = MitigBench(dut, 41)
    await bench.start()
    ns = 160
    bench.set_ctx(1, ns, 2, 0x8000)
    bench.set_mitig(1, ItfmCtrl(0, 3, 0x20, 0))
    plan = random_plan(bench.rng, ns, 20 * NOISE)
    items = bench.frame_items(1, 6, plan, p_zero=0.0)
    expected = bench.model().run(items)

    # independent of the model: every sample equals its input beat
    beats = {}
    chirp = 0
    for item in items:
        if item["kind"] == TOK_DATA:
            beats[(chirp, item["index"])] = item["data"]
        elif item["kind"] == TOK_CHIRP_END:
            chirp += 1
    chirp = -1
    for e in expected:
        if e[0] == TOK_DATA and e[4] == 0 and e[5] == 0:
            chirp += 1
        if e[0] == TOK_DATA:
            word = beats[(chirp, e[5])] >> (32 * e[4]) & 0xFFFF_FFFF
            assert e[7] == word
    assert frame_end_counts(expected) == [(1, 0)]
    await bench.run(items, expected, 0.8, 0.9)


@cocotb.test()
async def test_scene(dut):
    """Target-measurement scene through the RTL at the reset settings, bit-exact."""
    bench = MitigBench(dut, 43)
    await bench.start()
    ns = 512
    bench.set_ctx(2, ns, 3, 0x8000)
    bench.set_mitig(2, ON_CTRL)
    _, interfered, _ = scene_frame(bench.np_rng, 6, ns)
    re, im = quantize(interfered)
    items = []
    for c in range(re.shape[0]):
        loop, tx = divmod(c, 3)
        for index, word in enumerate(pack_beats(re[c], im[c])):
            items.append(dict(kind=TOK_DATA, tag=2, loop=loop, tx=tx, index=index, data=word))
        items.append(dict(kind=TOK_CHIRP_END, tag=2, loop=loop, tx=tx, zero=0, rx_sat=0))
    items.append(dict(kind=TOK_FRAME_END, tag=2, drop=0))
    expected = bench.model().run(items)
    count = frame_end_counts(expected)[0][1]
    dut._log.info("scene frame: %d bursts mitigated", count)
    assert count >= 6 * NUM_RX, "a scene burst was missed"
    await bench.run(items, expected, 1.0, 1.0)


@cocotb.test()
async def test_read_rate_mitig(dut):
    """One sample a cycle out with mitigation on."""
    bench = MitigBench(dut, 47)
    await bench.start()
    ns = 512
    bench.set_ctx(0, ns, 3, 0x8000)
    bench.set_mitig(0, ON_CTRL)
    plan = random_plan(bench.rng, ns, 12 * NOISE)
    items = bench.frame_items(0, 6, plan, p_missing=0.0, p_zero=0.0)
    expected = bench.model().run(items)
    cycles = await bench.run(items, expected, 1.0, 1.0)
    assert cycles <= len(expected) + 512 + 64, f"{cycles} cycles for {len(expected)} outputs"


@cocotb.test()
async def test_missing_runs(dut):
    """Runs of missing positions inside a frame and at a frame boundary leave as one token
    each, so the chirps around them are read at one sample a cycle."""
    bench = MitigBench(dut, 73)
    await bench.start()
    ns = 128
    for tag, ntx in ((0, 1), (1, 3)):
        bench.set_ctx(tag, ns, ntx, 0x8000)
        bench.set_mitig(tag, ON_CTRL)

    def chirp(tag, loop, tx):
        return chirp_items(tag, loop, tx, *bench.chirp_data(ns, []))

    def run(tag, loop, tx, count):
        return [dict(kind=TOK_MISSING, tag=tag, loop=loop, tx=tx, index=count)]

    # 128 x 32 x 1: chirps 0, 1, 18 and 24, runs of 16, 5 and a trailing 7
    items = chirp(0, 0, 0) + chirp(0, 1, 0) + run(0, 2, 0, 16) + chirp(0, 18, 0)
    items += run(0, 19, 0, 5) + chirp(0, 24, 0) + run(0, 25, 0, 7)
    items.append(dict(kind=TOK_FRAME_END, tag=0, drop=0))
    # 3 TX: a leading run of 48, the chirp at (16, 0), a run of 700 and the last chirp
    items += run(1, 0, 0, 48) + chirp(1, 16, 0) + run(1, 16, 1, 700) + chirp(1, 249, 2)
    items.append(dict(kind=TOK_FRAME_END, tag=1, drop=0))
    expected = bench.model().run(items)
    runs = [e for e in expected if e[0] == TOK_MISSING]
    assert [e[5] for e in runs] == [16, 5, 7, 48, 700], "the model splits a run"
    cycles = await bench.run(items, expected, 1.0, 1.0)
    dut._log.info("%d outputs in %d cycles", len(expected), cycles)
    assert cycles <= len(expected) + ns + 64, f"{cycles} cycles for {len(expected)} outputs"


@cocotb.test()
async def test_soft_reset(dut):
    """A soft reset in mid-frame clears the chirp in progress; the next frame is exact."""
    bench = MitigBench(dut, 53)
    await bench.start()
    ns = 128
    bench.set_ctx(3, ns, 1, 0x8000)
    bench.set_mitig(3, ON_CTRL)
    plan = random_plan(bench.rng, ns, 12 * NOISE)
    first = bench.frame_items(3, 4, plan, p_missing=0.0, p_zero=0.0)
    dut.i_smp_ready.value = 1
    for item in first[:len(first) * 2 // 3]:
        while True:
            bench.drive(item)
            ready = int(dut.o_beat_ready.value)
            await FallingEdge(dut.i_clk)
            if ready:
                break
    bench.drive(None)
    dut.i_soft_reset.value = 1
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 0
    bench.soft_reset_model()
    await FallingEdge(dut.i_clk)
    assert not int(dut.o_smp_valid.value), "output valid after soft reset"
    items = bench.frame_items(3, 4, plan, p_missing=0.1, p_zero=0.1)
    expected = bench.model().run(items)
    await bench.run(items, expected, 1.0, 0.7)


@cocotb.test()
async def test_soft_reset_ready(dut):
    """o_beat_ready comes from a register through a soft reset of a stalled input."""
    bench = MitigBench(dut, 59)
    await bench.start()
    ns = 128
    bench.set_ctx(2, ns, 1, 0x8000)
    bench.set_mitig(2, ON_CTRL)
    items = bench.frame_items(2, 3, lambda _chirp: [], p_missing=0.0, p_zero=0.0)

    # with the output held, both store halves fill and the input stalls
    dut.i_smp_ready.value = 0
    index, stalled = 0, 0
    while stalled < 3:
        assert index < len(items), "the input never stalled"
        bench.drive(items[index])
        ready = int(dut.o_beat_ready.value)
        await FallingEdge(dut.i_clk)
        index += ready
        stalled = 0 if ready else stalled + 1

    dut.i_soft_reset.value = 1
    await ReadOnly()
    assert int(dut.o_beat_ready.value) == 0, "ready follows the soft reset in its first cycle"
    for _ in range(3):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_beat_ready.value) == 0, "ready high during a soft reset"
    bench.drive(None)
    dut.i_soft_reset.value = 0
    bench.soft_reset_model()
    await ReadOnly()
    assert int(dut.o_beat_ready.value) == 0, "ready high in the first cycle after a soft reset"
    await FallingEdge(dut.i_clk)
    assert int(dut.o_beat_ready.value) == 1, "ready low two cycles after a soft reset"

    dut.i_smp_ready.value = 1
    items = bench.frame_items(2, 3, random_plan(bench.rng, ns, 12 * NOISE))
    expected = bench.model().run(items)
    await bench.run(items, expected, 1.0, 0.7)


def chirp_items(tag, loop, tx, re, im, beats=None):
    words = pack_beats(re, im)[:beats]
    items = [dict(kind=TOK_DATA, tag=tag, loop=loop, tx=tx, index=i, data=w)
             for i, w in enumerate(words)]
    return items + [dict(kind=TOK_CHIRP_END, tag=tag, loop=loop, tx=tx, zero=0, rx_sat=0)]


def burst_chirp(rng, ns, start, length=16):
    """Noise chirp with a 20 dB burst at `start` on every RX."""
    noise = rng.normal(0, NOISE, (NUM_RX, ns)) + 1j * rng.normal(0, NOISE, (NUM_RX, ns))
    n = np.arange(length)
    noise[:, start:start + length] += 10 * NOISE * np.sqrt(2) * np.exp(1j * 0.3 * n * n)
    return quantize(noise)


@cocotb.test()
async def test_first_samples(dut):
    """Bursts in the first 90 samples after reset, a frame end and a soft reset are caught."""
    bench = MitigBench(dut, 59)
    await bench.start()
    ns = 256
    bench.set_ctx(1, ns, 1, 0x8000)
    bench.set_mitig(1, ON_CTRL)
    rng = bench.np_rng

    # first chirp after reset, then first chirps of the next frames
    for starts in ((0, 40), (2, 89), (60, 5)):
        items = []
        for loop, start in enumerate(starts):
            items += chirp_items(1, loop, 0, *burst_chirp(rng, ns, start))
        items.append(dict(kind=TOK_FRAME_END, tag=1, drop=0))
        expected = bench.model().run(items)
        count = frame_end_counts(expected)[0][1]
        assert count == len(starts) * NUM_RX, f"bursts at {starts}: model counts {count}"
        await bench.run(items, expected, 1.0, 1.0)

    # a soft reset with half a chirp stored, then a burst at sample 1 of the next frame
    dut.i_smp_ready.value = 1
    for item in chirp_items(1, 0, 0, *burst_chirp(rng, ns, 100), beats=ns // 2)[:-1]:
        while True:
            bench.drive(item)
            ready = int(dut.o_beat_ready.value)
            await FallingEdge(dut.i_clk)
            if ready:
                break
    bench.drive(None)
    dut.i_soft_reset.value = 1
    await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 0
    bench.soft_reset_model()
    await FallingEdge(dut.i_clk)
    items = chirp_items(1, 0, 0, *burst_chirp(rng, ns, 1)) + [dict(kind=TOK_FRAME_END, tag=1,
                                                                   drop=0)]
    expected = bench.model().run(items)
    assert frame_end_counts(expected)[0][1] == NUM_RX
    await bench.run(items, expected, 1.0, 0.8)


@cocotb.test()
async def test_road_chirps(dut):
    """Road-scene chirps at the reset settings pass unchanged, with no burst counted."""
    bench = MitigBench(dut, 61)
    await bench.start()
    for tag, (seed, n_s, n_tx) in enumerate(((21, 128, 1), (23, 128, 3), (22, 200, 2))):
        scene = road_scene(seed=seed, speed=8.0 + 4 * tag)
        adc = quantize_scene(scene.chirps(n_s, 4, n_tx))
        bench.set_ctx(tag, n_s, n_tx, 0x8000)
        bench.set_mitig(tag, ON_CTRL)
        items = []
        for loop in range(4):
            for tx in range(n_tx):
                items += chirp_items(tag, loop, tx, adc[loop, tx, :, :, 0], adc[loop, tx, :, :, 1])
        items.append(dict(kind=TOK_FRAME_END, tag=tag, drop=0))
        expected = bench.model().run(items)
        assert frame_end_counts(expected) == [(tag, 0)], "the model flags a road scene"
        data = [e for e in expected if e[0] == TOK_DATA]
        assert len(data) == 4 * n_tx * NUM_RX * n_s
        first = [e[7] for e in data[:n_s]]
        want = [(int(adc[0, 0, 0, i, 1]) & 0xFFFF) << 16 | (int(adc[0, 0, 0, i, 0]) & 0xFFFF)
                for i in range(n_s)]
        assert first == want, "road samples changed"
        await bench.run(items, expected, 0.9, 0.9)


@cocotb.test()
async def test_long_bursts(dut):
    """Bursts on all RX over 60 % of every chirp from a frame's first chirp, then over 45 %."""
    bench = MitigBench(dut, 67)
    await bench.start()
    ns = 256
    bench.set_ctx(0, ns, 1, 0x8000)
    bench.set_mitig(0, ON_CTRL)
    plan = ((4, 0.0), (4, 0.6), (5, 0.45))
    frames = [long_burst_frame(bench.np_rng, chirps, fraction, ns) for chirps, fraction in plan]
    items = []
    for _, hit, _ in frames:
        re, im = quantize(hit)
        for c in range(re.shape[0]):
            items += chirp_items(0, c, 0, re[c], im[c])
        items.append(dict(kind=TOK_FRAME_END, tag=0, drop=0))
    expected = bench.model().run(items)

    # independent of the model, from the scene and the section 7.5 rules
    data = [e for e in expected if e[0] == TOK_DATA]
    counts = [count for _, count in frame_end_counts(expected)]
    outputs = []
    for chirps, _ in plan:
        block, data = data[:chirps * NUM_RX * ns], data[chirps * NUM_RX * ns:]
        samples = np.array([e[7] for e in block], dtype=np.int64).reshape(chirps, NUM_RX, ns)
        outputs.append(samples)
    quiet_re, quiet_im = quantize(frames[0][1])
    packed = (quiet_im & 0xFFFF) << 16 | (quiet_re & 0xFFFF)
    assert counts[0] == 0 and np.array_equal(outputs[0], packed), "clean frame changed"
    # past the end of the clean frame the carried level zeroes every RX of every chirp
    assert counts[1] == 4 * NUM_RX and not outputs[1].any(), "60 % bursts passed"
    # the 45 % bursts are flagged, and the chirp away from them is kept
    re, im = quantize(frames[2][1])
    packed = (im & 0xFFFF) << 16 | (re & 0xFFFF)
    for c, (start, length) in enumerate(frames[2][2]):
        body = slice(start + EDGE, start + length - EDGE)
        assert not outputs[2][c][:, body].any(), f"45 % burst of chirp {c} passed"
        keep = np.ones(ns, dtype=bool)
        keep[max(0, start - 16):start + length + 16] = False
        assert np.array_equal(outputs[2][c][:, keep], packed[c][:, keep]), f"chirp {c} damaged"
    assert counts[2] >= 5 * NUM_RX
    await bench.run(items, expected, 1.0, 0.8)


@cocotb.test()
async def test_level_jump(dut):
    """A lasting rise of the noise by 30 times is zeroed at first and taken up later."""
    bench = MitigBench(dut, 71)
    await bench.start()
    ns = 128
    bench.set_ctx(1, ns, 1, 0x8000)
    bench.set_mitig(1, ON_CTRL)
    rng = bench.np_rng
    items = []
    for chirps, sigma in ((4, NOISE / 30), (60, NOISE)):
        for c in range(chirps):
            x = rng.normal(0, sigma, (NUM_RX, ns)) + 1j * rng.normal(0, sigma, (NUM_RX, ns))
            items += chirp_items(1, c, 0, *quantize(x))
        items.append(dict(kind=TOK_FRAME_END, tag=1, drop=0))
    expected = bench.model().run(items)

    # independent of the model: the loud frame starts zeroed whole and ends untouched
    loud = [e for e in expected[expected.index(next(e for e in expected
                                                    if e[0] == TOK_FRAME_END)):]
            if e[0] == TOK_DATA]
    samples = np.array([e[7] for e in loud], dtype=np.int64).reshape(60, NUM_RX, ns)
    zeroed = ~samples.any(axis=-1)
    assert zeroed[0].all(), "the jump passed in its first chirp"
    assert not zeroed[50:].any(), "the jump was not taken up"
    assert 0 < zeroed.sum() < 50 * NUM_RX
    counts = [count for _, count in frame_end_counts(expected)]
    assert counts == [0, int(zeroed.sum())], f"burst counts {counts}"
    await bench.run(items, expected, 1.0, 1.0)


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "itfm" / "mitig"
SEED = 7523
ITFM_FILES = ("tdbs_itfm_track.sv", "tdbs_itfm_taper.sv", "tdbs_itfm_read.sv", "tdbs_itfm.sv")


def test_itfm_mitig():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / "rtl" / name for name in ITFM_FILES] + \
        [Path(__file__).parent / "tb_itfm_mitig.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_itfm_mitig",
              build_dir=BUILD, build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"),
              always=True)
    results = sim.test(hdl_toplevel="tb_itfm_mitig", test_module="dv.units.itfm.test_itfm_mitig",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("ITFM_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} itfm mitigation tests failed"
