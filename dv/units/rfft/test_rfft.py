# =============================================================================
# test_rfft.py : tdbs_rfft against the bit-accurate range FFT model
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock
from dv.model.fft import fft_fixed
from dv.model.fixed import SatCounter, bitrev

TOK_DATA = 0
TOK_MISSING = 2
TOK_FRAME_END = 3
NUM_CTX = 4
NS_W = 10
SCALE_W = 9
TBL_RWIN = 0
WATCHDOG = 400_000


def next_pow2(n):
    return 1 << (int(n) - 1).bit_length()


def pack16(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# =============================================================================
# Frames and their expected output
# =============================================================================
class Frame:
    """One frame of one tag: chirps of four RX blocks, MISSING tokens, FRAME_END."""

    def __init__(self, rng, tag, n_samples, scale, bank, chirps, amplitude, missing=0.2,
                 drop=False):
        self.tag = tag
        self.n_samples = n_samples
        self.scale = scale
        self.bank = bank
        self.n_fft = next_pow2(n_samples)
        self.items = []
        self.blocks = []
        loop = 0
        for _ in range(chirps or 0):
            tx = rng.randrange(3)
            if rng.random() < missing:
                self.run(loop, tx, rng.randrange(1, 769))
            self.chirp(rng, loop, tx, amplitude)
            loop = (loop + 1) % 256
        if chirps is not None:
            self.end(drop)

    def chirp(self, rng, loop, tx, amplitude):
        x = rng_block(rng, 4, self.n_samples, amplitude)
        for rx in range(4):
            self.items.append(("blk", len(self.blocks)))
            self.blocks.append((loop, tx, rx, x[0][rx], x[1][rx]))

    def run(self, loop, tx, count):
        """A MISSING token standing for `count` positions."""
        self.items.append(("tok", TOK_MISSING, self.tag, loop, tx, 0, count))

    def end(self, drop=False):
        self.items.append(("tok", TOK_FRAME_END, self.tag, 0, 0, int(drop), 0))

    def expected(self, windows):
        """(stream items, saturation count) from the model."""
        counter = SatCounter()
        x_re = np.array([b[3] for b in self.blocks], dtype=np.int64).reshape(-1, self.n_samples)
        x_im = np.array([b[4] for b in self.blocks], dtype=np.int64).reshape(-1, self.n_samples)
        if len(self.blocks):
            out_re, out_im = fft_fixed(x_re, x_im, windows[self.bank], self.n_fft, self.scale,
                                       counter)
        bits = self.n_fft.bit_length() - 1
        stream = []
        for item in self.items:
            if item[0] == "tok":
                # a run's position count rides in sample[9:0]
                _, kind, tag, loop, tx, drop, count = item
                stream.append((kind, tag, loop, tx, 0, 0, 0, count, drop))
                continue
            index = item[1]
            loop, tx, rx = self.blocks[index][:3]
            for p in range(self.n_fft):
                k = bitrev(p, bits)
                stream.append((TOK_DATA, self.tag, loop, tx, rx, k, int(p == self.n_fft - 1),
                               pack16(out_re[index][k], out_im[index][k]), 0))
        return stream, min(counter.count, 0xFFFF)

    def inputs(self):
        """Input items in stream order as dictionaries of port values."""
        for item in self.items:
            if item[0] == "tok":
                _, kind, tag, loop, tx, drop, count = item
                yield dict(kind=kind, tag=tag, loop=loop, tx=tx, rx=0, index=count, last=0,
                           sample=0, drop=drop)
                continue
            loop, tx, rx, x_re, x_im = self.blocks[item[1]]
            for i in range(self.n_samples):
                yield dict(kind=TOK_DATA, tag=self.tag, loop=loop, tx=tx, rx=rx, index=i,
                           last=int(i == self.n_samples - 1), sample=pack16(x_re[i], x_im[i]),
                           drop=0)


def rng_block(rng, blocks, n_samples, amplitude):
    gen = np.random.default_rng(rng.randrange(1 << 30))
    lo, hi = amplitude
    return (gen.integers(lo, hi + 1, size=(blocks, n_samples)),
            gen.integers(lo, hi + 1, size=(blocks, n_samples)))


# =============================================================================
# Bench
# =============================================================================
class RfftBench:
    """Drives both streams at the falling edge and records every transfer."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.samples = [512] * NUM_CTX
        self.scales = [0] * NUM_CTX
        self.banks = [0] * NUM_CTX
        self.windows = [np.zeros(512, dtype=np.int64), np.zeros(512, dtype=np.int64)]
        self.received = []
        self.sats = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for name in ("i_soft_reset", "i_tbl_wr_valid", "i_tbl_sel", "i_tbl_bank", "i_tbl_index",
                     "i_tbl_data", "i_refresh_valid", "i_refresh_bank", "i_smp_valid",
                     "i_bin_ready", "i_smp_kind", "i_smp_tag", "i_smp_loop", "i_smp_tx",
                     "i_smp_rx", "i_smp_index", "i_smp_last", "i_smp_sample", "i_smp_drop"):
            getattr(dut, name).value = 0
        self.apply_ctx()
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def set_ctx(self, tag, n_samples, scale, bank):
        self.samples[tag] = n_samples
        self.scales[tag] = scale
        self.banks[tag] = bank
        self.apply_ctx()

    def apply_ctx(self):
        dut = self.dut
        dut.i_ctx_samples.value = sum(s << (NS_W * t) for t, s in enumerate(self.samples))
        dut.i_ctx_scale.value = sum(s << (SCALE_W * t) for t, s in enumerate(self.scales))
        dut.i_ctx_bank.value = sum(b << t for t, b in enumerate(self.banks))

    async def load_window(self, bank, values):
        dut = self.dut
        self.windows[bank] = np.array(values, dtype=np.int64)
        for index, value in enumerate(values):
            dut.i_tbl_wr_valid.value = 1
            dut.i_tbl_sel.value = TBL_RWIN
            dut.i_tbl_bank.value = bank
            dut.i_tbl_index.value = index
            dut.i_tbl_data.value = int(value) & 0xFFFF
            await FallingEdge(dut.i_clk)
        dut.i_tbl_wr_valid.value = 0
        await FallingEdge(dut.i_clk)

    def drive_input(self, item):
        dut = self.dut
        if item is None:
            dut.i_smp_valid.value = 0
            return
        dut.i_smp_valid.value = 1
        dut.i_smp_kind.value = item["kind"]
        dut.i_smp_tag.value = item["tag"]
        dut.i_smp_loop.value = item["loop"]
        dut.i_smp_tx.value = item["tx"]
        dut.i_smp_rx.value = item["rx"]
        dut.i_smp_index.value = item["index"]
        dut.i_smp_last.value = item["last"]
        dut.i_smp_sample.value = item["sample"]
        dut.i_smp_drop.value = item["drop"]

    def read_output(self):
        dut = self.dut
        return (int(dut.o_bin_kind.value), int(dut.o_bin_tag.value), int(dut.o_bin_loop.value),
                int(dut.o_bin_tx.value), int(dut.o_bin_rx.value), int(dut.o_bin_bin.value),
                int(dut.o_bin_last.value), int(dut.o_bin_sample.value),
                int(dut.o_bin_drop.value))

    async def run(self, inputs, n_expected, p_valid=0.7, p_ready=0.7, hook=None):
        """Stream `inputs` and collect until n_expected outputs have arrived."""
        dut = self.dut
        inputs = iter(inputs)
        current = next(inputs, None)
        offered = False
        out_valid = False
        out_ready = False
        out_data = None
        start = len(self.received)
        cycles = 0
        while len(self.received) - start < n_expected or current is not None:
            cycles += 1
            self.cycle += 1
            assert cycles < WATCHDOG, "rfft stream stalled"
            if hook is not None:
                await hook(self, cycles)

            # transfers of the edge just passed
            if offered and in_ready:
                current = next(inputs, None)
            if out_valid and out_ready:
                self.received.append(out_data)
            if int(dut.o_sat_valid.value):
                self.sats.append((int(dut.o_sat_tag.value), int(dut.o_sat_count.value)))

            # this cycle; an offer holds until it is taken
            held = offered and not in_ready
            offered = current is not None and (held or self.rng.random() < p_valid)
            self.drive_input(current if offered else None)
            in_ready = int(dut.o_smp_ready.value)
            out_valid = bool(int(dut.o_bin_valid.value))
            out_data = self.read_output() if out_valid else None
            out_ready = self.rng.random() < p_ready
            dut.i_bin_ready.value = int(out_ready)
            await FallingEdge(dut.i_clk)
        dut.i_smp_valid.value = 0
        dut.i_bin_ready.value = 0
        # the saturation report trails the FRAME_END transfer by a cycle
        for _ in range(3):
            if int(dut.o_sat_valid.value):
                self.sats.append((int(dut.o_sat_tag.value), int(dut.o_sat_count.value)))
            await FallingEdge(dut.i_clk)
        return cycles

    def check(self, frames, got, sats):
        expected = []
        expected_sats = []
        for frame in frames:
            stream, count = frame.expected(self.windows)
            expected.extend(stream)
            expected_sats.append((frame.tag, count))
        assert len(got) == len(expected), f"{len(got)} outputs, expected {len(expected)}"
        for index, (g, e) in enumerate(zip(got, expected)):
            if g != e:
                raise AssertionError(f"output {index}: got {fmt(g)}, expected {fmt(e)}")
        assert sats == expected_sats, f"saturation reports {sats}, expected {expected_sats}"


def fmt(item):
    kind, tag, loop, tx, rx, k, last, sample, drop = item
    return (f"kind={kind} tag={tag} loop={loop} tx={tx} rx={rx} bin={k} last={last} "
            f"re={signed16(sample)} im={signed16(sample >> 16)} drop={drop}")


def random_window(rng, peak=32767):
    gen = np.random.default_rng(rng.randrange(1 << 30))
    return gen.integers(-peak - 1, peak + 1, size=512)


def hann_window():
    n = np.arange(512)
    return np.round(32767 * (0.5 - 0.5 * np.cos(2 * np.pi * (n + 0.5) / 512))).astype(np.int64)


async def stream_frames(bench, frames, p_valid, p_ready, hook=None):
    inputs = [item for frame in frames for item in frame.inputs()]
    n_expected = sum(len(frame.expected(bench.windows)[0]) for frame in frames)
    start = len(bench.received)
    sat_start = len(bench.sats)
    cycles = await bench.run(inputs, n_expected, p_valid, p_ready, hook)
    bench.check(frames, bench.received[start:], bench.sats[sat_start:])
    return cycles


# =============================================================================
# Tests
# =============================================================================
SIZES = [
    (128, 0x07F), (128, 0x000), (128, 0x055),
    (200, 0x0FF), (200, 0x0AA),
    (256, 0x0FF), (256, 0x00F), (256, 0x000),
    (300, 0x1FF), (300, 0x0F0),
    (512, 0x1FF), (512, 0x155), (512, 0x000),
]


@cocotb.test()
async def test_sizes_and_schedules(dut):
    """Every size and several scaling schedules, random stalls, full-scale input."""
    rng = random.Random(101)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    await bench.load_window(1, random_window(rng))
    frames = []
    for index, (n_samples, scale) in enumerate(SIZES):
        tag = index % NUM_CTX
        bank = index % 2
        bench.set_ctx(tag, n_samples, scale, bank)
        amplitude = (-32768, 32767) if index % 3 else (-2000, 2000)
        frame = Frame(rng, tag, n_samples, scale, bank, chirps=2, amplitude=amplitude,
                      drop=index == 4)
        await stream_frames(bench, [frame], p_valid=0.7, p_ready=0.7)
        frames.append(frame)
    dut._log.info("%d sizes and schedules bit exact", len(SIZES))


@cocotb.test()
async def test_back_to_back_frames(dut):
    """Frames of different tags in flight together, sizes changing between them."""
    rng = random.Random(202)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, random_window(rng, 20000))
    await bench.load_window(1, hann_window())
    batches = [[(0, 512, 0x1FF, 0), (1, 512, 0x1FF, 1), (2, 300, 0x1FF, 1), (3, 300, 0x1FF, 0)],
               [(0, 128, 0x07F, 1), (1, 200, 0x0FF, 0), (2, 200, 0x0FF, 0), (3, 512, 0x1F0, 1)]]
    for p_valid, p_ready in ((1.0, 1.0), (0.5, 0.9), (0.9, 0.4)):
        for plan in batches:
            frames = []
            for tag, n_samples, scale, bank in plan:
                bench.set_ctx(tag, n_samples, scale, bank)
                frames.append(Frame(rng, tag, n_samples, scale, bank, chirps=2,
                                    amplitude=(-32768, 32767), missing=0.5))
            await stream_frames(bench, frames, p_valid, p_ready)


@cocotb.test()
async def test_numpy_bound(dut):
    """All scale bits set: within 3 LSB of numpy.fft.fft(a_0) / (4 N_r)."""
    rng = random.Random(303)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, [8192] * 512)
    for n_samples in (128, 200, 256, 512):
        n_fft = next_pow2(n_samples)
        scale = (1 << (n_fft.bit_length() - 1)) - 1
        bench.set_ctx(0, n_samples, scale, 0)
        frame = Frame(rng, 0, n_samples, scale, 0, chirps=2, amplitude=(-16384, 16383),
                      missing=0.0)
        start = len(bench.received)
        await stream_frames(bench, [frame], p_valid=0.8, p_ready=0.8)
        got = [item for item in bench.received[start:] if item[0] == TOK_DATA]
        worst = 0
        for index, (_, _, _, x_re, x_im) in enumerate(frame.blocks):
            a = np.zeros(n_fft, dtype=np.complex128)
            a[:n_samples] = np.asarray(x_re) + 1j * np.asarray(x_im)
            ref = np.fft.fft(a) / (4 * n_fft)
            for item in got[index * n_fft:(index + 1) * n_fft]:
                k, sample = item[5], item[7]
                worst = max(worst, abs(signed16(sample) - ref[k].real),
                            abs(signed16(sample >> 16) - ref[k].imag))
        dut._log.info("N_s=%d worst error %.3f LSB", n_samples, worst)
        assert worst <= 3.0, f"N_s={n_samples}: {worst:.3f} LSB from numpy"


@cocotb.test()
async def test_throughput(dut):
    """One sample a cycle with the input always valid and the output always ready."""
    rng = random.Random(404)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    for n_samples in (512, 256, 128):
        bench.set_ctx(1, n_samples, 0x0FF, 0)
        frame = Frame(rng, 1, n_samples, 0x0FF, 0, chirps=6, amplitude=(-8000, 8000),
                      missing=0.0)
        cycles = await stream_frames(bench, [frame], p_valid=1.0, p_ready=1.0)
        blocks = len(frame.blocks)
        bound = blocks * n_samples + 2 * n_samples + 64
        dut._log.info("N_s=%d: %d blocks in %d cycles (bound %d)", n_samples, blocks, cycles,
                      bound)
        assert cycles <= bound, f"N_s={n_samples}: {cycles} cycles for {blocks} blocks"


@cocotb.test()
async def test_missing_runs(dut):
    """MISSING runs of any length take one output cycle each, also a trailing run, FRAME_END
    and the next frame's leading run while a transform is in the pipeline."""
    rng = random.Random(808)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    for n_samples in (128, 512):
        bench.set_ctx(0, n_samples, 0x0FF, 0)
        bench.set_ctx(1, n_samples, 0x0FF, 0)
        first = Frame(rng, 0, n_samples, 0x0FF, 0, chirps=None, amplitude=(-8000, 8000))
        second = Frame(rng, 1, n_samples, 0x0FF, 0, chirps=None, amplitude=(-8000, 8000))
        for loop, count in ((0, 0), (1, 0), (2, 16), (18, 0), (19, 5), (24, 0)):
            if count:
                first.run(loop, 0, count)
            else:
                first.chirp(rng, loop, 0, (-8000, 8000))
        first.run(25, 0, 7)
        first.end()
        second.run(0, 0, 16)
        for loop in range(16, 20):
            second.chirp(rng, loop, 0, (-8000, 8000))
        second.run(20, 0, 235)
        second.chirp(rng, 255, 0, (-8000, 8000))
        second.end()
        cycles = await stream_frames(bench, [first, second], p_valid=1.0, p_ready=1.0)
        blocks = len(first.blocks) + len(second.blocks)
        tokens = sum(item[0] == "tok" for f in (first, second) for item in f.items)
        bound = blocks * n_samples + 2 * n_samples + tokens + 64
        dut._log.info("N_s=%d: %d blocks and %d tokens in %d cycles (bound %d)", n_samples,
                      blocks, tokens, cycles, bound)
        assert cycles <= bound, f"N_s={n_samples}: {cycles} cycles, bound {bound}"


@cocotb.test()
async def test_window_refresh(dut):
    """Refresh of bank 1 from bank 0 while bank 0 is read, then a frame on bank 1."""
    rng = random.Random(505)
    bench = RfftBench(dut, rng)
    await bench.start()
    window = random_window(rng, 30000)
    await bench.load_window(0, window)
    await bench.load_window(1, random_window(rng))
    for n_samples, p_valid in ((512, 1.0), (200, 0.9)):
        seen = {"busy": False, "done": None}

        async def refresh_hook(bench, cycle):
            dut = bench.dut
            dut.i_refresh_valid.value = int(cycle == 300)
            dut.i_refresh_bank.value = 1
            if cycle > 301 and int(dut.o_refresh_busy.value):
                seen["busy"] = True
            if seen["busy"] and seen["done"] is None and not int(dut.o_refresh_busy.value):
                seen["done"] = cycle

        bench.set_ctx(0, n_samples, 0x1FF, 0)
        frame = Frame(rng, 0, n_samples, 0x1FF, 0, chirps=4, amplitude=(-30000, 30000))
        await stream_frames(bench, [frame], p_valid, 1.0, refresh_hook)
        assert seen["busy"], "refresh never busy"
        assert seen["done"] is not None, "refresh did not finish within the frame"
        dut._log.info("N_s=%d refresh done after %d cycles", n_samples, seen["done"] - 300)
        bench.windows[1] = np.array(window, dtype=np.int64)
        bench.set_ctx(1, n_samples, 0x1FF, 1)
        frame = Frame(rng, 1, n_samples, 0x1FF, 1, chirps=1, amplitude=(-30000, 30000))
        await stream_frames(bench, [frame], 0.8, 0.8)
        # back to a known bank 1 for the next round
        await bench.load_window(1, random_window(rng))


@cocotb.test()
async def test_soft_reset(dut):
    """Soft reset in mid-stream, then a clean frame and a frame in the first cycle after."""
    rng = random.Random(606)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, hann_window())
    bench.set_ctx(2, 300, 0x1FF, 0)
    frame = Frame(rng, 2, 300, 0x1FF, 0, chirps=3, amplitude=(-30000, 30000))
    dut = bench.dut
    inputs = list(frame.inputs())
    index = 0
    while index < 700:
        bench.drive_input(inputs[index])
        dut.i_bin_ready.value = int(rng.random() < 0.5)
        taken = int(dut.o_smp_ready.value)
        await FallingEdge(dut.i_clk)
        index += taken
    dut.i_soft_reset.value = 1
    for _ in range(5):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_smp_ready.value) == 1, "input not discarded during soft reset"
    bench.drive_input(None)
    dut.i_soft_reset.value = 0
    await FallingEdge(dut.i_clk)
    assert int(dut.o_bin_valid.value) == 0, "output valid after soft reset"
    assert int(dut.o_refresh_busy.value) == 0
    bench.received.clear()
    bench.sats.clear()
    frame = Frame(rng, 2, 300, 0x1FF, 0, chirps=2, amplitude=(-30000, 30000))
    await stream_frames(bench, [frame], 0.8, 0.8)


