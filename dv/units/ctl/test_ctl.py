# =============================================================================
# test_ctl.py : tdbs_ctl unit tests
# =============================================================================

from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

from dv.common.runner import run
from dv.model import ingest, pass2
from dv.units.ctl.ctl_bench import REGS, CtlBench, ROOT

SLVERR = 2
OKAY = 0

DROP_BAD_CONFIG = 1
DROP_INPUT_OVERFLOW = 2
DROP_BUSY = 3
DROP_NO_DESCRIPTOR = 4
DROP_MISSING = 5
DROP_AXI_ERROR = 6
DROP_DESC_ERROR = 7
DROP_WATCHDOG = 8

IRQ_FRAME, IRQ_DROP, IRQ_DESC_ERROR, IRQ_RING_ERROR, IRQ_FATAL, IRQ_TABLE_BUSY = (
    1 << i for i in range(6))
Q_GRID_RESTART = 13

# Register map as the specification gives it: name, offset, access, reset value,
# and the bits a RW register keeps
SPEC_REGS = [
    ("ID", 0x000, "RO", 0x5444_4253, 0),
    ("VERSION", 0x004, "RO", 0x0001_0000, 0),
    ("CTRL", 0x008, "mixed", 0x0000_0000, 0),
    ("STATUS", 0x00C, "RO", 0x0000_0000, 0),
    ("IRQ_STATUS", 0x010, "W1C", 0x0000_0000, 0),
    ("IRQ_ENABLE", 0x014, "RW", 0x0000_0000, 0x0000_003F),
    ("RING_DOORBELL", 0x018, "WO", None, 0),
    ("RING_STATUS", 0x01C, "RO", 0x0000_0000, 0),
    ("RING_BASE_LO", 0x020, "RW", 0x0000_0000, 0xFFFF_FFFF),
    ("RING_BASE_HI", 0x024, "RW", 0x0000_0000, 0x0000_00FF),
    ("RING_SIZE", 0x028, "RW", 0x0000_0000, None),
    ("FATAL_TIMEOUT", 0x02C, "RW", 0x0010_0000, 0x00FF_FFFF),
    ("FRAME_COUNT", 0x030, "RO", 0x0000_0000, 0),
    ("DROP_COUNT", 0x034, "RO", 0x0000_0000, 0),
    ("RING_ERROR_INFO", 0x038, "RO", 0x0000_0000, 0),
    ("NO_RING_COUNT", 0x03C, "RO", 0x0000_0000, 0),
    ("FRAME_SIZE", 0x040, "RW", 0x3100_0200, 0x31FF_03FF),
    ("FFT_SCALE", 0x044, "RW", 0x0000_0000, 0x00FF_01FF),
    ("CUBE_BASE0_LO", 0x048, "RW", 0x0000_0000, 0xFFFF_FFFF),
    ("CUBE_BASE0_HI", 0x04C, "RW", 0x0000_0000, 0x0000_00FF),
    ("CUBE_BASE1_LO", 0x050, "RW", 0x0000_0000, 0xFFFF_FFFF),
    ("CUBE_BASE1_HI", 0x054, "RW", 0x0000_0000, 0x0000_00FF),
    ("CMAP_BASE_LO", 0x058, "RW", 0x0000_0000, 0xFFFF_FFFF),
    ("CMAP_BASE_HI", 0x05C, "RW", 0x0000_0000, 0x0000_00FF),
    ("CHIRP_GAP", 0x060, "RW", 0x0001_0000, 0x00FF_FFFF),
    ("MAX_MISSING", 0x064, "RW", 0x0000_0010, 0x0000_03FF),
    ("DC_CTRL", 0x068, "RW", 0x0000_0000, 0x0000_000F),
    ("SAT_CTRL", 0x06C, "RW", 0x0000_0010, 0xFFFF_03FF),
    ("CFAR_CTRL", 0x070, "RW", 0x0000_0112, 0x0000_031F),
    ("CFAR_ALPHA", 0x074, "RW", 0x0300_0300, 0xFFFF_FFFF),
    ("ALIAS_MARGIN", 0x078, "RW", 0x0000_0080, 0x0000_FFFF),
    ("MOUNT_POS", 0x080, "RW", 0x0000_0000, 0xFFFF_FFFF),
    ("MOUNT_YAW", 0x084, "RW", 0x0000_0000, 0x0000_FFFF),
    ("CAN_MAX_AGE", 0x088, "RW", 0x05F5_E100, 0xFFFF_FFFF),
    ("EGO_GATE", 0x08C, "RW", 0x0000_0080, 0x0000_FFFF),
    ("DBS_TOL", 0x090, "RW", 0x0100_0080, 0xFFFF_FFFF),
    ("DBS_XTOL", 0x094, "RW", 0x0000_0148, 0x0000_FFFF),
    ("GRID_DECAY", 0x098, "RW", 0x0000_0040, 0x0000_FFFF),
    ("WDOG_PASS1", 0x09C, "RW", 0x0040_0000, 0x00FF_FFFF),
    ("VEL_SPAN", 0x0A0, "RW", 0x0020_7230, 0x00FF_FFFF),
    ("RANGE_BIN", 0x0A4, "RW", 0x0000_199A, 0x0000_FFFF),
    ("ITFM_CTRL", 0x0A8, "RW", 0x000B_7021, 0x000F_FF31),
    ("WDOG_ACQ", 0x0AC, "RW", 0x0001_0000, 0x00FF_FFFF),
    ("WDOG_EGO", 0x0B0, "RW", 0x0004_0000, 0x00FF_FFFF),
    ("WDOG_PASS2", 0x0B4, "RW", 0x0020_0000, 0x00FF_FFFF),
    ("CAN_SPEED_TS_LO", 0x100, "CAN", 0, 0),
    ("CAN_SPEED_TS_HI", 0x104, "CAN", 0, 0),
    ("CAN_SPEED", 0x108, "RW", 0, 0xFFFF_FFFF),
    ("CAN_YAW_TS_LO", 0x10C, "CAN", 0, 0),
    ("CAN_YAW_TS_HI", 0x110, "CAN", 0, 0),
    ("CAN_YAW", 0x114, "RW", 0, 0xFFFF_FFFF),
]
TABLES = [("RANGE_WINDOW", 0x1000, 512), ("DOPPLER_WINDOW", 0x1800, 256),
          ("CALIBRATION", 0x1C00, 12)]


def reg(name):
    return REGS[f"TDBS_{name}"]


async def make_bench(dut, seed=1):
    bench = CtlBench(dut, seed)
    await bench.reset()
    return bench


async def drain(bench, limit=40000):
    """Run until every started frame has a record and nothing is pending."""
    starts = len(bench.starts)
    await bench.wait_for(lambda: len(bench.dma.records) >= starts and
                         bench.dma.pending_rec is None, limit, "all records")
    await bench.run(20)
    assert len(bench.dma.records) == starts, "a frame produced more than one record"


def check_records(bench, first_index=0):
    """Every start has exactly one record, in sequence order, in ring order."""
    records = bench.dma.records
    size = bench.dma.ring_size
    for k, rec in enumerate(records):
        assert rec["seq"] == k, f"record {k} carries sequence {rec['seq']}"
        assert rec["index"] == (first_index + k) % size, \
            f"record {k} went to descriptor {rec['index']}"
        start = bench.starts[k]
        if not start["ok"]:
            assert rec["dropped"] == 1
            assert rec["reason"] in (DROP_BAD_CONFIG, DROP_NO_DESCRIPTOR, DROP_BUSY)
        if "expect_reason" in start:
            assert rec["reason"] == start["expect_reason"], \
                f"frame {k}: reason {rec['reason']}, expected {start['expect_reason']}"
            assert rec["dropped"] == int(start["expect_reason"] != 0)
        if rec["start_kept"]:
            assert rec["t_start"] == start["time"], f"frame {k}: wrong T_START"
        else:
            assert rec["t_start"] == 0 and rec["t_last"] == 0
            assert rec["reason"] == DROP_NO_DESCRIPTOR


