# =============================================================================
# test_top_lost.py : a lost response on every AXI client
# =============================================================================

import os

import cocotb
import pytest

from dv.model.records import DONE, OWN
from dv.tb import harness
from dv.tb.checks import Report, check_records
from dv.tb.clock import cycles
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.host import (GRID_BASE, GRID_STRIDE, IMAGE_BASE, IMAGE_STRIDE, LIST_BASE, LIST_STRIDE, RING_BASE)
from dv.tb.regs import IRQ_FATAL, REG, STATUS_FATAL
from dv.model.top import IRQ_DROP, IRQ_FRAME
from dv.tb.scenario import BASES, CMAP_BASE, make_config, make_samples, make_stream
from dv.tb.units import FULL, long_case, needs

SCENE = {"name": "lost", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 93, "road": False}

FATAL_TIMEOUT = 4_000
FATAL_SLACK = 64
LIVE_SHIFT = 8
LIVE_MASK = 0x7

# Client, direction, address window of the first frame (descriptor 0, cube
# bank 0) and the bursts let through before the withheld one, per seed. The
# second seed of the descriptor reader withholds the second frame's read, so
# that case runs two frames and the first one's record is checked.
CLIENTS = {
    "cube_write":  ("write", "cube",  {101: 0, 102: 77}),
    "cube_read":   ("read",  "cube",  {101: 0, 102: 60}),
    "cmap_read":   ("read",  "cmap",  {101: 0, 102: 9}),
    "desc_read":   ("read",  "ring",  {101: 0, 102: 1}),
    "cmap_write":  ("write", "cmap",  {101: 0, 102: 13}),
    "image":       ("write", "image", {101: 0, 102: 150}),
    "grid":        ("write", "grid",  {101: 0, 102: 300}),
    "list":        ("write", "list",  {101: 0, 102: 0}),
    "record_body": ("write", "body",  {101: 0, 102: 0}),
    "record_word": ("write", "word",  {101: 0, 102: 0}),
}
SEEDS = (101, 102)
TWO_FRAMES = {("desc_read", 102)}


def window(cfg, name):
    return {
        "cube":  (BASES[0], BASES[0] + cfg.cube_bytes),
        "cmap":  (CMAP_BASE, CMAP_BASE + 0x0100_0000),
        "ring":  (RING_BASE, RING_BASE + 128 * 8),
        "image": (IMAGE_BASE, IMAGE_BASE + IMAGE_STRIDE),
        "grid":  (GRID_BASE, GRID_BASE + GRID_STRIDE),
        "list":  (LIST_BASE, LIST_BASE + LIST_STRIDE),
        "body":  (RING_BASE + 64, RING_BASE + 128),
        "word":  (RING_BASE, RING_BASE + 64),
    }[name]