@cocotb.test()
async def test_first_transforms(dut):
    """The first transforms after reset at 512, 256 and 128 points, bit exact with saturation."""
    rng = random.Random(707)
    bench = RfftBench(dut, rng)
    await bench.start()
    await bench.load_window(0, random_window(rng))
    sizes = os.environ.get("RFFT_FIRST_SIZES", "512,256,128")
    for n_samples in map(int, sizes.split(",")):
        scale = 0x155 & ((1 << (n_samples.bit_length() - 1)) - 1)
        bench.set_ctx(0, n_samples, scale, 0)
        frame = Frame(rng, 0, n_samples, scale, 0, chirps=2, amplitude=(-32768, 32767),
                      missing=0.0)
        count = frame.expected(bench.windows)[1]
        assert count > 0, f"N_s={n_samples}: no saturation in the model, the case checks none"
        await stream_frames(bench, [frame], p_valid=0.6, p_ready=0.8)
        dut._log.info("N_s=%d bit exact, %d saturations", n_samples, count)


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "acq" / "rfft"
RTL = ["rtl/tdbs_rfft_twiddle_rom.sv", "rtl/tdbs_rfft_stage.sv", "rtl/tdbs_rfft_window.sv",
       "rtl/tdbs_rfft_path.sv", "rtl/tdbs_rfft.sv"]