# =============================================================================
# Registers
# =============================================================================
@cocotb.test()
async def test_reset_values_and_access(dut):
    """Reset values and access types of every register, from the register map."""
    bench = await make_bench(dut)

    for name, offset, access, reset, _ in SPEC_REGS:
        assert reg(name) == offset, f"header offset of {name}"
        if reset is not None:
            assert reg(f"{name}_RESET") == reset, f"header reset value of {name}"
            value = await bench.read(offset)
            assert value == reset, f"{name} reads {value:#010x} after reset"
    for name, offset, _ in TABLES:
        assert reg(name) == offset

    # Read-only registers ignore writes
    for name, offset, access, reset, _ in SPEC_REGS:
        if access == "RO":
            assert await bench.write(offset, 0xFFFF_FFFF) == OKAY
            assert await bench.read(offset) == reset, f"{name} changed by a write"

    # Read/write registers keep exactly their fields
    for name, offset, access, reset, mask in SPEC_REGS:
        if access == "RW" and mask is not None:
            assert await bench.write(offset, 0xFFFF_FFFF) == OKAY
            value = await bench.read(offset)
            assert value == mask, f"{name} reads {value:#x} after writing ones"
            assert await bench.write(offset, 0x0000_0000) == OKAY
            assert await bench.read(offset) == 0
            assert await bench.write(offset, reset) == OKAY
    assert await bench.write(reg("RING_SIZE"), 0x100) == OKAY
    assert await bench.read(reg("RING_SIZE")) == 0x100

    # Byte strobes are treated as all ones
    assert await bench.axil.write(reg("MOUNT_POS"), 0x1234_5678, strb=0x1) == OKAY
    assert await bench.read(reg("MOUNT_POS")) == 0x1234_5678

    # Write-only doorbell and tables read 0
    assert await bench.read(reg("RING_DOORBELL")) == 0
    for _, offset, words in TABLES:
        assert await bench.write(offset + 4 * (words - 1), 0xABCD) == OKAY
        assert await bench.read(offset + 4 * (words - 1)) == 0

    # Unmapped addresses read 0 and ignore writes
    for offset in [0x07C, 0x0B8, 0x0FC, 0x118, 0x200, 0x0FFC, 0x1C30, 0x2000, 0xFFFC]:
        assert await bench.write(offset, 0xFFFF_FFFF) == OKAY
        assert await bench.read(offset) == 0, f"unmapped {offset:#x} reads non-zero"

    # CAN pair: the timestamp becomes visible with the value write
    speed_ts, speed = 0x1122_3344_5566_7788, 0x0004_8000
    assert await bench.write(reg("CAN_SPEED_TS_LO"), speed_ts & 0xFFFF_FFFF) == OKAY
    assert await bench.write(reg("CAN_SPEED_TS_HI"), speed_ts >> 32) == OKAY
    assert await bench.read(reg("CAN_SPEED_TS_LO")) == 0
    assert int(dut.o_can_speed_ts.value) == 0
    assert await bench.write(reg("CAN_SPEED"), speed) == OKAY
    await bench.step()
    assert int(dut.o_can_speed.value) == speed
    assert int(dut.o_can_speed_ts.value) == speed_ts
    assert await bench.read(reg("CAN_SPEED_TS_HI")) == speed_ts >> 32
    assert await bench.read(reg("CAN_SPEED_TS_LO")) == speed_ts & 0xFFFF_FFFF

    # Interrupt status is write-one-to-clear and o_irq follows the enable
    assert await bench.write(reg("RING_DOORBELL"), 1) == SLVERR
    assert await bench.write(reg("CTRL"), 0x2) == OKAY
    assert await bench.write(reg("FRAME_SIZE"), 0x3100_0200) == SLVERR
    irq = await bench.read(reg("IRQ_STATUS"))
    assert irq == IRQ_TABLE_BUSY, f"IRQ_STATUS {irq:#x}"
    assert bench.out["o_irq"] == 0
    assert await bench.write(reg("IRQ_ENABLE"), IRQ_TABLE_BUSY) == OKAY
    await bench.run(2)
    assert bench.out["o_irq"] == 1
    assert await bench.write(reg("IRQ_STATUS"), IRQ_TABLE_BUSY) == OKAY
    await bench.run(2)
    assert bench.out["o_irq"] == 0
    assert await bench.read(reg("IRQ_STATUS")) == 0


@cocotb.test()
async def test_reset_in_traffic_and_first_cycle(dut):
    """Reset with accesses in flight; ports accept in the first cycle after it."""
    bench = await make_bench(dut)
    await bench.setup_ring(8, doorbell=4)
    await bench.enable()

    # A write and a read are in flight when reset is asserted
    bench.axil.post_write(reg("IRQ_ENABLE"), 0x3F)
    bench.axil.post_read(reg("ID"))
    await bench.step()

    def traffic():
        dut.i_s_axil_awvalid.value = 1
        dut.i_s_axil_wvalid.value = 1
        dut.i_s_axil_arvalid.value = 1
        dut.i_s_axil_awaddr.value = reg("WDOG_PASS1")
        dut.i_s_axil_wdata.value = 0x55
        dut.i_s_axil_araddr.value = reg("ID")

    await bench.reset(cycles=3, traffic=traffic)

    # First cycle after reset: AW, W and AR are all taken at once
    write = bench.axil.post_write(reg("WDOG_PASS1"), 0x1234)
    read = bench.axil.post_read(reg("VERSION"))
    await bench.step()
    assert write["aw_done"] == bench.cycle and write["w_done"] == bench.cycle
    assert read["ar_done"] == bench.cycle
    while write["resp"] is None or read["resp"] is None:
        await bench.step()
    assert write["resp"] == OKAY
    assert read["data"] == 0x0001_0000
    assert await bench.read(reg("WDOG_PASS1")) == 0x1234
    for name in ["RING_STATUS", "FRAME_COUNT", "IRQ_ENABLE", "STATUS"]:
        assert await bench.read(reg(name)) == 0, f"{name} not reset"
    assert bench.out["o_acq_enable"] == 0


# =============================================================================
# Staged set and COMMIT
# =============================================================================
def cfg_tuple(cfg):
    return (cfg["n_samples"], cfg["chirp_gap"], cfg["wdog_pass1"])


