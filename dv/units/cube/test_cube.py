# =============================================================================
# test_cube.py : tdbs_cube unit tests against a reordering memory model
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dv.units.cube.cube_model import (KIND_FRAME_END, CubeFrame, bin_word, decode_col,
                                      forced_pairs)

NUM_CTX = 4
WATCHDOG = 3_000_000
BASES = (0xA0_1234_5600, 0x3F_0000_0000)
MASK128 = (1 << 128) - 1


# =============================================================================
# Memory model at the client interface
# =============================================================================
class Memory:
    """Beat memory with random ready, latency, reordering and interleaving."""

    def __init__(self, rng, latency=(180, 220), p_ready=0.7):
        self.rng = rng
        self.latency = latency
        self.p_ready = p_ready
        self.mem = {}
        self.writes = {}
        self.aw_queue = []
        self.w_open = None
        self.w_early = []
        self.b_queue = []
        self.b_err_addrs = set()
        self.r_err_addrs = set()
        self.readable = None
        self.r_bursts = {}
        self.outstanding_reads = 0
        self.errors = []

    def read_beat(self, addr):
        if addr not in self.mem:
            return self.rng.getrandbits(128)
        return self.mem[addr]


# =============================================================================
# Bench
# =============================================================================
class Bench:
    def __init__(self, dut, seed, p_gap=0.1, p_col_ready=0.85, **kw):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = Memory(self.rng, **kw)
        self.p_gap = p_gap
        self.p_col_ready = p_col_ready
        self.cycle = 0
        self.contexts = {}
        self.bin_queue = []
        self.bin_current = None
        self.bins_sent = 0
        self.bin_stalls = 0
        self.frame_end_seen = []
        self.cube_done = []
        self.rd_done = []
        self.col_expect = None
        self.col_frame = None
        self.col_count = 0
        self.col_errors = []
        self.col_first_cycle = None
        self.col_last_cycle = None
        self.flush = 0
        self.flush_prev = 0
        self.soft_reset = 0
        self.p1_start = None
        self.driven = {}
        self.w_in_burst = False
        self.ctx_dirty = False
        self.idle = 0
        self.status = 0
        self.aw_count = 0
        self.b_hold = None
        # tb_cube_dma puts the AXI4 master of tdbs_dma at these ports
        self.axi_level = dut._name == "tb_cube_dma"

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.i_clk, 3, unit="ns").start())
        for name in ["i_control", "i_bin_word", "i_r_word"]:
            self.set(name, 0)
        for tag in range(NUM_CTX):
            self.contexts[tag] = CubeFrame(self.rng, tag, tag % 2, 128, 32, 1, BASES)
        self.load_contexts()
        self.set("i_rst_n", 0)
        for cycle in range(4):
            await FallingEdge(d.i_clk)
            await ReadOnly()
            if cycle:
                assert int(d.o_status.value) & 0x7F == 0, "valid or ready high in reset"
        await FallingEdge(d.i_clk)
        self.set("i_rst_n", 1)

    def load_contexts(self):
        fields = {"i_ctx_loops": (9, "n_loops"), "i_ctx_ntx": (2, "n_tx"),
                  "i_ctx_samples": (10, "n_samples"), "i_ctx_log2_nr": (4, "log2_nr"),
                  "i_ctx_log2_nd": (4, "log2_nd"), "i_ctx_buf": (1, "buf")}
        for port, (width, attr) in fields.items():
            word = 0
            for tag, frame in self.contexts.items():
                word |= getattr(frame, attr) << (width * tag)
            self.set(port, word)
        for port, index in (("i_ctx_base0", 0), ("i_ctx_base1", 1)):
            word = 0
            for tag, frame in self.contexts.items():
                word |= frame.bases[index] << (40 * tag)
            self.set(port, word)

    def use_frame(self, frame):
        """Context of the frame's tag, applied at the next falling edge."""
        self.contexts[frame.tag] = frame
        self.ctx_dirty = True

    def queue_bins(self, frame):
        self.bin_queue.append(frame.bin_stream())

    def start_read(self, frame):
        self.col_frame = frame
        self.col_expect = frame.col_stream()
        self.col_count = 0
        self.col_first_cycle = None
        self.mem.readable = set(frame.image())
        self.p1_start = frame.tag

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def tick(self):
        d = self.dut
        m = self.mem
        rng = self.rng
        await FallingEdge(d.i_clk)
        if self.ctx_dirty:
            self.load_contexts()
            self.ctx_dirty = False

        # range bins, held until taken
        if self.bin_current is None and self.bin_queue and rng.random() >= self.p_gap:
            self.bin_current = next(self.bin_queue[0], None)
            if self.bin_current is None:
                self.bin_queue.pop(0)
        if self.bin_current is not None:
            self.set("i_bin_word", self.bin_current | 1 << 59)
        else:
            self.set("i_bin_word", 0)

        # B in order
        b_now = None
        if (m.b_queue and m.b_queue[0][0] <= self.cycle and rng.random() < m.p_ready
                and m.b_queue[0][1] != self.b_hold):
            b_now = m.b_queue.pop(0)

        # control word
        start = self.p1_start is not None
        aw_ready = rng.random() < m.p_ready
        w_ready = rng.random() < m.p_ready
        ar_ready = rng.random() < m.p_ready
        col_ready = rng.random() < self.p_col_ready
        control = (int(b_now is not None) | (b_now[2] if b_now else 0) << 1 | aw_ready << 3
                   | w_ready << 4 | ar_ready << 5 | col_ready << 6 | start << 7
                   | (self.p1_start or 0) << 8 | self.flush << 10 | self.soft_reset << 11)
        self.p1_start = None
        self.set("i_control", control)

        # R: one beat of a random ready burst, in order within an ID
        r_now = None
        if m.r_bursts and rng.random() < m.p_ready:
            ready = [s for s, b in m.r_bursts.items() if b["time"] <= self.cycle]
            if ready:
                r_now = rng.choice(ready)
        if r_now is not None:
            burst = m.r_bursts[r_now]
            addr = burst["addr"] + 16 * burst["beat"]
            word = (m.read_beat(addr) | r_now << 128 | int(burst["beat"] == 15) << 132
                    | int(addr in m.r_err_addrs) << 133 | 1 << 134)
            self.set("i_r_word", word)
            burst["beat"] += 1
            if burst["beat"] == 16:
                del m.r_bursts[r_now]
                m.outstanding_reads -= 1
        else:
            self.set("i_r_word", 0)

        await ReadOnly()
        status = int(d.o_status.value)

        # bins
        if self.bin_current is not None and not status & 1:
            self.bin_stalls += 1
        if self.bin_current is not None and status & 1:
            if self.bin_current & 3 == KIND_FRAME_END:
                self.frame_end_seen.append(self.cycle)
            self.bin_current = None
            self.bins_sent += 1

        # AW
        if aw_ready and status & 2:
            addr = int(d.o_aw_addr.value)
            if addr % 256 or int(d.o_aw_len.value) != 15:
                m.errors.append(f"AW {addr:#x} len {int(d.o_aw_len.value)}")
            m.aw_queue.append(addr)
            self.aw_count += 1

        # W: no bubble inside a burst, and at the client port never ahead of its AW
        w_valid = status & 4
        if self.w_in_burst and not w_valid:
            m.errors.append(f"W bubble at cycle {self.cycle}")
        if w_valid and w_ready:
            last = int(d.o_w_last.value)
            if m.w_open is None and not m.aw_queue and not self.axi_level:
                m.errors.append(f"W before AW at cycle {self.cycle}")
            m.w_early.append((int(d.o_w_data.value), int(d.o_w_strb.value), last))
            self.w_in_burst = not last
        elif w_valid:
            self.w_in_burst = True
        while m.w_early and (m.w_open is not None or m.aw_queue):
            self.apply_w(*m.w_early.pop(0))

        # AR
        if ar_ready and status & 8:
            addr = int(d.o_ar_addr.value)
            slot = int(d.o_ar_slot.value)
            if addr % 256 or int(d.o_ar_len.value) != 15:
                m.errors.append(f"AR {addr:#x} len {int(d.o_ar_len.value)}")
            if m.readable is not None and addr not in m.readable:
                m.errors.append(f"AR {addr:#x} outside the written cube")
            if slot in m.r_bursts:
                m.errors.append(f"AR on busy ID {slot}")
            m.r_bursts[slot] = {"addr": addr, "beat": 0,
                                "time": self.cycle + rng.randint(*m.latency)}
            m.outstanding_reads += 1

        # column samples; one taken in a flush's first cycle is the consumer's to drop
        flush_first = self.flush and not self.flush_prev
        if col_ready and status & 16 and not flush_first:
            word = int(d.o_col_word.value)
            if self.col_first_cycle is None:
                self.col_first_cycle = self.cycle
            self.col_last_cycle = self.cycle
            expect = next(self.col_expect, None) if self.col_expect is not None else None
            if word != expect and len(self.col_errors) < 8:
                self.col_errors.append((self.col_count, decode_col(word),
                                        decode_col(expect) if expect is not None else None))
            self.col_count += 1

        # events
        if status & 32:
            self.cube_done.append((self.cycle, int(d.o_cube_done_tag.value),
                                   int(d.o_cube_done_err.value), list(m.b_queue),
                                   m.w_open, list(m.aw_queue)))
        if status & 64:
            self.rd_done.append((self.cycle, int(d.o_rd_done_tag.value),
                                 int(d.o_rd_done_err.value), m.outstanding_reads))
        self.idle = status >> 7 & 1
        self.status = status
        if self.idle and (m.r_bursts or status & 8 or status & 16):
            m.errors.append(f"reader idle with reads or samples pending at cycle {self.cycle}")

        self.flush_prev = self.flush
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"

    def apply_w(self, data, strb, last):
        m = self.mem
        if m.w_open is None:
            m.w_open = [m.aw_queue.pop(0), 0]
        addr = m.w_open[0] + 16 * m.w_open[1]
        if strb == 0xFFFF:
            m.mem[addr] = data
            m.writes[addr] = m.writes.get(addr, 0) + 1
        elif strb != 0:
            m.errors.append(f"partial strobe {strb:#x}")
        else:
            m.errors.append("strobes off")
        if last != int(m.w_open[1] == 15):
            m.errors.append(f"wlast at beat {m.w_open[1]}")
        m.w_open[1] += 1
        if last:
            lat = self.cycle + self.rng.randint(*m.latency) // 4
            if m.b_queue:
                lat = max(lat, m.b_queue[-1][0])
            resp = 2 if m.w_open[0] in m.b_err_addrs else 0
            m.b_queue.append((lat, m.w_open[0], resp))
            m.w_open = None

    async def hard_reset(self, cycles=3):
        """Reset the unit and its memory model together, as AXI requires."""
        d = self.dut
        await FallingEdge(d.i_clk)
        self.set("i_rst_n", 0)
        self.set("i_control", 0)
        self.set("i_bin_word", 0)
        self.set("i_r_word", 0)
        for cycle in range(cycles):
            await FallingEdge(d.i_clk)
            await ReadOnly()
            if cycle:
                assert int(d.o_status.value) & 0x7F == 0, "valid or ready high in reset"
        await FallingEdge(d.i_clk)
        self.set("i_rst_n", 1)
        m = self.mem
        m.aw_queue, m.w_open, m.b_queue, m.r_bursts, m.w_early = [], None, [], {}, []
        m.outstanding_reads = 0
        m.readable = None
        self.bin_queue, self.bin_current = [], None
        self.col_expect, self.p1_start, self.w_in_burst = None, None, False
        self.cube_done, self.rd_done = [], []

    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            await self.tick()
            if cond():
                return
        raise AssertionError(f"timeout waiting for {what} at cycle {self.cycle}")

    def check_clean(self):
        assert not self.mem.errors, f"bus errors: {self.mem.errors[:8]}"
        assert not self.col_errors, f"column mismatches: {self.col_errors}"


