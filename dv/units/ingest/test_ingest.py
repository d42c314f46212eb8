# =============================================================================
# test_ingest.py : directed tdbs_ingest tests of frame delimiting and chirp errors
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock

TOK_DATA = 0
TOK_CHIRP_END = 1
TOK_MISSING = 2
TOK_FRAME_END = 3
NUM_CTX = 4

# default next configuration: 64 positions of 128 samples
NS = 128
NL = 32
NTX = 2
GAP = 400
CHIRP_SPACING = 24


def pos(p, ntx=NTX):
    return p // ntx, p % ntx


def D(tag, p, n=NS):
    return ("D", tag, *pos(p), n)


def CE(tag, p, zero=0, sat=0):
    return ("CE", tag, *pos(p), zero, sat)


def MS(tag, p, count):
    return ("MS", tag, *pos(p), count)


def FE(tag, drop=0):
    return ("FE", tag, drop)


def pack_sample(re, im):
    return ((im & 0xFFFF) << 16) | (re & 0xFFFF)


def beat_data(p, index, rng=None):
    """Raw samples: a recognisable pattern, or random samples with rng."""
    word = 0
    for rx in range(4):
        if rng is None:
            re = ((p * 7 + index + rx * 3) % 2000) - 1000
            im = -re
        else:
            re = rng.randrange(-30000, 30000)
            im = rng.randrange(-30000, 30000)
        word |= pack_sample(re, im) << (32 * rx)
    return word


def chirp(p, n=NS, crc_at=None, clip_rx=None, clips=0, rng=None, ntx=NTX, loop_tx=None):
    """Beats of one chirp at position p: (start, loop, tx, crc, data)."""
    loop, tx = loop_tx if loop_tx is not None else pos(p, ntx)
    beats = []
    for index in range(n):
        data = beat_data(p, index, rng)
        if clip_rx is not None and index < clips:
            data &= ~(0xFFFF << (32 * clip_rx))
            data |= 0x7FFF << (32 * clip_rx)
        beats.append((int(index == 0), loop, tx, int(index == crc_at), data))
    return beats


def idle(n):
    return [None] * n


def frame(positions, spacing=CHIRP_SPACING, **kwargs):
    beats = []
    for p in positions:
        beats += chirp(p, **kwargs) + idle(spacing)
    return beats