@cocotb.test()
async def test_staged_commit_atomicity(dut):
    """A frame takes the old committed set or the whole staged set, never a mix."""
    bench = await make_bench(dut)
    await bench.setup_ring(256, doorbell=256)
    await bench.enable()
    old = (512, 0x1_0000, 0x40_0000)

    # Staged writes without COMMIT do not reach a frame
    assert await bench.write(reg("FRAME_SIZE"), 0x3100_0100) == OKAY
    start = bench.frame_start()
    await bench.run(3)
    assert cfg_tuple(start["cfg"]) == old

    # Staged write and frame start in the same cycle, nothing pending: the
    # write lands and the frame keeps the committed set
    for delta in range(-2, 5):
        value = 0x100 + delta + 3
        start = bench.frame_start(delay=3 + delta)
        await bench.run(2)
        item = bench.axil.post_write(reg("CHIRP_GAP"), value)
        while item["resp"] is None:
            await bench.step()
        await bench.run(8)
        assert item["aw_done"] == start["cycle"] - delta
        assert item["resp"] == OKAY
        assert start["cfg"]["chirp_gap"] == 0x1_0000, f"delta {delta}: staged value leaked"
        assert await bench.read(reg("CHIRP_GAP")) == value

    # COMMIT pending and a staged write meeting the frame start that applies
    # it: a refused write changes nothing, an accepted one lands after the copy
    staged = await bench.read(reg("CHIRP_GAP"))
    for delta in range(-2, 5):
        await bench.commit()
        assert await bench.write(reg("IRQ_STATUS"), IRQ_TABLE_BUSY) == OKAY
        value = 0x300 + delta + 3
        start = bench.frame_start(delay=3 + delta)
        await bench.run(2)
        item = bench.axil.post_write(reg("CHIRP_GAP"), value)
        while item["resp"] is None:
            await bench.step()
        await bench.run(8)
        assert start["cfg"]["chirp_gap"] == staged, f"delta {delta}: frame took {start['cfg']}"
        if start["cycle"] < item["aw_done"]:
            assert item["resp"] == OKAY, f"delta {delta}: write refused after the commit applied"
        if start["cycle"] > item["b_cycle"]:
            assert item["resp"] == SLVERR, f"delta {delta}: staged write taken while pending"
        irq = await bench.read(reg("IRQ_STATUS"))
        if item["resp"] == OKAY:
            staged = value
            assert not irq & IRQ_TABLE_BUSY
        else:
            assert irq & IRQ_TABLE_BUSY
        assert await bench.read(reg("CHIRP_GAP")) == staged
        assert not await bench.read(reg("CTRL")) & 0x2, "COMMIT still pending"
        old = cfg_tuple(start["cfg"])

    # Three staged registers and COMMIT, with frame starts swept across the
    # sequence: every frame sees the old or the new set whole
    await bench.run(400)
    new = (old[0], 0x200, 0x3000)
    sweep = [bench.frame_start(acq_cycles=30, delay=1 + 3 * k) for k in range(14)]
    assert await bench.write(reg("CHIRP_GAP"), 0x200) == OKAY
    assert await bench.write(reg("WDOG_PASS1"), 0x3000) == OKAY
    commit = bench.axil.post_write(reg("CTRL"), 0x3)
    while commit["resp"] is None:
        await bench.step()
    await bench.run(40)
    seen_new = False
    for s in sweep:
        got = cfg_tuple(s["cfg"])
        assert got in (old, new), f"mixed set {got}"
        if s["cycle"] < commit["aw_done"]:
            assert got == old, "a frame before COMMIT took the staged set"
        if s["cycle"] > commit["b_cycle"]:
            assert got == new, "a frame after COMMIT kept the old set"
        if seen_new:
            assert got == new, "a later frame went back to the old set"
        seen_new = seen_new or got == new
    assert seen_new

    # COMMIT write meeting a frame start: the commit applies to that frame or
    # to the next one, never to none
    before = new[2]
    for delta in range(-2, 4):
        await bench.run(300)
        value = 0x4000 + delta + 2
        assert await bench.write(reg("WDOG_PASS1"), value) == OKAY
        first = bench.frame_start(delay=3 + delta)
        second = bench.frame_start(delay=20)
        await bench.run(2)
        commit = bench.axil.post_write(reg("CTRL"), 0x3)
        await bench.run(25)
        got = first["cfg"]["wdog_pass1"]
        assert got in (before, value)
        if first["cycle"] < commit["aw_done"]:
            assert got == before
        if first["cycle"] > commit["b_cycle"]:
            assert got == value
        assert second["cfg"]["wdog_pass1"] == value, "COMMIT lost at a same-cycle frame start"
        before = value

    await drain(bench)
    check_records(bench)


# =============================================================================
# Tables
# =============================================================================
@cocotb.test()
async def test_table_refusal(dut):
    """Table writes are refused while COMMIT is pending, referenced or refreshing."""
    bench = await make_bench(dut)
    bench.pipe.refresh_cycles = 60
    await bench.setup_ring(64, doorbell=64)
    await bench.enable()

    # Host writes go to the staging bank 1
    assert await bench.write(0x1000 + 4 * 5, 0x7FFF) == OKAY
    assert bench.out["o_tbl_wr"] == {"sel": 0, "bank": 1, "index": 5, "data": 0x7FFF}
    assert await bench.write(0x1800 + 4 * 255, 0x1234) == OKAY
    assert bench.out["o_tbl_wr"] == {"sel": 1, "bank": 1, "index": 255, "data": 0x1234}
    assert await bench.write(0x1C00 + 4 * 11, 0x4000_C000) == OKAY
    assert bench.out["o_tbl_wr"] == {"sel": 2, "bank": 1, "index": 11, "data": 0x4000_C000}
    assert await bench.read(reg("STATUS")) & 0x10 == 0

    # COMMIT pending refuses table writes
    assert await bench.write(reg("CTRL"), 0x3) == OKAY
    assert await bench.write(0x1000 + 4 * 6, 0x1234) == SLVERR
    assert await bench.read(reg("IRQ_STATUS")) & IRQ_TABLE_BUSY
    assert await bench.write(reg("IRQ_STATUS"), IRQ_TABLE_BUSY) == OKAY

    # The commit's frame takes bank 1 of the written table, bank 0 of the others
    bench.pipe.delays = (200, 300)
    first = bench.frame_start(acq_cycles=50)
    await bench.run(3)
    ctx = bench.ctx(first["tag"])
    assert (ctx["rwin_bank"], ctx["dwin_bank"], ctx["cal_bank"]) == (1, 1, 1)

    # Bank 0 is not referenced, so it is refreshed at once and writes wait
    await bench.wait_for(lambda: len(bench.pipe.refresh_log) == 3, 50, "table refreshes")
    assert sorted(entry[1:] for entry in bench.pipe.refresh_log) == [(0, 0), (1, 0), (2, 0)]
    assert await bench.write(0x1000, 0x1) == SLVERR, "write accepted during refresh"
    assert await bench.read(reg("STATUS")) & 0x10
    await bench.run(70)
    assert await bench.read(reg("STATUS")) & 0x10 == 0
    assert await bench.write(0x1000, 0x2) == OKAY
    assert bench.out["o_tbl_wr"]["bank"] == 0

    # Swap again while the first frame is live: its bank 1 becomes the staging
    # bank and stays referenced until the first frame's record is written
    assert await bench.write(reg("CTRL"), 0x3) == OKAY
    second = bench.frame_start(acq_cycles=30)
    await bench.run(3)
    assert second["ok"]
    ctx2 = bench.ctx(second["tag"])
    assert (ctx2["rwin_bank"], ctx2["dwin_bank"], ctx2["cal_bank"]) == (0, 1, 1)
    assert await bench.write(0x1000 + 8, 0x3) == SLVERR, "write to a referenced bank"
    assert await bench.read(reg("STATUS")) & 0x10
    assert await bench.write(0x1800, 0x3) == OKAY, "untouched table refused"
    assert bench.out["o_tbl_wr"]["bank"] == 0
    refreshes = len(bench.pipe.refresh_log)

    # Bank 1 is refreshed only once the first frame's record is written
    await bench.wait_for(lambda: len(bench.pipe.refresh_log) > refreshes, 5000, "refresh")
    assert bench.pipe.refresh_log[-1][1:] == (0, 1)
    assert bench.dma.records and bench.pipe.refresh_log[-1][0] > bench.dma.records[0]["cycle"]
    await bench.run(70)
    assert await bench.write(0x1000 + 8, 0x3) == OKAY
    assert bench.out["o_tbl_wr"]["bank"] == 1
    await drain(bench)
    check_records(bench)


