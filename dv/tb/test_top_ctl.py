# =============================================================================
# test_top_ctl.py : stage watchdogs, ring lock-out and lost responses
# =============================================================================

import json
import os

import cocotb
import pytest

from dv.model import ingest as ing
from dv.scene.stream import chirp_period
from dv.tb import harness
from dv.tb.clock import cycles
from dv.tb.checks import Report, check_all, drop_name
from dv.tb.env import CheckFailure, TopEnv
from dv.model.records import DONE
from dv.model.top import IRQ_DROP, IRQ_FRAME
from dv.tb.host import IMAGE_BASE, IMAGE_STRIDE, RING_BASE
from dv.tb.regs import (CTRL_ENABLE, CTRL_SOFT_RESET, IRQ_ALL, IRQ_FATAL, REG, STAGE_ACQ, STAGE_EGO, STAGE_PASS1,
                        STAGE_PASS2, STATUS_FATAL, STATUS_RING_READY)
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.stages import STAGES, save_stage_times
from dv.tb.units import FULL, needs

SCENE = {"name": "ctl", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 91, "speed": 10.0, "field": True}
POINT = {"name": "ctl_point", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 93, "road": False}

# Watchdog per stage: register, record stage and a value the stage always exceeds.
# Acquisition drain takes the last chirp's range FFT (4·N_r) and a DRAM latency,
# pass 1 reads 16,384 cube samples at two a cycle, ego runs RANSAC on a field
# scene and pass 2 maps 128 rows.
WATCHDOGS = {
    "acq":   ("wdog_acq",   STAGE_ACQ,   256),
    "pass1": ("wdog_pass1", STAGE_PASS1, 1_000),
    "ego":   ("wdog_ego",   STAGE_EGO,   32),
    "pass2": ("wdog_pass2", STAGE_PASS2, 1_000),
}

FATAL_TIMEOUT = 4_000
FATAL_SLACK = 64
STATUS_HARD_RESET = 1 << 7

# Every stage event lies within 64 cycles of the register value by the
# specification. The port cycles used to time a stage trail its internal events
# by a few cycles, so the boundary runs sit a further PORT_SLACK outside it.
WDOG_BAND = 64
PORT_SLACK = 16
BOUND_SEED = 97


async def start(env, cfg, scene, ring=True):
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    if ring:
        env.host.start()
        await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


# =============================================================================
# Stage watchdogs
# =============================================================================
@cocotb.test()
async def watchdog(dut):
    """A stage's watchdog drops the frame WATCHDOG with that stage; the next
    frame, with the reset values, completes and matches the model."""
    field, stage, value = WATCHDOGS[os.environ["TDBS_CASE"]]
    env = TopEnv(dut, seed=91)
    cfg = make_config(SCENE)
    samples, scene = make_samples(SCENE, cfg)
    env.watchdog(1_200_000, f"{field} watchdog")
    report = Report(env)
    await start(env, cfg.copy(**{field: value}), scene)

    await env.send(make_stream(SCENE, cfg, samples, 1))
    await env.wait_records(1, 600_000)
    if env.host.captures:
        record = env.host.captures[0].record
        if not record["dropped"] or record["reason"] != ing.DROP_WATCHDOG or record["stage"] != stage:
            report.fail(f"{field} = {value}: record dropped {record['dropped']} reason "
                        f"{drop_name(record['reason'])} stage {record['stage']}, expected WATCHDOG stage {stage}")

    # the dropped frame has drained; check only what follows
    await env.idle(5_000)
    if env.dram.outstanding_writes or env.dram.outstanding_reads:
        report.fail("AXI responses still outstanding 5,000 cycles after the drop record")
    env.dram.write_log = []
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(SCENE, cfg, samples, 1))
    await env.wait_records(2, 600_000)
    model = env.build_model()
    if [f.kept for f in model.started()] != [False, True]:
        report.fail(f"model outcomes {[(f.seq, drop_name(f.drop)) for f in model.started()]}, "
                    f"expected a drop then a kept frame")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
@pytest.mark.parametrize("stage", WATCHDOGS)
def test_watchdog(stage):
    harness.run("dv.tb.test_top_ctl", "watchdog", extra_env={"TDBS_CASE": stage}, name=f"watchdog_{stage}")


