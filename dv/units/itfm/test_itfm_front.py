# =============================================================================
# test_itfm_front.py : chirp store rate across a frame-size change
# =============================================================================

import os
import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock

TOK_DATA = 0
TOK_FRAME_END = 3
NUM_CTX = 4
GAP = 100_000


def fft_size(n_s):
    return 1 << (n_s - 1).bit_length()


def chirp_period(n_s, margin=96):
    return 4 * fft_size(n_s) + margin


@dataclass
class Frame:
    n_s: int
    n_l: int = 32
    scale: int = 0
    first_loop: int = 0
    lose_last: int = 0
    chirp_gap: int = GAP
    margin: int = 96
    skip: tuple = ()

    @property
    def slots(self):
        return range(self.first_loop, self.n_l - self.lose_last)

    @property
    def loops(self):
        return [loop for loop in self.slots if loop not in self.skip]

    @property
    def chirps(self):
        return len(self.loops)


class FrontBench:
    """Receiver, the frame-start answer of ctl, and a count of the range bins
    that leave the range FFT."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p_ready = 1.0
        self.reset_counts()

    def reset_counts(self):
        self.next_tag = 0
        self.answered = False
        self.overflows = []
        self.bins = {}
        self.lasts = {}
        self.frame_ends = []
        self.stall = 0
        self.longest_stall = 0

    async def start(self):
        start_clock(self.dut)
        await self.restart()

    async def restart(self):
        dut = self.dut
        for name in ("i_axis_tvalid", "i_axis_tdata", "i_axis_tuser", "i_cfg_samples",
                     "i_cfg_loops", "i_cfg_ntx", "i_ctx_samples", "i_ctx_ntx", "i_ctx_scale",
                     "i_start_tag"):
            getattr(dut, name).value = 0
        dut.i_cfg_gap.value = GAP
        dut.i_start_ok.value = 1
        dut.i_bin_ready.value = 1
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def contexts(self, frames):
        """Frame k acquires with tag k, so every frame's context is set up front."""
        dut = self.dut
        dut.i_ctx_samples.value = sum(f.n_s << (10 * t) for t, f in enumerate(frames))
        dut.i_ctx_ntx.value = sum(1 << (2 * t) for t in range(len(frames)))
        dut.i_ctx_scale.value = sum(f.scale << (9 * t) for t, f in enumerate(frames))

    def stage(self, frame):
        dut = self.dut
        dut.i_cfg_samples.value = frame.n_s
        dut.i_cfg_loops.value = frame.n_l
        dut.i_cfg_ntx.value = 1
        dut.i_cfg_gap.value = frame.chirp_gap

    def schedule(self, frames, gaps):
        """Chirp starts by cycle: each frame's chirp slots 4·N_r + margin cycles
        apart, skipped loops leaving their slots empty, and gaps[k] cycles from
        the last slot of frame k to the first chirp of frame k + 1. Beats come
        one a cycle from the chirp start."""
        starts = []
        cycle = 0
        for k, frame in enumerate(frames):
            for loop in frame.slots:
                if loop not in frame.skip:
                    starts.append((cycle, k, loop))
                last = loop == frame.slots[-1]
                cycle += gaps[k] if last and k < len(gaps) else chirp_period(frame.n_s,
                                                                             frame.margin)
        return starts

    def observe(self):
        """Score the edge just passed and set the inputs of the next."""
        dut = self.dut

        # ingest takes the start answer at the edge that ends its start pulse
        if self.answered:
            self.next_tag += 1
            dut.i_start_tag.value = self.next_tag % NUM_CTX
        self.answered = bool(int(dut.o_frame_start.value))

        if int(dut.o_overflow_valid.value):
            self.overflows.append(int(dut.o_overflow_tag.value))
        if int(dut.o_store_ready.value):
            self.stall = 0
        else:
            self.stall += 1
            self.longest_stall = max(self.longest_stall, self.stall)

        if int(dut.o_bin_valid.value) and int(dut.i_bin_ready.value):
            tag = int(dut.o_bin_tag.value)
            kind = int(dut.o_bin_kind.value)
            if kind == TOK_DATA:
                self.bins[tag] = self.bins.get(tag, 0) + 1
                self.lasts[tag] = self.lasts.get(tag, 0) + int(dut.o_bin_last.value)
            elif kind == TOK_FRAME_END:
                self.frame_ends.append((tag, int(dut.o_bin_drop.value)))
        dut.i_bin_ready.value = int(self.rng.random() < self.p_ready)

    async def run(self, frames, gaps, tail=6000):
        dut = self.dut
        self.contexts(frames)
        self.stage(frames[0])
        beats = {}
        for cycle, k, loop in self.schedule(frames, gaps):
            for index in range(frames[k].n_s):
                beats[cycle + index] = (k, loop, index)

        # the next frame's sizes are staged once this one has started
        staged = 0
        for cycle in range(max(beats) + tail):
            beat = beats.get(cycle)
            if beat is None:
                dut.i_axis_tvalid.value = 0
            else:
                k, loop, index = beat
                if index == 0 and k == staged and k + 1 < len(frames) and loop > frames[k].first_loop:
                    staged += 1
                    self.stage(frames[staged])
                dut.i_axis_tvalid.value = 1
                dut.i_axis_tuser.value = int(index == 0) | (loop << 3)
                dut.i_axis_tdata.value = self.rng.getrandbits(128)
            await FallingEdge(dut.i_clk)
            self.observe()
        dut.i_axis_tvalid.value = 0

    def check(self, frames):
        """Every frame kept whole: no overflow, one kept FRAME_END each, and all
        its range bins out of the range FFT."""
        errors = []
        if self.overflows:
            errors.append(f"INPUT_OVERFLOW of tags {self.overflows}")
        want = [(k, 0) for k in range(len(frames))]
        if self.frame_ends != want:
            errors.append(f"frame ends {self.frame_ends}, expected {want}")
        for k, frame in enumerate(frames):
            bins = 4 * frame.chirps * fft_size(frame.n_s)
            if self.bins.get(k, 0) != bins or self.lasts.get(k, 0) != 4 * frame.chirps:
                errors.append(f"frame {k}: {self.bins.get(k, 0)} bins and {self.lasts.get(k, 0)} "
                              f"last flags, expected {bins} and {4 * frame.chirps}")
        assert not errors, "; ".join(errors)


