# =============================================================================
# test_cfar.py : tdbs_cfar alone against the pass-1 reference
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge

from dv.common.tb import reset, start_clock
from dv.units.p1.test_p1 import N_R, NUM_CTX, SIZES, Frame, compare, hann_window, make_frame

WATCHDOG = 400_000


# =============================================================================
# Bench
# =============================================================================
class CfarBench:
    """Doppler stream from the reference model in, decisions and reports out."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.windows = [list(hann_window()), list(hann_window())]
        self.ctx = [dict(ntx=1, nr=7, nd=5, rank=1, guard=0, os=0, ca=0) for _ in range(NUM_CTX)]
        self.decs = []
        self.stats = []

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for name in ("i_soft_reset", "i_flush", "i_dop_valid", "i_dec_ready"):
            getattr(dut, name).value = 0
        self.write_ctx()
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def write_ctx(self):
        fields = [("i_ctx_ntx", "ntx", 2), ("i_ctx_log2_nr", "nr", 4),
                  ("i_ctx_log2_nd", "nd", 4), ("i_ctx_rank", "rank", 5),
                  ("i_ctx_guard", "guard", 2), ("i_ctx_os_alpha", "os", 16),
                  ("i_ctx_ca_alpha", "ca", 16)]
        for port, key, width in fields:
            value = 0
            for tag in range(NUM_CTX):
                value |= (self.ctx[tag][key] & ((1 << width) - 1)) << (tag * width)
            getattr(self.dut, port).value = value

    def set_frame_ctx(self, frame):
        self.ctx[frame.tag] = dict(ntx=frame.n_tx, nr=N_R.bit_length() - 1, nd=frame.log2_nd,
                                   rank=frame.rank, guard=frame.guard, os=frame.os_alpha,
                                   ca=frame.ca_alpha)
        self.write_ctx()

    def drive_input(self, item):
        dut = self.dut
        if item is None:
            dut.i_dop_valid.value = 0
            return
        tag, col, dop, rsub, ch, first, last, lane0, lane1 = item
        dut.i_dop_valid.value = 1
        dut.i_dop_tag.value = tag
        dut.i_dop_col.value = col
        dut.i_dop_dop.value = dop
        dut.i_dop_rsub.value = rsub
        dut.i_dop_ch.value = ch
        dut.i_dop_first.value = first
        dut.i_dop_last.value = last
        dut.i_dop_lane0.value = lane0
        dut.i_dop_lane1.value = lane1

    def read_dec(self):
        dut = self.dut
        return (int(dut.o_dec_tag.value), int(dut.o_dec_range.value), int(dut.o_dec_dop.value),
                int(dut.o_dec_power.value), int(dut.o_dec_det.value), int(dut.o_dec_last.value))

    def sample_stat(self):
        dut = self.dut
        if int(dut.o_stat_valid.value):
            self.stats.append((int(dut.o_stat_tag.value), int(dut.o_stat_det_count.value),
                               int(dut.o_stat_det_over.value)))

    async def run(self, inputs, n_decs, n_stats, p_valid=1.0, p_dec=1.0, hook=None):
        """Stream `inputs` until n_decs decisions and n_stats reports have arrived.

        Inputs are driven and outputs read at the falling edge, and each
        transfer is recorded after the rising edge that takes it. A hook
        returning True stops the run at the start of a cycle.
        """
        dut = self.dut
        inputs = iter(inputs)
        current = next(inputs, None)
        dec_start, stat_start = len(self.decs), len(self.stats)
        cycles = 0
        held = False
        while (current is not None or len(self.decs) - dec_start < n_decs
               or len(self.stats) - stat_start < n_stats):
            cycles += 1
            assert cycles < WATCHDOG, "CFAR stream stalled"
            if hook is not None and hook(cycles):
                return cycles
            self.sample_stat()

            # valid holds until the transfer
            offered = current is not None and (held or self.rng.random() < p_valid)
            self.drive_input(current if offered else None)
            in_fire = offered and bool(int(dut.o_dop_ready.value))
            held = offered and not in_fire

            dec_ready = self.rng.random() < p_dec
            dut.i_dec_ready.value = int(dec_ready)
            dec = self.read_dec() if dec_ready and int(dut.o_dec_valid.value) else None

            await FallingEdge(dut.i_clk)
            if in_fire:
                current = next(inputs, None)
            if dec is not None:
                self.decs.append(dec)
        dut.i_dop_valid.value = 0
        dut.i_dec_ready.value = 0
        return cycles

    async def settle(self, cycles=8):
        for _ in range(cycles):
            self.sample_stat()
            await FallingEdge(self.dut.i_clk)


async def run_frames(bench, frames, p_valid=1.0, p_dec=1.0):
    """Stream the model's Doppler output of each frame and check every decision."""
    inputs, exp_decs, exp_stats = [], [], []
    for frame in frames:
        dops, decs, _, stat = frame.expected(bench.windows)
        inputs.extend(dops)
        exp_decs.extend(decs)
        exp_stats.append(stat)
    dec_start, stat_start = len(bench.decs), len(bench.stats)
    cycles = await bench.run(inputs, len(exp_decs), len(frames), p_valid, p_dec)
    await bench.settle()
    compare("decision", bench.decs[dec_start:], exp_decs)
    assert bench.stats[stat_start:] == exp_stats, f"stat {bench.stats[stat_start:]} != {exp_stats}"
    detections = sum(stat[1] for stat in exp_stats)
    bench.dut._log.info(f"{len(frames)} frames, {len(inputs)} inputs, {detections} detections, "
                        f"{cycles} cycles")
    return cycles


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_sizes_random_stalls(dut):
    """Every Doppler size, TX count and CFAR rule of the pass-1 test, random stalls."""
    rng = random.Random(21)
    bench = CfarBench(dut, rng)
    await bench.start()
    for index, size in enumerate(SIZES):
        frame = make_frame(rng, index, *size)
        bench.set_frame_ctx(frame)
        await run_frames(bench, [frame], p_valid=0.8, p_dec=0.8)


