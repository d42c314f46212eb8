# =============================================================================
# test_top_axi_error.py : SLVERR and DECERR on every frame-data client
# =============================================================================

import os

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.model import ingest as ing
from dv.model.config import REG
from dv.model.records import DONE, OWN
from dv.model.top import IRQ_DROP, IRQ_FRAME, IRQ_RING_ERROR
from dv.tb import harness
from dv.tb.checks import WID_RECORD, Report, check_all, drop_name
from dv.tb.clock import cycles
from dv.tb.dram import DECERR, SLVERR
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.host import GRID_BASE, GRID_STRIDE, IMAGE_BASE, IMAGE_STRIDE, LIST_BASE, LIST_STRIDE, RING_BASE
from dv.tb.regs import CTRL_ENABLE, CTRL_RING_SETUP, IRQ_ALL
from dv.tb.scenario import BASES, CMAP_BASE, make_config, make_samples, make_stream
from dv.tb.units import FULL, long_case, needs

CASE = {"name": "axi_error", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 53, "road": False}
RING = 8
SPAN = 0x0100_0000

# client, DRAM ranges, direction
CLIENTS = [
    ("cube write", [(base, base + SPAN) for base in BASES], "write"),
    ("cube read", [(base, base + SPAN) for base in BASES], "read"),
    ("cell-map write", [(CMAP_BASE, CMAP_BASE + SPAN)], "write"),
    ("cell-map read", [(CMAP_BASE, CMAP_BASE + SPAN)], "read"),
    ("image write", [(IMAGE_BASE, IMAGE_BASE + RING * IMAGE_STRIDE)], "write"),
    ("grid write", [(GRID_BASE, GRID_BASE + RING * GRID_STRIDE)], "write"),
    ("list write", [(LIST_BASE, LIST_BASE + RING * LIST_STRIDE)], "write"),
]
RESPONSES = {"slverr": (SLVERR, DECERR), "decerr": (DECERR, SLVERR)}


def error_bursts(env):
    return sum(1 for b in env.dram.write_log + env.dram.read_log if b.resp != 0)


@cocotb.test()
async def axi_error(dut):
    """Each frame meets one error response on one client and is dropped
    AXI_ERROR; a frame with no error after them is kept."""
    first, second = RESPONSES[os.environ["TDBS_CASE"]]
    env = TopEnv(dut, seed=CASE["seed"], ring_size=RING)
    cfg = make_config(CASE)
    samples, _ = make_samples(CASE, cfg)
    env.watchdog(4_000_000, "AXI error frames")
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], 0x3F)
    await env.host.setup()
    await env.configure(cfg)
    # no CAN data, so health is not good and every detection reaches the target list
    failures = []

    for n, (client, ranges, direction) in enumerate(CLIENTS + [("none", [], "")]):
        resp = first if n % 2 == 0 else second
        env.dram.error_ranges = [(lo, hi, resp, direction) for lo, hi in ranges]
        drops_before, _ = await env.read(REG["DROP_COUNT"])
        errors_before = error_bursts(env)
        await env.send(make_stream(CASE, cfg, samples, 1))
        if not await env.wait_records(n + 1, 900_000):
            break
        record = env.host.captures[n].record
        drops, _ = await env.read(REG["DROP_COUNT"])
        env.dram.error_ranges = []
        hit = error_bursts(env) - errors_before
        if client == "none":
            if record["dropped"]:
                failures.append(f"frame {record['seq']} without an error dropped {drop_name(record['reason'])}")
            continue
        if not hit:
            failures.append(f"{client}: no burst met the error range, so the case tested nothing")
        elif not record["dropped"] or record["reason"] != ing.DROP_AXI_ERROR:
            failures.append(f"{client}: frame {record['seq']} record {drop_name(record['reason'])} "
                            f"dropped={record['dropped']}, expected AXI_ERROR")
        if drops != drops_before + 1:
            failures.append(f"{client}: DROP_COUNT {drops_before} -> {drops}, expected one more")
        # let the drained stage settle before the next frame's error range
        await ClockCycles(dut.clk, 2000)

    seqs = [c.record["seq"] for c in env.host.captures]
    if not seqs or seqs != list(range(seqs[0], seqs[0] + len(CLIENTS) + 1)):
        failures.append(f"record sequence numbers {seqs}, expected {len(CLIENTS) + 1} in order")
    env.check()
    if failures:
        raise CheckFailure("; ".join(failures))


@needs(FULL)
@long_case("eight frames with their drains, 40 minutes on a coverage build")
@pytest.mark.parametrize("order", list(RESPONSES))
def test_axi_error(order):
    harness.run("dv.tb.test_top_axi_error", "axi_error", extra_env={"TDBS_CASE": order},
                name=f"axi_error_{order}")


# =============================================================================
# Error response on a record write
# =============================================================================
RECORD_CASE = {"name": "record_error", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 57, "road": False}
RECORD_RING = 4
STATUS_RING_ERROR = 1 << 1
STATUS_HARD_RESET = 1 << 7
STATUS_LIVE = 0x7 << 8
STATUS_RING_READY = 1 << 11
INFO_RECORD = 1 << 8