# =============================================================================
# Frame flows
# =============================================================================
def in_buffer(frame, addr):
    return frame.base <= addr < frame.base + frame.size_bytes()


async def write_frames(bench, frames):
    """Stream the frames back to back and wait for one cube_done per frame."""
    done_before = len(bench.cube_done)
    for frame in frames:
        for addr in [a for a in bench.mem.writes if in_buffer(frame, a)]:
            del bench.mem.writes[addr]
        bench.queue_bins(frame)
    budget = sum(4 * f.n_r * f.n_loops * f.n_tx for f in frames) * 3 + 20_000
    await bench.run_until(lambda: len(bench.cube_done) >= done_before + len(frames), budget,
                          "cube_done")
    for _ in range(50):
        await bench.tick()
    assert len(bench.cube_done) == done_before + len(frames), "extra cube_done"
    for frame, done in zip(frames, bench.cube_done[done_before:]):
        _, tag, _, b_left, w_open, aw_left = done
        assert tag == frame.tag, f"cube_done tag {tag}, expected {frame.tag}"
        for entry in b_left:
            assert not in_buffer(frame, entry[1]), "cube_done before every B"
        assert w_open is None or not in_buffer(frame, w_open[0]), "cube_done before its last W"
        for addr in aw_left:
            assert not in_buffer(frame, addr), f"cube_done before the W beats of {addr:#x}"