# =============================================================================
# Frame start outcomes
# =============================================================================
@cocotb.test()
async def test_start_outcomes(dut):
    """BAD_CONFIG, NO_DESCRIPTOR, BUSY and the lower free cube buffer."""
    bench = await make_bench(dut)
    await bench.setup_ring(32)
    await bench.enable()

    # No descriptor: NO_DESCRIPTOR, the record waits for one
    start = bench.frame_start()
    start["expect_reason"] = DROP_NO_DESCRIPTOR
    await bench.run(20)
    assert start["ok"] == 0
    assert not bench.dma.records
    assert await bench.read(reg("DROP_COUNT")) == 1
    assert await bench.write(reg("RING_DOORBELL"), 24) == OKAY
    await bench.wait_for(lambda: bench.dma.records, 200, "queued record")

    # Out-of-range staged sets: BAD_CONFIG; each takes effect and stays committed
    cases = [
        ("FRAME_SIZE", 0x1100_007F, DROP_BAD_CONFIG),
        ("FRAME_SIZE", 0x0100_0080, DROP_BAD_CONFIG),
        ("FRAME_SIZE", 0x3101_0080, DROP_BAD_CONFIG),
        ("FRAME_SIZE", 0x1100_0080, 0),
        ("CUBE_BASE1_LO", 0x80, DROP_BAD_CONFIG),
        ("CUBE_BASE1_LO", 0x100, 0),
        ("CHIRP_GAP", 15, DROP_BAD_CONFIG),
        ("CHIRP_GAP", 16, 0),
        ("CFAR_CTRL", 25, DROP_BAD_CONFIG),
        ("CFAR_CTRL", 0, DROP_BAD_CONFIG),
        ("CFAR_CTRL", 24, 0),
        ("SAT_CTRL", 0x8001_0000, DROP_BAD_CONFIG),
        ("WDOG_PASS1", 0x200, DROP_BAD_CONFIG),
        ("SAT_CTRL", 0x8000_0000, 0),
    ]
    for name, value, reason in cases:
        assert await bench.write(reg(name), value) == OKAY
        await bench.commit()
        start = bench.frame_start(acq_cycles=10)
        start["expect_reason"] = reason
        await bench.run(3)
        assert start["ok"] == int(reason == 0)
        await drain(bench)

    # Processing held: frames take buffer 0, then buffer 1, then BUSY
    bench.pipe.hang.add("p1")
    assert await bench.write(reg("RING_DOORBELL"), 8) == OKAY
    a = bench.frame_start(acq_cycles=20)
    a["expect_reason"] = DROP_WATCHDOG
    await bench.run(40)
    b = bench.frame_start(acq_cycles=20)
    await bench.run(40)
    c = bench.frame_start(acq_cycles=20)
    c["expect_reason"] = DROP_BUSY
    await bench.run(3)
    assert a["ok"] and b["ok"] and not c["ok"]
    assert bench.ctx(a["tag"])["cube_buf"] == 0
    assert bench.ctx(b["tag"])["cube_buf"] == 1
    assert bench.ctx(a["tag"])["cfg"]["n_samples"] == 128
    assert await bench.read(reg("STATUS")) >> 8 & 7 == 2
    bench.pipe.hang.discard("p1")
    await drain(bench)
    check_records(bench)
    assert await bench.read(reg("FRAME_COUNT")) == len(bench.starts)
    drops = sum(r["dropped"] for r in bench.dma.records)
    assert await bench.read(reg("DROP_COUNT")) == drops


@cocotb.test()
async def test_fft_sizes(dut):
    """N_r and N_d are the smallest powers of two not below N_s and N_l, at every edge."""
    bench = await make_bench(dut)
    await bench.setup_ring(32, doorbell=16)
    await bench.enable()

    sizes = [(128, 32), (129, 33), (256, 64), (257, 65), (512, 128), (300, 129), (200, 256)]
    for n_s, n_l in sizes:
        assert await bench.write(reg("FRAME_SIZE"), (1 << 28) | (n_l << 16) | n_s) == OKAY
        await bench.commit()
        start = bench.frame_start(acq_cycles=10)
        await bench.run(3)
        assert start["ok"], f"N_s {n_s}, N_l {n_l} refused"
        ctx = bench.ctx(start["tag"])
        assert ctx["valid"] and ctx["cfg"]["n_samples"] == n_s and ctx["cfg"]["n_loops"] == n_l
        assert ctx["log2_nr"] == (n_s - 1).bit_length(), f"N_s {n_s}: log2 N_r {ctx['log2_nr']}"
        assert ctx["log2_nd"] == (n_l - 1).bit_length(), f"N_l {n_l}: log2 N_d {ctx['log2_nd']}"
        await drain(bench)
    check_records(bench)


# =============================================================================
# Record conservation
# =============================================================================
@cocotb.test()
async def test_record_conservation_random(dut):
    """Random starts while the host gives descriptors back slowly."""
    bench = await make_bench(dut, seed=7)
    rng = bench.rng
    await bench.setup_ring(8)
    await bench.enable()
    bench.pipe.delays = (5, 60)
    given = 0
    for _ in range(150):
        action = rng.random()
        if action < 0.3:
            start = bench.frame_start(acq_cycles=rng.randint(10, 80))
            await bench.step()
        elif action < 0.45:
            owed = given - len(bench.dma.records)
            room = 8 - owed
            if room > 0:
                n = rng.randint(1, room)
                resp = await bench.write(reg("RING_DOORBELL"), n)
                if resp == OKAY:
                    given += n
        await bench.run(rng.randint(1, 40))
        assert bench.out["o_acq_enable"] == 1
    # Give every remaining descriptor back as records return
    for _ in range(200):
        owed = given - len(bench.dma.records)
        if len(bench.dma.records) >= len(bench.starts):
            break
        if owed < 8:
            n = 8 - owed
            if await bench.write(reg("RING_DOORBELL"), n) == OKAY:
                given += n
        await bench.run(50)
    await drain(bench)
    check_records(bench)
    kept = [r for r in bench.dma.records if not r["dropped"]]
    assert kept, "no frame was kept"
    for rec in kept:
        start = bench.starts[rec["seq"]]
        assert start["ok"]
        assert rec["t_last"] == 1000 + 3 * start["end_cycle"]
        assert rec["det_count"] == 17 and rec["list_count"] == 5
    ring = await bench.read(reg("RING_STATUS"))
    assert ring & 0xFF == (ring >> 8) & 0xFF, "HEAD and TAIL differ with every record written"
    assert await bench.read(reg("FRAME_COUNT")) == len(bench.starts)
    assert await bench.read(reg("DROP_COUNT")) == len(bench.dma.records) - len(kept)


@cocotb.test()
async def test_queue_overflow(dut):
    """Beyond 16 waiting records the rest are counted, and none is lost."""
    bench = await make_bench(dut)
    await bench.setup_ring(64)
    await bench.enable()
    for k in range(26):
        start = bench.frame_start()
        start["expect_reason"] = DROP_NO_DESCRIPTOR
        await bench.run(5)
    assert not bench.dma.records

    # Descriptors arrive while the count is not empty: later starts still join it
    assert await bench.write(reg("RING_DOORBELL"), 3) == OKAY
    await bench.run(2)
    late = bench.frame_start()
    late["expect_reason"] = DROP_NO_DESCRIPTOR
    await bench.run(200)
    assert len(bench.dma.records) == 3
    assert await bench.write(reg("RING_DOORBELL"), 60) == OKAY
    await drain(bench)
    check_records(bench)
    kept_start = [r["start_kept"] for r in bench.dma.records]
    assert kept_start[:16] == [1] * 16, "fewer than 16 records kept whole"
    assert kept_start[16:] == [0] * (len(kept_start) - 16)

    # With the queue empty a frame acquires again
    start = bench.frame_start()
    start["expect_reason"] = 0
    await drain(bench)
    check_records(bench)