# =============================================================================
# Bench
# =============================================================================
class IngestBench:
    """Receiver model, ctl model for frame starts and a token-stream monitor."""

    def __init__(self, dut):
        self.dut = dut
        self.rng = random.Random(11)
        self.tokens = []
        self.raw = []
        self.starts = []
        self.ends = []
        self.overflows = []
        self.p_ready = 1.0
        self.start_outcomes = []
        self.next_tag = 0
        self.time = 1000
        self._out_valid = False
        self._out_ready = False
        self._out = None

    async def start(self, **cfg):
        dut = self.dut
        start_clock(dut)
        for name in ("i_axis_tvalid", "i_axis_tdata", "i_axis_tuser", "i_soft_reset",
                     "i_discard_all", "i_acq_drop", "i_beat_ready", "i_start_ok",
                     "i_start_tag"):
            getattr(dut, name).value = 0
        dut.i_enable.value = 1
        dut.i_time_ns.value = self.time
        self.configure(**cfg)
        self.present_start()
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def configure(self, ns=NS, nl=NL, ntx=NTX, gap=GAP, max_missing=16, dc_shift=0,
                  thresh=4):
        dut = self.dut
        dut.i_cfg_samples.value = ns
        dut.i_cfg_loops.value = nl
        dut.i_cfg_ntx.value = ntx
        dut.i_cfg_gap.value = gap
        dut.i_cfg_max_missing.value = max_missing
        dut.i_cfg_dc_shift.value = dc_shift
        dut.i_cfg_sat_thresh.value = thresh

    def present_start(self):
        ok = self.start_outcomes[0] if self.start_outcomes else True
        self.dut.i_start_ok.value = int(ok)
        self.dut.i_start_tag.value = self.next_tag

    def monitor(self):
        """Score the edge just passed, then sample for the next one."""
        dut = self.dut
        if self._out_valid and self._out_ready:
            self.raw.append(self._out)
        if int(dut.o_frame_end_valid.value):
            self.ends.append(dict(tag=int(dut.o_end_tag.value),
                                  missing=int(dut.o_end_missing.value),
                                  crc=int(dut.o_end_crc.value),
                                  short_long=int(dut.o_end_short_long.value),
                                  duplicate=int(dut.o_end_duplicate.value),
                                  sat_rx=int(dut.o_end_sat_rx.value),
                                  drop_missing=int(dut.o_end_drop_missing.value),
                                  time=int(dut.o_end_time.value)))
        if int(dut.o_overflow_valid.value):
            self.overflows.append(int(dut.o_overflow_tag.value))
        if self._start_seen:
            ok = self.start_outcomes.pop(0) if self.start_outcomes else True
            self.starts.append((self.next_tag, ok))
            if ok:
                self.next_tag = (self.next_tag + 1) % NUM_CTX

    def sample(self):
        dut = self.dut
        self.present_start()
        self._start_seen = bool(int(dut.o_frame_start.value))
        self._out_valid = bool(int(dut.o_beat_valid.value))
        self._out = None
        if self._out_valid:
            self._out = dict(kind=int(dut.o_beat_kind.value), tag=int(dut.o_beat_tag.value),
                             loop=int(dut.o_beat_loop.value), tx=int(dut.o_beat_tx.value),
                             index=int(dut.o_beat_index.value),
                             data=int(dut.o_beat_data.value), zero=int(dut.o_beat_zero.value),
                             rx_sat=int(dut.o_beat_rx_sat.value),
                             drop=int(dut.o_beat_drop.value))
        self._out_ready = self.rng.random() < self.p_ready
        dut.i_beat_ready.value = int(self._out_ready)

    async def send(self, beats, hooks=None):
        """One beat (or idle cycle) a cycle; hooks maps a beat number to a callable."""
        dut = self.dut
        self._start_seen = False
        for number, beat in enumerate(beats):
            if hooks and number in hooks:
                hooks[number](self)
            if beat is None:
                dut.i_axis_tvalid.value = 0
            else:
                start, loop, tx, crc, data = beat
                dut.i_axis_tvalid.value = 1
                dut.i_axis_tuser.value = start | (tx << 1) | (loop << 3) | (crc << 11)
                dut.i_axis_tdata.value = data
            self.time += 3
            dut.i_time_ns.value = self.time
            self.sample()
            await FallingEdge(dut.i_clk)
            if beat is not None:
                assert int(dut.o_axis_tready.value) == 1, "tready low outside reset"
            self.monitor()
            dut.i_acq_drop.value = 0
        dut.i_axis_tvalid.value = 0

    async def drain(self, cycles=200):
        await self.send(idle(cycles))

    def summary(self):
        """DATA beats of one chirp collapse into one item; indices must count up."""
        tokens = []
        for beat in self.raw:
            kind = beat["kind"]
            if kind == TOK_DATA:
                key = ("D", beat["tag"], beat["loop"], beat["tx"])
                if tokens and tokens[-1][:4] == key and beat["index"] == tokens[-1][4]:
                    tokens[-1] = key + (tokens[-1][4] + 1,)
                else:
                    assert beat["index"] == 0, f"chirp {key} starts at index {beat['index']}"
                    tokens.append(key + (1,))
            elif kind == TOK_CHIRP_END:
                tokens.append(("CE", beat["tag"], beat["loop"], beat["tx"], beat["zero"],
                               beat["rx_sat"]))
            elif kind == TOK_MISSING:
                tokens.append(("MS", beat["tag"], beat["loop"], beat["tx"], beat["index"]))
            else:
                tokens.append(("FE", beat["tag"], beat["drop"]))
        return tokens

    def expect(self, expected):
        got = self.summary()
        for index, (g, e) in enumerate(zip(got, expected)):
            assert g == e, f"token {index}: got {g}, expected {e}\n got: {got}"
        assert len(got) == len(expected), f"{len(got)} tokens, expected {len(expected)}: {got}"
        self.raw.clear()

    def expect_end(self, tag, **counts):
        assert self.ends, "no frame end reported"
        end = self.ends.pop(0)
        assert end["tag"] == tag, f"frame end of tag {end['tag']}, expected {tag}"
        for name in ("missing", "crc", "short_long", "duplicate", "sat_rx", "drop_missing"):
            assert end[name] == counts.get(name, 0), f"{name} = {end[name]}, expected " \
                f"{counts.get(name, 0)} in {end}"
        return end