@cocotb.test()
async def watchdog_bound(dut):
    """One frame with the limits in TDBS_LIMITS. TDBS_DROP names the stage
    expected to drop it, or is empty for a kept frame."""
    limits = json.loads(os.environ.get("TDBS_LIMITS", "{}"))
    drop = os.environ.get("TDBS_DROP", "")
    measured = json.loads(os.environ.get("TDBS_MEASURED", "null"))
    env = TopEnv(dut, seed=BOUND_SEED)
    cfg = make_config(SCENE)
    samples, scene = make_samples(SCENE, cfg)
    env.watchdog(800_000, "watchdog boundary")
    report = Report(env)
    await start(env, cfg.copy(**limits), scene)
    await env.send(make_stream(SCENE, cfg, samples, 1))
    await env.wait_records(1, 600_000)
    if not env.host.captures:
        finish(env, report)
        return
    record = env.host.captures[0].record
    seen = (record["reason"], record["stage"]) if record["dropped"] else None

    if drop:
        field, stage, _ = WATCHDOGS[drop]
        if seen != (ing.DROP_WATCHDOG, stage):
            report.fail(f"{field} = {limits[field]}: record reason {drop_name(seen[0]) if seen else 'kept'} "
                        f"stage {seen[1] if seen else None}, expected WATCHDOG stage {stage}")
        await env.idle(5_000)
        if env.dram.outstanding_writes or env.dram.outstanding_reads:
            report.fail("AXI responses still outstanding 5,000 cycles after the drop record")
        model = env.build_model()
        # a frame dropped after acquisition still wrote its whole cube
        check_all(env, model, report, BASES, cube=drop != "acq", cellmap=False, outputs=False,
                  frames=model.started())
    else:
        if seen:
            report.fail(f"limits {limits}: record {drop_name(seen[0])} stage {seen[1]}, expected kept")
        times = save_stage_times(env, BASES)
        if measured and (not times or times[0].times() != measured):
            report.fail(f"stage times {times[0].times() if times else None} differ from the first run's "
                        f"{measured}, so the run is not repeatable")
        model = env.build_model()
        check_all(env, model, report, BASES)
    finish(env, report)


def bound_run(name, limits, drop="", measured=None):
    extra = {"TDBS_LIMITS": json.dumps(limits), "TDBS_DROP": drop, "TDBS_MEASURED": json.dumps(measured)}
    harness.run("dv.tb.test_top_ctl", "watchdog_bound", seed=BOUND_SEED, extra_env=extra, name=name)
    return harness.BUILD_DIR / "runs" / name


@needs(FULL)
def test_watchdog_boundary():
    """Each stage is timed with the reset limits, then the same frame runs with
    every limit 64 + PORT_SLACK cycles above its stage time (kept) and with one
    limit at a time the same distance below (dropped by that stage)."""
    folder = bound_run("wdog_bound_measure", {})
    times = json.loads((folder / "stage_times.json").read_text())[0]["times"]
    fields = {stage: WATCHDOGS[stage][0] for stage in STAGES}
    above = {fields[s]: times[s] + WDOG_BAND + PORT_SLACK for s in STAGES}
    bound_run("wdog_bound_keep", above, measured=times)
    for stage in STAGES:
        below = dict(above, **{fields[stage]: times[stage] - WDOG_BAND - PORT_SLACK})
        bound_run(f"wdog_bound_drop_{stage}", below, drop=stage)