@cocotb.test()
async def test_back_to_back_full_rate(dut):
    """Frames of three sizes back to back with the output always ready."""
    rng = random.Random(22)
    bench = CfarBench(dut, rng)
    await bench.start()
    frames = []
    for index, size in enumerate([SIZES[0], SIZES[2], SIZES[1]]):
        frame = make_frame(rng, index, *size)
        bench.set_frame_ctx(frame)
        frames.append(frame)
    await run_frames(bench, frames)


@cocotb.test()
async def test_detection_cap(dut):
    """A flat CFAR rule on a frame without targets stops at the detection cap."""
    rng = random.Random(23)
    bench = CfarBench(dut, rng)
    await bench.start()
    frame = Frame(rng, 3, 32, 1, 0x1F, 1, 0, 1, 0, 0, targets=0)
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dec=0.9)
    assert bench.stats[-1][2] > 0, "detection cap not reached"


@cocotb.test()
async def test_flush(dut):
    """A flush in mid-frame leaves the unit idle, and the next frame is exact."""
    rng = random.Random(24)
    bench = CfarBench(dut, rng)
    await bench.start()
    frame = make_frame(rng, 0, *SIZES[3])
    bench.set_frame_ctx(frame)
    dops = frame.expected(bench.windows)[0]
    await bench.run(dops, 1 << 30, 1, p_valid=0.9, p_dec=0.9, hook=lambda cycles: cycles == 3000)

    dut.i_flush.value = 1
    for _ in range(40):
        dut.i_dop_valid.value = int(rng.random() < 0.5)
        dut.i_dec_ready.value = int(rng.random() < 0.5)
        await FallingEdge(dut.i_clk)
    assert int(dut.o_idle.value), "not idle under flush"
    assert not int(dut.o_dec_valid.value), "decision offered under flush"
    dut.i_flush.value = 0
    dut.i_dop_valid.value = 0
    dut.i_dec_ready.value = 0
    await bench.settle()

    frame = make_frame(rng, 1, *SIZES[0])
    bench.set_frame_ctx(frame)
    await run_frames(bench, [frame], p_valid=0.9, p_dec=0.9)


@cocotb.test()
async def test_short_clear_first_cycle(dut):
    """The shortest flush (3 cycles) and soft reset (5 cycles) that ctl gives,
    and a hardware reset, at points across a frame: the next frame's first
    sample is offered in the first cycle after and every decision is exact."""
    rng = random.Random(25)
    bench = CfarBench(dut, rng)
    await bench.start()
    index = 0
    for kind, length in (("i_flush", 3), ("i_soft_reset", 5), ("i_rst_n", 2)):
        for cut in (40, 1_100, 5_000, 8_300, 9_000):
            frame = make_frame(rng, index, *SIZES[index % 2])
            index += 1
            bench.set_frame_ctx(frame)
            dops = frame.expected(bench.windows)[0]
            await bench.run(dops, 1 << 30, 1, p_valid=0.9, p_dec=0.7,
                            hook=lambda cycles, cut=cut: cycles == cut)

            # the input stays offered through the clear, as a producer holds it
            getattr(dut, kind).value = 0 if kind == "i_rst_n" else 1
            for _ in range(length):
                dut.i_dec_ready.value = int(rng.random() < 0.5)
                await FallingEdge(dut.i_clk)
            getattr(dut, kind).value = 1 if kind == "i_rst_n" else 0

            frame = make_frame(rng, index, *SIZES[index % 2])
            index += 1
            bench.set_frame_ctx(frame)
            await run_frames(bench, [frame], p_valid=1.0, p_dec=0.8)


# =============================================================================
# pytest entry
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "cfar" / "sim"
SEED = 7412


def test_cfar():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / "rtl" / "tdbs_cfar_order.sv", ROOT / "rtl" / "tdbs_cfar.sv",
                                Path(__file__).parent / "tb_cfar.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_cfar", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_cfar", test_module="dv.units.cfar.test_cfar",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("CFAR_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} CFAR tests failed"