def chirps_of(positions, tag):
    """D then CE for every position after the first, the CE at the next start."""
    tokens = []
    for p in positions:
        tokens += [D(tag, p), CE(tag, p)]
    return tokens


class DcEstimators:
    """The eight DC estimators of section 7.1, written from the specification."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.acc = [[0, 0] for _ in range(4)]
        self.k = 0

    def frame_start(self, k):
        if k != self.k:
            self.acc = [[0, 0] for _ in range(4)]
        self.k = k

    def beat(self, data):
        word = 0
        for rx in range(4):
            for part in range(2):
                x = (data >> (32 * rx + 16 * part)) & 0xFFFF
                x = x - 0x10000 if x & 0x8000 else x
                if self.k == 0:
                    y = x
                else:
                    est = self.acc[rx][part] >> self.k
                    y = max(-32768, min(32767, x - est))
                    self.acc[rx][part] += x - est
                word |= (y & 0xFFFF) << (32 * rx + 16 * part)
        return word


def offset_chirp(p, offsets, rng, n=NS):
    """Beats of one chirp: a fixed offset per RX and part plus noise of +-255."""
    loop, tx = pos(p)
    beats = []
    for index in range(n):
        word = 0
        for rx in range(4):
            re = offsets[rx][0] + rng.randrange(-255, 256)
            im = offsets[rx][1] + rng.randrange(-255, 256)
            word |= pack_sample(re, im) << (32 * rx)
        beats.append((int(index == 0), loop, tx, 0, word))
    return beats


def data_words(bench):
    return [b["data"] for b in bench.raw if b["kind"] == TOK_DATA]


def signed_part(word, rx, part):
    value = (word >> (32 * rx + 16 * part)) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def compare_data(got, expected, what):
    assert len(got) == len(expected), f"{what}: {len(got)} DATA beats, expected {len(expected)}"
    for index, (g, e) in enumerate(zip(got, expected)):
        assert g == e, f"{what}: DATA beat {index}: {g:#034x}, expected {e:#034x}"


DC_OFFSETS = [(3000, -2500), (-1200, 800), (400, 2000), (-3100, -600)]


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_normal_frame(dut):
    """A complete frame closes at the last position's N_s-th beat."""
    bench = IngestBench(dut)
    await bench.start()
    await bench.send(frame(range(NL * NTX)))
    await bench.drain()
    bench.expect(chirps_of(range(NL * NTX), 0) + [FE(0)])
    bench.expect_end(0)
    assert bench.starts == [(0, True)]
    assert not bench.overflows


@cocotb.test()
async def test_hard_reset_first_cycle(dut):
    """A hardware reset in mid-frame, then a whole frame whose first beat is offered in
    the first cycle after the reset and taken there."""
    bench = IngestBench(dut)
    await bench.start()
    await bench.send(frame(range(NL * NTX))[:300])
    await reset(dut)
    assert int(dut.o_axis_tready.value) == 1, "tready low in the first cycle after reset"
    bench.raw.clear()
    bench.ends.clear()
    bench.starts.clear()
    bench._out_valid = False
    bench.next_tag = 0
    await bench.send(frame(range(NL * NTX)))
    await bench.drain()
    bench.expect(chirps_of(range(NL * NTX), 0) + [FE(0)])
    bench.expect_end(0)
    assert bench.starts == [(0, True)]