# =============================================================================
# Tests
# =============================================================================
# The earlier frame starts at loop 26, so that the chirp store runs at its
# steady rate when the frame's last chirp arrives. Every later frame is whole.
FIRST_LOOP = 26


async def run_case(bench, first, second, gap, p_ready=1.0, **first_options):
    bench.reset_counts()
    bench.p_ready = p_ready
    await bench.restart()
    frames = [Frame(first[0], first_loop=FIRST_LOOP, scale=first[1], **first_options),
              Frame(second[0], scale=second[1])]
    await bench.run(frames, [gap])
    bench.dut._log.info(f"{first} -> {second}, gap {gap}: longest store stall {bench.longest_stall}")
    return frames


@cocotb.test()
async def test_smaller_size_at_rule(dut):
    """N_r falls at a frame boundary, the later frame's first chirp 9·N_r cycles
    after the last chirp of the earlier (section 6.1). Both frames are kept."""
    bench = FrontBench(dut, 31)
    await bench.start()
    for first, second in ((512, 128), (512, 256), (256, 128)):
        frames = await run_case(bench, (first, 0), (second, 0), 9 * fft_size(first))
        bench.check(frames)


@cocotb.test()
async def test_scale_change_at_rule(dut):
    """Same N_r with another FFT_SCALE.RFFT, the later frame's first chirp
    9·N_r cycles after the last chirp of the earlier. Both frames are kept."""
    bench = FrontBench(dut, 32)
    await bench.start()
    for n_s in (512, 256, 128):
        frames = await run_case(bench, (n_s, 0), (n_s, 0x1FF), 9 * fft_size(n_s))
        bench.check(frames)


@cocotb.test()
async def test_larger_or_same_size(dut):
    """N_r rises or stays with the same scaling, and the later frame's first
    chirp comes 4·N_r + 96 cycles after the last chirp of the earlier, N_r
    being the earlier frame's. Both frames are kept."""
    bench = FrontBench(dut, 33)
    await bench.start()
    for first, second in ((128, 512), (256, 512), (128, 256), (512, 512), (256, 200)):
        frames = await run_case(bench, (first, 0), (second, 0), chirp_period(first))
        bench.check(frames)


