# =============================================================================
# test_dma_flush.py : output streams across a pass-2 flush
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import common_files, ROOT, run
from dv.units.dma.test_dma import Bench, claim, descriptor

RING = 0x10000
OLD = (1, 1, 0x20000, 0x40000, 0x60000)
NEW = (2, 2, 0x80000, 0xC0000, 0xE0000)
LIST_CAP = 8
ROWS = 2
STREAMS = ("img", "grid", "list")


def img_beat(tag, row, last, data):
    return (tag << 138) | (row << 129) | (last << 128) | data


def grid_beat(tag, row, last, data):
    return (tag << 137) | (row << 129) | (last << 128) | data


def list_beat(tag, entry, last, data):
    return (tag << 130) | (entry << 129) | (last << 128) | data


def frame_beats(tag, rng, rows=ROWS, entries=3):
    """Image, grid and list beats of one frame, each list ending in a terminator."""
    img = [[rng.getrandbits(128) for _ in range(75)] for _ in range(rows)]
    grid = [[rng.getrandbits(128) for _ in range(32)] for _ in range(256)]
    targets = [rng.getrandbits(128) for _ in range(entries)]
    queues = {
        "img": [img_beat(tag, r, int(r == rows - 1 and i == 74), b) for r in range(rows) for i, b in enumerate(img[r])],
        "grid": [grid_beat(tag, r, int(r == 255 and i == 31), b) for r in range(256) for i, b in enumerate(grid[r])],
        "list": [list_beat(tag, 1, 0, e) for e in targets] + [list_beat(tag, 0, 1, 0)],
    }
    return queues, img, grid, targets


@cocotb.test()
async def beat_after_flush(dut):
    """A frame's output streams are cut by a flush of TDBS_FLUSH cycles, and the
    next frame offers its first image, grid and list beats in the cycle after
    the flush. Those beats are held until taken and land in the next frame's
    buffers like every other beat."""
    flush_cycles = int(os.environ.get("TDBS_FLUSH", "1"))
    delay = int(os.environ.get("TDBS_DELAY", "0"))
    bench = Bench(dut, 71)
    await bench.start()
    for tag, index, img, grid, lst in (OLD, NEW):
        bench.slave.write_bytes(RING + 128 * index, descriptor(1, img, grid, lst, LIST_CAP))
        assert await claim(bench, tag, index) == (tag, 0), f"claim of descriptor {index} refused"

    rng = random.Random(7)
    old, _, _, _ = frame_beats(OLD[0], rng)
    new, img_rows, grid_rows, targets = frame_beats(NEW[0], rng)
    # the old frame is cut after part of its streams
    flush_at = bench.cycle + 300
    flush_end = flush_at + flush_cycles
    new_at = flush_end + delay
    queues = old
    offered = dict.fromkeys(STREAMS, False)
    after = {}
    done = None
    for _ in range(80_000):
        await FallingEdge(dut.i_clk)
        bench.slave.cycle = bench.cycle
        bench.slave.drive()
        flushing = flush_at <= bench.cycle < flush_end
        dut.i_out_flush.value = int(flushing)
        # producers are flushed with the dma and drop what they offered
        if bench.cycle == flush_at:
            queues = {name: [] for name in STREAMS}
        if bench.cycle == new_at:
            queues = new
        for name in STREAMS:
            queue = queues[name]
            first = bench.cycle == new_at
            valid = bool(queue) and (first or offered[name] or rng.random() < 0.8)
            getattr(dut, f"i_{name}_valid").value = int(valid)
            if queue:
                getattr(dut, f"i_{name}").value = queue[0]
        await ReadOnly()
        ev = bench.slave.sample()
        for name in STREAMS:
            valid = int(getattr(dut, f"i_{name}_valid").value)
            taken = valid and int(getattr(dut, f"o_{name}_ready").value)
            offered[name] = bool(valid and not taken)
            if bench.cycle == new_at:
                after[name] = (valid, taken)
            if taken:
                queues[name].pop(0)
        if int(dut.o_out_done_valid.value) and int(dut.o_out_done_tag.value) == NEW[0]:
            done = bench.snapshot("o_out_done_valid")
        bench.slave.commit(ev)
        bench.cycle += 1
        if done:
            break
    assert all(after[name][0] for name in STREAMS), f"first beats not offered after the flush: {after}"

    _, _, img, grid, lst = NEW
    mem = bench.slave
    wrong = []
    for r in range(ROWS):
        for i in range(75):
            if int.from_bytes(mem.read_bytes(img + 1280 * r + 16 * i, 16), "little") != img_rows[r][i]:
                wrong.append(f"image row {r} beat {i}")
    for r in range(256):
        for i in range(32):
            if int.from_bytes(mem.read_bytes(grid + 512 * r + 16 * i, 16), "little") != grid_rows[r][i]:
                wrong.append(f"grid row {r} beat {i}")
    for i, entry in enumerate(targets):
        if int.from_bytes(mem.read_bytes(lst + 16 * i, 16), "little") != entry:
            wrong.append(f"list entry {i}")
    shifted = int.from_bytes(mem.read_bytes(grid, 16), "little") == grid_rows[0][1]
    assert done == (NEW[0], 0, len(targets), 0), f"out_done {done}, expected tag {NEW[0]}, no error, " \
        f"{len(targets)} entries; {len(wrong)} beats wrong, first {wrong[:6]}, grid starts at its second " \
        f"beat: {shifted}"
    assert not wrong, f"{len(wrong)} beats of the frame after the flush wrong, first {wrong[:6]}"


def flush_files():
    return [f for f in common_files()] + [
        ROOT / "rtl" / "tdbs_dma_age.sv",
        ROOT / "rtl" / "tdbs_dma_wr.sv",
        ROOT / "rtl" / "tdbs_dma_rd.sv",
        ROOT / "rtl" / "tdbs_dma_wbuf.sv",
        ROOT / "rtl" / "tdbs_dma_out.sv",
        ROOT / "rtl" / "tdbs_dma_ring.sv",
        ROOT / "rtl" / "tdbs_dma.sv",
    ]


@pytest.mark.parametrize("flush_cycles,delay", [
    (1, 0),
    (4, 0),
    (1, 1),
    (1, 2),
])
def test_dma_flush(flush_cycles, delay):
    run("tdbs_dma", name="tdbs_dma_flush", sources=flush_files(), testcase="beat_after_flush",
        extra_env={"TDBS_FLUSH": str(flush_cycles), "TDBS_DELAY": str(delay)})