@cocotb.test()
async def test_chirp_errors(dut):
    """Missing, duplicate, backward, CRC, short, long, clipped chirps and a gap time-out."""
    bench = IngestBench(dut)
    await bench.start()
    beats = frame([0, 1, 2, 5])
    beats += chirp(5) + idle(10)                      # repeat: duplicate
    beats += chirp(6) + idle(10)
    beats += chirp(3) + idle(10)                      # backward: duplicate
    beats += chirp(7, crc_at=50) + idle(10)           # CRC
    beats += chirp(8, n=100) + idle(10)               # short
    beats += chirp(9, n=140) + idle(10)               # long
    beats += chirp(10, clip_rx=1, clips=5) + idle(10)  # RX 1 over the threshold of 4
    beats += chirp(11, clip_rx=2, clips=4) + idle(10)  # at the threshold
    beats += chirp(12, loop_tx=(40, 0)) + idle(10)    # loop out of range: duplicate
    beats += frame(range(13, 63))                     # position 63 lost
    await bench.send(beats)
    await bench.drain(GAP + 100)

    tag = 0
    expected = chirps_of([0, 1], tag)
    expected += [D(tag, 2), CE(tag, 2), MS(tag, 3, 2), D(tag, 5), CE(tag, 5)]
    expected += [D(tag, 6), CE(tag, 6)]
    expected += [D(tag, 7), CE(tag, 7, zero=1)]
    expected += [D(tag, 8, 100), CE(tag, 8, zero=1)]
    expected += [D(tag, 9), CE(tag, 9, zero=1)]
    expected += [D(tag, 10), CE(tag, 10, sat=0b0010)]
    expected += [D(tag, 11), CE(tag, 11)]
    expected += [MS(tag, 12, 1)] + chirps_of(range(13, 63), tag)
    expected += [MS(tag, 63, 1), FE(tag)]
    bench.expect(expected)
    end = bench.expect_end(tag, missing=4, crc=1, short_long=2, duplicate=3, sat_rx=1)
    dut._log.info("gap time-out frame end at %d ns", end["time"])


@cocotb.test()
async def test_lost_first_and_last(dut):
    """A frame that begins at position 2, a repeat of the last index, a frame cut by gap."""
    bench = IngestBench(dut)
    await bench.start(max_missing=1)
    await bench.send(frame(range(2, NL * NTX)))
    # repeat of the last index: discarded, a duplicate of the next frame
    await bench.send(chirp(NL * NTX - 1) + idle(50))
    await bench.send(frame(range(0, 10)))
    await bench.drain(GAP + 100)
    expected = [MS(0, 0, 2)] + chirps_of(range(2, NL * NTX), 0) + [FE(0, drop=1)]
    expected += chirps_of(range(0, 10), 1) + [MS(1, 10, NL * NTX - 10), FE(1, drop=1)]
    bench.expect(expected)
    bench.expect_end(0, missing=2, drop_missing=1)
    bench.expect_end(1, missing=NL * NTX - 10, duplicate=1, drop_missing=1)


@cocotb.test()
async def test_origin_rules(dut):
    """A repeated (0, 0) is a duplicate; a later (0, 0) ends the frame and starts one."""
    bench = IngestBench(dut)
    await bench.start()
    beats = frame([0, 0, 1, 2, 0, 1])
    await bench.send(beats)
    await bench.drain(GAP + 100)
    expected = [D(0, 0), CE(0, 0), D(0, 1), CE(0, 1), D(0, 2), CE(0, 2),
                MS(0, 3, NL * NTX - 3), FE(0, drop=1)]
    expected += [D(1, 0), CE(1, 0), D(1, 1), CE(1, 1), MS(1, 2, NL * NTX - 2), FE(1, drop=1)]
    bench.expect(expected)
    bench.expect_end(0, missing=NL * NTX - 3, duplicate=1, drop_missing=1)
    bench.expect_end(1, missing=NL * NTX - 2, drop_missing=1)
    assert [tag for tag, _ in bench.starts] == [0, 1]


@cocotb.test()
async def test_overflow(dut):
    """A stalled output drops the frame, discards to the next (0, 0), then recovers."""
    bench = IngestBench(dut)
    await bench.start()
    bench.p_ready = 0.0
    await bench.send(frame([0, 1, 2]))
    assert bench.overflows == [0], f"overflow reports {bench.overflows}"
    bench.p_ready = 1.0
    await bench.send(idle(50) + frame([3, 4]))
    await bench.send(frame([0, 1]))
    await bench.drain(GAP + 100)
    got = bench.summary()
    assert got[0][:4] == ("D", 0, 0, 0) and 1 <= got[0][4] < NS, f"first tokens {got[:3]}"
    assert got[1] == FE(0, drop=1), f"second token {got[1]}"
    bench.raw = [b for b in bench.raw if b["tag"] == 1]
    bench.expect([D(1, 0), CE(1, 0), D(1, 1), CE(1, 1), MS(1, 2, NL * NTX - 2), FE(1, drop=1)])
    bench.expect_end(0)
    bench.expect_end(1, missing=NL * NTX - 2, drop_missing=1)