@cocotb.test()
async def lost(dut):
    """One frame with one burst of a client never answered. FATAL and IRQ.FATAL
    come FATAL_TIMEOUT + 1 to + 64 cycles after the burst's handshake, and the
    frame stays live without a record and without IRQ.FRAME or IRQ.DROP. A
    lost B of a record's word 0 leaves the record in memory, still without
    the interrupt."""
    client = os.environ["TDBS_CASE"]
    seed = int(os.environ["TDBS_LOST_SEED"])
    kind, place, skips = CLIENTS[client]
    env = TopEnv(dut, seed=seed)
    cfg = make_config(SCENE)
    samples, scene = make_samples(SCENE, cfg)
    env.watchdog(400_000, f"lost {client} response")
    report = Report(env)
    lo, hi = window(cfg, place)
    env.dram.withhold(kind, lo, hi, skips[seed])

    await env.reset()
    # o_irq starts from a random value before the reset
    env.irq_log = []
    await env.write(REG["FATAL_TIMEOUT"], FATAL_TIMEOUT)
    # the line rises for FATAL only, and the other causes stay latched
    await env.write(REG["IRQ_ENABLE"], IRQ_FATAL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    frames = 2 if (client, seed) in TWO_FRAMES else 1
    gap = 90_000 if frames > 1 else None
    sender = cocotb.start_soon(env.send(make_stream(SCENE, cfg, samples, frames, gap=gap)))
    waited = 0
    while not env.irq_log and waited < 300_000:
        await cycles(dut.clk, 100)
        waited += 100
    if not env.dram.withheld:
        env.fail(f"{client}: no burst in {lo:#x}-{hi:#x} was withheld")
        env.check()
    burst = env.dram.withheld[0]
    handshake = burst.aw_cycle if kind == "write" else burst.ar_cycle
    if not env.irq_log:
        env.fail(f"{client}: no interrupt within 300,000 cycles of the burst withheld at {burst.addr:#x}")
        env.check()

    # The memory logs the counter before the handshake edge and the interrupt
    # monitor the counter after the edge at which o_irq rises, a cycle after FATAL.
    delay = env.irq_log[0] - 1 - handshake
    env.note(f"{client} {kind} withheld at {burst.addr:#x}: FATAL {delay} cycles after the handshake")
    if not FATAL_TIMEOUT + 1 <= delay <= FATAL_TIMEOUT + FATAL_SLACK:
        report.fail(f"{client}: FATAL {delay} cycles after the handshake, expected "
                    f"{FATAL_TIMEOUT + 1} to {FATAL_TIMEOUT + FATAL_SLACK}")
    await sender
    await env.idle(3_000)

    status, _ = await env.read(REG["STATUS"])
    irq, _ = await env.read(REG["IRQ_STATUS"])
    if not status & STATUS_FATAL or not irq & IRQ_FATAL:
        report.fail(f"{client}: STATUS {status:#x} IRQ_STATUS {irq:#x}, expected FATAL in both")
    done = frames - 1
    if done == 0 and irq & (IRQ_FRAME | IRQ_DROP):
        report.fail(f"{client}: IRQ_STATUS {irq:#x} has FRAME or DROP with a response of the frame missing")
    env.host.poll()
    word0 = int.from_bytes(env.dram.read(RING_BASE + 128 * done, 4), "little")
    model = env.build_model()
    started = model.started()
    if done:
        # the frames before the one with the lost response finish as usual
        if len(env.host.captures) != done or not irq & IRQ_FRAME:
            report.fail(f"{client}: {len(env.host.captures)} records and IRQ_STATUS {irq:#x}, expected "
                        f"{done} record with IRQ.FRAME")
        model.expect_pass2()
        check_records(env, model, report, started[:done])
    if client == "record_word":
        # the word is in memory although its B never came
        if len(env.host.captures) != 1 or len(started) != 1:
            report.fail(f"{client}: {len(env.host.captures)} records in memory for {len(started)} frames, "
                        f"expected the one record")
        else:
            model.expect_pass2()
            check_records(env, model, report, started)
    else:
        if len(env.host.captures) > done or word0 & DONE or not word0 & OWN:
            report.fail(f"{client}: descriptor {done} word 0 is {word0:#x} with a response of its frame "
                        f"missing, expected OWN and no DONE")
        live = (status >> LIVE_SHIFT) & LIVE_MASK
        if len(started) > done and not live:
            report.fail(f"{client}: STATUS.LIVE = 0 with frame {started[0].seq} unfinished")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:30]))


def lost_case(client, seed):
    marks = [long_case("second seed of every client")] if seed != SEEDS[0] else []
    return pytest.param(client, seed, marks=marks, id=f"{client}-{seed}")


@needs(FULL)
@pytest.mark.parametrize("client,seed", [lost_case(c, s) for s in SEEDS for c in CLIENTS])
def test_lost(client, seed):
    harness.run("dv.tb.test_top_lost", "lost", extra_env={"TDBS_CASE": client, "TDBS_LOST_SEED": str(seed)},
                name=f"lost_{client}_{seed}")
