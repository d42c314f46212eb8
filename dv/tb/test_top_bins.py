# =============================================================================
# test_top_bins.py : short top-level cases for functional coverage bins
# =============================================================================

import os

import cocotb
import pytest

from dv.model import ingest as ing
from dv.model import pass2 as p2
from dv.model.top import IRQ_DESC_ERROR
from dv.scene.stream import chirp_period
from dv.tb import harness
from dv.tb.checks import Report, check_all, drop_name
from dv.tb.clock import cycles
from dv.tb.dram import DECERR, MIXED
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.host import (GRID_BASE, GRID_STRIDE, IMAGE_BASE, IMAGE_STRIDE, LIST_BASE, LIST_STRIDE,
                        RING_BASE)
from dv.tb.regs import CTRL_ENABLE, CTRL_SOFT_RESET, IRQ_ALL, REG, SLVERR
from dv.tb.scenario import BASES, CMAP_BASE, make_config, make_samples, make_stream
from dv.tb.units import FULL, needs

POINT = {"name": "bins_point", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 101, "road": False}
FIELD = {"name": "bins_field", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 103, "speed": 10.0, "field": True}

RING            = 8
SPAN            = 0x0100_0000
RING_ERROR      = 1 << 1
IRQ_RING_ERROR  = 1 << 3
CELLMAP_READ_ID = 16
# FATAL, RING_ERROR, SOFT_RESET, ACQUIRING, PROCESSING, HARD_RESET, LIVE and RING_READY
STATUS_CLEARED  = 0xFEB


async def start(env, cfg, scene, can=True, service=True, descriptor_fn=None):
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    if service:
        env.host.start()
    await env.host.setup(descriptor_fn=descriptor_fn)
    await env.configure(cfg)
    if can:
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])


async def wait_until(env, condition, limit, step=20):
    waited = 0
    while not condition():
        if waited >= limit:
            return False
        await cycles(env.dut.clk, step)
        waited += step
    return True


async def settle_records(env):
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    return env.build_model()


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


# =============================================================================
# Descriptor ring
# =============================================================================
@cocotb.test()
async def ring_full(dut):
    """Two live frames hold both descriptors of a ring of two: a doorbell is
    refused and changes nothing, and every started frame still gets its record."""
    env = TopEnv(dut, seed=101, ring_size=2)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(1_200_000, "ring full")
    report = Report(env)
    await start(env, cfg, scene)

    period = chirp_period(cfg.n_s)
    sender = cocotb.start_soon(env.send(make_stream(POINT, cfg, samples, 3, gap=period)))
    held = {}

    async def both_claimed():
        while True:
            status, _ = await env.read(REG["RING_STATUS"])
            if (status >> 16) & 0x1FF == 0 and not env.host.captures:
                held["status"] = status
                return
            await cycles(dut.clk, 100)

    claimer = cocotb.start_soon(both_claimed())
    await wait_until(env, lambda: "status" in held, 200_000, step=200)
    claimer.cancel()
    if "status" not in held:
        report.fail("RING_STATUS.COUNT never reached 0 before the first record, so the ring was never full")
    else:
        await env.write(REG["RING_DOORBELL"], 1, expect=SLVERR)
        after, _ = await env.read(REG["RING_STATUS"])
        if (after >> 16) & 0x1FF:
            report.fail(f"RING_STATUS {held['status']:#x} -> {after:#x} after a refused doorbell")

    await sender
    model = await settle_records(env)
    kept = [f.seq for f in model.kept()]
    if kept[:2] != [0, 1]:
        report.fail(f"model outcomes {[(f.seq, drop_name(f.drop)) for f in model.started()]}, "
                    f"expected the first two frames kept")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ring_full():
    harness.run("dv.tb.test_top_bins", "ring_full", name="bins_ring_full")


REFUSALS = {
    "not_owned": lambda d: setattr(d, "own", False),
    "misaligned": lambda d: setattr(d, "list_addr", d.list_addr + 0x40),
}