@cocotb.test()
async def test_drops(dut):
    """ctl's acq_drop, a frame dropped at its start, and the three ends of discarding."""
    bench = IngestBench(dut)
    await bench.start()

    def drop(bench):
        bench.dut.i_acq_drop.value = 1

    beats = frame([0, 1, 2])
    hooks = {len(beats) - 5: drop}
    beats += frame([3, 4, NL * NTX - 1])  # last index ends the discarding
    beats += frame([5, 6, 7])             # position 5 starts a frame
    await bench.send(beats, hooks)
    await bench.drain(GAP + 100)

    # dropped at its start: nothing is sent, discard until the gap
    bench.start_outcomes = [False]
    await bench.send(frame([0, 1, 2]))
    await bench.drain(GAP + 100)
    await bench.send(frame([9]))
    await bench.drain(GAP + 100)

    expected = chirps_of([0, 1], 0) + [D(0, 2), FE(0, drop=1)]
    expected += [MS(1, 0, 5)] + chirps_of([5, 6, 7], 1) + [MS(1, 8, NL * NTX - 8), FE(1, drop=1)]
    expected += [MS(2, 0, 9)] + chirps_of([9], 2) + [MS(2, 10, NL * NTX - 10), FE(2, drop=1)]
    bench.expect(expected)
    bench.expect_end(0)
    bench.expect_end(1, missing=NL * NTX - 3, drop_missing=1)
    bench.expect_end(2, missing=NL * NTX - 1, drop_missing=1)
    assert bench.starts == [(0, True), (1, True), (2, False), (2, True)], bench.starts


@cocotb.test()
async def test_dc_removal(dut):
    """DC estimator of section 7.1 with K = 3 on random samples."""
    bench = IngestBench(dut)
    shift = 3
    await bench.start(dc_shift=shift)
    rng = random.Random(5)
    beats = []
    for p in range(3):
        beats += chirp(p, rng=rng) + idle(5)
    await bench.send(beats)
    await bench.drain(GAP + 100)

    acc = [[0, 0] for _ in range(4)]
    expected = []
    for beat in beats:
        if beat is None:
            continue
        word = 0
        for rx in range(4):
            for part in range(2):
                x = (beat[4] >> (32 * rx + 16 * part)) & 0xFFFF
                x = x - 0x10000 if x & 0x8000 else x
                est = acc[rx][part] >> shift
                y = max(-32768, min(32767, x - est))
                acc[rx][part] = acc[rx][part] + x - est
                word |= (y & 0xFFFF) << (32 * rx + 16 * part)
        expected.append(word)
    got = [b["data"] for b in bench.raw if b["kind"] == TOK_DATA]
    assert len(got) == len(expected), f"{len(got)} DATA beats, expected {len(expected)}"
    for index, (g, e) in enumerate(zip(got, expected)):
        assert g == e, f"DATA beat {index}: {g:#034x}, expected {e:#034x}"


@cocotb.test()
async def test_soft_reset(dut):
    """Soft reset in mid-frame: tready low, no report, then a frame once tready returns."""
    bench = IngestBench(dut)
    await bench.start()
    await bench.send(frame([0, 1])[:200])
    dut.i_soft_reset.value = 1
    dut.i_axis_tvalid.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_axis_tready.value) == 0, "tready high during soft reset"
    dut.i_soft_reset.value = 0
    await FallingEdge(dut.i_clk)
    assert int(dut.o_axis_tready.value) == 1, "tready low a cycle after the soft reset"
    bench.raw.clear()
    bench._out_valid = False
    bench.next_tag = 0
    await bench.send(frame([0, 1]))
    await bench.drain(GAP + 100)
    bench.expect(chirps_of([0, 1], 0) + [MS(0, 2, NL * NTX - 2), FE(0, drop=1)])
    bench.expect_end(0, missing=NL * NTX - 2, drop_missing=1)