@cocotb.test()
async def test_smaller_size_after_time_out(dut):
    """The 512-sample frame loses its last position and ends by its CHIRP_GAP
    time-out of 2,500 cycles. The 128-sample frame's first chirp comes 5·N_r
    cycles after that end, which is more than 9·N_r after the last chirp
    start. Both frames are kept."""
    bench = FrontBench(dut, 36)
    await bench.start()
    frames = await run_case(bench, (512, 0), (128, 0), 2500 + 5 * 512, lose_last=1, chirp_gap=2500)
    bench.check(frames)


@cocotb.test()
async def test_smaller_size_short_gap(dut):
    """512 then 128 samples with the earlier frame's chirp period at the
    boundary, below the 9·N_r rule. The later frame may be dropped with
    INPUT_OVERFLOW, but cleanly: the earlier frame is whole, and the later
    one ends exactly once, dropped if and only if its overflow was reported."""
    bench = FrontBench(dut, 34)
    await bench.start()
    frames = await run_case(bench, (512, 0), (128, 0), chirp_period(512))
    assert set(bench.overflows) <= {1}, f"overflow of tags {bench.overflows}"
    dropped = int(1 in bench.overflows)
    assert bench.frame_ends == [(0, 0), (1, dropped)], f"frame ends {bench.frame_ends}"
    bins = 4 * frames[0].chirps * fft_size(frames[0].n_s)
    assert bench.bins.get(0, 0) == bins, f"frame 0: {bench.bins.get(0, 0)} bins, expected {bins}"
    dut._log.info(f"later frame {'dropped' if dropped else 'kept'}")


@cocotb.test()
async def test_smaller_size_with_stalls(dut):
    """512 then 128 samples at the 9·N_r rule while the cube writer refuses 2 %
    of the range bins. Both frames are kept."""
    bench = FrontBench(dut, 35)
    await bench.start()
    frames = await run_case(bench, (512, 0), (128, 0), 9 * 512, p_ready=0.98)
    bench.check(frames)


@cocotb.test()
async def test_missing_run_in_frame(dut):
    """128 x 32 x 1 at one chirp per 4·N_r + 16 cycles, with H positions from p0 not
    sent and their slots left empty. The frame is kept with every received chirp."""
    bench = FrontBench(dut, 37)
    await bench.start()
    for start, length in ((2, 5), (2, 16), (7, 9), (11, 5), (11, 16)):
        bench.reset_counts()
        await bench.restart()
        frames = [Frame(128, margin=16, skip=tuple(range(start, start + length)),
                        chirp_gap=30_000)]
        await bench.run(frames, [])
        dut._log.info(f"run of {length} from {start}: longest store stall {bench.longest_stall}")
        bench.check(frames)


@cocotb.test()
async def test_missing_runs_at_boundary(dut):
    """Frame A gets positions 0 to 11 and ends by its CHIRP_GAP of 2,000 cycles. Frame
    B starts soon after at loop 16 and runs to loop 31, one chirp per 4·N_r + 16 cycles,
    so A's trailing run, its FRAME_END and B's leading run meet. Both are kept."""
    bench = FrontBench(dut, 38)
    await bench.start()
    for after in (1, 50, 120):
        bench.reset_counts()
        await bench.restart()
        frames = [Frame(128, margin=16, lose_last=20, chirp_gap=2000),
                  Frame(128, margin=16, first_loop=16, chirp_gap=2000)]
        await bench.run(frames, [2000 + after])
        dut._log.info(f"B {after} cycles after A's end: longest store stall "
                      f"{bench.longest_stall}")
        bench.check(frames)


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "acq" / "itfm_front"
SEED = 7531
RTL = ("tdbs_ingest_pkg.sv", "tdbs_ingest.sv", "tdbs_ingest_expand.sv", "tdbs_itfm_track.sv",
       "tdbs_itfm_taper.sv", "tdbs_itfm_read.sv", "tdbs_itfm.sv", "tdbs_rfft_twiddle_rom.sv",
       "tdbs_rfft_stage.sv", "tdbs_rfft_window.sv", "tdbs_rfft_path.sv", "tdbs_rfft.sv")


def test_itfm_front():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / "rtl" / name for name in RTL] + \
        [Path(__file__).parent / "tb_itfm_front.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_itfm_front", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_itfm_front", test_module="dv.units.itfm.test_itfm_front",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("FRONT_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} chirp store front tests failed"