@cocotb.test()
async def descriptor_refused(dut):
    """A frame that claims a refused descriptor is dropped DESC_ERROR into that
    descriptor, and the next frame is kept."""
    spoil = REFUSALS[os.environ["TDBS_CASE"]]
    env = TopEnv(dut, seed=103, ring_size=4)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(1_000_000, "descriptor refused")
    report = Report(env)

    def descriptor(index):
        d = env.host.slot_descriptor(index)
        if index == 0:
            spoil(d)
        return d

    await start(env, cfg, scene, descriptor_fn=descriptor)
    await env.send(make_stream(POINT, cfg, samples, 2))
    model = await settle_records(env)
    outcomes = [(f.seq, f.desc_index, f.drop) for f in model.started()]
    if outcomes != [(0, 0, ing.DROP_DESC_ERROR), (1, 1, ing.DROP_NONE)]:
        report.fail(f"model outcomes {outcomes}, expected DESC_ERROR in descriptor 0, then a kept frame")
    if not env.host.irq_causes & IRQ_DESC_ERROR:
        report.fail(f"IRQ_STATUS causes seen {env.host.irq_causes:#x}, expected DESC_ERROR among them")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
@pytest.mark.parametrize("case", list(REFUSALS))
def test_descriptor_refused(case):
    harness.run("dv.tb.test_top_bins", "descriptor_refused", extra_env={"TDBS_CASE": case},
                name=f"bins_descriptor_{case}")


# =============================================================================
# Ego jump gate
# =============================================================================
@cocotb.test()
async def ego_jump(dut):
    """With CAN fresh on the first frame and stale on the second, a radar fit
    3.5 m/s away from the last good result fails the jump gate, and both frames
    match the model."""
    slow = dict(FIELD, speed=10.0)
    fast = dict(FIELD, speed=13.5)
    env = TopEnv(dut, seed=113)
    cfg = make_config(slow)
    slow_samples, slow_scene = make_samples(slow, cfg)
    fast_samples, _ = make_samples(fast, cfg)
    env.watchdog(1_500_000, "ego jump")
    report = Report(env)
    await start(env, cfg, slow_scene)
    await env.send(make_stream(slow, cfg, slow_samples, 1))

    # The first frame's ego stage samples the fresh values, so the stale
    # write waits for its record
    await env.wait_records(1, 900_000)
    stale = env.time_of(env.cycle()) - 3 * cfg.can_max_age
    can = slow_scene.can(0)
    await env.can(can["speed"], can["yaw"], stale, stale)
    await env.send(make_stream(fast, cfg, fast_samples, 1))
    model = await settle_records(env)
    check_all(env, model, report, BASES)
    health = [f._expect["pass2"]["ego"].health for f in model.kept() if "pass2" in f._expect]
    if len(health) != 2 or not health[0] & p2.H_GOOD or not health[1] & p2.H_JUMP or health[1] & p2.H_GOOD:
        report.fail(f"model health words {[hex(h) for h in health]}, expected GOOD then JUMP without GOOD")
    finish(env, report)


@needs(FULL)
def test_ego_jump():
    harness.run("dv.tb.test_top_bins", "ego_jump", name="bins_ego_jump")


# =============================================================================
# Soft reset in each processing stage
# =============================================================================
async def soft_reset(env, report, when):
    """Soft reset with ENABLE cleared, then check the cleared frame state."""
    records = len(env.host.captures)
    await env.write(REG["CTRL"], CTRL_SOFT_RESET)
    for _ in range(5_000):
        got, _ = await env.read(REG["CTRL"])
        if not got & CTRL_SOFT_RESET:
            break
        await cycles(env.dut.clk, 20)
    else:
        report.fail(f"{when}: soft reset did not end")
    for name in ("FRAME_COUNT", "DROP_COUNT", "RING_STATUS"):
        got, resp = await env.read(REG[name])
        if got or resp:
            report.fail(f"{when}: {name} = {got:#x} resp {resp} after the soft reset, expected 0")
    status, _ = await env.read(REG["STATUS"])
    if status & STATUS_CLEARED:
        report.fail(f"{when}: STATUS = {status:#x} after the soft reset, expected {STATUS_CLEARED:#x} clear")
    if env.dram.outstanding_writes or env.dram.outstanding_reads:
        report.fail(f"{when}: soft reset ended with AXI responses outstanding")
    await env.idle(500)
    if len(env.host.captures) != records:
        report.fail(f"{when}: a record was written for a frame abandoned by the soft reset")
    env.reset_log.append(env.cycle())