@cocotb.test()
async def test_soft_reset_edge(dut):
    """A chirp start taken in the first soft-reset cycle, while tready is still high, is
    discarded: no frame start, no token, and tready falls a cycle after the soft reset."""
    bench = IngestBench(dut)
    await bench.start()
    await bench.send(frame([0, 1])[:200])
    assert int(dut.o_axis_tready.value) == 1, "tready low before the soft reset"
    dut.i_soft_reset.value = 1
    dut.i_axis_tvalid.value = 1
    dut.i_axis_tuser.value = 1
    dut.i_axis_tdata.value = 0x0123_4567_89AB_CDEF_0123_4567_89AB_CDEF
    await FallingEdge(dut.i_clk)
    dut.i_axis_tvalid.value = 0
    assert int(dut.o_axis_tready.value) == 0, "tready high a cycle after the soft reset"
    for _ in range(3):
        assert not int(dut.o_frame_start.value), "frame start during the soft reset"
        assert not int(dut.o_beat_valid.value), "token during the soft reset"
        await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 0
    await FallingEdge(dut.i_clk)
    assert int(dut.o_axis_tready.value) == 1, "tready low a cycle after the soft reset"
    for _ in range(4):
        assert not int(dut.o_frame_start.value), "frame start from the discarded beat"
        assert not int(dut.o_beat_valid.value), "token from the discarded beat"
        await FallingEdge(dut.i_clk)
    bench.raw.clear()
    bench._out_valid = False
    bench.next_tag = 0
    await bench.send(frame([0, 1]))
    await bench.drain(GAP + 100)
    bench.expect(chirps_of([0, 1], 0) + [MS(0, 2, NL * NTX - 2), FE(0, drop=1)])
    bench.expect_end(0, missing=NL * NTX - 2, drop_missing=1)
    assert bench.starts == [(0, True), (0, True)], bench.starts


@cocotb.test()
async def test_gap_floor(dut):
    """A CHIRP_GAP of 4 acts as 16: starts 10 cycles apart share a frame, 20 apart do not."""
    bench = IngestBench(dut)
    await bench.start(gap=4)
    beats = chirp(0, n=1) + idle(9)
    beats += chirp(1, n=1) + idle(19)
    beats += chirp(2, n=1)
    await bench.send(beats)
    await bench.drain(100)

    last = NL * NTX
    expected = [D(0, 0, 1), CE(0, 0, zero=1), D(0, 1, 1), CE(0, 1, zero=1), MS(0, 2, last - 2),
                FE(0, drop=1)]
    expected += [MS(1, 0, 2), D(1, 2, 1), CE(1, 2, zero=1), MS(1, 3, last - 3), FE(1, drop=1)]
    bench.expect(expected)
    bench.expect_end(0, missing=last - 2, short_long=2, drop_missing=1)
    bench.expect_end(1, missing=last - 1, short_long=1, drop_missing=1)


@cocotb.test()
async def test_gap_edge(dut):
    """With CHIRP_GAP 16, a start 15 cycles after the last one joins the frame and one
    exactly 16 cycles after it finds the frame ended and begins the next."""
    bench = IngestBench(dut)
    await bench.start(gap=16)
    beats = chirp(0, n=1) + idle(14)
    beats += chirp(1, n=1) + idle(15)
    beats += chirp(2, n=1)
    await bench.send(beats)
    await bench.drain(100)

    last = NL * NTX
    expected = [D(0, 0, 1), CE(0, 0, zero=1), D(0, 1, 1), CE(0, 1, zero=1), MS(0, 2, last - 2),
                FE(0, drop=1)]
    expected += [MS(1, 0, 2), D(1, 2, 1), CE(1, 2, zero=1), MS(1, 3, last - 3), FE(1, drop=1)]
    bench.expect(expected)
    bench.expect_end(0, missing=last - 2, short_long=2, drop_missing=1)
    bench.expect_end(1, missing=last - 1, short_long=1, drop_missing=1)


@cocotb.test()
async def test_short_last_position(dut):
    """A short chirp at the last position ends by gap or by (0, 0) with nothing missing after it."""
    bench = IngestBench(dut)
    await bench.start()
    last = NL * NTX - 1

    # frame begun at its last position, ended by the gap
    await bench.send(chirp(last, n=50))
    await bench.drain(GAP + 100)

    # the same, ended by (0, 0), which begins the next frame
    await bench.send(chirp(last, n=50) + idle(10) + chirp(0))
    await bench.drain(GAP + 100)

    expected = [MS(0, 0, last), D(0, last, 50), CE(0, last, zero=1), FE(0, drop=1)]
    expected += [MS(1, 0, last), D(1, last, 50), CE(1, last, zero=1), FE(1, drop=1)]
    expected += [D(2, 0), CE(2, 0), MS(2, 1, last), FE(2, drop=1)]
    bench.expect(expected)
    bench.expect_end(0, missing=last, short_long=1, drop_missing=1)
    bench.expect_end(1, missing=last, short_long=1, drop_missing=1)
    bench.expect_end(2, missing=last, drop_missing=1)