# =============================================================================
# Ring lock-out
# =============================================================================
async def locked_out(env, report, cfg, samples, when, chirps):
    """Chirps with ENABLE set and no ring: discarded and counted, nothing starts."""
    stream = make_stream(dict(POINT, lose_last=cfg.n_l * cfg.n_tx - chirps), cfg, samples, 1)
    starts = int((stream.arrays()[1] & 1).sum())
    status, _ = await env.read(REG["STATUS"])
    if status & STATUS_RING_READY:
        report.fail(f"{when}: STATUS.RING_READY set before RING_SETUP ({status:#x})")
    writes, reads = len(env.dram.write_log), len(env.dram.read_log)
    await env.send(stream)
    await env.idle(2 * cfg.chirp_gap)
    for name, want in (("NO_RING_COUNT", starts), ("FRAME_COUNT", 0), ("DROP_COUNT", 0)):
        got, resp = await env.read(REG[name])
        if got != want or resp:
            report.fail(f"{when}: {name} = {got} resp {resp} after {starts} chirp starts, expected {want}")
    if len(env.dram.write_log) != writes or len(env.dram.read_log) != reads:
        report.fail(f"{when}: AXI traffic from chirps before RING_SETUP")
    if env.host.captures:
        report.fail(f"{when}: records before RING_SETUP")
    return starts


async def ring_frame(env, report, cfg, samples, when, no_ring):
    """RING_SETUP is accepted, and the next frame completes against the model."""
    await env.host.setup()
    status, _ = await env.read(REG["STATUS"])
    if not status & STATUS_RING_READY:
        report.fail(f"{when}: STATUS.RING_READY clear after RING_SETUP ({status:#x})")
    await env.send(make_stream(POINT, cfg, samples, 1))
    model = env.build_model()
    await env.wait_records(len(model.started()), 600_000)
    model = env.build_model()
    if len(model.kept()) != 1 or len(model.started()) != 1:
        report.fail(f"{when}: model frames {[(f.seq, drop_name(f.drop)) for f in model.started()]}, "
                    f"expected one kept frame")
    check_all(env, model, report, BASES)
    # the host returns the descriptor before anything else happens
    await env.idle(5_000)
    got, _ = await env.read(REG["NO_RING_COUNT"])
    if got != no_ring:
        report.fail(f"{when}: NO_RING_COUNT = {got} after the ring was set up, expected {no_ring}")


@cocotb.test()
async def ring_lockout(dut):
    """Reset with ENABLE set and chirps before RING_SETUP, after a hardware and
    after a soft reset."""
    env = TopEnv(dut, seed=93)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(1_000_000, "ring lock-out")
    report = Report(env)

    # hardware reset, ENABLE and COMMIT before the ring
    await start(env, cfg, scene, ring=False)
    env.host.start()
    no_ring = await locked_out(env, report, cfg, samples, "after hardware reset", cfg.n_l)
    await ring_frame(env, report, cfg, samples, "after hardware reset", no_ring)

    # soft reset with ENABLE kept, then a part of a radar frame before the ring
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_SOFT_RESET)
    for _ in range(2_000):
        got, _ = await env.read(REG["CTRL"])
        if not got & CTRL_SOFT_RESET:
            break
        await cycles(dut.clk, 20)
    else:
        report.fail("soft reset did not end")
    env.reset_log.append(env.cycle())
    env.host.captures = []
    env.dram.write_log = []
    got, _ = await env.read(REG["NO_RING_COUNT"])
    if got:
        report.fail(f"NO_RING_COUNT = {got} after the soft reset, expected 0")
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    no_ring = await locked_out(env, report, cfg, samples, "after soft reset", 8)
    await ring_frame(env, report, cfg, samples, "after soft reset", no_ring)
    finish(env, report)


@needs(FULL)
def test_ring_lockout():
    harness.run("dv.tb.test_top_ctl", "ring_lockout", name="ring_lockout")


# =============================================================================
# Lost response among live traffic
# =============================================================================
def answered_between(env, first, last):
    """Responses completed by the memory in (first, last)."""
    b = sum(1 for w in env.dram.write_log if first < w.b_cycle < last)
    r = sum(1 for x in env.dram.read_log if first < x.done_cycle < last)
    return b + r


