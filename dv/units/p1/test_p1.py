# =============================================================================
# test_p1.py : tdbs_dfft and tdbs_cfar against the pass-1 reference
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock
from dv.model import pass1
from dv.model.config import Config
from dv.model.fixed import log2q_array
from dv.units.p1.p1_ref import cfar, decision_list, dop_stream, doppler, next_pow2

NUM_CTX = 4
TBL_DWIN = 1
N_R = 128
WATCHDOG = 400_000


# =============================================================================
# Frames
# =============================================================================
class Frame:
    """One pass-1 frame: a random cube with a few strong targets."""

    def __init__(self, rng, tag, n_l, n_tx, scale, bank, guard, rank, os_alpha, ca_alpha,
                 amplitude=3000, targets=4, target_amplitude=12000):
        self.tag = tag
        self.n_l = n_l
        self.n_tx = n_tx
        self.n_ch = 4 * n_tx
        self.n_d = next_pow2(n_l)
        self.scale = scale
        self.bank = bank
        self.guard = guard
        self.rank = rank
        self.os_alpha = os_alpha
        self.ca_alpha = ca_alpha
        gen = np.random.default_rng(rng.randrange(1 << 30))
        shape = (N_R, n_l, self.n_ch)
        re = gen.integers(-amplitude, amplitude + 1, size=shape).astype(np.float64)
        im = gen.integers(-amplitude, amplitude + 1, size=shape).astype(np.float64)
        loops = np.arange(n_l)
        for _ in range(targets):
            r = int(gen.integers(N_R))
            freq = float(gen.uniform(-0.5, 0.5))
            phase = gen.uniform(0, 2 * np.pi, size=self.n_ch)
            tone = target_amplitude * np.exp(1j * (2 * np.pi * freq * loops[:, None] + phase))
            re[r] += tone.real
            im[r] += tone.imag
        self.re = np.clip(np.round(re), -32768, 32767).astype(np.int64)
        self.im = np.clip(np.round(im), -32768, 32767).astype(np.int64)

    @property
    def log2_nd(self):
        return self.n_d.bit_length() - 1

    def inputs(self):
        """col_smp_t payloads in section 8.1 order."""
        words = ((self.im & 0xFFFF) << 16) | (self.re & 0xFFFF)
        items = []
        for col in range(N_R // 8):
            for loop in range(self.n_d):
                for rsub in range(4):
                    for ch in range(self.n_ch):
                        if loop < self.n_l:
                            lane0 = int(words[8 * col + rsub, loop, ch])
                            lane1 = int(words[8 * col + 4 + rsub, loop, ch])
                        else:
                            lane0 = lane1 = 0
                        first = int(loop == 0 and rsub == 0 and ch == 0)
                        last = int(loop == self.n_d - 1 and rsub == 3 and ch == self.n_ch - 1)
                        items.append((self.tag, col, loop, rsub, ch, first, last, lane0, lane1))
        return items

    def expected(self, windows):
        """Expected streams and reports from the project's reference model.

        The test's own reference, written from the specification, must agree
        with the model on every value.
        """
        cfg = Config(n_s=N_R, n_l=self.n_l, n_tx=self.n_tx, dfft_scale=self.scale,
                     cfar_guard=self.guard, cfar_rank=self.rank, cfar_os_alpha=self.os_alpha,
                     cfar_ca_alpha=self.ca_alpha, doppler_window=list(windows[self.bank]))
        cube_re = np.zeros((N_R, self.n_d, self.n_ch), dtype=np.int64)
        cube_im = np.zeros((N_R, self.n_d, self.n_ch), dtype=np.int64)
        cube_re[:, :self.n_l] = self.re
        cube_im[:, :self.n_l] = self.im
        y_re, y_im, sat = pass1.dfft(cfg, cube_re, cube_im)
        power = log2q_array(pass1.nci(y_re, y_im))
        kept, _, over = pass1.cfar(cfg, power)
        decisions = decision_list(power, kept)

        own_re, own_im, own_sat = doppler(self.re, self.im, windows[self.bank], self.n_d,
                                          self.scale)
        own_decisions, own_kept, own_over = cfar(own_re, own_im, self.guard, self.rank,
                                                 self.os_alpha, self.ca_alpha)
        assert np.array_equal(own_re, y_re) and np.array_equal(own_im, y_im)
        assert min(own_sat, 0xFFFF) == sat
        assert own_decisions == decisions and own_over == over

        dops = [(self.tag,) + item for item in dop_stream(y_re, y_im)]
        decs = [(self.tag,) + item for item in decisions]
        # DET_OVER is a 16-bit count
        return (dops, decs, (self.tag, sat),
                (self.tag, int(np.count_nonzero(kept)), min(over, 0xFFFF)))


# =============================================================================
# Bench
# =============================================================================
class P1Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.windows = [[0] * 256, [0] * 256]
        self.ctx = [dict(ntx=1, nr=7, nd=5, scale=0, bank=0, rank=1, guard=0, os=0, ca=0)
                    for _ in range(NUM_CTX)]
        self.dops = []
        self.decs = []
        self.sats = []
        self.stats = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for name in ("i_soft_reset", "i_flush", "i_tbl_wr_valid", "i_refresh_valid",
                     "i_col_valid", "i_dbf_ready", "i_dec_ready"):
            getattr(dut, name).value = 0
        self.write_ctx()
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def write_ctx(self):
        dut = self.dut
        fields = [("i_ctx_ntx", "ntx", 2), ("i_ctx_log2_nr", "nr", 4),
                  ("i_ctx_log2_nd", "nd", 4), ("i_ctx_scale", "scale", 8),
                  ("i_ctx_bank", "bank", 1), ("i_ctx_rank", "rank", 5),
                  ("i_ctx_guard", "guard", 2), ("i_ctx_os_alpha", "os", 16),
                  ("i_ctx_ca_alpha", "ca", 16)]
        for port, key, width in fields:
            value = 0
            for tag in range(NUM_CTX):
                value |= (self.ctx[tag][key] & ((1 << width) - 1)) << (tag * width)
            getattr(dut, port).value = value

    def set_frame_ctx(self, frame):
        self.ctx[frame.tag] = dict(ntx=frame.n_tx, nr=N_R.bit_length() - 1, nd=frame.log2_nd,
                                   scale=frame.scale, bank=frame.bank, rank=frame.rank,
                                   guard=frame.guard, os=frame.os_alpha, ca=frame.ca_alpha)
        self.write_ctx()

    async def load_window(self, bank, values):
        dut = self.dut
        for index, value in enumerate(values):
            dut.i_tbl_wr_valid.value = 1
            dut.i_tbl_sel.value = TBL_DWIN
            dut.i_tbl_bank.value = bank
            dut.i_tbl_index.value = index
            dut.i_tbl_data.value = int(value) & 0xFFFF
            await FallingEdge(dut.i_clk)
        dut.i_tbl_wr_valid.value = 0
        self.windows[bank] = [int(v) for v in values]

    def drive_input(self, item):
        dut = self.dut
        if item is None:
            dut.i_col_valid.value = 0
            return
        tag, col, loop, rsub, ch, first, last, lane0, lane1 = item
        dut.i_col_valid.value = 1
        dut.i_col_tag.value = tag
        dut.i_col_col.value = col
        dut.i_col_loop.value = loop
        dut.i_col_rsub.value = rsub
        dut.i_col_ch.value = ch
        dut.i_col_first.value = first
        dut.i_col_last.value = last
        dut.i_col_lane0.value = lane0
        dut.i_col_lane1.value = lane1

    def read_dop(self):
        dut = self.dut
        return (int(dut.o_dop_tag.value), int(dut.o_dop_col.value), int(dut.o_dop_dop.value),
                int(dut.o_dop_rsub.value), int(dut.o_dop_ch.value), int(dut.o_dop_first.value),
                int(dut.o_dop_last.value), int(dut.o_dop_lane0.value),
                int(dut.o_dop_lane1.value))

    def read_dec(self):
        dut = self.dut
        return (int(dut.o_dec_tag.value), int(dut.o_dec_range.value), int(dut.o_dec_dop.value),
                int(dut.o_dec_power.value), int(dut.o_dec_det.value), int(dut.o_dec_last.value))

    def sample_events(self):
        dut = self.dut
        if int(dut.o_sat_valid.value):
            self.sats.append((int(dut.o_sat_tag.value), int(dut.o_sat_count.value)))
        if int(dut.o_stat_valid.value):
            self.stats.append((int(dut.o_stat_tag.value), int(dut.o_stat_det_count.value),
                               int(dut.o_stat_det_over.value)))

    async def run(self, inputs, n_decs, p_valid=1.0, p_dop=1.0, p_dec=1.0, hook=None,
                  n_stats=None):
        """Stream `inputs` until n_decs decisions and the frame reports have arrived.

        Every cycle starts at a falling edge: inputs are driven, the registered
        ready and valid outputs are read, and the transfers of the coming
        rising edge are recorded one edge later. A hook returning True stops
        the run at the start of a cycle.
        """
        dut = self.dut
        inputs = iter(inputs)
        current = next(inputs, None)
        dec_start = len(self.decs)
        stat_start = len(self.stats)
        cycles = 0
        held = False
        while (len(self.decs) - dec_start < n_decs or current is not None
               or (n_stats is not None and len(self.stats) - stat_start < n_stats)):
            cycles += 1
            self.cycle += 1
            assert cycles < WATCHDOG, "pass-1 stream stalled"
            if hook is not None and hook(self, cycles):
                return cycles
            self.sample_events()

            # valid holds until the transfer
            offered = current is not None and (held or self.rng.random() < p_valid)
            self.drive_input(current if offered else None)
            in_fire = offered and bool(int(dut.o_col_ready.value))
            held = offered and not in_fire

            dbf_ready = self.rng.random() < p_dop
            dut.i_dbf_ready.value = int(dbf_ready)
            dop_fire = (dbf_ready and bool(int(dut.o_dop_valid.value))
                        and bool(int(dut.o_cfar_ready.value)))
            dop = self.read_dop() if dop_fire else None

            dec_ready = self.rng.random() < p_dec
            dut.i_dec_ready.value = int(dec_ready)
            dec_fire = dec_ready and bool(int(dut.o_dec_valid.value))
            dec = self.read_dec() if dec_fire else None

            await FallingEdge(dut.i_clk)
            if in_fire:
                current = next(inputs, None)
            if dop_fire:
                self.dops.append(dop)
            if dec_fire:
                self.decs.append(dec)
        dut.i_col_valid.value = 0
        dut.i_dbf_ready.value = 0
        dut.i_dec_ready.value = 0
        return cycles

    async def settle(self, cycles=8):
        for _ in range(cycles):
            self.sample_events()
            await FallingEdge(self.dut.i_clk)


def compare(name, got, expected, fmt=str):
    assert len(got) == len(expected), f"{name}: {len(got)} items, expected {len(expected)}"
    for index, (g, e) in enumerate(zip(got, expected)):
        if g != e:
            raise AssertionError(f"{name} {index}: got {fmt(g)}, expected {fmt(e)}")


def fmt_dop(item):
    tag, col, dop, rsub, ch, first, last, lane0, lane1 = item
    return (f"tag={tag} col={col} dop={dop} rsub={rsub} ch={ch} first={first} last={last} "
            f"lane0={lane0:08x} lane1={lane1:08x}")


async def run_frames(bench, frames, p_valid=1.0, p_dop=1.0, p_dec=1.0, hook=None):
    """Stream frames back to back and check every output bit for bit."""
    inputs = []
    exp_dops, exp_decs, exp_sats, exp_stats = [], [], [], []
    for frame in frames:
        inputs.extend(frame.inputs())
        dops, decs, sat, stat = frame.expected(bench.windows)
        exp_dops.extend(dops)
        exp_decs.extend(decs)
        exp_sats.append(sat)
        exp_stats.append(stat)
    dop_start, dec_start = len(bench.dops), len(bench.decs)
    sat_start, stat_start = len(bench.sats), len(bench.stats)
    cycles = await bench.run(inputs, len(exp_decs), p_valid, p_dop, p_dec, hook,
                             n_stats=len(frames))
    await bench.settle()
    compare("dop", bench.dops[dop_start:], exp_dops, fmt_dop)
    compare("decision", bench.decs[dec_start:], exp_decs)
    assert bench.sats[sat_start:] == exp_sats, f"sat {bench.sats[sat_start:]} != {exp_sats}"
    assert bench.stats[stat_start:] == exp_stats, f"stat {bench.stats[stat_start:]} != {exp_stats}"
    detections = sum(stat[1] for stat in exp_stats)
    bench.dut._log.info(f"{len(frames)} frames, {len(inputs)} inputs, {detections} detections, "
                        f"{cycles} cycles")
    return cycles


def random_window(rng, peak=32767):
    gen = np.random.default_rng(rng.randrange(1 << 30))
    return gen.integers(-peak - 1, peak + 1, size=256)


def hann_window():
    n = np.arange(256)
    return np.round(32767 * (0.5 - 0.5 * np.cos(2 * np.pi * (n + 0.5) / 256))).astype(np.int64)


# =============================================================================
# Tests
# =============================================================================
# (N_l, N_tx, scale, guard, rank, OS alpha, CA alpha)
SIZES = [
    (32, 1, 0x1F, 1, 18, 0x300, 0x300),
    (33, 2, 0x3F, 3, 24, 0x100, 0x080),
    (64, 3, 0x00, 0, 1, 0x000, 0x000),
    (64, 1, 0x2A, 2, 12, 0x200, 0x180),
    (128, 2, 0x7F, 1, 20, 0x300, 0x300),
    (256, 1, 0xFF, 2, 16, 0x280, 0x200),
]


def make_frame(rng, index, n_l, n_tx, scale, guard, rank, os_alpha, ca_alpha, **kwargs):
    return Frame(rng, index % NUM_CTX, n_l, n_tx, scale, index % 2, guard, rank, os_alpha,
                 ca_alpha, **kwargs)


@cocotb.test()
async def test_sizes_random_stalls(dut):
    """Every Doppler size and TX count, random input gaps and output stalls."""
    rng = random.Random(11)
    bench = P1Bench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    await bench.load_window(1, random_window(rng))
    for index, size in enumerate(SIZES):
        frame = make_frame(rng, index, *size)
        bench.set_frame_ctx(frame)
        await run_frames(bench, [frame], p_valid=0.8, p_dop=0.85, p_dec=0.8)


@cocotb.test()
async def test_back_to_back_full_rate(dut):
    """Frames back to back at two samples a cycle; the input must never wait inside a frame."""
    rng = random.Random(12)
    bench = P1Bench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    await bench.load_window(1, hann_window())
    frames = []
    for index, size in enumerate([SIZES[0], SIZES[2], SIZES[1]]):
        frame = make_frame(rng, index, *size)
        bench.set_frame_ctx(frame)
        frames.append(frame)
    cycles = await run_frames(bench, frames)
    samples = sum(N_R // 8 * f.n_d * 16 * f.n_tx for f in frames)
    # per frame: setup, SDF drain (one column) and the last CFAR block ends
    allowance = sum(f.n_d * 16 * f.n_tx + 12 * (f.n_d + 30) + 200 for f in frames)
    assert cycles <= samples + allowance, f"{cycles} cycles for {samples} samples"


@cocotb.test()
async def test_saturation_and_cap(dut):
    """Full-scale input without scaling saturates; a flat CFAR rule hits the detection cap."""
    rng = random.Random(13)
    bench = P1Bench(dut, rng)
    await bench.start()
    await bench.load_window(0, random_window(rng))
    await bench.load_window(1, hann_window())
    frame = Frame(rng, 2, 64, 2, 0x00, 0, 0, 24, 0, 0, amplitude=32767, targets=0)
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dop=0.9, p_dec=0.9)
    assert bench.sats[-1][1] > 0, "no saturation counted"
    frame = Frame(rng, 3, 32, 1, 0x1F, 1, 0, 1, 0, 0, targets=0)
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dop=0.9, p_dec=0.9)
    assert bench.stats[-1][2] > 0, "detection cap not reached"