# =============================================================================
# Watchdog, AXI errors and grid restart
# =============================================================================
@cocotb.test()
async def test_watchdog_and_errors(dut):
    """Per-stage watchdogs, flushes, AXI errors and the grid restart."""
    bench = await make_bench(dut)
    await bench.setup_ring(32, doorbell=32)
    limits = {"acq": 200, "p1": 300, "ego": 150, "p2": 450}
    for name, stage in [("WDOG_ACQ", "acq"), ("WDOG_PASS1", "p1"), ("WDOG_EGO", "ego"),
                        ("WDOG_PASS2", "p2")]:
        assert await bench.write(reg(name), limits[stage]) == OKAY
    await bench.commit()
    await bench.enable()

    # Each processing stage is timed by its own register from its own start
    for stage, code in [("p1", 1), ("ego", 2), ("p2", 3)]:
        bench.pipe.hang = {stage}
        start = bench.frame_start(acq_cycles=20)
        start["expect_reason"] = DROP_WATCHDOG
        await bench.wait_for(lambda: len(bench.dma.records) == len(bench.starts), 3000,
                             f"{stage} watchdog record")
        rec = bench.dma.records[-1]
        assert rec["stage"] == code, f"{stage}: stage {rec['stage']}"
        started = bench.pipe.frames[start["tag"]][f"{stage}_cycle"]
        flush = "o_p2_flush" if stage == "p2" else "o_p1_flush"
        assert flush in bench.seen, f"{stage}: no flush"
        assert ("o_out_flush" in bench.seen) == (stage == "p2")
        bench.seen.clear()
        assert rec["cycle"] > started + limits[stage], f"{stage} watchdog fired early"
        assert rec["cycle"] < started + limits[stage] + 80, f"{stage} watchdog fired late"
        bench.pipe.hang = set()

    # The frame after a pass-2 drop restarts the grid
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    frame = bench.pipe.frames[start["tag"]]
    assert frame["grid_restart"] == 1
    assert bench.dma.records[-1]["quality"] >> Q_GRID_RESTART & 1
    assert frame["ego_time"] == 1000 + 3 * start["end_cycle"]
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    assert bench.pipe.frames[start["tag"]]["grid_restart"] == 0

    # Acquisition drain: the drop is decided WDOG_ACQ cycles after the frame
    # end, and the record waits for the last cube write response
    bench.pipe.hang = {"acq"}
    bench.pipe.acq_hold = 600
    drops = await bench.read(reg("DROP_COUNT"))
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = DROP_WATCHDOG
    await bench.run(3)
    end = start["end_cycle"]
    await bench.wait_for(lambda: bench.cycle >= end + limits["acq"] - 12, 1000, "acq window")
    assert await bench.read(reg("DROP_COUNT")) == drops, "acquisition watchdog fired early"
    await bench.wait_for(lambda: bench.cycle >= end + limits["acq"] + 8, 1000, "acq expiry")
    assert await bench.read(reg("DROP_COUNT")) == drops + 1, "acquisition watchdog missing"
    assert not bench.pipe.frames[start["tag"]].get("p1_cycle"), "pass 1 ran for a dropped frame"
    await bench.wait_for(lambda: len(bench.dma.records) == len(bench.starts), 3000,
                         "acquisition watchdog record")
    rec = bench.dma.records[-1]
    assert rec["stage"] == 0 and rec["reason"] == DROP_WATCHDOG
    assert rec["cycle"] > start["cube_cycle"], "record written before the last cube response"
    bench.pipe.hang = set()
    bench.pipe.acq_hold = 8

    # A drain that ends just inside the window keeps the frame
    bench.pipe.hang = {"acq"}
    bench.pipe.acq_hold = limits["acq"] - 20
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    bench.pipe.hang = set()
    bench.pipe.acq_hold = 8

    # AXI errors reported by the units
    start = bench.frame_start(acq_cycles=20, cube_err=True)
    start["expect_reason"] = DROP_AXI_ERROR
    await drain(bench)
    bench.pipe.err = {"p1": 1}
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = DROP_AXI_ERROR
    await drain(bench)
    bench.pipe.err = {"out": 1}
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = DROP_AXI_ERROR
    await drain(bench)
    bench.pipe.err = {}
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    assert bench.pipe.frames[start["tag"]]["grid_restart"] == 1

    # Overflow and MISSING during acquisition
    start = bench.frame_start(acq_cycles=20, overflow=True)
    start["expect_reason"] = DROP_INPUT_OVERFLOW
    await bench.run(30)
    start = bench.frame_start(acq_cycles=20, stat={"drop_missing": 1, "missing": 40})
    start["expect_reason"] = DROP_MISSING
    await drain(bench)
    assert bench.dma.records[-1]["missing"] == 40
    check_records(bench)


@cocotb.test()
async def test_drop_records_carry_range_counts(dut):
    """A frame dropped at or during acquisition keeps the ITFM_BURSTS and RFFT_SAT that
    arrive behind its FRAME_END, with their quality bits."""
    bench = await make_bench(dut)
    await bench.setup_ring(16, doorbell=16)
    await bench.enable()

    # Descriptor 2 is refused, so the third frame is dropped while it acquires
    bench.dma.not_owned = {2}
    cases = [
        (dict(stat={"drop_missing": 1, "missing": 50, "crc": 2, "itfm": 5, "rfft_sat": 7}),
         DROP_MISSING),
        (dict(overflow=True, stat={"itfm": 1, "rfft_sat": 3}), DROP_INPUT_OVERFLOW),
        (dict(acq_cycles=60, stat={"itfm": 9, "rfft_sat": 0}), DROP_DESC_ERROR),
        (dict(stat={"itfm": 0, "rfft_sat": 11}), 0),
        (dict(stat={"drop_missing": 1, "missing": 20}), DROP_MISSING),
    ]
    for kwargs, reason in cases:
        start = bench.frame_start(**kwargs)
        start["expect_reason"] = reason
        await drain(bench)
    check_records(bench)

    for k, (kwargs, reason) in enumerate(cases):
        stat = kwargs["stat"]
        rec = bench.dma.records[k]
        assert rec["itfm_bursts"] == stat.get("itfm", 0), \
            f"frame {k} (reason {reason}): ITFM_BURSTS {rec['itfm_bursts']}"
        assert rec["rfft_sat"] == stat.get("rfft_sat", 0), \
            f"frame {k} (reason {reason}): RFFT_SAT {rec['rfft_sat']}"
        # Acquisition bits only: a kept frame adds the ego bits of the stand-in
        want = ((int(stat.get("itfm", 0) != 0) << ingest.Q_INTERFERENCE) |
                (int(stat.get("rfft_sat", 0) != 0) << ingest.Q_RFFT_SAT) |
                (int(stat.get("missing", 0) != 0) << ingest.Q_MISSING) |
                (int(stat.get("crc", 0) != 0) << ingest.Q_CRC))
        assert rec["quality"] & 0x7F == want, \
            f"frame {k} (reason {reason}): quality {rec['quality']:#06x}, expected {want:#06x}"


@cocotb.test()
async def test_pose_quality(dut):
    """POSE_CAN and POSE_KEPT follow the ego result's pose source, and a result without a
    pose velocity restarts that frame's grid and sets GRID_RESTART."""
    bench = await make_bench(dut, seed=13)
    await bench.setup_ring(32, doorbell=32)
    await bench.enable()
    grid = pass2.Grid()
    cfg = SimpleNamespace(mount_x=0, mount_y=0, mount_yaw=0, grid_decay=0x40, range_bin=0x199A)
    no_cells = tuple(np.zeros(0, dtype=np.int64) for _ in range(3))
    fresh = pass2.H_SPEED_FRESH | pass2.H_YAW_FRESH | pass2.H_IN_RANGE
    health = {pass2.POSE_RESULT: fresh | pass2.H_GOOD, pass2.POSE_CAN: fresh | pass2.H_DISAGREE,
              pass2.POSE_KEPT: pass2.H_IN_RANGE | pass2.H_PRED_PREV,
              pass2.POSE_NONE: pass2.H_IN_RANGE}
    plan = [pass2.POSE_RESULT, pass2.POSE_CAN, pass2.POSE_KEPT, pass2.POSE_NONE,
            pass2.POSE_RESULT, pass2.POSE_NONE, pass2.POSE_NONE, pass2.POSE_KEPT, pass2.POSE_CAN,
            pass2.POSE_RESULT]
    mask = sum(1 << bit for bit in range(10, 16))
    assert (reg("Q_POSE_CAN"), reg("Q_POSE_KEPT")) == (ingest.Q_POSE_CAN, ingest.Q_POSE_KEPT)
    for index, source in enumerate(plan):
        moved = source != pass2.POSE_NONE
        ego = pass2.EgoResult(vx=0, vy=0, speed=0x0E_0000, heading=0x1000, health=health[source],
                              good=source == pass2.POSE_RESULT, in_range=True, yaw=0x3000,
                              pose_src=source, pose_speed=0x0E_4000 * moved,
                              pose_heading=0x1200 * moved, pose_yaw=0x2000 * moved)
        start = bench.frame_start(acq_cycles=20, stat={"ego": dict(
            speed=ego.speed, heading=ego.heading, health=ego.health, yaw=ego.yaw,
            good=int(ego.good), in_range=1, pose_src=source, pose_speed=ego.pose_speed,
            pose_heading=ego.pose_heading, pose_yaw=ego.pose_yaw)})
        start["expect_reason"] = 0
        await drain(bench)
        frame = bench.pipe.frames[start["tag"]]
        _, restart = grid.frame(cfg, ego, frame["frame_time"], no_cells)
        want = ego.quality() | (int(restart) << Q_GRID_RESTART)
        got = bench.dma.records[-1]["quality"]
        assert got & mask == want & mask, f"frame {index}: quality {got:#06x}, model {want:#06x}"
        assert frame["grid_restart"] == int(restart), f"frame {index}: grid restart"
    check_records(bench)