def check_image(bench, frame):
    image = frame.image()
    m = bench.mem
    written = {a for a in m.writes if in_buffer(frame, a)}
    missing = [a for a in image if a not in written]
    extra = [a for a in written if a not in image]
    twice = [a for a in written if m.writes[a] != 1]
    wrong = [a for a in image if a in written and m.mem[a] != image[a]]
    assert not missing, f"{len(missing)} cube beats not written, first {missing[0]:#x}"
    assert not extra, f"{len(extra)} beats written outside the written pairs, first {extra[0]:#x}"
    assert not twice, f"{len(twice)} beats written more than once"
    assert not wrong, f"{len(wrong)} beats with wrong data, first {wrong[0]:#x}"


async def read_frame(bench, frame):
    """Read the cube back, compare the column stream, wait for rd_done and idle."""
    done_before = len(bench.rd_done)
    await bench.run_until(lambda: bench.idle, 10_000, "reader idle before start")
    bench.start_read(frame)
    total = frame.col_samples()
    budget = total * 4 + 20_000
    await bench.run_until(lambda: bench.col_count >= total and len(bench.rd_done) > done_before
                          and bench.idle, budget, "column stream")
    bench.check_clean()
    for _ in range(20):
        await bench.tick()
    assert bench.col_count == total, f"{bench.col_count} samples, expected {total}"
    assert len(bench.rd_done) == done_before + 1, "rd_done count"
    cycle, tag, _, outstanding = bench.rd_done[-1]
    assert tag == frame.tag, "rd_done tag"
    assert outstanding == 0, "rd_done before every read returned"
    bench.mem.readable = None