@cocotb.test()
async def soft_reset_stages(dut):
    """Soft reset in pass 1, in ego and in pass 2 of a field frame; the frame
    after the last one matches the model."""
    env = TopEnv(dut, seed=107)
    cfg = make_config(FIELD)
    samples, scene = make_samples(FIELD, cfg)
    env.watchdog(2_500_000, "soft reset stages")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    cellmap = cfg.n_r * cfg.n_d * 4

    def in_pass1(reads, writes):
        return any(b.arid < 16 and not b.done_cycle for b in reads)

    def in_ego(reads, writes):
        done = [b for b in writes if b.awid == 1]
        written = sum(16 * len(b.beats) for b in done)
        return (written >= cellmap and all(b.b_cycle for b in done)
                and not any(b.arid == CELLMAP_READ_ID for b in reads))

    def in_pass2(reads, writes):
        return any(b.awid == 2 and not b.b_cycle for b in writes)

    for when, reached in (("pass 1", in_pass1), ("ego", in_ego), ("pass 2", in_pass2)):
        await env.host.setup()
        await env.configure(cfg)
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        reads, writes = len(env.dram.read_log), len(env.dram.write_log)
        await env.send(make_stream(FIELD, cfg, samples, 1))
        found = await wait_until(env, lambda: reached(env.dram.read_log[reads:], env.dram.write_log[writes:]),
                                 600_000, step=10)
        if not found:
            report.fail(f"the frame never reached {when}")
            finish(env, report)
        await soft_reset(env, report, when)

    env.dram.write_log = []
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(FIELD, cfg, samples, 1))
    model = await settle_records(env)
    if len(model.kept()) != 1 or len(model.started()) != 1:
        report.fail(f"model outcomes {[(f.seq, drop_name(f.drop)) for f in model.started()]}, expected one kept")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_soft_reset_stages():
    harness.run("dv.tb.test_top_bins", "soft_reset_stages", name="bins_soft_reset")


# =============================================================================
# SLVERR and DECERR on every client
# =============================================================================
# client, DRAM ranges, direction; each range answers SLVERR and DECERR by block
CLIENTS = {
    "acquisition": [
        ("cube write", [(base, base + SPAN) for base in BASES], "write"),
        ("cube read", [(base, base + SPAN) for base in BASES], "read"),
        ("cell-map write", [(CMAP_BASE, CMAP_BASE + SPAN)], "write"),
    ],
    "cellmap_read": [
        ("cell-map read", [(CMAP_BASE, CMAP_BASE + SPAN)], "read"),
    ],
    "pass2": [
        ("image write", [(IMAGE_BASE, IMAGE_BASE + RING * IMAGE_STRIDE)], "write"),
        ("grid write", [(GRID_BASE, GRID_BASE + RING * GRID_STRIDE)], "write"),
        ("list write", [(LIST_BASE, LIST_BASE + RING * LIST_STRIDE)], "write"),
    ],
}


def error_bursts(env):
    return [b for b in env.dram.write_log + env.dram.read_log if b.resp]


@cocotb.test()
async def data_errors(dut):
    """Each frame meets SLVERR and DECERR on one client and is dropped
    AXI_ERROR, and a frame with no error after them is kept."""
    clients = CLIENTS[os.environ["TDBS_CASE"]]
    env = TopEnv(dut, seed=109, ring_size=RING)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(3_000_000, "AXI data errors")
    report = Report(env)
    # without CAN data health is not good, so every detection reaches the target list
    await start(env, cfg, scene, can=False)

    for n, (client, ranges, direction) in enumerate(clients + [("none", [], "")]):
        env.dram.error_ranges = [(lo, hi, MIXED, direction) for lo, hi in ranges]
        env.note(f"frame {n}: SLVERR and DECERR on {client}")
        drops_before, _ = await env.read(REG["DROP_COUNT"])
        errors_before = len(error_bursts(env))
        await env.send(make_stream(POINT, cfg, samples, 1))
        if not await env.wait_records(n + 1, 900_000):
            break
        record = env.host.captures[n].record
        drops, _ = await env.read(REG["DROP_COUNT"])
        env.dram.error_ranges = []
        hit = len(error_bursts(env)) - errors_before
        if client == "none":
            if record["dropped"]:
                report.fail(f"frame {record['seq']} without an error dropped {drop_name(record['reason'])}")
            continue
        if not hit:
            report.fail(f"{client}: no burst met the error range, so the case tested nothing")
        elif not record["dropped"] or record["reason"] != ing.DROP_AXI_ERROR:
            report.fail(f"{client}: frame {record['seq']} record {drop_name(record['reason'])} "
                        f"dropped={record['dropped']}, expected AXI_ERROR")
        if drops != drops_before + 1:
            report.fail(f"{client}: DROP_COUNT {drops_before} -> {drops}, expected one more")
        # the dropped stage drains before the next frame's error range
        await env.idle(2_000)

    seqs = [c.record["seq"] for c in env.host.captures]
    if seqs != list(range(len(clients) + 1)):
        report.fail(f"record sequence numbers {seqs}, expected 0 to {len(clients)}")
    finish(env, report)


