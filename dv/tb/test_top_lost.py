# =============================================================================
# test_top_lost.py : a lost response on every AXI client
# =============================================================================

import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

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


# =============================================================================
# Responses just past the time-out
# =============================================================================
class PortLog:
    """Address and response handshakes of the master port and the first
    cycle of o_irq, sampled mid-cycle so that each is logged in the cycle
    whose closing edge takes it."""

    def __init__(self, dut):
        self.dut = dut
        self.addresses = []         # (cycle, kind, id, addr)
        self.responses = []         # (cycle, kind, id, resp) of a B or a last R beat
        self.irq = None
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        edge = FallingEdge(dut.clk)
        while True:
            await edge
            cycle = int(dut.cycle.value)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.addresses.append((cycle, "write", int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value)))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.addresses.append((cycle, "read", int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.responses.append((cycle, "write", int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))
            if (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
                    and int(dut.m_axi_rlast.value)):
                self.responses.append((cycle, "read", int(dut.m_axi_rid.value), int(dut.m_axi_rresp.value)))
            if self.irq is None and int(dut.irq.value):
                self.irq = cycle

    def handshake(self, kind, ident, addr):
        return next((c for c, k, i, a in self.addresses if (k, i, a) == (kind, ident, addr)), None)

    def waits(self):
        """(handshake, response or None, kind, id, addr) of every burst, matched in
        order within each ID."""
        queues = {}
        for cycle, kind, ident, addr in self.addresses:
            queues.setdefault((kind, ident), []).append([cycle, None, kind, ident, addr])
        taken = {}
        for cycle, kind, ident, _ in self.responses:
            n = taken.get((kind, ident), 0)
            queue = queues.get((kind, ident), [])
            if n < len(queue):
                queue[n][1] = cycle
            taken[(kind, ident)] = n + 1
        return [tuple(b) for queue in queues.values() for b in queue]

    def response(self, kind, ident, after):
        return next((c for c, k, i, _ in self.responses if k == kind and i == ident and c > after), None)


# client, cycles past FATAL_TIMEOUT at which the response is taken, seed
LATE_CASES = {
    "cube_write_plus1": ("cube_write", 1, 111),
    "cube_write_plus2": ("cube_write", 2, 112),
    "cube_write_at_limit": ("cube_write", 0, 113),
    "grid_plus1": ("grid", 1, 114),
    "grid_plus2": ("grid", 2, 115),
    "grid_at_limit": ("grid", 0, 116),
    "cube_read_plus1": ("cube_read", 1, 117),
}


@cocotb.test()
async def late(dut):
    """The response of one burst is taken FATAL_TIMEOUT + n cycles after its
    address handshake, with the memory ready in every cycle. For n of 1 or 2
    FATAL and IRQ.FATAL must be set FATAL_TIMEOUT + 1 to + 64 cycles after the
    handshake; for n = 0 FATAL must never be set and the frame must match
    the model."""
    client, extra, seed = LATE_CASES[os.environ["TDBS_CASE"]]
    kind, place, _ = CLIENTS[client]
    rng = random.Random(seed)
    limit = rng.randint(300, 800)
    latency = rng.randint(4, 20)
    env = TopEnv(dut, seed=seed, latency=latency, stall=0.0)
    cfg = make_config(SCENE)
    samples, scene = make_samples(SCENE, cfg)
    env.watchdog(400_000, f"late {client} response")
    report = Report(env)
    lo, hi = window(cfg, place)
    env.dram.hold(kind, lo, hi, 0, limit + extra)

    await env.reset()
    env.note(f"{client}: FATAL_TIMEOUT {limit}, latency {latency}, response at the limit + {extra}")
    ports = PortLog(dut)
    await env.write(REG["FATAL_TIMEOUT"], limit)
    await env.write(REG["IRQ_ENABLE"], IRQ_FATAL)
    # the host clears IRQ_STATUS, so it collects records only where FATAL must stay clear
    if not extra:
        env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    sender = cocotb.start_soon(env.send(make_stream(SCENE, cfg, samples, 1)))

    # the held response, then the whole FATAL window
    answered = None
    waited = 0
    while waited < 300_000:
        await cycles(dut.clk, 100)
        waited += 100
        if env.dram.held and answered is None:
            burst = env.dram.held[0]
            ident = burst.awid if kind == "write" else burst.arid
            handshake = ports.handshake(kind, ident, burst.addr)
            if handshake is not None:
                answered = ports.response(kind, ident, handshake)
        if answered is not None and env.cycle() > answered + FATAL_SLACK + 100:
            break
    if answered is None:
        env.fail(f"{client}: no burst in {lo:#x}-{hi:#x} was held and answered")
        env.check()
    stamp = burst.aw_cycle if kind == "write" else burst.ar_cycle
    if stamp != handshake:
        report.fail(f"{client}: memory stamped the handshake in cycle {stamp}, the port shows {handshake}")
    if answered - handshake != limit + extra:
        report.fail(f"{client}: response {answered - handshake} cycles after the handshake, the case "
                    f"needs {limit + extra}, so it tested nothing")
    env.note(f"{client} {kind} at {burst.addr:#x}: handshake {handshake}, response {answered}, irq {ports.irq}")

    if extra:
        # o_irq follows FATAL by a cycle
        delay = None if ports.irq is None else ports.irq - 1 - handshake
        if delay is None or not limit + 1 <= delay <= limit + FATAL_SLACK:
            report.fail(f"{client}: response {extra} cycles past the limit, FATAL "
                        f"{'never set' if delay is None else f'{delay} cycles after the handshake'}, "
                        f"expected {limit + 1} to {limit + FATAL_SLACK}")
        status, _ = await env.read(REG["STATUS"])
        irq, _ = await env.read(REG["IRQ_STATUS"])
        if not status & STATUS_FATAL or not irq & IRQ_FATAL:
            report.fail(f"{client}: STATUS {status:#x} IRQ_STATUS {irq:#x}, expected FATAL in both")
        sender.cancel()
    else:
        await sender
        if not await env.wait_records(1, 300_000):
            env.check()
        await env.idle(2_000)
        status, _ = await env.read(REG["STATUS"])
        irq, _ = await env.read(REG["IRQ_STATUS"])
        # the case holds only if no other burst waited past the limit
        over = [(h, r, k, i, hex(a)) for h, r, k, i, a in ports.waits()
                if (r if r is not None else env.cycle()) - h > limit and h != handshake]
        if over:
            report.fail(f"{client}: other bursts waited past the limit, so the case tested nothing: {over[:4]}")
        if ports.irq is not None or status & STATUS_FATAL or irq & IRQ_FATAL:
            report.fail(f"{client}: response at the limit, yet o_irq rose in cycle {ports.irq}, "
                        f"STATUS {status:#x} IRQ_STATUS {irq:#x}")
        model = env.build_model()
        model.expect_pass2()
        check_records(env, model, report)
        if [f.kept for f in model.started()] != [True]:
            report.fail(f"{client}: model frames {[(f.seq, f.drop) for f in model.started()]}, expected one kept")
    ports.task.cancel()
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:30]))


@needs(FULL)
@pytest.mark.parametrize("case", list(LATE_CASES))
def test_fatal_late_response(case):
    harness.run("dv.tb.test_top_lost", "late", extra_env={"TDBS_CASE": case}, name=f"late_{case}")