def frame_list(rng, sizes, p_missing=0.05):
    frames = []
    for index, (n_samples, n_loops, n_tx) in enumerate(sizes):
        tag = index % NUM_CTX
        missing = forced_pairs(rng, n_loops, n_tx)
        frames.append(CubeFrame(rng, tag, index % 2, n_samples, n_loops, n_tx, BASES,
                                p_missing=p_missing, missing=missing))
    return frames


async def write_and_read(bench, frames):
    """Write frames in pairs (both buffers), check both images, read both back."""
    for i in range(0, len(frames), 2):
        group = frames[i:i + 2]
        for frame in group:
            bench.use_frame(frame)
        await write_frames(bench, group)
        bench.check_clean()
        for frame in group:
            check_image(bench, frame)
        for frame in group:
            await read_frame(bench, frame)
        for _, _, err, *_ in bench.cube_done[-len(group):]:
            assert err == 0, "unexpected cube_done error"


# =============================================================================
# Tests
# =============================================================================
SIZES_SMALL = [(128, 32, 1), (128, 33, 3), (200, 40, 2), (131, 35, 1)]
SIZES_WIDE = [(300, 32, 1), (512, 33, 1), (128, 256, 1), (128, 129, 1)]
SIZES_MID = [(255, 47, 3), (128, 64, 2)]


@cocotb.test()
async def test_sizes_small(dut):
    """Odd and even loop counts at every TX count, missing and half-missing pairs."""
    bench = Bench(dut, 11)
    await bench.start()
    await write_and_read(bench, frame_list(bench.rng, SIZES_SMALL))


@cocotb.test()
async def test_sizes_wide(dut):
    """N_r 512 and N_l 256, and loop counts just above a power of two."""
    bench = Bench(dut, 12)
    await bench.start()
    await write_and_read(bench, frame_list(bench.rng, SIZES_WIDE + SIZES_MID))


@cocotb.test()
async def test_sparse_frames(dut):
    """Whole TX rows missing, a frame with one received chirp and an all-missing frame,
    read by a slow consumer."""
    bench = Bench(dut, 13, p_col_ready=0.4)
    await bench.start()
    rng = bench.rng
    frames = [
        CubeFrame(rng, 0, 0, 128, 37, 3, BASES, p_missing=0.5),
        CubeFrame(rng, 1, 1, 128, 32, 2, BASES, received_only={(31, 1)}),
        CubeFrame(rng, 2, 0, 128, 33, 1, BASES, received_only=set()),
        CubeFrame(rng, 3, 1, 128, 33, 2, BASES, received_only={(32, 0), (0, 1)}),
    ]
    await write_and_read(bench, frames)


@cocotb.test()
async def test_errors_and_drop(dut):
    """A B error and an R error are reported, a dropped frame still completes."""
    bench = Bench(dut, 14)
    await bench.start()
    rng = bench.rng
    frame = CubeFrame(rng, 2, 0, 128, 32, 1, BASES, p_missing=0.1)
    bench.use_frame(frame)
    bench.mem.b_err_addrs.add(frame.addr(8, 2, 0) & ~0xFF)
    await write_frames(bench, [frame])
    assert bench.cube_done[-1][2] == 1, "B error not reported"
    bench.mem.b_err_addrs.clear()

    dropped = CubeFrame(rng, 3, 1, 128, 32, 2, BASES, drop=True)
    bench.use_frame(dropped)
    await write_frames(bench, [dropped])
    assert bench.cube_done[-1][2] == 0, "dropped frame reported an error"
    check_image(bench, dropped)

    bench.mem.r_err_addrs.add(frame.addr(16, 4, 0))
    await read_frame(bench, frame)
    assert bench.rd_done[-1][2] == 1, "R error not reported"
    bench.mem.r_err_addrs.clear()
    await read_frame(bench, dropped)
    assert bench.rd_done[-1][2] == 0, "clean read reported an error"


@cocotb.test()
async def test_flush(dut):
    """Flush in mid-column with reads in flight, then a clean read of the same cube."""
    bench = Bench(dut, 15)
    await bench.start()
    frame = CubeFrame(bench.rng, 1, 1, 256, 40, 3, BASES, p_missing=0.05)
    bench.use_frame(frame)
    await write_frames(bench, [frame])
    check_image(bench, frame)
    for stop_at in (700, 4000, 5):
        bench.start_read(frame)
        await bench.run_until(lambda: bench.col_count >= stop_at, 100_000, "partial column")
        assert bench.mem.outstanding_reads > 0 or stop_at < 10, "no reads in flight at the flush"
        bench.flush = 1
        bench.col_expect = None
        await bench.run_until(lambda: bench.idle and not bench.mem.r_bursts, 20_000,
                              "idle after flush")
        assert not bench.mem.r_bursts, "reader idle with reads outstanding"
        for _ in range(5):
            await bench.tick()
        bench.flush = 0
        await bench.tick()
        assert len(bench.rd_done) == 0, "rd_done after a flush"
        bench.check_clean()
    await read_frame(bench, frame)