class GridStartRule:
    """Pose and restart bits of section 5.7, written from the specification alone.

    The pose bits name a source only on a frame whose grid pass advances the
    pose. A grid start is the first frame whose grid pass begins after a
    reset, the first after a drop in a grid pass, or a frame without a pose
    velocity. Frames dropped before their ego result begin no grid pass.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.first = True
        self.restart = False

    def frame(self, source, began=True, dropped_in_pass=False):
        """Expected bits 13 to 15, and the grid restart given with the pass-2 start."""
        if not began:
            return 0, None
        start = self.first or self.restart or source == pass2.POSE_NONE
        restart = self.restart or source == pass2.POSE_NONE
        bits = int(restart) << Q_GRID_RESTART
        if not start and source == pass2.POSE_CAN:
            bits |= 1 << ingest.Q_POSE_CAN
        if not start and source == pass2.POSE_KEPT:
            bits |= 1 << ingest.Q_POSE_KEPT
        self.first = False
        self.restart = dropped_in_pass
        return bits, int(restart)


def pose_ego(source):
    fresh = pass2.H_SPEED_FRESH | pass2.H_YAW_FRESH | pass2.H_IN_RANGE
    health = {pass2.POSE_RESULT: fresh | pass2.H_GOOD, pass2.POSE_CAN: fresh | pass2.H_DISAGREE,
              pass2.POSE_KEPT: pass2.H_IN_RANGE | pass2.H_PRED_PREV,
              pass2.POSE_NONE: pass2.H_IN_RANGE}[source]
    moved = source != pass2.POSE_NONE
    return dict(speed=0x0E_0000, heading=0x1000, health=health, yaw=0x3000,
                good=int(source == pass2.POSE_RESULT), in_range=1, pose_src=source,
                pose_speed=0x0E_4000 * moved, pose_heading=0x1200 * moved,
                pose_yaw=0x2000 * moved)


@cocotb.test()
async def test_pose_bits_grid_start(dut):
    """POSE_CAN and POSE_KEPT stay 0 on the first frame of a grid start: after a hardware
    or soft reset, after a drop in a grid pass and without a pose velocity. Frames dropped
    before their ego result do not count, and a record dropped in its grid pass keeps the
    bits of its ego result."""
    can, kept, none = pass2.POSE_CAN, pass2.POSE_KEPT, pass2.POSE_NONE
    bench = await make_bench(dut, seed=29)
    rule = GridStartRule()
    mask = 0x7 << Q_GRID_RESTART

    async def frame(source, drop=None, label=""):
        """One frame; `drop` is None, "p1" (before the ego result) or "out" (in the grid pass)."""
        bench.pipe.err = {drop: 1} if drop else {}
        start = bench.frame_start(acq_cycles=20, stat={"ego": pose_ego(source)})
        start["expect_reason"] = DROP_AXI_ERROR if drop else 0
        await drain(bench)
        bench.pipe.err = {}
        want, restart = rule.frame(source, began=drop != "p1", dropped_in_pass=drop == "out")
        got = bench.dma.records[-1]["quality"]
        assert got & mask == want, f"{label}: quality {got:#06x}, expected {want:#06x}"
        frame = bench.pipe.frames[start["tag"]]
        if restart is not None:
            assert frame["grid_restart"] == restart, f"{label}: grid restart {restart} expected"
        else:
            assert "p2_cycle" not in frame, f"{label}: pass 2 ran for a frame dropped in pass 1"

    async def soft_reset():
        assert await bench.write(reg("CTRL"), 0x4) == OKAY
        await bench.wait_for(lambda: not bench.out["o_soft_reset"], 400, "soft reset end")
        bench.starts = []
        bench.dma.records = []
        rule.reset()
        await bench.setup_ring(32, doorbell=32)
        await bench.enable()

    # First frame after a hardware reset, then later frames
    await bench.setup_ring(32, doorbell=32)
    await bench.enable()
    await frame(can, label="first after reset, CAN")
    await frame(can, label="second, CAN")
    await frame(kept, label="third, KEPT")

    # A drop in the grid pass keeps the bits; the next grid pass restarts
    await frame(can, drop="out", label="dropped in the grid pass, CAN")
    await frame(can, label="restart after a drop, CAN")
    await frame(kept, label="after the restart, KEPT")
    await frame(kept, drop="out", label="dropped in the grid pass, KEPT")
    await frame(kept, label="restart after a drop, KEPT")

    # A drop before the ego result begins no grid pass
    await frame(can, drop="p1", label="dropped in pass 1, CAN")
    await frame(can, label="after a pass-1 drop, CAN")
    await frame(can, drop="out", label="dropped in the grid pass again")
    await frame(kept, drop="p1", label="dropped in pass 1 with a restart pending")
    await frame(can, label="restart after a drop, past a pass-1 drop")

    # No pose velocity starts the grid on that frame itself
    await frame(none, label="no pose velocity")
    await frame(kept, label="after no pose velocity, KEPT")
    check_records(bench)

    # Hardware reset: frames dropped before their grid pass do not take the start
    await bench.reset()
    rule.reset()
    await bench.setup_ring(32, doorbell=32)
    await bench.enable()
    await frame(can, drop="p1", label="first after reset, dropped in pass 1")
    await frame(kept, drop="p1", label="second after reset, dropped in pass 1")
    await frame(kept, label="first grid pass after reset, KEPT")
    await frame(can, label="next, CAN")
    check_records(bench)

    # The first grid pass after a reset is itself dropped
    await bench.reset()
    rule.reset()
    await bench.setup_ring(32, doorbell=32)
    await bench.enable()
    await frame(can, drop="out", label="first after reset, dropped in the grid pass")
    await frame(can, label="restart after the first pass, CAN")
    await frame(can, label="next, CAN")
    check_records(bench)

    # A soft reset starts the grid again and cancels a pending restart
    await frame(kept, drop="out", label="dropped in the grid pass before a soft reset")
    await soft_reset()
    await frame(can, label="first after soft reset, CAN")
    await frame(kept, label="after soft reset, KEPT")
    check_records(bench)


# =============================================================================
# Descriptor and ring errors, FATAL
# =============================================================================
@cocotb.test()
async def test_ring_and_fatal_errors(dut):
    """DESC_ERROR, RING_ERROR recovery by soft reset, and FATAL."""
    bench = await make_bench(dut)
    await bench.setup_ring(8, doorbell=8)
    await bench.write(reg("IRQ_ENABLE"), 0x3F)
    await bench.enable()

    # A descriptor not owned by hardware is refused
    bench.dma.not_owned = {1}
    a = bench.frame_start(acq_cycles=30)
    a["expect_reason"] = 0
    await bench.run(60)
    b = bench.frame_start(acq_cycles=200)
    b["expect_reason"] = DROP_DESC_ERROR
    await bench.wait_for(lambda: "o_acq_drop" in bench.seen, 100, "acq_drop")
    await drain(bench)
    check_records(bench)
    assert await bench.read(reg("IRQ_STATUS")) & IRQ_DESC_ERROR
    assert bench.out["o_irq"] == 1

    # A record write error latches RING_ERROR with the index and stops frames
    bench.dma.rec_err_index = 2
    c = bench.frame_start(acq_cycles=20)
    await bench.wait_for(lambda: bench.dma.records and bench.dma.records[-1]["err"], 3000,
                         "failing record write")
    await bench.run(5)
    status = await bench.read(reg("STATUS"))
    assert status & 0x2, "RING_ERROR not set"
    assert await bench.read(reg("RING_ERROR_INFO")) == 0x100 | 2
    assert await bench.read(reg("IRQ_STATUS")) & IRQ_RING_ERROR
    assert bench.out["o_acq_enable"] == 0
    assert await bench.write(reg("CTRL"), 0x9) == SLVERR, "RING_SETUP taken with a frame live"
    assert bench.dma.records[-1]["seq"] == 2 and bench.dma.records[-1]["index"] == 2

    # Soft reset abandons the live frame and clears the ring state
    assert await bench.write(reg("CTRL"), 0x5) == OKAY
    await bench.wait_for(lambda: not bench.out["o_soft_reset"], 500, "soft reset end")
    status = await bench.read(reg("STATUS"))
    assert status & 0x8B == 0, f"STATUS {status:#x} after soft reset"
    assert await bench.read(reg("FRAME_COUNT")) == 0
    assert await bench.read(reg("RING_STATUS")) == 0
    bench.dma.rec_err_index = None
    bench.dma.records = []
    bench.starts = []
    await bench.setup_ring(8, doorbell=8)
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    check_records(bench)

    # FATAL from the dma: status, interrupt and no new frames
    bench.at(1, i_fatal=1)
    await bench.run(3)
    assert await bench.read(reg("STATUS")) & 0x1
    assert await bench.read(reg("IRQ_STATUS")) & IRQ_FATAL
    assert bench.out["o_acq_enable"] == 0


# =============================================================================
# Soft reset
# =============================================================================
@cocotb.test()
async def test_soft_reset_lost_response(dut):
    """A soft reset that cannot drain ends with HARD_RESET_REQUIRED."""
    bench = await make_bench(dut)
    await bench.setup_ring(8, doorbell=8)
    assert await bench.write(reg("FATAL_TIMEOUT"), 400) == OKAY
    await bench.enable()
    bench.pipe.hang = {"p1"}
    start = bench.frame_start(acq_cycles=20)
    await bench.wait_for(lambda: bench.pipe.frames.get(start["tag"], {}).get("p1_cycle"), 400,
                         "pass 1 start")

    # The dma never goes idle: a response is lost
    bench.dma.idle_override = 0
    assert await bench.write(reg("CTRL"), 0x5) == OKAY
    begin = bench.cycle
    assert bench.out["o_soft_reset"] == 1
    assert await bench.read(reg("CTRL")) & 0x4
    assert await bench.read(reg("STATUS")) & 0x8
    await bench.wait_for(lambda: not bench.out["o_soft_reset"], 2000, "soft reset end")
    assert bench.cycle - begin >= 390, "soft reset ended before FATAL_TIMEOUT"
    status = await bench.read(reg("STATUS"))
    assert status & 0x80, "HARD_RESET_REQUIRED not set"
    assert status & 0x8 == 0
    assert await bench.read(reg("CTRL")) & 0x4 == 0
    assert bench.out["o_discard_all"] == 1
    assert bench.out["o_acq_enable"] == 0
    assert not bench.dma.records, "a record was written for an abandoned frame"

    # Registers keep working; another soft reset does not clear the state
    assert await bench.write(reg("WDOG_PASS1"), 0x77) == OKAY
    assert await bench.read(reg("WDOG_PASS1")) == 0x77
    assert await bench.write(reg("CTRL"), 0x5) == OKAY
    await bench.run(5)
    assert bench.out["o_soft_reset"] == 0
    assert bench.out["o_discard_all"] == 1

    # Only a hardware reset clears it
    await bench.reset()
    await bench.step()
    assert bench.out["o_discard_all"] == 0
    assert await bench.read(reg("STATUS")) == 0


@cocotb.test()
async def test_soft_reset_drains(dut):
    """A soft reset with frames live: flush, abandon without records, restart."""
    bench = await make_bench(dut)
    await bench.setup_ring(8, doorbell=8)
    await bench.enable()
    bench.pipe.delays = (300, 400)
    bench.frame_start(acq_cycles=20)
    await bench.run(50)
    bench.frame_start(acq_cycles=200)
    await bench.run(60)
    assert await bench.read(reg("STATUS")) >> 8 & 7 == 2
    assert await bench.write(reg("CTRL"), 0x4) == OKAY
    await bench.wait_for(lambda: not bench.out["o_soft_reset"], 200, "soft reset end")
    assert await bench.read(reg("STATUS")) & 0x7FF == 0
    assert await bench.read(reg("RING_STATUS")) == 0
    assert await bench.write(reg("RING_DOORBELL"), 1) == SLVERR, "ring kept after soft reset"
    await bench.run(1000)
    assert not bench.dma.records
    bench.starts = []
    bench.pipe.delays = (5, 30)
    await bench.setup_ring(8, doorbell=8)
    await bench.enable()
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    check_records(bench)
    assert bench.dma.records[0]["seq"] == 0


# =============================================================================
# Ring lock-out
# =============================================================================
STATUS_RING_READY = 1 << 11


async def chirps(bench, count):
    for _ in range(count):
        bench.at(1, i_chirp_start=1)
        await bench.step()
    await bench.run(2)


@cocotb.test()
async def test_ring_lockout(dut):
    """No frame before RING_SETUP; discarded chirps counted in NO_RING_COUNT."""
    bench = await make_bench(dut)

    # ENABLE before the ring: nothing may start, chirps are counted
    assert await bench.write(reg("CTRL"), 0x1) == OKAY
    await bench.run(2)
    assert not await bench.read(reg("STATUS")) & STATUS_RING_READY
    assert bench.out["o_acq_enable"] == 0
    await chirps(bench, 3)
    assert await bench.read(reg("NO_RING_COUNT")) == 3

    # With ENABLE clear the chirps are not counted
    assert await bench.write(reg("CTRL"), 0x0) == OKAY
    await chirps(bench, 2)
    assert await bench.read(reg("NO_RING_COUNT")) == 3
    assert await bench.write(reg("CTRL"), 0x1) == OKAY

    # A refused RING_SETUP leaves the lock-out in place
    assert await bench.write(reg("RING_BASE_LO"), 0x40) == OKAY
    assert await bench.write(reg("CTRL"), 0x9) == SLVERR
    assert not await bench.read(reg("STATUS")) & STATUS_RING_READY
    assert await bench.write(reg("RING_BASE_LO"), 0) == OKAY

    # Chirps every cycle across the accepted RING_SETUP write: those up to two
    # cycles before BVALID are counted, later ones see the ring
    assert await bench.write(reg("RING_SIZE"), 8) == OKAY
    before = await bench.read(reg("NO_RING_COUNT"))
    write = bench.axil.post_write(reg("CTRL"), 0x9)
    first = bench.cycle + 1
    while write["resp"] is None:
        bench.at(1, i_chirp_start=1)
        await bench.step()
    last = bench.cycle
    await bench.run(3)
    assert write["resp"] == OKAY
    counted = await bench.read(reg("NO_RING_COUNT")) - before
    expected = max(0, min(last, write["b_cycle"] - 2) - first + 1)
    assert counted == expected, f"{counted} chirps counted, expected {expected}"
    assert await bench.read(reg("STATUS")) & STATUS_RING_READY
    assert bench.out["o_acq_enable"] == 1
    await chirps(bench, 4)
    assert await bench.read(reg("NO_RING_COUNT")) == before + expected, "counted with a ring"

    # The first frame runs normally
    bench.dma.ring_size = 8
    assert await bench.write(reg("RING_DOORBELL"), 8) == OKAY
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    check_records(bench)

    # A soft reset clears RING_READY and the count; ENABLE stays set
    assert await bench.write(reg("CTRL"), 0x5) == OKAY
    await bench.wait_for(lambda: not bench.out["o_soft_reset"], 500, "soft reset end")
    assert not await bench.read(reg("STATUS")) & STATUS_RING_READY
    assert await bench.read(reg("NO_RING_COUNT")) == 0
    assert await bench.read(reg("CTRL")) & 0x1
    assert bench.out["o_acq_enable"] == 0
    await chirps(bench, 5)
    assert await bench.read(reg("NO_RING_COUNT")) == 5

    # The count saturates
    await FallingEdge(dut.i_clk)
    dut.i_chirp_start.value = 1
    await ClockCycles(dut.i_clk, 0x1_0005)
    await FallingEdge(dut.i_clk)
    dut.i_chirp_start.value = 0
    bench.at_falling = True
    await bench.run(2)
    assert await bench.read(reg("NO_RING_COUNT")) == 0xFFFF

    # A hardware reset clears it
    await bench.reset()
    assert await bench.read(reg("NO_RING_COUNT")) == 0


# =============================================================================
# Writes at the chirp start of a frame
# =============================================================================
def start_after_chirp(bench, delay):
    """A frame start pulse `delay` cycles on, with its chirp start two cycles before it."""
    bench.at(delay - 2, i_chirp_start=1)
    return bench.frame_start(acq_cycles=20, delay=delay)


@cocotb.test()
async def test_chirp_start_boundary(dut):
    """A write whose cycle before BVALID is the chirp start's cycle or earlier is seen
    by that chirp start's frame, and a later one is not: COMMIT, the refusal of staged
    writes while COMMIT is pending, and RING_SETUP, which a chirp start of the cycle
    before refuses while frames may start."""
    bench = await make_bench(dut)
    await bench.setup_ring(256, doorbell=256)
    await bench.enable()

    # COMMIT
    before = await bench.read(reg("WDOG_PASS1"))
    seen = set()
    for delta in range(-3, 4):
        await bench.run(300)
        value = 0x5000 + delta + 3
        assert await bench.write(reg("WDOG_PASS1"), value) == OKAY
        first = start_after_chirp(bench, 6 + delta)
        second = start_after_chirp(bench, 40)
        commit = bench.axil.post_write(reg("CTRL"), 0x3)
        await bench.run(60)
        taken = commit["b_cycle"] - 1 <= first["cycle"] - 2
        seen.add(taken)
        expected = value if taken else before
        assert first["cfg"]["wdog_pass1"] == expected, f"delta {delta}: COMMIT boundary, {first}"
        assert second["cfg"]["wdog_pass1"] == value, f"delta {delta}: COMMIT lost"
        before = value
    assert seen == {True, False}, f"the sweep missed the COMMIT boundary: {seen}"

    # Staged write while COMMIT is pending
    staged = await bench.read(reg("CHIRP_GAP"))
    seen = set()
    for delta in range(-3, 5):
        await bench.run(300)
        await bench.commit()
        value = 0x300 + delta + 3
        start = start_after_chirp(bench, 6 + delta)
        item = bench.axil.post_write(reg("CHIRP_GAP"), value)
        while item["resp"] is None:
            await bench.step()
        await bench.run(8)
        chirp = start["cycle"] - 2
        effect = item["b_cycle"] - 1
        assert effect not in (chirp + 1, chirp + 2), f"delta {delta}: write taken before its frame start"
        expected = SLVERR if effect <= chirp else OKAY
        seen.add(expected)
        assert item["resp"] == expected, f"delta {delta}: resp {item['resp']}, chirp {chirp}, effect {effect}"
        assert start["cfg"]["chirp_gap"] == staged, f"delta {delta}: frame took {start['cfg']}"
        if item["resp"] == OKAY:
            staged = value
        assert await bench.read(reg("CHIRP_GAP")) == staged
        assert not await bench.read(reg("CTRL")) & 0x2, "COMMIT still pending"
    assert seen == {OKAY, SLVERR}, f"the sweep missed the refusal boundary: {seen}"

    await drain(bench)
    check_records(bench)

    # RING_SETUP with chirp starts that begin no frame
    seen = set()
    for enable in (1, 0):
        for delta in range(-1, 5):
            await bench.run(20)
            bench.at(1 + delta if delta >= 0 else 1, i_chirp_start=int(delta >= 0))
            first = bench.cycle + 1 + max(delta, 0)
            write = bench.axil.post_write(reg("CTRL"), 0x8 | enable)
            while write["resp"] is None:
                await bench.step()
            await bench.run(4)
            refused = enable == 1 and delta >= 0 and write["b_cycle"] - 2 == first
            seen.add(refused)
            assert write["resp"] == (SLVERR if refused else OKAY), \
                f"ENABLE {enable}, chirp at {first}, BVALID at {write['b_cycle']}: resp {write['resp']}"
            assert bench.out["o_acq_enable"] == enable
    assert seen == {True, False}, f"the sweep missed the RING_SETUP refusal: {seen}"


# =============================================================================
# Runner
# =============================================================================
def test_ctl():
    sources = [ROOT / "rtl" / "pkg" / "tdbs_pkg.sv"] + [
        ROOT / "rtl" / f"tdbs_ctl{suffix}.sv" for suffix in
        ["_regs", "_tbl", "_seq", "_stage", "_staged", "_recq", ""]]
    run("tdbs_ctl", sources=sources)


@cocotb.test()
async def test_doorbell_room(dut):
    """A doorbell past the free ring entries is refused and changes nothing."""
    bench = await make_bench(dut)
    await bench.setup_ring(8, doorbell=6)
    assert await bench.write(reg("RING_DOORBELL"), 3) == SLVERR, "COUNT 6 + 3 over RING_SIZE 8"
    assert (await bench.read(reg("RING_STATUS")) >> 16) & 0x1FF == 6
    assert await bench.write(reg("RING_DOORBELL"), 2) == OKAY
    assert await bench.write(reg("RING_DOORBELL"), 1) == SLVERR, "COUNT 8 + 1 over RING_SIZE 8"

    # Returned records free their entries again
    await bench.enable()
    for _ in range(3):
        bench.frame_start()
        await bench.run(100)
    await drain(bench)
    check_records(bench)
    assert len(bench.dma.records) == 3
    assert await bench.write(reg("RING_DOORBELL"), 4) == SLVERR, "COUNT 5 + 4 over RING_SIZE 8"
    assert await bench.write(reg("RING_DOORBELL"), 3) == OKAY
    assert (await bench.read(reg("RING_STATUS")) >> 16) & 0x1FF == 8


@cocotb.test()
async def test_ring_setup_refusals(dut):
    """RING_SETUP with RING_SIZE 0 and a doorbell before RING_SETUP are refused."""
    bench = await make_bench(dut)

    # Reset RING_SIZE is 0, so the set-up is refused and ENABLE is not taken
    assert await bench.write(reg("RING_SIZE"), 0) == OKAY
    assert await bench.write(reg("CTRL"), 0x9) == SLVERR, "RING_SETUP taken with RING_SIZE 0"
    assert not await bench.read(reg("STATUS")) & STATUS_RING_READY
    assert not await bench.read(reg("CTRL")) & 0x1, "ENABLE taken from a refused CTRL write"

    # A doorbell before any accepted set-up changes nothing
    assert await bench.write(reg("RING_DOORBELL"), 1) == SLVERR, "doorbell taken before RING_SETUP"
    assert (await bench.read(reg("RING_STATUS")) >> 16) & 0x1FF == 0

    # The set-up with a legal size is taken and the first frame completes
    await bench.setup_ring(4, doorbell=2)
    assert (await bench.read(reg("RING_STATUS")) >> 16) & 0x1FF == 2
    await bench.enable()
    start = bench.frame_start(acq_cycles=20)
    start["expect_reason"] = 0
    await drain(bench)
    check_records(bench)
    assert len(bench.dma.records) == 1

    # After a soft reset the ring must be set up again before a doorbell
    assert await bench.write(reg("CTRL"), 0x5) == OKAY
    await bench.wait_for(lambda: not bench.out["o_soft_reset"], 500, "soft reset end")
    assert await bench.write(reg("RING_DOORBELL"), 1) == SLVERR, "doorbell taken after a soft reset"