# part of descriptor 0 that fails, response
RECORD_ERRORS = {
    "body_slverr": ((RING_BASE + 64, RING_BASE + 128), SLVERR),
    "body_decerr": ((RING_BASE + 64, RING_BASE + 128), DECERR),
    "word0_slverr": ((RING_BASE, RING_BASE + 64), SLVERR),
}


@cocotb.test()
async def record_error(dut):
    """The record of the first frame meets an error response on its body or on
    its word 0. RING_ERROR and IRQ.RING_ERROR must be set with the index in
    RING_ERROR_INFO, word 0 must keep OWN without DONE, no record interrupt
    may follow, the frame must stay live and RING_SETUP must be refused. After
    a soft reset and a new ring the next frame must match the model."""
    from dv.tb.test_top_probe import soft_reset_live
    (lo, hi), resp = RECORD_ERRORS[os.environ["TDBS_CASE"]]
    body = lo != RING_BASE
    env = TopEnv(dut, seed=RECORD_CASE["seed"], ring_size=RECORD_RING)
    cfg = make_config(RECORD_CASE)
    samples, scene = make_samples(RECORD_CASE, cfg)
    env.watchdog(1_200_000, "record write error")
    report = Report(env)

    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    env.dram.error_ranges = [(lo, hi, resp, "write")]
    await env.send(make_stream(RECORD_CASE, cfg, samples, 1))
    waited = 0
    while not env.irq_log and waited < 400_000:
        await cycles(dut.clk, 500)
        waited += 500
    # room for a word 0 write that must not come
    await env.idle(20_000)

    failed = [b for b in env.dram.write_log if b.awid == WID_RECORD and lo <= b.addr < hi]
    words = [b for b in env.dram.write_log if b.awid == WID_RECORD and b.addr == RING_BASE]
    if not failed or any(b.resp != resp for b in failed):
        report.fail(f"record bursts in {lo:#x}-{hi:#x}: {[(hex(b.addr), b.resp) for b in failed]}, expected "
                    f"one answered {resp}, so the case tested nothing")
    if body and words:
        report.fail(f"word 0 of descriptor 0 written {len(words)} times after its body's error response, "
                    f"first in cycle {words[0].aw_cycle}")
    if not body and len(words) != 1:
        report.fail(f"word 0 of descriptor 0 written {len(words)} times, expected the one that failed")
    word0 = int.from_bytes(env.dram.read(RING_BASE, 4), "little")
    if word0 & DONE or not word0 & OWN:
        report.fail(f"descriptor 0 word 0 is {word0:#x}, expected OWN without DONE")
    status, _ = await env.read(REG["STATUS"])
    irq, _ = await env.read(REG["IRQ_STATUS"])
    info, _ = await env.read(REG["RING_ERROR_INFO"])
    env.note(f"after the record error: STATUS {status:#x} IRQ_STATUS {irq:#x} RING_ERROR_INFO {info:#x}")
    if not status & STATUS_RING_ERROR or not irq & IRQ_RING_ERROR:
        report.fail(f"STATUS {status:#x} IRQ_STATUS {irq:#x}, expected RING_ERROR in both")
    if irq & (IRQ_FRAME | IRQ_DROP):
        report.fail(f"IRQ_STATUS {irq:#x} has FRAME or DROP for a record that was not written")
    if info != INFO_RECORD:
        report.fail(f"RING_ERROR_INFO {info:#x}, expected {INFO_RECORD:#x} (record write, descriptor 0)")
    if not status & STATUS_LIVE:
        report.fail(f"STATUS {status:#x}: LIVE is 0, expected the frame whose record failed to stay live")
    await env.write(REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE, expect=SLVERR)
    if env.host.poll():
        report.fail("the host found a record in the ring after the record error")

    # recovery
    env.dram.error_ranges = []
    await soft_reset_live(env, report, "record error")
    status, _ = await env.read(REG["STATUS"])
    if status & (STATUS_RING_ERROR | STATUS_HARD_RESET | STATUS_LIVE | STATUS_RING_READY | 1):
        report.fail(f"STATUS {status:#x} after the soft reset, expected no error, no live frame and no ring")
    env.host.start()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.host.setup()
    await env.send(make_stream(RECORD_CASE, cfg, samples, 1))
    model = env.build_model()
    await env.wait_records(len(model.started()), 400_000)
    await env.idle(2_000)
    model = env.build_model()
    outcome = [(f.seq, drop_name(f.drop) if f.drop else "kept") for f in model.started()]
    if outcome != [(0, "kept")]:
        report.fail(f"after the soft reset the model has {outcome}, expected frame 0 kept")
    check_all(env, model, report, BASES)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:30]))


@needs(FULL)
@pytest.mark.parametrize("case", list(RECORD_ERRORS))
def test_record_error_keeps_frame_live(case):
    harness.run("dv.tb.test_top_axi_error", "record_error", extra_env={"TDBS_CASE": case},
                name=f"record_error_{case}")