@cocotb.test()
async def test_flush_full_queues(dut):
    """Flushes while the reorder buffer and the pair queue are full behind a slow consumer
    and while beats trickle in from a slow memory, then a clean read of the same cube."""
    bench = Bench(dut, 25)
    await bench.start()
    frame = CubeFrame(bench.rng, 2, 0, 128, 48, 3, BASES, p_missing=0.05)
    bench.use_frame(frame)
    await write_frames(bench, [frame])
    check_image(bench, frame)
    for p_ready, p_col_ready, stop_at in ((1.0, 0.05, 200), (0.1, 1.0, 600), (0.1, 0.05, 40)):
        bench.mem.p_ready = p_ready
        bench.p_col_ready = p_col_ready
        bench.start_read(frame)
        await bench.run_until(lambda: bench.col_count >= stop_at, 200_000, "partial column")
        rob = dut.u_dut.u_rd.u_rob
        busy = bin(int(rob.busy_r.value)).count("1")
        dut._log.info(f"flush with {busy} reorder slots busy, "
                      f"{bench.mem.outstanding_reads} reads outstanding")
        assert busy >= 12, f"only {busy} reorder slots busy at the flush"
        bench.flush = 1
        bench.col_expect = None
        await bench.run_until(lambda: bench.idle and not bench.mem.r_bursts, 50_000,
                              "idle after flush")
        bench.flush = 0
        await bench.tick()
        assert len(bench.rd_done) == 0, "rd_done after a flush"
        bench.check_clean()
    bench.mem.p_ready = 0.7
    bench.p_col_ready = 0.85
    await read_frame(bench, frame)


@cocotb.test()
async def test_read_rate(dut):
    """Two samples a cycle with 200-cycle latency and 30% stalls, and a writer that takes
    one bin a cycle without stalling the range FFT."""
    bench = Bench(dut, 16, p_gap=0.0, p_col_ready=1.0)
    await bench.start()
    frame = CubeFrame(bench.rng, 0, 0, 128, 64, 3, BASES)
    bench.use_frame(frame)
    await write_frames(bench, [frame])
    dut._log.info(f"write: {bench.bins_sent} bins, {bench.bin_stalls} stall cycles")
    assert bench.bin_stalls <= 2, f"writer stalled the input for {bench.bin_stalls} cycles"
    await read_frame(bench, frame)
    span = bench.col_last_cycle - bench.col_first_cycle + 1
    cycles_per_col = frame.n_d * 16 * frame.n_tx
    steady = span - cycles_per_col
    ideal = frame.col_samples() - cycles_per_col
    efficiency = ideal / steady
    dut._log.info(f"read: {frame.col_samples()} transfers in {span} cycles, "
                  f"steady-state efficiency {efficiency:.3f}")
    assert efficiency >= 0.97, f"reader below two samples a cycle ({efficiency:.3f})"


@cocotb.test()
async def test_missing_runs(dut):
    """Runs of missing positions inside frames and across a frame boundary, starting on odd
    loops while even chirps of every TX wait for their partners: the cube holds zero chirps
    for them, and a run costs the input at most one cycle a TX."""
    bench = Bench(dut, 26, p_gap=0.0, p_col_ready=1.0)
    await bench.start()
    rng = bench.rng
    single = {(l, 0) for l in range(2, 18)}
    first = CubeFrame(rng, 0, 0, 128, 32, 1, BASES, missing=single)
    runs = [(3, 0, 3), (5, 1, 12), (11, 1, 2), (14, 2, 40), (31, 1, 2)]
    gaps = set()
    for loop, tx, count in runs:
        index = 3 * loop + tx
        gaps |= {divmod(p, 3) for p in range(index, index + count)}
    second = CubeFrame(rng, 1, 1, 128, 32, 3, BASES, missing=gaps)
    third = CubeFrame(rng, 2, 0, 128, 32, 3, (0x12_0000_0000, 0x12_0010_0000),
                      missing={divmod(p, 3) for p in range(0, 40)})
    frames = (first, second, third)
    counts = []
    for frame in frames:
        counts += [(frame.n_tx, w >> 27 & 0x3FF) for w in frame.bin_stream() if w & 3 == 2]
    assert [c for _, c in counts] == [16, 3, 12, 2, 40, 2, 40], f"model runs {counts}"
    # the second frame's trailing run, its FRAME_END and the third's leading run meet
    for group in ((first,), (second, third)):
        for frame in group:
            bench.use_frame(frame)
        await bench.tick()
        await write_frames(bench, list(group))
        bench.check_clean()
        for frame in group:
            check_image(bench, frame)
        for frame in group:
            await read_frame(bench, frame)
    bound = 2 + sum(min(n_tx, count) for n_tx, count in counts)
    dut._log.info(f"write: {bench.bins_sent} bins, {bench.bin_stalls} stall cycles")
    assert bench.bin_stalls <= bound, f"{bench.bin_stalls} stall cycles, bound {bound}"