async def lost_response(env, report, kind, cfg, samples, scene):
    """Withhold one burst's response, and so those after it on its ID, while
    three radar frames run. FATAL must come FATAL_TIMEOUT + 1 to FATAL_TIMEOUT
    + 64 cycles after the burst's address handshake."""
    env.dram.withhold_rules = []
    env.dram.withheld = []
    env.irq_log = []
    await start(env, cfg, scene, ring=False)
    await env.host.setup()
    await env.write(REG["FATAL_TIMEOUT"], FATAL_TIMEOUT)
    # the interrupt line then rises for FATAL only
    await env.write(REG["IRQ_ENABLE"], IRQ_FATAL)
    # an image write early in the first frame's pass 2, or a cube read early in
    # its pass 1, while the second frame is acquiring
    if kind == "write":
        env.dram.withhold(kind, IMAGE_BASE, IMAGE_BASE + IMAGE_STRIDE, 4)
    else:
        env.dram.withhold(kind, BASES[0], BASES[0] + cfg.cube_bytes, 40)
    period = chirp_period(cfg.n_s)
    sender = cocotb.start_soon(env.send(make_stream(POINT, cfg, samples, 3, gap=period)))
    waited = 0
    while not env.irq_log and waited < 400_000:
        await cycles(env.dut.clk, 100)
        waited += 100
    if not env.dram.withheld:
        report.fail(f"{kind}: no burst was withheld")
        sender.cancel()
        return
    burst = env.dram.withheld[0]
    handshake = burst.aw_cycle if kind == "write" else burst.ar_cycle
    if not env.irq_log:
        report.fail(f"{kind}: no interrupt within 400,000 cycles of a {kind} response withheld "
                    f"at {burst.addr:#x} (handshake at cycle {handshake})")
        sender.cancel()
        return
    # The memory model logs the counter of the handshake cycle, read before the
    # edge. The interrupt monitor reads it after the edge at which o_irq rises,
    # one cycle after FATAL.
    fatal = env.irq_log[0] - 1
    status, _ = await env.read(REG["STATUS"])
    irq, _ = await env.read(REG["IRQ_STATUS"])
    if not status & STATUS_FATAL or not irq & IRQ_FATAL:
        report.fail(f"{kind}: first interrupt at cycle {env.irq_log[0]} with STATUS {status:#x} "
                    f"IRQ_STATUS {irq:#x}, expected FATAL")
    delay = fatal - handshake
    env.note(f"{kind} response withheld at {burst.addr:#x}: FATAL {delay} cycles after the handshake")
    if not FATAL_TIMEOUT + 1 <= delay <= FATAL_TIMEOUT + FATAL_SLACK:
        report.fail(f"{kind}: FATAL {delay} cycles after the handshake of the withheld burst, expected "
                    f"{FATAL_TIMEOUT + 1} to {FATAL_TIMEOUT + FATAL_SLACK}")
    others = answered_between(env, handshake, fatal)
    if others < 8:
        report.fail(f"{kind}: only {others} other responses before FATAL, the traffic was not live")
    count, _ = await env.read(REG["FRAME_COUNT"])
    await sender
    await env.idle(4 * period)
    later, _ = await env.read(REG["FRAME_COUNT"])
    if later != count:
        report.fail(f"{kind}: FRAME_COUNT went from {count} to {later} after FATAL")


@cocotb.test()
async def lost_responses(dut):
    env = TopEnv(dut, seed=95)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(1_200_000, "lost responses")
    report = Report(env)
    for kind in ("write", "read"):
        await lost_response(env, report, kind, cfg, samples, scene)
    finish(env, report)


@needs(FULL)
def test_lost_responses():
    harness.run("dv.tb.test_top_ctl", "lost_responses", name="lost_responses")