SEED = 7301
FIRST_SEEDS = (7302, 7303)


def build(build_dir):
    from cocotb_tools.runner import get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / f for f in RTL] + [Path(__file__).parent / "tb_rfft.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_rfft", build_dir=build_dir,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    return sim


def test_rfft():
    from cocotb_tools.runner import get_results

    sim = build(BUILD)
    results = sim.test(hdl_toplevel="tb_rfft", test_module="dv.units.rfft.test_rfft",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("RFFT_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} rfft tests failed"


def test_rfft_first_transforms():
    """Each size alone in its own simulation, from two random initial states."""
    from cocotb_tools.runner import get_results

    build_dir = BUILD.with_name("rfft_first")
    sim = build(build_dir)
    for seed in FIRST_SEEDS:
        for n_samples in (512, 256, 128):
            test_dir = build_dir / f"seed{seed}_{n_samples}"
            results = sim.test(hdl_toplevel="tb_rfft", test_module="dv.units.rfft.test_rfft",
                               build_dir=build_dir, test_dir=test_dir, seed=seed,
                               testcase="test_first_transforms",
                               extra_env={"RFFT_FIRST_SIZES": str(n_samples)},
                               plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
                               results_xml=str(test_dir / "results.xml"))
            tests, failed = get_results(results)
            assert tests == 1, f"seed {seed}, N_s={n_samples}: {tests} cases ran"
            assert failed == 0, f"seed {seed}, N_s={n_samples}: first transforms failed"