@cocotb.test()
async def test_flush_and_refresh(dut):
    """A flush in mid-frame leaves both units idle; a refreshed window bank is used next."""
    rng = random.Random(14)
    bench = P1Bench(dut, rng)
    await bench.start()
    await bench.load_window(0, random_window(rng))
    await bench.load_window(1, hann_window())
    frame = make_frame(rng, 0, *SIZES[3])
    bench.set_frame_ctx(frame)

    def flush_hook(bench, cycles):
        return cycles == 3000

    await bench.run(frame.inputs(), 1 << 30, p_valid=0.9, hook=flush_hook)
    dut.i_flush.value = 1
    for _ in range(40):
        dut.i_col_valid.value = int(rng.random() < 0.5)
        dut.i_dbf_ready.value = int(rng.random() < 0.5)
        dut.i_dec_ready.value = int(rng.random() < 0.5)
        await FallingEdge(dut.i_clk)
    assert int(dut.o_dfft_idle.value) and int(dut.o_cfar_idle.value), "not idle under flush"
    assert not int(dut.o_dop_valid.value) and not int(dut.o_dec_valid.value)
    dut.i_flush.value = 0
    dut.i_col_valid.value = 0
    await bench.settle()

    # copy bank 1 (Hann) into bank 0 while idle, then run a frame from bank 0
    dut.i_refresh_valid.value = 1
    dut.i_refresh_bank.value = 0
    await FallingEdge(dut.i_clk)
    dut.i_refresh_valid.value = 0
    await FallingEdge(dut.i_clk)
    busy = 0
    while int(dut.o_refresh_busy.value):
        busy += 1
        assert busy < 1000, "refresh does not end"
        await FallingEdge(dut.i_clk)
    bench.windows[0] = list(bench.windows[1])
    bench.dops.clear()
    bench.decs.clear()
    frame = make_frame(rng, 1, *SIZES[0])
    frame.bank = 0
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dop=0.9, p_dec=0.9)


