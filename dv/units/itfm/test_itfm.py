# =============================================================================
# test_itfm.py : tdbs_itfm chirp store read order, zeroing, weighting, tokens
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
WATCHDOG = 200_000


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def weigh(x, weight):
    """sat_16(rnd_15(x * WEIGHT)) of section 7.2."""
    y = (x * weight + (1 << 14)) >> 15
    return max(-32768, min(32767, y))


class ItfmBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.samples = [512] * NUM_CTX
        self.ntx = [3] * NUM_CTX
        self.weight = [0x8000] * NUM_CTX

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for name in ("i_soft_reset", "i_beat_valid", "i_beat_kind", "i_beat_tag", "i_beat_loop",
                     "i_beat_tx", "i_beat_index", "i_beat_data", "i_beat_zero", "i_beat_rx_sat",
                     "i_beat_drop", "i_smp_ready"):
            getattr(dut, name).value = 0
        self.apply_ctx()
        await reset(dut)
        await FallingEdge(dut.i_clk)

    def set_ctx(self, tag, samples, ntx, weight):
        self.samples[tag] = samples
        self.ntx[tag] = ntx
        self.weight[tag] = weight
        self.apply_ctx()

    def apply_ctx(self):
        dut = self.dut
        dut.i_ctx_samples.value = sum(v << (10 * t) for t, v in enumerate(self.samples))
        dut.i_ctx_ntx.value = sum(v << (2 * t) for t, v in enumerate(self.ntx))
        dut.i_ctx_weight.value = sum(v << (16 * t) for t, v in enumerate(self.weight))

    def frame(self, tag, chirps):
        """Input items and expected outputs of one frame."""
        rng = self.rng
        ns, ntx, weight = self.samples[tag], self.ntx[tag], self.weight[tag]
        items, expected = [], []
        loop, tx = 0, 0
        for _ in range(chirps):
            if rng.random() < 0.3:
                count = rng.randrange(1, 6)
                items.append(dict(kind=TOK_MISSING, tag=tag, loop=loop, tx=tx, index=count))
                expected.append((TOK_MISSING, tag, loop, tx, 0, count, 0, 0, 0))
                for _ in range(count):
                    tx += 1
                    if tx >= ntx:
                        tx, loop = 0, loop + 1
            zero = int(rng.random() < 0.2)
            beats = rng.randrange(10, ns) if zero and rng.random() < 0.5 else ns
            rx_sat = rng.randrange(16)
            data = [[(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
                     for _ in range(4)] for _ in range(beats)]
            for index, beat in enumerate(data):
                word = 0
                for rx, (re, im) in enumerate(beat):
                    word |= (((im & 0xFFFF) << 16) | (re & 0xFFFF)) << (32 * rx)
                items.append(dict(kind=TOK_DATA, tag=tag, loop=loop, tx=tx, index=index,
                                  data=word))
            items.append(dict(kind=TOK_CHIRP_END, tag=tag, loop=loop, tx=tx, zero=zero,
                              rx_sat=rx_sat))
            for rx in range(4):
                for index in range(ns):
                    if zero:
                        re, im = 0, 0
                    else:
                        re, im = data[index][rx]
                        if rx_sat >> rx & 1:
                            re, im = weigh(re, weight), weigh(im, weight)
                    sample = ((im & 0xFFFF) << 16) | (re & 0xFFFF)
                    expected.append((TOK_DATA, tag, loop, tx, rx, index, int(index == ns - 1),
                                     sample, 0))
            tx += 1
            if tx >= ntx:
                tx, loop = 0, loop + 1
        drop = int(rng.random() < 0.3)
        if drop:
            # an unclosed chirp before a dropping FRAME_END is discarded
            for index in range(rng.randrange(1, 40)):
                items.append(dict(kind=TOK_DATA, tag=tag, loop=loop, tx=tx, index=index,
                                  data=rng.getrandbits(128)))
        items.append(dict(kind=TOK_FRAME_END, tag=tag, drop=drop))
        expected.append((TOK_FRAME_END, tag, 0, 0, 0, 0, 0, 0, drop))
        return items, expected

    def drive(self, item):
        dut = self.dut
        if item is None:
            dut.i_beat_valid.value = 0
            return
        dut.i_beat_valid.value = 1
        dut.i_beat_kind.value = item["kind"]
        dut.i_beat_tag.value = item["tag"]
        dut.i_beat_loop.value = item.get("loop", 0)
        dut.i_beat_tx.value = item.get("tx", 0)
        dut.i_beat_index.value = item.get("index", 0)
        dut.i_beat_data.value = item.get("data", 0)
        dut.i_beat_zero.value = item.get("zero", 0)
        dut.i_beat_rx_sat.value = item.get("rx_sat", 0)
        dut.i_beat_drop.value = item.get("drop", 0)

    def read(self):
        dut = self.dut
        return (int(dut.o_smp_kind.value), int(dut.o_smp_tag.value), int(dut.o_smp_loop.value),
                int(dut.o_smp_tx.value), int(dut.o_smp_rx.value), int(dut.o_smp_index.value),
                int(dut.o_smp_last.value), int(dut.o_smp_sample.value),
                int(dut.o_smp_drop.value))

    async def run(self, items, expected, p_valid, p_ready):
        dut = self.dut
        items = iter(items)
        current = next(items, None)
        offered = in_ready = out_valid = out_ready = False
        out = None
        got = []
        cycles = 0
        while len(got) < len(expected) or current is not None:
            cycles += 1
            assert cycles < WATCHDOG, "itfm stream stalled"
            if offered and in_ready:
                current = next(items, None)
            if out_valid and out_ready:
                got.append(out)
            held = offered and not in_ready
            offered = current is not None and (held or self.rng.random() < p_valid)
            self.drive(current if offered else None)
            in_ready = int(dut.o_beat_ready.value)
            out_valid = bool(int(dut.o_smp_valid.value))
            out = self.read() if out_valid else None
            out_ready = self.rng.random() < p_ready
            dut.i_smp_ready.value = int(out_ready)
            await FallingEdge(dut.i_clk)
        dut.i_beat_valid.value = 0
        for index, (g, e) in enumerate(zip(got, expected)):
            assert g == e, f"output {index}: got {g}, expected {e}"
        assert len(got) == len(expected)
        return cycles


@cocotb.test()
async def test_store_and_tokens(dut):
    """Frames of several sizes with zeroed, weighted and missing chirps under stalls."""
    bench = ItfmBench(dut, 17)
    await bench.start()
    plans = [(0, 512, 3, 0x8000), (1, 130, 1, 0x4000), (2, 300, 2, 0x1234), (3, 128, 3, 0)]
    for p_valid, p_ready in ((1.0, 1.0), (0.6, 0.8), (1.0, 0.3)):
        items, expected = [], []
        for tag, samples, ntx, weight in plans:
            bench.set_ctx(tag, samples, ntx, weight)
            frame_items, frame_expected = bench.frame(tag, chirps=4)
            items += frame_items
            expected += frame_expected
        cycles = await bench.run(items, expected, p_valid, p_ready)
        dut._log.info("valid %.1f ready %.1f: %d outputs in %d cycles", p_valid, p_ready,
                      len(expected), cycles)


@cocotb.test()
async def test_read_rate(dut):
    """One sample a cycle out while the next chirp is written."""
    bench = ItfmBench(dut, 23)
    await bench.start()
    bench.set_ctx(0, 512, 3, 0x8000)
    items, expected = bench.frame(0, chirps=6)
    cycles = await bench.run(items, expected, 1.0, 1.0)
    assert cycles <= len(expected) + 512 + 64, f"{cycles} cycles for {len(expected)} outputs"


@cocotb.test()
async def test_chirp_end_without_beats(dut):
    """A zeroed chirp with no DATA beat (N = 0) closes while both halves are taken."""
    bench = ItfmBench(dut, 29)
    await bench.start()
    ns = 128
    bench.set_ctx(0, ns, 3, 0x8000)
    rng = bench.rng
    items, expected = [], []
    positions = [(0, 0, True), (0, 1, True), (0, 2, False), (1, 0, True)]
    for loop, tx, beats in positions:
        data = [[(rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
                 for _ in range(4)] for _ in range(ns)]
        if beats:
            for index, beat in enumerate(data):
                word = 0
                for rx, (re, im) in enumerate(beat):
                    word |= (((im & 0xFFFF) << 16) | (re & 0xFFFF)) << (32 * rx)
                items.append(dict(kind=TOK_DATA, tag=0, loop=loop, tx=tx, index=index,
                                  data=word))
        items.append(dict(kind=TOK_CHIRP_END, tag=0, loop=loop, tx=tx, zero=int(not beats)))
        for rx in range(4):
            for index in range(ns):
                re, im = data[index][rx] if beats else (0, 0)
                sample = ((im & 0xFFFF) << 16) | (re & 0xFFFF)
                expected.append((TOK_DATA, 0, loop, tx, rx, index, int(index == ns - 1),
                                 sample, 0))
    items.append(dict(kind=TOK_FRAME_END, tag=0, drop=0))
    expected.append((TOK_FRAME_END, 0, 0, 0, 0, 0, 0, 0, 0))
    await bench.run(items, expected, 1.0, 1.0)


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "acq" / "itfm"
SEED = 7521
ITFM_FILES = ("tdbs_itfm_track.sv", "tdbs_itfm_taper.sv", "tdbs_itfm_read.sv", "tdbs_itfm.sv")


def test_itfm():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / "rtl" / name for name in ITFM_FILES] + \
        [Path(__file__).parent / "tb_itfm.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_itfm", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_itfm", test_module="dv.units.itfm.test_itfm",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("ITFM_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} itfm tests failed"