# =============================================================================
# Lost cube write response after an acquisition watchdog drop
# =============================================================================
@cocotb.test()
async def acq_drop_lost_write(dut):
    """WDOG_ACQ expires before the frame's last cube write, whose B never
    comes. The drop record waits for that B, so no record is written and FATAL
    follows the burst's handshake. A soft reset cannot drain the lost response
    and ends with HARD_RESET_REQUIRED, and after a hardware reset the next
    frame completes against the model. TDBS_CASE=cleared checks instead that
    the expired drain also cleared FATAL, and stops there."""
    cleared = os.environ.get("TDBS_CASE") == "cleared"
    env = TopEnv(dut, seed=99)
    cfg = make_config(POINT)
    samples, scene = make_samples(POINT, cfg)
    env.watchdog(600_000, "lost write after an acquisition drop")
    report = Report(env)
    limit = WATCHDOGS["acq"][2]
    bursts = cfg.cube_bytes // 256
    env.dram.withhold("write", BASES[0], BASES[0] + cfg.cube_bytes, bursts - 1)

    await env.reset()
    env.irq_log = []
    await env.write(REG["FATAL_TIMEOUT"], FATAL_TIMEOUT)
    await env.write(REG["IRQ_ENABLE"], IRQ_FATAL)
    await env.host.setup()
    await env.configure(cfg.copy(wdog_acq=limit))
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(POINT, cfg, samples, 1))
    frame_end = env.beat_log[-1][0]
    waited = 0
    while not env.irq_log and waited < 100_000:
        await cycles(dut.clk, 100)
        waited += 100
    if not env.dram.withheld or not env.irq_log:
        env.fail(f"withheld bursts {len(env.dram.withheld)}, interrupts {env.irq_log}: the case did not run")
        env.check()
    handshake = env.dram.withheld[0].aw_cycle
    if handshake - frame_end <= limit + WDOG_BAND:
        report.fail(f"last cube write at cycle {handshake}, {handshake - frame_end} after the frame end, not "
                    f"after the watchdog expiry at +{limit} to +{limit + WDOG_BAND}")
    delay = env.irq_log[0] - 1 - handshake
    if not FATAL_TIMEOUT + 1 <= delay <= FATAL_TIMEOUT + FATAL_SLACK:
        report.fail(f"FATAL {delay} cycles after the handshake of the lost cube write, expected "
                    f"{FATAL_TIMEOUT + 1} to {FATAL_TIMEOUT + FATAL_SLACK}")

    # the drop record waits for the lost B
    await env.idle(2_000)
    status, _ = await env.read(REG["STATUS"])
    irq, _ = await env.read(REG["IRQ_STATUS"])
    word0 = int.from_bytes(env.dram.read(RING_BASE, 4), "little")
    env.host.poll()
    if not status & STATUS_FATAL or not irq & IRQ_FATAL:
        report.fail(f"STATUS {status:#x} IRQ_STATUS {irq:#x}, expected FATAL in both")
    if irq & (IRQ_FRAME | IRQ_DROP) or env.host.captures or word0 & DONE:
        report.fail(f"IRQ_STATUS {irq:#x}, descriptor 0 word 0 {word0:#x}: a record was written "
                    f"before the last cube write B")

    # soft reset: the drain expires on the lost response
    await env.write(REG["CTRL"], CTRL_SOFT_RESET)
    for _ in range(1_000):
        ctrl, _ = await env.read(REG["CTRL"])
        if not ctrl & CTRL_SOFT_RESET:
            break
        await cycles(dut.clk, 20)
    else:
        report.fail("soft reset did not end")
    status, _ = await env.read(REG["STATUS"])
    if not status & STATUS_HARD_RESET or status & STATUS_RING_READY:
        report.fail(f"STATUS {status:#x} after the soft reset, expected HARD_RESET_REQUIRED and RING_READY clear")
    env.host.poll()
    if env.host.captures:
        report.fail(f"record of the abandoned frame written: {env.host.captures[0].record}")
    if cleared:
        # FATAL is frame state, which an expired drain clears
        if status & STATUS_FATAL:
            report.fail(f"STATUS {status:#x} after the soft reset drain expired, expected FATAL clear")
        finish(env, report)
        return

    # hardware reset with the interconnect, then a clean frame
    await env.reset()
    status, _ = await env.read(REG["STATUS"])
    if status & STATUS_HARD_RESET:
        report.fail(f"STATUS {status:#x} after the hardware reset")
    env.dram.write_log = []
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(POINT, cfg, samples, 1))
    await env.wait_records(1, 300_000)
    model = env.build_model()
    if [f.kept for f in model.started()] != [True]:
        report.fail(f"after the hardware reset: {[(f.seq, drop_name(f.drop)) for f in model.started()]}, "
                    f"expected one kept frame")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
@pytest.mark.parametrize("case", ["recovery", "cleared"])
def test_acq_drop_lost_write(case):
    harness.run("dv.tb.test_top_ctl", "acq_drop_lost_write", extra_env={"TDBS_CASE": case},
                name=f"acq_drop_lost_write_{case}")