@cocotb.test()
async def test_out_of_range_before_frame(dut):
    """An out-of-range index with no frame counts for the next frame only while enabled."""
    bench = IngestBench(dut)
    await bench.start()
    await bench.send(chirp(0, loop_tx=(NL + 8, 0)) + idle(GAP + 50))
    dut.i_enable.value = 0
    await bench.send(chirp(0, loop_tx=(NL + 8, 1)) + idle(GAP + 50))
    dut.i_enable.value = 1
    await bench.send(frame([0, 1]))
    await bench.drain(GAP + 100)

    bench.expect(chirps_of([0, 1], 0) + [MS(0, 2, NL * NTX - 2), FE(0, drop=1)])
    bench.expect_end(0, missing=NL * NTX - 2, duplicate=1, drop_missing=1)
    assert bench.starts == [(0, True)], bench.starts


@cocotb.test()
async def test_enable_falls_in_frame(dut):
    """ENABLE falling leaves the acquiring frame to take and count its chirps.
    A (0, 0) then ends it and begins nothing, and later chirps are discarded
    uncounted until ENABLE returns."""
    bench = IngestBench(dut)
    await bench.start(max_missing=100)
    last = NL * NTX
    await bench.send(frame(range(0, 10)))
    dut.i_enable.value = 0
    await bench.send(frame([10, 11, 12, 12, 13]))
    await bench.send(frame([0, 1, 2]) + idle(50) + chirp(0, loop_tx=(NL + 8, 0)) + idle(GAP + 50))
    dut.i_enable.value = 1
    await bench.send(frame(range(last)))
    await bench.drain()

    expected = chirps_of(range(0, 14), 0) + [MS(0, 14, last - 14), FE(0)]
    expected += chirps_of(range(last), 1) + [FE(1)]
    bench.expect(expected)
    bench.expect_end(0, missing=last - 14, duplicate=1)
    bench.expect_end(1)
    assert bench.starts == [(0, True), (1, True)], bench.starts


@cocotb.test()
async def test_enable_low_repeat_of_last(dut):
    """A repeat of the last index after the frame ended there is not counted
    while ENABLE is 0."""
    bench = IngestBench(dut)
    await bench.start()
    last = NL * NTX
    await bench.send(frame(range(last)))
    dut.i_enable.value = 0
    await bench.send(chirp(last - 1) + idle(50))
    dut.i_enable.value = 1
    await bench.send(frame(range(last)))
    await bench.drain()

    bench.expect(chirps_of(range(last), 0) + [FE(0)] + chirps_of(range(last), 1) + [FE(1)])
    bench.expect_end(0)
    bench.expect_end(1)


@cocotb.test()
async def test_duplicate_count_saturates(dut):
    """1,030 backward chirp starts leave the duplicate count at 1,023; the gap then ends the frame."""
    bench = IngestBench(dut)
    await bench.start()
    backward = [(1, *pos(2), 0, 0)] * 1030
    await bench.send(frame([5]) + backward)
    await bench.drain(GAP + 100)

    last = NL * NTX
    bench.expect([MS(0, 0, 5), D(0, 5), CE(0, 5), MS(0, 6, last - 6), FE(0, drop=1)])
    bench.expect_end(0, missing=last - 1, duplicate=1023, drop_missing=1)


@cocotb.test()
async def test_dc_kept_across_frames(dut):
    """With one K the estimate carries over frame starts by (0, 0), after a gap and
    over a frame dropped at its start, so the next frame's first chirp is corrected."""
    bench = IngestBench(dut)
    shift = 3
    await bench.start(dc_shift=shift)
    bench.start_outcomes = [True, True, False, True]
    rng = random.Random(23)
    model = DcEstimators()
    expected = []
    first_beats = []

    async def run_frame(positions, kept, tail=0):
        model.frame_start(shift)
        beats = []
        for p in positions:
            beats += offset_chirp(p, DC_OFFSETS, rng) + idle(CHIRP_SPACING)
        first_beats.append(len(expected))
        if kept:
            expected.extend(model.beat(b[4]) for b in beats if b is not None)
        await bench.send(beats + idle(tail))

    await run_frame(range(4), True)                    # ended by the next (0, 0)
    await run_frame(range(3), True, tail=GAP + 50)     # ended by the gap
    await run_frame([0, 1], False, tail=GAP + 50)      # dropped at its start
    await run_frame([0, 1], True)
    await bench.drain(GAP + 100)

    got = data_words(bench)
    compare_data(got, expected, "K = 3 over four frame starts")
    for frame_number in (1, 3):
        first = got[first_beats[frame_number]]
        for rx in range(4):
            for part in range(2):
                y = signed_part(first, rx, part)
                assert abs(y) < 1000, f"frame {frame_number} beat 0 RX {rx} part {part}: " \
                    f"{y}, offset {DC_OFFSETS[rx][part]} not removed"
    assert bench.starts == [(0, True), (1, True), (2, False), (2, True)], bench.starts