@needs(FULL)
@pytest.mark.parametrize("group", list(CLIENTS))
def test_data_errors(group):
    harness.run("dv.tb.test_top_bins", "data_errors", extra_env={"TDBS_CASE": group},
                name=f"bins_data_errors_{group}")


async def ring_error(env, report, cfg, samples, kind, resp):
    """One short frame meets `resp` on a record write or a descriptor read:
    RING_ERROR with its index, no record, and a soft reset recovers."""
    lose = cfg.n_l * cfg.n_tx - 2
    env.dram.error_ranges = [(RING_BASE, RING_BASE + 128 * RING, resp, kind)]
    await env.host.setup()
    await env.configure(cfg)
    await env.send(make_stream(dict(POINT, lose_last=lose), cfg, samples, 1))
    status = 0
    for _ in range(2_000):
        status, _ = await env.read(REG["STATUS"])
        if status & RING_ERROR:
            break
        await cycles(env.dut.clk, 50)
    what = f"{'record write' if kind == 'write' else 'descriptor read'} {'SLVERR' if resp == SLVERR else 'DECERR'}"
    if not status & RING_ERROR:
        report.fail(f"{what}: STATUS.RING_ERROR never set ({status:#x})")
    info, _ = await env.read(REG["RING_ERROR_INFO"])
    irq, _ = await env.read(REG["IRQ_STATUS"])
    want = 0x100 if kind == "write" else 0
    if info != want:
        report.fail(f"{what}: RING_ERROR_INFO = {info:#x}, expected {want:#x}")
    if not irq & IRQ_RING_ERROR:
        report.fail(f"{what}: IRQ_STATUS = {irq:#x} without RING_ERROR")
    if not any(b.resp == resp for b in env.dram.write_log + env.dram.read_log):
        report.fail(f"{what}: no burst met the error range")
    if env.host.poll():
        report.fail(f"{what}: a record was handed back with RING_ERROR set")
    env.dram.error_ranges = []
    await env.write(REG["IRQ_STATUS"], irq)
    await soft_reset(env, report, what)
    status, _ = await env.read(REG["STATUS"])
    if status & RING_ERROR:
        report.fail(f"{what}: RING_ERROR still set after the soft reset ({status:#x})")


@cocotb.test()
async def ring_errors(dut):
    """SLVERR and DECERR on a record write and on a descriptor read, each
    followed by a soft reset; the next frame matches the model."""
    env = TopEnv(dut, seed=111, ring_size=RING)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(1_500_000, "ring errors")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    for kind, resp in (("write", SLVERR), ("read", DECERR), ("write", DECERR), ("read", SLVERR)):
        await ring_error(env, report, cfg, samples, kind, resp)

    env.dram.write_log = []
    await env.write(REG["CTRL"], CTRL_ENABLE)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(POINT, cfg, samples, 1))
    model = await settle_records(env)
    if len(model.kept()) != 1 or len(model.started()) != 1:
        report.fail(f"model outcomes {[(f.seq, drop_name(f.drop)) for f in model.started()]}, expected one kept")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_ring_errors():
    harness.run("dv.tb.test_top_bins", "ring_errors", name="bins_ring_errors")