# =============================================================================
# pytest entry
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "p1" / "sim"
RTL = ["rtl/tdbs_dfft_twiddle_rom.sv", "rtl/tdbs_dfft_stage.sv", "rtl/tdbs_dfft_window.sv",
       "rtl/tdbs_dfft_out.sv", "rtl/tdbs_dfft.sv", "rtl/tdbs_cfar.sv",
       "rtl/tdbs_cfar_order.sv"]
SEED = 7411


def test_p1():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / f for f in RTL] + [Path(__file__).parent / "tb_p1.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_p1", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_p1", test_module="dv.units.p1.test_p1",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("P1_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} pass-1 tests failed"


@cocotb.test()
async def test_window_saturation(dut):
    """Only -1 times -1 overflows the window product, and it saturates to the largest value."""
    rng = random.Random(15)
    bench = P1Bench(dut, rng)
    await bench.start()
    await bench.load_window(0, np.full(256, -32768, dtype=np.int64))
    await bench.load_window(1, hann_window())
    frame = make_frame(rng, 0, 32, 1, 0xFF, 1, 18, 0x300, 0x300)
    frame.re[::5, ::3] = -32768
    frame.im[::7, 1::4] = -32768
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dop=0.9, p_dec=0.9)
    assert bench.sats[-1][1] > 0, "no window saturation counted"