@cocotb.test()
async def test_soft_reset(dut):
    """Soft reset in mid-frame on both sides, then a clean frame."""
    bench = Bench(dut, 17)
    await bench.start()
    frame = CubeFrame(bench.rng, 0, 0, 128, 40, 2, BASES)
    bench.use_frame(frame)
    bench.queue_bins(frame)
    await bench.run_until(lambda: bench.bins_sent > 3000, 50_000, "mid-frame")
    bench.soft_reset = 1
    bench.bin_queue = []
    await bench.run_until(lambda: not bench.mem.b_queue and bench.mem.w_open is None
                          and not bench.mem.aw_queue, 20_000, "write drain")
    for _ in range(100):
        await bench.tick()
    bench.soft_reset = 0
    bench.bin_current = None
    await bench.tick()
    assert not bench.cube_done, "cube_done during a soft reset"
    bench.mem.errors = [e for e in bench.mem.errors if e != "strobes off"]
    fresh = frame_list(bench.rng, [(128, 33, 2), (256, 32, 1)])
    await write_and_read(bench, fresh)


@cocotb.test()
async def test_empty_frame_done(dut):
    """A frame with no written pair right after another shares its burst count. Its
    cube_done follows, without the error of the next frame's first B, even when that B
    arrives in the cycle the first frame's cube_done is decided."""
    bench = Bench(dut, 21, latency=(8, 16))
    await bench.start()
    rng = bench.rng
    m = bench.mem
    first = CubeFrame(rng, 0, 0, 128, 32, 1, BASES)
    empty = CubeFrame(rng, 1, 1, 128, 32, 2, BASES, received_only=set())
    third = CubeFrame(rng, 2, 0, 128, 32, 1, (0x12_0000_0000, 0x12_0010_0000))
    for frame in (first, empty, third):
        bench.use_frame(frame)
    await bench.tick()
    last_burst = first.addr(first.n_r - 8, first.n_loops - 2, first.n_tx - 1) & ~0xFF
    bench.b_hold = last_burst
    m.b_err_addrs.add(third.base)
    for frame in (first, empty, third):
        bench.queue_bins(frame)

    # the last B of the first frame waits until a B of the third is due behind it
    def third_due():
        return (len(m.b_queue) >= 2 and m.b_queue[0][1] == last_burst
                and m.b_queue[1][0] <= bench.cycle and in_buffer(third, m.b_queue[1][1]))

    await bench.run_until(third_due, 200_000, "a B of the third frame")
    bench.b_hold = None
    m.p_ready = 1.0
    for _ in range(100_000):
        await bench.tick()
        if len(bench.cube_done) >= 3:
            break
    tags = [done[1] for done in bench.cube_done]
    assert tags == [0, 1, 2], f"cube_done tags {tags}"
    errors = [done[2] for done in bench.cube_done]
    assert errors == [0, 0, 1], f"cube_done errors {errors}, the third frame's first B failed"
    bench.check_clean()
    check_image(bench, first)
    check_image(bench, third)


@cocotb.test()
async def test_cut_frames(dut):
    """Frames dropped during acquisition end with FRAME_END after any position: even chirps
    still waiting for their partners at every TX count are written as half-received pairs,
    and the frames after them are written and read whole."""
    bench = Bench(dut, 22)
    await bench.start()
    rng = bench.rng
    # (N_s, N_l, N_tx, positions sent before FRAME_END, p_missing)
    plans = [(128, 33, 3, 33, 0.0), (128, 33, 3, 34, 0.0), (256, 40, 2, 23, 0.2),
             (128, 33, 3, 97, 0.0), (128, 32, 1, 0, 0.0), (200, 35, 3, 104, 0.1),
             (128, 32, 3, 95, 0.0), (128, 34, 2, 67, 0.0)]
    frames = []
    for index, (n_samples, n_loops, n_tx, cut, p_missing) in enumerate(plans):
        frames.append(CubeFrame(rng, index % NUM_CTX, index % 2, n_samples, n_loops, n_tx,
                                BASES, p_missing=p_missing, drop=True, cut=cut))
        frames.append(CubeFrame(rng, (index + 1) % NUM_CTX, (index + 1) % 2, 128, 33, 3,
                                BASES, p_missing=0.05))
    # a frame and its successor go through together, each in its own buffer
    for i in range(0, len(frames), 2):
        await write_and_read(bench, frames[i:i + 2])