@cocotb.test()
async def test_dc_restart_on_shift_change(dut):
    """A change of K at a frame start clears the estimate, to and from 0 as well, and a
    change by a frame dropped at its start clears it for the next kept frame."""
    bench = IngestBench(dut)
    await bench.start()
    # K of each frame start, and whether ctl keeps the frame
    plan = [(3, True), (4, True), (4, True), (0, True), (0, True), (4, True),
            (2, False), (2, True), (2, False), (2, True), (5, False), (2, True)]
    bench.start_outcomes = [kept for _, kept in plan]
    rng = random.Random(29)
    model = DcEstimators()
    expected = []
    for shift, kept in plan:
        bench.configure(dc_shift=shift)
        model.frame_start(shift)
        beats = []
        for p in range(2):
            beats += offset_chirp(p, DC_OFFSETS, rng) + idle(CHIRP_SPACING)
        if kept:
            expected.extend(model.beat(b[4]) for b in beats if b is not None)
        await bench.send(beats)
    await bench.drain(GAP + 100)

    compare_data(data_words(bench), expected, "K of 3, 4, 4, 0, 0, 4, (2), 2, (2), 2, (5), 2")
    assert [ok for _, ok in bench.starts] == [kept for _, kept in plan], bench.starts


@cocotb.test()
async def test_dc_soft_reset(dut):
    """A soft reset in mid-frame clears the estimate, so the next frame of the same K
    starts from zero."""
    bench = IngestBench(dut)
    shift = 3
    await bench.start(dc_shift=shift)
    rng = random.Random(31)
    model = DcEstimators()
    first = []
    for p in range(3):
        first += offset_chirp(p, DC_OFFSETS, rng) + idle(CHIRP_SPACING)
    cut = offset_chirp(0, DC_OFFSETS, rng) + idle(CHIRP_SPACING) + offset_chirp(1, DC_OFFSETS, rng)
    cut = cut[:200]
    model.frame_start(shift)
    before = [model.beat(b[4]) for b in first if b is not None]
    model.frame_start(shift)
    before += [model.beat(b[4]) for b in cut if b is not None]
    await bench.send(first + cut)

    got = data_words(bench)
    assert 3 * NS <= len(got) <= len(before), f"{len(got)} DATA beats before the soft reset"
    compare_data(got, before[:len(got)], "before the soft reset")

    dut.i_soft_reset.value = 1
    dut.i_axis_tvalid.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_soft_reset.value = 0
    await FallingEdge(dut.i_clk)
    bench.raw.clear()
    bench._out_valid = False
    bench.next_tag = 0

    model.reset()
    model.frame_start(shift)
    beats = []
    for p in range(2):
        beats += offset_chirp(p, DC_OFFSETS, rng) + idle(CHIRP_SPACING)
    expected = [model.beat(b[4]) for b in beats if b is not None]
    await bench.send(beats)
    await bench.drain(GAP + 100)

    got = data_words(bench)
    compare_data(got, expected, "after the soft reset")
    assert got[0] == beats[0][4], "first beat after the soft reset is not the raw sample"


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "acq" / "ingest"
SEED = 7411


def test_ingest():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / "rtl" / "tdbs_ingest_pkg.sv",
                                ROOT / "rtl" / "tdbs_ingest.sv",
                                ROOT / "rtl" / "tdbs_ingest_expand.sv",
                                Path(__file__).parent / "tb_ingest.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_ingest", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_ingest", test_module="dv.units.ingest.test_ingest",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("INGEST_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} ingest tests failed"