@cocotb.test()
async def test_largest_size(dut):
    """512 x 256 x 3 with a few chirps, among them the last position, so the addresses of
    the far end of the cube are written and read."""
    bench = Bench(dut, 23, p_col_ready=1.0)
    await bench.start()
    rng = bench.rng
    got = {(0, 0), (17, 2), (128, 1), (129, 1), (254, 0), (255, 2)}
    frame = CubeFrame(rng, 3, 1, 512, 256, 3, (0xFF_FF00_0000, 0xFF_FFA0_0000),
                      received_only=got)
    bench.use_frame(frame)
    await write_frames(bench, [frame])
    bench.check_clean()
    check_image(bench, frame)
    await read_frame(bench, frame)


@cocotb.test()
async def test_memory_extremes(dut):
    """Memory that answers in the next cycles with every ready high, then a memory that
    takes a beat in seven cycles with a slow consumer, so staging slots, the job queue
    and the reorder buffer run both empty and full, also for a frame cut short."""
    bench = Bench(dut, 24, latency=(0, 3), p_ready=1.0, p_gap=0.0, p_col_ready=1.0)
    await bench.start()
    rng = bench.rng
    await write_and_read(bench, frame_list(rng, [(128, 33, 3), (256, 32, 2)]))
    bench.mem.p_ready = 0.15
    bench.p_col_ready = 0.3
    await write_and_read(bench, frame_list(rng, [(128, 35, 3), (128, 32, 1)]))
    # a frame cut with the even chirps of two TX waiting, in the slow memory
    cut = CubeFrame(rng, 2, 0, 128, 40, 3, BASES, p_missing=0.05, drop=True, cut=3 * 21 + 1)
    await write_and_read(bench, [cut, CubeFrame(rng, 3, 1, 256, 33, 2, BASES)])


async def soft_reset_as_ctl(bench, least=5):
    """Hold the soft reset as ctl does while the rest of the block is idle: at least five
    cycles, and until no AW is raised and no W beat or B response is owed."""
    m = bench.mem
    bench.soft_reset = 1
    bench.bin_queue = []
    held = 0
    while True:
        await bench.tick()
        held += 1
        quiet = (not m.b_queue and m.w_open is None and not m.aw_queue and not m.w_early
                 and not bench.status & 2)
        if held >= least and quiet:
            break
        assert held < 20_000, "write drain in a soft reset"
    bench.soft_reset = 0
    bench.bin_current = None


@cocotb.test()
async def test_soft_reset_short(dut):
    """Short soft resets with fast memory, in mid-frame and just after FRAME_END: nothing of
    the abandoned frame is written or reported after the soft reset, and fresh frames after
    it are written whole."""
    bench = Bench(dut, 19, latency=(4, 12))
    await bench.start()
    rng = bench.rng
    # (N_s, N_l, N_tx, chirps received before the stop or None for FRAME_END, bins or
    # cycles after that)
    plans = [(256, 32, 2, 4, 70), (128, 32, 1, None, 6), (256, 33, 3, 12, 150),
             (128, 34, 2, None, 40), (512, 32, 1, 6, 300), (128, 32, 3, None, 20),
             (128, 32, 3, 11, 90)]
    for trial, (n_samples, n_loops, n_tx, chirps, delay) in enumerate(plans):
        frame = CubeFrame(rng, trial % NUM_CTX, trial % 2, n_samples, n_loops, n_tx, BASES)
        bench.use_frame(frame)
        bench.queue_bins(frame)
        ends, sent = len(bench.frame_end_seen), bench.bins_sent
        if chirps is None:
            await bench.run_until(lambda: len(bench.frame_end_seen) > ends, 400_000, "FRAME_END")
            for _ in range(delay):
                await bench.tick()
        else:
            # the stop falls early in the write-out of the pair that the last chirp completed
            stop_at = sent + chirps * 4 * frame.n_r + delay
            await bench.run_until(lambda: bench.bins_sent >= stop_at, 400_000, "mid-frame")
        done = len(bench.cube_done)
        await soft_reset_as_ctl(bench)
        aws = bench.aw_count
        for _ in range(3000):
            await bench.tick()
        assert len(bench.cube_done) == done, \
            f"trial {trial}: cube_done of tag {bench.cube_done[-1][1]} after its soft reset"
        assert bench.aw_count == aws, \
            f"trial {trial}: {bench.aw_count - aws} AW of the abandoned frame after the soft reset"
    bench.mem.errors = [e for e in bench.mem.errors if e != "strobes off"]
    fresh = frame_list(rng, [(128, 33, 2), (256, 32, 1), (128, 32, 3), (200, 40, 2)])
    await write_and_read(bench, fresh)


@cocotb.test()
async def test_soft_reset_error(dut):
    """A write error of a frame that a soft reset abandons is not reported for the next one."""
    bench = Bench(dut, 20)
    await bench.start()
    rng = bench.rng
    m = bench.mem
    frame = CubeFrame(rng, 0, 0, 128, 32, 2, BASES)
    bench.use_frame(frame)
    bad = frame.addr(0, 0, 0) & ~0xFF
    m.b_err_addrs.add(bad)
    bench.queue_bins(frame)
    await bench.run_until(lambda: bench.bins_sent > 6000 and not m.b_queue
                          and bad in m.writes, 100_000, "the error response")
    bench.soft_reset = 1
    bench.bin_queue = []
    await bench.run_until(lambda: not m.b_queue and m.w_open is None and not m.aw_queue,
                          20_000, "write drain")
    for _ in range(100):
        await bench.tick()
    bench.soft_reset = 0
    bench.bin_current = None
    await bench.tick()
    assert not bench.cube_done, "cube_done during a soft reset"
    m.b_err_addrs.clear()
    m.errors = [e for e in m.errors if e != "strobes off"]
    await write_and_read(bench, frame_list(rng, [(128, 32, 1), (128, 33, 2)]))


@cocotb.test()
async def test_missing_run_resets(dut):
    """A soft reset and then a hardware reset while the writer is inside a MISSING run,
    each followed by frames with runs starting on odd and even loops, written whole."""
    bench = Bench(dut, 27, p_gap=0.0)
    await bench.start()
    rng = bench.rng
    running = dut.u_dut.u_wr.run_active_r
    for hard in (False, True):
        frame = CubeFrame(rng, 0, 0, 128, 32, 3, BASES,
                          missing={divmod(p, 3) for p in range(31, 70)})
        bench.use_frame(frame)
        bench.queue_bins(frame)
        await bench.run_until(lambda: int(running.value) == 1, 100_000, "a run in progress")
        if hard:
            await bench.hard_reset()
        else:
            await soft_reset_as_ctl(bench)
            bench.mem.errors = [e for e in bench.mem.errors if e != "strobes off"]
        assert int(running.value) == 0, "run still active after the reset"
        after = []
        for index, (start, count) in enumerate(((4, 5), (7, 7))):
            after.append(CubeFrame(rng, 1 + index, (1 + index) % 2, 128, 33, 3, BASES,
                                   missing={divmod(p, 3)
                                            for p in range(3 * start + index, 3 * start + index
                                                           + count)}))
        await write_and_read(bench, after)
    bench.check_clean()


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Hardware reset while one frame is written and another read, then new traffic at once."""
    bench = Bench(dut, 18)
    await bench.start()
    rng = bench.rng
    first = CubeFrame(rng, 0, 0, 128, 33, 2, BASES, p_missing=0.1)
    bench.use_frame(first)
    await write_frames(bench, [first])
    second = CubeFrame(rng, 1, 1, 256, 32, 3, BASES)
    bench.use_frame(second)
    bench.queue_bins(second)
    bench.start_read(first)
    await bench.run_until(lambda: bench.col_count > 3000 and bench.mem.r_bursts
                          and bench.mem.b_queue, 100_000, "traffic on both sides")
    await bench.hard_reset()
    bench.check_clean()
    frames = frame_list(rng, [(128, 32, 3), (129, 35, 1)])
    await write_and_read(bench, frames)


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
# A mutant run points these at a modified copy of the RTL and its own build folder
RTL_DIR = Path(os.environ.get("CUBE_RTL_DIR", ROOT))
BUILD = Path(os.environ.get("CUBE_BUILD_DIR", ROOT / "build" / "cube"))
RTL = ["rtl/tdbs_cube_pkg.sv", "rtl/tdbs_cube_wr_out.sv", "rtl/tdbs_cube_wr.sv",
       "rtl/tdbs_cube_rob.sv", "rtl/tdbs_cube_rd.sv", "rtl/tdbs_cube.sv"]


DMA_RTL = ["rtl/tdbs_dma_age.sv", "rtl/tdbs_dma_wr.sv", "rtl/tdbs_dma_rd.sv", "rtl/tdbs_dma_wbuf.sv",
           "rtl/tdbs_dma_out.sv", "rtl/tdbs_dma_ring.sv", "rtl/tdbs_dma.sv"]
DMA_TESTS = ["test_errors_and_drop", "test_flush", "test_read_rate"]


def run_bench(toplevel, rtl, build_dir, testcase):
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [RTL_DIR / f for f in rtl] + [Path(__file__).parent / f"{toplevel}.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel=toplevel, build_dir=build_dir,
              build_args=BUILD_ARGS, timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel=toplevel, test_module="dv.units.cube.test_cube",
                       build_dir=build_dir, test_dir=build_dir, seed=20261, testcase=testcase,
                       plusargs=["+verilator+rand+reset+2", "+verilator+seed+20261"],
                       results_xml=str(build_dir / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} {toplevel} tests failed"


def test_cube():
    """Every test on the unit with the memory model at its client ports."""
    run_bench("tb_cube", RTL, BUILD, os.environ.get("CUBE_TESTCASE") or None)


def test_cube_dma():
    """The interface tests again through tdbs_dma and its AXI4 master."""
    selected = os.environ.get("CUBE_TESTCASE")
    run_bench("tb_cube_dma", RTL + DMA_RTL, BUILD / "dma",
              [selected] if selected else DMA_TESTS)
