# =============================================================================
# test_top_stress.py : random sizes, memory timing and resets together
# =============================================================================

import os
import random

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from dv.model.config import TABLES
from dv.model.records import DONE, OWN
from dv.model.top import IRQ_DROP, IRQ_FRAME, staged_writes
from dv.scene.stream import chirp_period
from dv.tb import harness
from dv.tb.checks import WID_RECORD, Report, check_all, drop_name
from dv.tb.clock import cycles
from dv.tb.dram import stall_generator
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import (CTRL_COMMIT, CTRL_ENABLE, CTRL_RING_SETUP, CTRL_SOFT_RESET, IRQ_ALL, REG, RESET, SLVERR,
                        STAGED_MASK, STATUS_RING_READY)
from dv.tb.scenario import BASES, make_config, make_samples, make_stream
from dv.tb.test_top_probe import pause_host, poll_host, stage_registers
from dv.tb.units import FULL, needs

RID_DESCRIPTOR = 17
RID_CMAP = 16
WID_CMAP = 1
WID_IMAGE = 2

STATUS_COMMIT_PEND = 1 << 2
STATUS_TABLE_BUSY = 1 << 4
STATUS_ACQUIRING = 1 << 5
STATUS_PROCESSING = 1 << 6
STATUS_LIVE = 0x7 << 8
STATUS_ERRORS = 0x1 | 0x2 | 0x80


def outcomes(model):
    return [(f.seq, drop_name(f.drop) if f.drop else "kept") for f in model.started()]


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


async def settle_records(env, limit=900_000):
    model = env.build_model()
    await env.wait_records(len(model.started()), limit)
    return env.build_model()


# =============================================================================
# Memory timing that changes while frames run
# =============================================================================
async def jitter(env, rng, state):
    """Every few thousand cycles pick a new DRAM latency and a new stall rate
    for every AXI channel. Responses stay in order within an ID, because the
    memory answers each ID from its own queue."""
    while True:
        await cycles(env.dut.clk, rng.randrange(300, 4_000))
        if state.get("frozen"):
            continue
        env.dram.latency = rng.randrange(*state["latency"])
        env.dut.stall_percent.value = rng.randrange(*state["stall"])


# =============================================================================
# Register reads while frames run
# =============================================================================
# registers whose value follows from the host's own writes alone
HELD = ["ID", "VERSION", "IRQ_ENABLE", "FATAL_TIMEOUT", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE",
        "RING_DOORBELL", "CAN_SPEED", "CAN_SPEED_TS_LO", "CAN_SPEED_TS_HI", "CAN_YAW", "CAN_YAW_TS_LO",
        "CAN_YAW_TS_HI"] + list(STAGED_MASK)
# registers that move with the frames
MOVING = ["FRAME_COUNT", "DROP_COUNT", "RING_STATUS", "STATUS", "CTRL", "IRQ_STATUS", "NO_RING_COUNT",
          "RING_ERROR_INFO"]
# unmapped words and table words, which read 0
ZERO = [0x07C, 0x0B8, 0x0FC, 0x118, 0x800, 0x0FFC, TABLES["RANGE_WINDOW"][0], TABLES["RANGE_WINDOW"][0] + 0x7FC,
        TABLES["DOPPLER_WINDOW"][0] + 0x104, TABLES["CALIBRATION"][0] + 0x2C, 0x1C30, 0xFFFC]


async def reader(env, rng, log, state):
    """Read a random register every few tens of cycles."""
    names = HELD + MOVING
    while True:
        await cycles(env.dut.clk, rng.randrange(20, 400))
        if state.get("paused"):
            continue
        if rng.random() < 0.2:
            addr = rng.choice(ZERO)
        else:
            addr = REG[rng.choice(names)]
        issued = env.cycle()
        value, resp = await env.read(addr)
        log.append((issued, env.cycle(), addr, value, resp))


# fields of the live registers (sections 4.2 and 5.5); other bits read 0
REGISTER_MASK = {"FATAL_TIMEOUT": 0xFF_FFFF, "RING_SIZE": 0x1FF, "RING_BASE_HI": 0xFF}


def held_value(env, addr, cycle, since):
    """A register's value at `cycle` from the accepted host writes after the
    hardware reset at `since` (interface specification, sections 4.1 to 4.4)."""
    name = next((n for n, a in REG.items() if a == addr), None)
    if name in ("ID", "VERSION"):
        return RESET[name]
    if name == "RING_DOORBELL":
        return 0
    writes = [(c, a, d) for c, a, d, r in env.reg_log if since < c <= cycle and r == 0]
    if name in ("CAN_SPEED", "CAN_YAW", "CAN_SPEED_TS_LO", "CAN_SPEED_TS_HI", "CAN_YAW_TS_LO", "CAN_YAW_TS_HI"):
        # a timestamp becomes visible with the next write of its value
        value_name = name[:-6] if name.endswith(("_TS_LO", "_TS_HI")) else name
        shadow = RESET[name]
        visible = RESET[name]
        for c, a, d in writes:
            if a == REG[name] and name != value_name:
                shadow = d
            elif a == REG[name]:
                visible = d
            if a == REG[value_name] and name != value_name:
                visible = shadow
        return visible
    value = RESET[name]
    for c, a, d in writes:
        if a == addr:
            value = d
    if name in STAGED_MASK:
        value &= STAGED_MASK[name]
    if name == "IRQ_ENABLE":
        value &= IRQ_ALL
    if name in REGISTER_MASK:
        value &= REGISTER_MASK[name]
    return value


def check_reads(env, report, log, model, since, ring_size, soft_ends=(), writes=()):
    """Every read answered OKAY, with the value the host's writes and the
    model's frame starts allow at some cycle between its issue and its answer.
    `writes` holds (issued, logged, addr, value) of writes whose B response
    may have been held, so that they took effect before the logged cycle."""
    starts = sorted(f.start_cycle for f in model.started())
    last = {}
    bad = 0
    seen_bad = set()
    for issued, answered, addr, value, resp in log:
        name = next((n for n, a in REG.items() if a == addr), None)
        text = None
        epoch = sum(1 for s in soft_ends if s <= issued)
        if resp != 0:
            text = f"resp {resp}"
        elif name is None:
            if value:
                text = f"{value:#x}, expected 0 from an unmapped or table word"
        elif name in HELD:
            allowed = {held_value(env, addr, issued, since), held_value(env, addr, answered, since)}
            mask = STAGED_MASK.get(name, REGISTER_MASK.get(name, 0xFFFF_FFFF))
            allowed |= {data & mask for first, logged, a, data in writes
                        if a == addr and first <= answered and logged >= issued}
            if value not in allowed:
                text = f"{value:#x}, expected {' or '.join(hex(v) for v in sorted(allowed))}"
        elif name == "FRAME_COUNT":
            # a frame start follows its chirp-start beat within a few cycles
            low = sum(1 for s in starts if s <= issued - 64)
            high = sum(1 for s in starts if s <= answered)
            if not low <= value <= high:
                text = f"{value}, expected {low} to {high} from the model's frame starts"
        elif name in ("DROP_COUNT", "NO_RING_COUNT"):
            if (epoch, name) in last and value < last[(epoch, name)]:
                text = f"{value}, fell from {last[(epoch, name)]}"
            last[(epoch, name)] = value
        elif name == "RING_STATUS":
            head, tail, count = value & 0xFF, (value >> 8) & 0xFF, value >> 16
            if head >= ring_size or tail >= ring_size or count > ring_size or value >> 25:
                text = f"{value:#x}, outside a ring of {ring_size}"
        elif name == "STATUS":
            live = (value & STATUS_LIVE) >> 8
            if value & STATUS_ERRORS or live > 4 or value >> 12:
                text = f"{value:#x}: error bit set or LIVE {live}"
        elif name == "CTRL":
            enable = {held_value(env, REG["CTRL"], c, since) & CTRL_ENABLE for c in (issued, answered)}
            if value & CTRL_ENABLE not in enable or value & ~0x7:
                text = f"{value:#x}, ENABLE expected {enable}"
        elif name == "IRQ_STATUS":
            if value & ~(IRQ_FRAME | IRQ_DROP):
                text = f"{value:#x}: a cause other than FRAME or DROP"
        elif name == "RING_ERROR_INFO":
            if value:
                text = f"{value:#x} without a ring error"
        if text:
            bad += 1
            if bad <= 8 or name not in seen_bad:
                seen_bad.add(name)
                report.fail(f"read of {name or hex(addr)} issued at cycle {issued}, answered {answered}: {text}")
    if bad > 8:
        report.fail(f"{bad} register reads wrong in all")
    env.note(f"{len(log)} register reads during the frames, {bad} wrong")


# =============================================================================
# Random sizes and features, several frames back to back
# =============================================================================
def random_case(rng, index, budget=70_000):
    """A small legal set with random sizes and features, and a scene for it."""
    while True:
        n_s = rng.choice([128, 144, 200, 256])
        n_l = rng.choice([32, 33, 40, 48])
        n_tx = rng.choice([1, 2, 3])
        if n_l * n_tx * chirp_period(n_s) <= budget:
            break
    case = {"name": f"stress_{index}", "n_s": n_s, "n_l": n_l, "n_tx": n_tx, "seed": rng.randrange(1, 1 << 16),
            "speed": round(rng.uniform(5.0, 14.0), 2), "field": rng.random() < 0.5,
            "dc_shift": rng.choice([0, 0, 6, 10]), "sat_thresh": rng.choice([0, 4, 16]),
            "sat_weight": rng.choice([0, 0x4000, 0x8000]),
            "itfm_ctrl": rng.choice([0x0008_6020, 0x000B_7021, 0x0008_6031]),
            "rfft_scale": rng.choice([0x1FF, 0x1FF, 0x0FF]), "max_missing": 16}
    chirps = [(l, t) for l in range(n_l) for t in range(n_tx)]
    case["clip"] = [[*rng.choice(chirps), rng.randrange(4)] for _ in range(rng.randrange(3))]
    if case["itfm_ctrl"] & 1 and rng.random() < 0.7:
        l, t = rng.choice(chirps)
        case["interference"] = [[l, t, rng.randrange(4), rng.randrange(n_s - 40), rng.randrange(8, 40)]]
    case["crc"] = [[*rng.choice(chirps[1:]), rng.randrange(n_s)]]
    if rng.random() < 0.5:
        case["missing"] = [list(rng.choice(chirps[1:-1]))]
    if rng.random() < 0.4:
        case["duplicate"] = [list(rng.choice(chirps[1:-1]))]
    return case


async def enable_blip(env, rng, start, length):
    """Clear ENABLE for `length` cycles from `start` cycles on. A frame that is
    acquiring goes on; a (0, 0) while ENABLE is 0 ends it and begins nothing
    (interface specification, section 5.1)."""
    await cycles(env.dut.clk, start)
    await env.write(REG["CTRL"], 0)
    await cycles(env.dut.clk, length)
    await env.write(REG["CTRL"], CTRL_ENABLE)


@cocotb.test()
async def random_configs(dut):
    """Four segments, each of two radar frames back to back with a random
    legal set (N_s, N_l, N_tx, DC removal, clipping weight, mitigation, range
    scaling) and random chirp faults on its first frame. The third set is
    staged and committed while the second segment is processed, with the
    second segment's tables and CAN values. The DRAM latency and the stall
    rate of every AXI channel change every few thousand cycles, a random
    register is read every few hundred cycles, and in some segments ENABLE
    is cleared for a while at a random cycle. Each descriptor has a random
    list capacity from 0 to 300. Every record, cube, cell map, image, grid
    and list must match the model, and every read value must be one the
    specification allows."""
    seed = int(os.environ.get("TDBS_CASE", "501"))
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, latency=200, stall=0.3, ring_size=2)
    env.watchdog(2_500_000, "random configurations")
    report = Report(env)
    timing = {"latency": (20, 700), "stall": (0, 50)}
    reads = []
    # every descriptor the host hands over has a random list capacity
    slot = env.host.slot_descriptor
    caps = random.Random(seed + 3)

    def random_cap(index, own=True):
        descriptor = slot(index, own)
        descriptor.list_cap = caps.choice([0, 1, 3, 17, 64, 300])
        return descriptor
    env.host.slot_descriptor = random_cap
    await env.reset()
    since = env.reset_log[-1]
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    cocotb.start_soon(jitter(env, random.Random(seed + 1), timing))
    cocotb.start_soon(reader(env, random.Random(seed + 2), reads, {}))

    plan = []
    for index in range(4):
        case = random_case(rng, index)
        cfg = make_config(case)
        samples, scene = make_samples(case, cfg)
        plan.append((case, cfg, samples, scene))
        env.note(f"segment {index}: {cfg.n_s} x {cfg.n_l} x {cfg.n_tx}, itfm {case['itfm_ctrl']:#x}, "
                 f"dc {case['dc_shift']}, weight {case['sat_weight']:#x}, field {case['field']}")
    for index, (case, cfg, samples, scene) in enumerate(plan):
        if index == 2:
            # staged while segment 1 is processed, with its tables and CAN kept,
            # after the gap that a fall of N_r needs (section 6.1)
            previous = plan[index - 1][1]
            await cycles(dut.clk, 9 * previous.n_r)
            await stage_registers(env, cfg)
        else:
            await env.configure(cfg)
            await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        stream = make_stream(case, cfg, samples, 2, gap=chirp_period(cfg.n_s))
        frame_cycles = cfg.n_l * cfg.n_tx * chirp_period(cfg.n_s)
        blip = None
        if index % 2 == 1:
            blip = cocotb.start_soon(enable_blip(env, rng, rng.randrange(frame_cycles // 4, 3 * frame_cycles // 2),
                                                 rng.randrange(200, frame_cycles // 2)))
        await env.send(stream)
        if blip is not None:
            await blip
        if index == 1:
            continue
        model = await settle_records(env, 900_000)
        env.note(f"segment {index}: {outcomes(model)}")
        if not model.kept():
            report.fail(f"segment {index}: no frame kept so far")

    model = await settle_records(env, 900_000)
    check_all(env, model, report, BASES)
    kept = len(model.kept())
    if kept < 5:
        report.fail(f"only {kept} of {len(model.started())} frames kept: {outcomes(model)}")
    for name in ("FRAME_COUNT", "DROP_COUNT"):
        got, _ = await env.read(REG[name])
        model.set_quiet()
        want = model.reg_read(REG[name])
        if want is not None and got != want:
            report.fail(f"{name} = {got}, model {want}")
    check_reads(env, report, reads, model, since, env.host.ring_size)
    finish(env, report)


@needs(FULL)
def test_stress_random_configs():
    harness.run("dv.tb.test_top_stress", "random_configs", name="stress_random_501", extra_env={"TDBS_CASE": "501"})


# =============================================================================
# Soft reset at a random cycle of each stage under heavy back-pressure
# =============================================================================
RESET_CASE = {"name": "stress_reset", "n_s": 128, "n_l": 32, "n_tx": 2, "seed": 511, "speed": 9.5,
              "field": True, "max_missing": 63, "dc_shift": 8, "itfm_ctrl": 0x000B_7021,
              "clip": [[4, 1, 2]], "interference": [[9, 0, 1, 30, 24]]}
TARGETS = {
    "early": ["acquisition", "descriptor", "pass 1", "ego"],
    "late": ["pass 2", "record body", "record word 0"],
}


def since(log, mark, stamp):
    return [b for b in log if getattr(b, stamp) >= mark]


def reached(target, env, mark, frame_cycles, cellmap_bytes):
    """Whether the traffic since `mark` shows the first frame in `target`.
    Returns the descriptor index of an unanswered record burst for the
    record targets, True or False otherwise."""
    writes = since(env.dram.write_log, mark, "aw_cycle")
    reads = since(env.dram.read_log, mark, "ar_cycle")
    if target == "descriptor":
        # the second frame's claim, while the first one is processed
        return any(b.arid == RID_DESCRIPTOR and not b.done_cycle and b.ar_cycle > mark + frame_cycles
                   for b in reads)
    if target == "pass 1":
        return any(b.arid < RID_CMAP for b in reads)
    if target == "ego":
        cmap = [b for b in writes if b.awid == WID_CMAP]
        written = sum(16 * len(b.beats) for b in cmap)
        if written < cellmap_bytes or not all(b.b_cycle for b in cmap):
            return False
        last = max(b.b_cycle for b in cmap)
        return not any(b.arid == RID_CMAP and b.ar_cycle >= last for b in reads)
    if target == "pass 2":
        return any(b.awid == WID_IMAGE for b in writes)
    records = [b for b in writes if b.awid == WID_RECORD]
    open_word0 = [b for b in records if not b.addr & 0x7F and not b.b_cycle]
    if target == "record body":
        bodies = [b for b in records if b.addr & 0x7F and not b.b_cycle]
        if bodies and not open_word0:
            return (bodies[0].addr - env.host.ring_base) // 128
    if target == "record word 0" and len(open_word0) == 1:
        return (open_word0[0].addr - env.host.ring_base) // 128
    return False


async def soft_reset_at(env, report, when, keep_enable, pending=False):
    """Write SOFT_RESET (with ENABLE kept or cleared) and wait for the drain,
    bounded in cycles. Returns the cycle at which o_s_axis_tready rose again,
    from which the model restarts."""
    dut = env.dut
    seen = {}

    async def ready_watch():
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.s_axis_tready.value):
                seen.setdefault("low", int(dut.cycle.value))
            elif "low" in seen:
                seen["high"] = int(dut.cycle.value)
                return

    watcher = cocotb.start_soon(ready_watch())
    enable = CTRL_ENABLE if keep_enable else 0
    await env.write(REG["CTRL"], enable | CTRL_SOFT_RESET)
    # a pending COMMIT is kept (interface specification, section 3.2)
    want_ctrl = enable | (CTRL_COMMIT if pending else 0)
    written = env.reg_log[-1][0]
    waited = 0
    while "high" not in seen and waited < 200_000:
        await cycles(dut.clk, 10)
        waited += 10
    if "high" not in seen:
        watcher.cancel()
        report.fail(f"{when}: o_s_axis_tready did not fall and rise again within 200,000 cycles ({seen})")
        finish(env, report)
    end = seen["high"]
    env.note(f"{when}: soft reset drained in {end - written} cycles, ENABLE {'kept' if keep_enable else 'cleared'}")
    ctrl, _ = await env.read(REG["CTRL"])
    if ctrl != want_ctrl:
        report.fail(f"{when}: CTRL = {ctrl:#x} after the drain, expected {want_ctrl:#x}")
    # frame state is cleared (interface specification, section 3.2)
    for name in ("FRAME_COUNT", "DROP_COUNT", "RING_STATUS"):
        got, _ = await env.read(REG[name])
        if got:
            report.fail(f"{when}: {name} = {got:#x} after the soft reset, expected 0")
    status, _ = await env.read(REG["STATUS"])
    if status & ~(STATUS_TABLE_BUSY | (STATUS_COMMIT_PEND if pending else 0)):
        report.fail(f"{when}: STATUS = {status:#x} after the soft reset, expected 0 but TABLE_BUSY"
                    f"{' and COMMIT_PEND' if pending else ''}")
    if env.dram.outstanding_writes or env.dram.outstanding_reads:
        report.fail(f"{when}: soft reset ended with {env.dram.outstanding_writes} writes and "
                    f"{env.dram.outstanding_reads} reads outstanding")
    env.reset_log.append(end - 1)
    env.reg_log.append((end, REG["CTRL"], enable, 0))
    env.dram.write_log = [b for b in env.dram.write_log if b.aw_cycle >= end]
    env.dram.read_log = [b for b in env.dram.read_log if b.ar_cycle >= end]
    return written, end


def check_cut_record(env, report, when, index, cleared, end):
    """A record write cut by a soft reset either completes, with OWN = 0, DONE
    = 1 and its interrupt, or leaves word 0 as the host wrote it and raises
    no interrupt (interface specification, section 10)."""
    word0 = int.from_bytes(env.dram.read(env.host.ring_base + 128 * index, 4), "little")
    raised = [c for c in env.irq_log if cleared < c <= end]
    env.note(f"{when}: descriptor {index} word 0 {word0:#x}, interrupt rises {raised}")
    if word0 & DONE:
        if word0 & OWN:
            report.fail(f"{when}: descriptor {index} word 0 {word0:#x} has DONE with OWN")
        if not raised:
            report.fail(f"{when}: descriptor {index} word 0 {word0:#x} written with DONE, but o_irq did not "
                        f"rise between the IRQ_STATUS clear at cycle {cleared} and the drain's end at {end}")
    else:
        if word0 != OWN:
            report.fail(f"{when}: descriptor {index} word 0 {word0:#x}, expected the host's {OWN:#x} or DONE")
        if raised:
            report.fail(f"{when}: o_irq rose at cycle {raised[0]} with descriptor {index} word 0 left "
                        f"without DONE")


@cocotb.test()
async def soft_reset_stress(dut):
    """Rounds of two or three 128 x 32 x 2 radar frames back to back, with DC
    removal and mitigation on, under 200 to 1,000 cycles of DRAM latency and
    30 to 55 % stalls. In each round a soft reset is written at a random cycle of a
    chosen stage of the first frame, with ENABLE kept or cleared at random.
    The drain must end within a bound, the frame state must read cleared,
    a cut record must be whole with its interrupt or untouched, and every
    frame after the ring is set up again must match the model. A radar
    frame follows when the round's stream ends before the ring is set up
    again."""
    which = os.environ.get("TDBS_CASE", "early")
    seed = 511 if which == "early" else 512
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, latency=600, stall=0.5, ring_size=4)
    case = dict(RESET_CASE, seed=seed)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    frame_cycles = cfg.n_l * cfg.n_tx * period
    cellmap_bytes = cfg.n_r * cfg.n_d * 4
    env.watchdog(3_000_000, f"soft reset stress ({which})")
    report = Report(env)
    timing = {"latency": (200, 1_000), "stall": (30, 55)}
    host = {}

    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_FRAME | IRQ_DROP)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    cocotb.start_soon(poll_host(env, host))
    cocotb.start_soon(jitter(env, random.Random(seed + 1), timing))

    for number, target in enumerate(TARGETS[which]):
        when = f"round {number} ({target})"
        keep = rng.random() < 0.5
        mark = env.cycle()
        # later stages come after the stream of their round has ended
        frames = 3 if target in ("acquisition", "descriptor", "pass 1", "ego") else 2
        sender = cocotb.start_soon(env.send(make_stream(case, cfg, samples, frames, gap=period)))
        if target == "acquisition":
            await cycles(dut.clk, rng.randrange(period, frame_cycles - period))
            found = True
        else:
            found = False
            for _ in range(100_000):
                found = reached(target, env, mark, frame_cycles, cellmap_bytes)
                if found is not False:
                    break
                await cycles(dut.clk, 4)
        if found is False:
            report.fail(f"{when}: the first frame never reached {target}")
            finish(env, report)
        if target in ("pass 1", "pass 2"):
            await cycles(dut.clk, rng.randrange(0, 3_000))
        status, _ = await env.read(REG["STATUS"])
        env.note(f"{when}: soft reset with STATUS {status:#x}")
        await pause_host(env, host)
        cleared = None
        if target.startswith("record"):
            await env.write(REG["IRQ_STATUS"], IRQ_ALL)
            cleared = env.reg_log[-1][0] + 1
        _, end = await soft_reset_at(env, report, when, keep)
        if target.startswith("record"):
            check_cut_record(env, report, when, found, cleared, end)

        # the ring again, with the set and the tables staged anew
        await env.configure(cfg)
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        await env.host.setup()
        ready = env.cycle()
        host["paused"] = False
        await sender
        # a whole radar frame after the ring is set up again
        if sum(1 for c, u, _ in env.beat_log if c > ready and u & 1) < cfg.n_l * cfg.n_tx:
            await env.send(make_stream(case, cfg, samples, 1, gap=period))
        model = await settle_records(env)
        env.note(f"{when}: after the soft reset {outcomes(model)}")
        if not model.kept():
            report.fail(f"{when}: no frame kept after the soft reset: {outcomes(model)}")
        check_all(env, model, report, BASES)
        got, _ = await env.read(REG["NO_RING_COUNT"])
        if got != model.no_ring_count:
            report.fail(f"{when}: NO_RING_COUNT = {got}, model {model.no_ring_count}")
        if not report.ok():
            break
    finish(env, report)


@needs(FULL)
def test_stress_soft_reset_early():
    harness.run("dv.tb.test_top_stress", "soft_reset_stress", name="stress_soft_reset_early",
                extra_env={"TDBS_CASE": "early"})


@needs(FULL)
def test_stress_soft_reset_late():
    harness.run("dv.tb.test_top_stress", "soft_reset_stress", name="stress_soft_reset_late",
                extra_env={"TDBS_CASE": "late"})


# =============================================================================
# Ring of two: descriptor returned at the cycle of a frame start
# =============================================================================
@cocotb.test()
async def doorbell_edge(dut):
    """A ring of two descriptors, both held by the host. A one-descriptor
    doorbell is written at one cycle after another around the (0, 0) chirp
    start of a two-chirp radar frame, so the frame start meets COUNT = 0 or 1.
    A frame that finds the descriptor acquires and is dropped with MISSING at
    its end; one that does not is dropped at its start with NO_DESCRIPTOR and
    takes the descriptor when it lands (interface specification, sections 5.2
    and 10). The boundary must be the one of a CTRL write: a chirp start in
    the cycle before BVALID rises for the doorbell, or later, sees it. Every
    record must match the model, which applies the doorbell at that cycle,
    and HEAD must wrap the ring of two on every other trial."""
    env = TopEnv(dut, seed=521, ring_size=2)
    case = {"name": "stress_doorbell", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 521, "road": False}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(600_000, "doorbell at a chirp start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup(count=0)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    trials = []
    for lead in range(-7, 4):
        stream = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(stream, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        await env.host.give(1)
        door = next(c for c, a, _, r in reversed(env.reg_log) if a == REG["RING_DOORBELL"] and r == 0)
        await sender
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        await cycles(dut.clk, cfg.chirp_gap + period)
        for _ in range(200):
            env.host.poll()
            if len(env.host.captures) > len(trials):
                break
            await cycles(dut.clk, 200)
        record = env.host.captures[-1].record if len(env.host.captures) > len(trials) else None
        reason = drop_name(record["reason"]) if record else None
        trials.append((beat - door, reason))
        if record is None:
            report.fail(f"doorbell {door - beat} cycles from the chirp start: no record")
            break
        want = "DROP_MISSING" if beat >= door else "DROP_NO_DESCRIPTOR"
        if reason != want:
            report.fail(f"chirp start at cycle {beat}, doorbell logged at cycle {door}: record {reason}, "
                        f"expected {want}")
        got, _ = await env.read(REG["RING_STATUS"])
        if got != ((len(trials) % 2) << 8 | (len(trials) % 2)):
            report.fail(f"after trial {len(trials)}: RING_STATUS {got:#x}, expected HEAD and TAIL "
                        f"{len(trials) % 2} and COUNT 0")
    env.note(f"(chirp start - doorbell cycle, record) {trials}")
    model = env.build_model()
    seen = {offset for offset, _ in trials}
    if not {-1, 0, 1} <= seen:
        report.fail(f"chirp starts at {sorted(seen)} cycles from the doorbell miss the boundary")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_doorbell_edge():
    harness.run("dv.tb.test_top_stress", "doorbell_edge", name="stress_doorbell_edge")


# =============================================================================
# Ring of two returned late, under changing memory timing
# =============================================================================
async def late_random_returns(env, rng, state):
    """Collect records by polling and hand each descriptor back after a random
    delay, one doorbell per descriptor, in ring order."""
    host = env.host
    while True:
        await cycles(env.dut.clk, 150)
        found = host.poll()
        for cap in found:
            await cycles(env.dut.clk, rng.choice([0, 40, 900, 4_000, 15_000]))
            host.put_descriptor(cap.index, host.slot_descriptor(cap.index))
            await host.give(1)
            state["returned"] += 1


async def irq_mask_toggles(env, rng, log):
    """Switch IRQ_ENABLE between all causes and none at random, and check o_irq
    against IRQ_STATUS and IRQ_ENABLE once both are read back."""
    dut = env.dut
    while True:
        await cycles(dut.clk, rng.randrange(500, 6_000))
        mask = rng.choice([0, IRQ_ALL, IRQ_FRAME, IRQ_DROP])
        await env.write(REG["IRQ_ENABLE"], mask)
        await cycles(dut.clk, 2)
        status, _ = await env.read(REG["IRQ_STATUS"])
        irq = int(dut.irq.value)
        sampled = env.cycle()
        again, _ = await env.read(REG["IRQ_STATUS"])
        # a cause between the two reads changes the second one
        if status == again:
            log.append((sampled, mask, status, irq))
        if rng.random() < 0.5:
            await env.write(REG["IRQ_STATUS"], status)


@cocotb.test()
async def ring_two_late(dut):
    """A ring of two descriptors wrapped many times by a random mixture of
    128 x 32 x 1 radar frames and runs of two-chirp frames, sent back to back,
    while the host hands each descriptor back 0 to 15,000 cycles after it
    collects its record, the DRAM latency and stalls change at random and
    IRQ_ENABLE is switched at random. Every frame start must yield exactly
    one record in the model's descriptor, the kept frames must match the
    model, o_irq must follow IRQ_STATUS and IRQ_ENABLE, and the ring must be
    full and refuse one more descriptor at the end."""
    seed = int(os.environ.get("TDBS_CASE", "531"))
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, ring_size=2)
    case = {"name": "stress_ring_two", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": seed, "speed": 10.0,
            "field": True}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(2_500_000, "ring of two returned late")
    report = Report(env)
    env.host.auto_return = False
    timing = {"latency": (50, 900), "stall": (0, 60)}
    state = {"returned": 0}
    irq_checks = []
    await env.reset()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    cocotb.start_soon(jitter(env, random.Random(seed + 1), timing))
    cocotb.start_soon(late_random_returns(env, random.Random(seed + 2), state))
    cocotb.start_soon(irq_mask_toggles(env, random.Random(seed + 3), irq_checks))

    full = 0
    while full < 5:
        if rng.random() < 0.5:
            stream = make_stream(case, cfg, samples, 1, gap=rng.choice([period, 3 * period, 20_000]))
            full += 1
        else:
            stream = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, rng.randrange(1, 4),
                                 gap=rng.choice([2 * period, 4 * period]))
        await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    for _ in range(400):
        if state["returned"] == len(env.host.history) == len(model.started()):
            break
        await cycles(dut.clk, 500)
    await cycles(dut.clk, 2_000)
    model = env.build_model()
    env.note(f"outcomes {outcomes(model)}")
    frames = len(model.started())
    if len(env.host.history) != frames:
        report.fail(f"{len(env.host.history)} records collected for {frames} frame starts")
    if len(model.kept()) < 3:
        report.fail(f"only {len(model.kept())} frames kept")
    if frames < 8:
        report.fail(f"{frames} frame starts: the ring of two did not wrap four times")
    await env.write(REG["RING_DOORBELL"], 1, expect=None)
    refused = env.reg_log[-1][3]
    if refused != 2:
        report.fail(f"a doorbell beyond the ring of two answered {refused}, expected SLVERR")
    for name in ("RING_STATUS", "FRAME_COUNT", "DROP_COUNT"):
        got, _ = await env.read(REG[name])
        model.set_quiet()
        want = model.reg_read(REG[name])
        if want is not None and got != want:
            report.fail(f"{name} = {got:#x}, model {want:#x}")
    wrong = [(c, m, s, i) for c, m, s, i in irq_checks if i != int(bool(s & m))]
    env.note(f"{len(irq_checks)} o_irq checks, {len(wrong)} wrong")
    for cycle, mask, status, irq in wrong[:4]:
        report.fail(f"cycle {cycle}: o_irq {irq} with IRQ_STATUS {status:#x} and IRQ_ENABLE {mask:#x}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_ring_two_late():
    harness.run("dv.tb.test_top_stress", "ring_two_late", name="stress_ring_two_late")


# =============================================================================
# Pending COMMIT and table refresh across a soft reset
# =============================================================================
async def table_write(env, addr, value, tries=200):
    """A table word, written again while its staging bank is refreshed."""
    for _ in range(tries):
        if await env.write(addr, value, expect=None) == 0:
            return True
        await cycles(env.dut.clk, 300)
    return False


def restart_state(env, end, cfg, commit):
    """The model restarts at the end of a soft reset from reset values, while
    the block keeps its staged registers, its table banks and a pending COMMIT
    (interface specification, section 3.2), CAN values included. Give the
    model the same state as host writes in the cycle the drain ended."""
    since = env.reset_log[0]
    for addr, value in staged_writes(cfg):
        env.reg_log.append((end, addr, value, 0))
    for pair in ("CAN_SPEED", "CAN_YAW"):
        for name in (f"{pair}_TS_LO", f"{pair}_TS_HI", pair):
            env.reg_log.append((end, REG[name], held_value(env, REG[name], end - 1, since), 0))
    if commit:
        env.reg_log.append((end, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT, 0))


def drop_refused_tables(env, first):
    """Table writes refused during a refresh change nothing, and the model
    cannot time the refresh, so they leave its log."""
    base = TABLES["RANGE_WINDOW"][0]
    env.reg_log = [e for e in env.reg_log if not (e[0] >= first and e[1] >= base and e[3] != 0)]


async def wait_chirp_start(env, after, limit=200_000):
    for _ in range(limit // 2):
        if any(c > after and u & 1 for c, u, _ in env.beat_log[-4:]):
            return True
        await cycles(env.dut.clk, 2)
    return False


@cocotb.test()
async def commit_soft_reset(dut):
    """Set B and new tables are staged and committed while frame 0 of set A
    is in pass 1, and a soft reset follows at once. After the drain COMMIT
    must still read pending, table and staged writes must be refused, and the
    next frame must run with set B and its tables. Set C is then committed
    and a soft reset written right after the chirp start of the frame that
    takes it, while the staging bank is refreshed from the new active bank.
    Range-window words written once the block takes them again and committed
    must give a frame with set C and those words, so the refresh must have
    run to its end through the soft reset. Every frame after each soft reset
    must match the model."""
    env = TopEnv(dut, seed=541, latency=120, stall=0.2)
    case = {"name": "stress_commit", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 541, "speed": 10.0, "field": True}
    set_a = make_config(case)
    samples, scene = make_samples(case, set_a)
    period = chirp_period(set_a.n_s)
    set_b = set_a.copy(cfar_os_alpha=0x280, cfar_ca_alpha=0x2C0, dbs_vtol=0xA0, itfm_ctrl=0x000B_7021)
    set_b.range_window = [int(w * 0.9) for w in set_a.range_window]
    set_b.doppler_window = [int(w * 0.8) for w in set_a.doppler_window]
    set_b.calibration = [(c, -s) for c, s in set_a.calibration]
    set_c = set_b.copy(cfar_os_alpha=0x300, dc_shift=7)
    set_c.range_window = [int(w * 0.75) for w in set_a.range_window]
    words_d = {i: 12_000 + 150 * i for i in range(64)}
    env.watchdog(1_500_000, "commit across soft reset")
    report = Report(env)
    host = {}
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_FRAME | IRQ_DROP)
    await env.host.setup()
    await env.configure(set_a)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    cocotb.start_soon(poll_host(env, host))

    # part 1: COMMIT pending at the soft reset
    mark = env.cycle()
    sender = cocotb.start_soon(env.send(make_stream(case, set_a, samples, 1)))
    for _ in range(100_000):
        if any(b.arid < RID_CMAP for b in since(env.dram.read_log, mark, "ar_cycle")):
            break
        await cycles(dut.clk, 10)
    for addr, value in staged_writes(set_b):
        if addr < TABLES["RANGE_WINDOW"][0]:
            await env.write(addr, value)
        elif not await table_write(env, addr, value):
            report.fail(f"table word {addr:#x} refused 200 times while frame 0 was processed")
            finish(env, report)
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    await pause_host(env, host)
    status, _ = await env.read(REG["STATUS"])
    env.note(f"soft reset with COMMIT pending, STATUS {status:#x}")
    if not status & STATUS_PROCESSING:
        report.fail(f"STATUS {status:#x}: frame 0 no longer processed at the soft reset")
    _, end = await soft_reset_at(env, report, "COMMIT pending", True, pending=True)
    restart_state(env, end, set_b, commit=True)
    await sender
    ctrl, _ = await env.read(REG["CTRL"])
    if ctrl != CTRL_ENABLE | CTRL_COMMIT:
        report.fail(f"CTRL = {ctrl:#x} after the soft reset, expected ENABLE and COMMIT pending")
    await env.write(TABLES["DOPPLER_WINDOW"][0] + 8, 1_000, expect=SLVERR)
    await env.write(REG["ALIAS_MARGIN"], 0x40, expect=SLVERR)
    await env.host.setup()
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    host["paused"] = False
    await env.send(make_stream(case, set_a, samples, 1))
    model = await settle_records(env)
    env.note(f"after the soft reset with COMMIT pending: {outcomes(model)}")
    if [f.kept for f in model.started()] != [True]:
        report.fail(f"after the first soft reset: {outcomes(model)}, expected one kept frame")
    elif model.started()[0].cfg.cfar_os_alpha != 0x280:
        report.fail("the model's frame did not take set B, so the case missed its point")
    check_all(env, model, report, BASES)
    if not report.ok():
        finish(env, report)

    # part 2: refresh of the staging bank at the soft reset
    for addr, value in staged_writes(set_c):
        if addr < TABLES["RANGE_WINDOW"][0]:
            await env.write(addr, value)
        elif not await table_write(env, addr, value):
            report.fail(f"table word {addr:#x} refused 200 times")
            finish(env, report)
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    mark = env.cycle()
    sender = cocotb.start_soon(env.send(make_stream(dict(case, lose_last=set_a.n_l - 2), set_a, samples, 1)))
    if not await wait_chirp_start(env, mark):
        report.fail("no chirp start for the frame that takes set C")
        finish(env, report)
    await pause_host(env, host)
    _, end = await soft_reset_at(env, report, "refresh", True)
    restart_state(env, end, set_c, commit=False)
    first = env.cycle()
    status, _ = await env.read(REG["STATUS"])
    env.note(f"after the soft reset in the refresh: STATUS {status:#x}")
    refused = 0
    for i, value in words_d.items():
        for _ in range(200):
            if await env.write(TABLES["RANGE_WINDOW"][0] + 4 * i, value, expect=None) == 0:
                break
            refused += 1
            await cycles(dut.clk, 20)
    env.note(f"{refused} range-window writes refused after the soft reset")
    drop_refused_tables(env, first)
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    await sender
    await env.host.setup()
    host["paused"] = False
    await env.send(make_stream(case, set_a, samples, 1))
    model = await settle_records(env)
    env.note(f"after the soft reset in the refresh: {outcomes(model)}")
    if [f.kept for f in model.started()] != [True]:
        report.fail(f"after the second soft reset: {outcomes(model)}, expected one kept frame")
    else:
        window = model.started()[0].cfg.range_window
        if window[:64] != [words_d[i] for i in range(64)] or window[64:128] != set_c.range_window[64:128]:
            report.fail("the model's range window is not set C with the new words, so the case missed its point")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_commit_soft_reset():
    harness.run("dv.tb.test_top_stress", "commit_soft_reset", name="stress_commit_soft_reset")


# =============================================================================
# Input overflow from memory back-pressure
# =============================================================================
@cocotb.test()
async def overflow_backpressure(dut):
    """Frame 0 arrives while every AXI channel stalls 95 % of the cycles with
    1,500 cycles of latency, so its cube writes fall far behind the ADC and
    the chirp store must overflow: o_s_axis_tready stays high and the frame
    is dropped with INPUT_OVERFLOW (interface specification, sections 2 and
    5.4). The memory then returns to 20 % stalls and 200 cycles, and the next
    two frames must be kept and match the model, with the dropped frame's
    cube writes ahead of theirs."""
    env = TopEnv(dut, seed=551, latency=1_500, stall=0.95)
    case = {"name": "stress_overflow", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 551, "speed": 10.0,
            "field": True}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(1_500_000, "overflow under back-pressure")
    report = Report(env)
    low = []

    async def ready_watch():
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.s_axis_tready.value):
                low.append(env.cycle())

    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    watcher = cocotb.start_soon(ready_watch())
    await env.send(make_stream(case, cfg, samples, 1, gap=4 * period))
    watcher.cancel()
    if low:
        report.fail(f"o_s_axis_tready low in {len(low)} cycles of the frame, first {low[0]}")
    env.dram.latency = 200
    dut.stall_percent.value = 20
    await cycles(dut.clk, 20_000)
    await env.send(make_stream(case, cfg, samples, 2, gap=period))
    model = await settle_records(env)
    got = outcomes(model)
    env.note(f"outcomes {got}")
    want = [(0, "DROP_INPUT_OVERFLOW"), (1, "kept"), (2, "kept")]
    if got != want:
        report.fail(f"outcomes {got}, expected {want}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_overflow_backpressure():
    harness.run("dv.tb.test_top_stress", "overflow_backpressure", name="stress_overflow_backpressure")


# =============================================================================
# Soft reset at the cycle of a frame start
# =============================================================================
@cocotb.test()
async def soft_reset_edge(dut):
    """A soft reset with ENABLE kept is written at one cycle after another
    around the (0, 0) chirp start of a two-chirp radar frame, so the frame
    starts just before, in or just after the cycle in which the soft reset
    takes effect. Whichever it is, the frame is abandoned without a record:
    FRAME_COUNT, DROP_COUNT and RING_STATUS must read 0 and STATUS show no
    live frame after the drain, every chirp start accepted after the soft
    reset took effect must be counted in NO_RING_COUNT as the model counts
    it, and a RING_SETUP must then be accepted. After the last
    trial a radar frame must be kept and match the model."""
    env = TopEnv(dut, seed=561, latency=150, stall=0.3)
    case = {"name": "stress_reset_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 561, "speed": 10.0,
            "field": True}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(900_000, "soft reset at a frame start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    # a first two-chirp frame takes the COMMIT, which a soft reset would keep
    await env.send(make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period))
    await env.wait_records(1, 100_000)

    trials = []
    for lead in range(-14, 6):
        when = f"soft reset {lead:+d} cycles from the planned chirp start"
        # the second chirp comes well after the drain
        stream = make_stream(dict(case, lose_last=cfg.n_l - 2, period=4_000), cfg, samples, 1, gap=2 * period)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(stream, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        written, end = await soft_reset_at(env, report, when, True)
        beat = next((c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1), None)
        trials.append((beat - written if beat else None, end - written))
        await sender
        await cycles(dut.clk, 2 * period)
        got, _ = await env.read(REG["NO_RING_COUNT"])
        model = env.build_model()
        if got != model.no_ring_count or got not in (1, 2):
            report.fail(f"{when}: NO_RING_COUNT = {got} after the second chirp, model {model.no_ring_count}")
        for name in ("FRAME_COUNT", "DROP_COUNT"):
            got, _ = await env.read(REG[name])
            if got:
                report.fail(f"{when}: {name} = {got} with no ring set up since the soft reset")
        await env.host.setup()
        if not report.ok():
            break
    env.note(f"(chirp start - soft reset write, drain cycles) {trials}")
    offsets = {t for t, _ in trials if t is not None}
    if not {-1, 0, 1} <= offsets:
        report.fail(f"chirp starts at {sorted(offsets)} cycles from the soft reset miss the frame start")
    # the model restarts from reset values, so the set is committed again
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(make_stream(case, cfg, samples, 1))
    model = await settle_records(env)
    env.note(f"outcomes {outcomes(model)}")
    if [f.kept for f in model.started()] != [True]:
        report.fail(f"outcomes {outcomes(model)}, expected one kept frame")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_soft_reset_edge():
    harness.run("dv.tb.test_top_stress", "soft_reset_edge", name="stress_soft_reset_edge")


# =============================================================================
# Hardware reset at a random cycle of each stage
# =============================================================================
HARD_TARGETS = {
    "early": ["pass 1", "ego", "descriptor"],
    "late": ["pass 2", "record word 0"],
}


async def hard_reset(env, report, when):
    """Hold i_rst_n low for 2 to 6 cycles together with the memory and both
    bus masters; no port may accept a transfer or drive a valid meanwhile
    (interface specification, section 3.1)."""
    from dv.tb.test_top_reset import reset_with_checks
    errors = len(env.errors)
    await reset_with_checks(env, cycles=2 + env.rng.randrange(5))
    if len(env.errors) > errors:
        report.fail(f"{when}: {env.errors[-1]}")
    end = env.reset_log[-1]
    env.dram.write_log = [b for b in env.dram.write_log if b.aw_cycle > end]
    env.dram.read_log = [b for b in env.dram.read_log if b.ar_cycle > end]
    return end


@cocotb.test()
async def hard_reset_stress(dut):
    """Radar frames back to back under changing memory timing. In each round a
    hardware reset comes at a random cycle of a chosen stage of the first
    frame (cube reads of pass 1, the ego stage, pass 2, the write of a
    record's word 0, the next frame's descriptor read), with the ADC stream
    cut. The registers must read their reset values, and after the block is
    set up again from scratch the next two frames must match the model."""
    which = os.environ.get("TDBS_CASE", "early")
    seed = 571 if which == "early" else 572
    rng = random.Random(seed)
    env = TopEnv(dut, seed=seed, latency=300, stall=0.4, ring_size=3)
    case = {"name": "stress_hard_reset", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": seed, "speed": 11.0,
            "field": True, "dc_shift": 9, "itfm_ctrl": 0x000B_7021, "interference": [[5, 0, 2, 40, 20]]}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    frame_cycles = cfg.n_l * cfg.n_tx * period
    cellmap_bytes = cfg.n_r * cfg.n_d * 4
    env.watchdog(2_500_000, "hardware reset stress")
    report = Report(env)
    timing = {"latency": (100, 700), "stall": (20, 55)}
    host = {}
    cocotb.start_soon(jitter(env, random.Random(seed + 1), timing))

    async def bring_up():
        await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
        await env.host.setup()
        await env.configure(cfg)
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        host["paused"] = False

    await env.reset()
    await bring_up()
    cocotb.start_soon(poll_host(env, host))

    for number, target in enumerate(HARD_TARGETS[which]):
        when = f"round {number} ({target})"
        mark = env.cycle()
        sender = cocotb.start_soon(env.send(make_stream(case, cfg, samples, 3, gap=period)))
        found = False
        for _ in range(150_000):
            found = reached(target, env, mark, frame_cycles, cellmap_bytes)
            if found is not False:
                break
            await cycles(dut.clk, 4)
        if found is False:
            report.fail(f"{when}: the first frame never reached {target}")
            finish(env, report)
        if target in ("pass 1", "pass 2"):
            await cycles(dut.clk, rng.randrange(0, 3_000))
        await pause_host(env, host)
        env.note(f"{when}: hardware reset")
        sender.cancel()
        env.source.clear()
        await hard_reset(env, report, when)
        for name in ("CTRL", "STATUS", "IRQ_STATUS", "RING_STATUS", "FRAME_COUNT", "DROP_COUNT", "NO_RING_COUNT",
                     "FRAME_SIZE", "IRQ_ENABLE"):
            got, resp = await env.read(REG[name])
            if got != RESET[name] or resp:
                report.fail(f"{when}: {name} = {got:#x} resp {resp} after the hardware reset, "
                            f"expected {RESET[name]:#x}")
        if int(dut.irq.value):
            report.fail(f"{when}: o_irq high after the hardware reset")
        await bring_up()
        await env.send(make_stream(case, cfg, samples, 2, gap=period))
        model = await settle_records(env)
        env.note(f"{when}: after the hardware reset {outcomes(model)}")
        if [f.kept for f in model.started()] != [True, True]:
            report.fail(f"{when}: {outcomes(model)}, expected two kept frames")
        check_all(env, model, report, BASES)
        if not report.ok():
            break
    finish(env, report)


@needs(FULL)
def test_stress_hard_reset_early():
    harness.run("dv.tb.test_top_stress", "hard_reset_stress", name="stress_hard_reset_early",
                extra_env={"TDBS_CASE": "early"})


@needs(FULL)
def test_stress_hard_reset_late():
    harness.run("dv.tb.test_top_stress", "hard_reset_stress", name="stress_hard_reset_late",
                extra_env={"TDBS_CASE": "late"})


# =============================================================================
# COMMIT written at the cycle of a frame start
# =============================================================================
@cocotb.test()
async def commit_edge(dut):
    """An out-of-range N_S is staged and COMMIT written at one cycle after
    another around the (0, 0) chirp start of a two-chirp radar frame. The
    frame takes the staged set, and is dropped with BAD_CONFIG, exactly when
    the model has the COMMIT before its frame start; otherwise it is dropped
    with MISSING and the next frame start takes the set. Each trial then
    commits the legal set again. Every record must match the model, and the
    boundary is reported as the cycle of the chirp start against the cycle
    before BVALID of the CTRL write."""
    env = TopEnv(dut, seed=581)
    case = {"name": "stress_commit_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 581, "road": False}
    cfg = make_config(case)
    bad = cfg.to_regs()["FRAME_SIZE"] & ~0x3FF | 100
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(900_000, "COMMIT at a frame start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    one = make_stream(dict(case, lose_last=cfg.n_l - 1), cfg, samples, 1, gap=2 * period)
    rises = []

    async def bvalid_watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axil_bvalid.value) and (not rises or rises[-1] != env.cycle() - 1):
                rises.append(env.cycle())
    cocotb.start_soon(bvalid_watch())

    async def frames_done(count):
        return await env.wait_records(count, 100_000)

    await env.send(one)
    trials = []
    for lead in range(-8, 4):
        await frames_done(len(env.build_model().started()))
        await env.write(REG["FRAME_SIZE"], bad)
        stream = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(stream, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
        logged = env.reg_log[-1][0]
        rise = next((r for r in reversed(rises) if r <= logged + 1), None)
        if rise != logged + 1:
            report.fail(f"COMMIT write logged at cycle {logged}, BVALID rose at {rise}")
        await sender
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        ctrl, _ = await env.read(REG["CTRL"])
        if ctrl & CTRL_COMMIT:
            # the frame did not take it: the next frame start does
            await env.send(one)
        trials.append((beat - logged, not ctrl & CTRL_COMMIT))
        env.note(f"chirp start at cycle {beat}, BVALID of the COMMIT write at {rise}: "
                 f"{'taken' if trials[-1][1] else 'not taken'}")
        await env.write(REG["FRAME_SIZE"], cfg.to_regs()["FRAME_SIZE"])
        await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
        await env.send(one)
    model = env.build_model()
    await frames_done(len(model.started()))
    model = env.build_model()
    env.note(f"(chirp start - CTRL write cycle, taken by the two-chirp frame) {trials}")
    taken = sorted({offset for offset, took in trials if took})
    missed = sorted({offset for offset, took in trials if not took})
    env.note(f"taken at offsets {taken}, not taken at {missed}")
    if not taken or not missed or max(missed) >= min(taken):
        report.fail(f"COMMIT taken at chirp-start offsets {taken} and not at {missed}: no single boundary")
    if not {-1, 0} <= set(taken + missed):
        report.fail(f"chirp starts at offsets {sorted(taken + missed)} miss the boundary")
    # a chirp start before the write's cycle sees the old CTRL (section 5.1)
    for offset, took in trials:
        if took != (offset >= 0):
            report.fail(f"chirp start {offset:+d} cycles from the cycle before BVALID of the COMMIT write: "
                        f"COMMIT {'taken' if took else 'not taken'} by its frame, expected "
                        f"{'taken' if offset >= 0 else 'not taken'}")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_commit_edge():
    harness.run("dv.tb.test_top_stress", "commit_edge", name="stress_commit_edge")


# =============================================================================
# Staged write and RING_SETUP at the cycle of a frame start
# =============================================================================
@cocotb.test()
async def staged_edge(dut):
    """With COMMIT pending, a staged-register write is made at one cycle after
    another around the (0, 0) chirp start that takes the commit. A write that
    takes effect before the frame start, or in its cycle, must be refused
    with SLVERR, and a later one must land (interface specification, section
    10). Every response and record must match the model."""
    env = TopEnv(dut, seed=591)
    case = {"name": "stress_staged_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 591, "road": False}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(600_000, "staged write at a frame start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    two = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period)
    await env.send(two)
    trials = []
    for lead in range(-6, 6):
        await env.wait_records(len(env.build_model().started()), 100_000)
        await env.write(REG["ALIAS_MARGIN"], 0x100 + lead + 6)
        await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(two, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        resp = await env.write(REG["ALIAS_MARGIN"], 0x200 + lead + 6, expect=None)
        logged = env.reg_log[-1][0]
        await sender
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        trials.append((beat - logged, resp))
    model = env.build_model()
    await env.wait_records(len(model.started()), 100_000)
    model = env.build_model()
    env.note(f"(chirp start - write cycle, response) {trials}")
    refused = sorted({offset for offset, resp in trials if resp == SLVERR})
    landed = sorted({offset for offset, resp in trials if resp == 0})
    env.note(f"refused at offsets {refused}, landed at {landed}")
    if not refused or not landed or min(refused) <= max(landed):
        report.fail(f"staged write refused at chirp-start offsets {refused} and landed at {landed}: "
                    f"no single boundary")
    for offset, resp in trials:
        if (resp == SLVERR) != (offset >= 0):
            report.fail(f"staged write {-offset:+d} cycles from the chirp start that takes the COMMIT: resp "
                        f"{resp}, expected {'SLVERR' if offset >= 0 else 'OKAY'}")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_staged_edge():
    harness.run("dv.tb.test_top_stress", "staged_edge", name="stress_staged_edge")


@cocotb.test()
async def ring_setup_edge(dut):
    """After a soft reset with ENABLE kept, RING_SETUP is written at one cycle
    after another around the (0, 0) chirp start of a two-chirp radar frame.
    A chirp start in the cycle before BVALID rises, or later, sees the new
    ring with COUNT 0, so its frame is dropped with NO_DESCRIPTOR and waits
    for a descriptor; an earlier one is counted in NO_RING_COUNT and the frame
    begins at (1, 0) (interface specification, section 10). Every record must
    match the model."""
    env = TopEnv(dut, seed=592)
    case = {"name": "stress_ring_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 592, "road": False}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(900_000, "RING_SETUP at a frame start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    two = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period)
    # one frame takes the COMMIT, which a soft reset would keep
    await env.send(two)
    for _ in range(100):
        if env.host.poll():
            break
        await cycles(dut.clk, 200)
    trials = []
    for lead in range(-6, 5):
        _, end = await soft_reset_at(env, report, f"trial {lead:+d}", True)
        # the model restarts from reset values: commit the set again
        await env.configure(cfg)
        ring = env.host
        await env.write(REG["RING_BASE_LO"], ring.ring_base & 0xFFFF_FFFF)
        await env.write(REG["RING_BASE_HI"], ring.ring_base >> 32)
        await env.write(REG["RING_SIZE"], ring.ring_size)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(two, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        await env.write(REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE)
        logged = env.reg_log[-1][0]
        await sender
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        no_ring, _ = await env.read(REG["NO_RING_COUNT"])
        ring.tail = ring.given = ring.collected = 0
        ring.captures = []
        for i in range(ring.ring_size):
            ring.put_descriptor(i, ring.slot_descriptor(i))
        await ring.give(1)
        for _ in range(100):
            ring.poll()
            if ring.captures:
                break
            await cycles(dut.clk, 200)
        record = ring.captures[0].record if ring.captures else None
        seen = (drop_name(record["reason"]), record["t_start"] == env.time_of(beat)) if record else None
        trials.append((beat - logged, no_ring, seen))
        want = (0, ("DROP_NO_DESCRIPTOR", True)) if beat >= logged else (1, ("DROP_NO_DESCRIPTOR", False))
        if (no_ring, seen) != want:
            report.fail(f"chirp start {beat - logged:+d} cycles from the RING_SETUP write's cycle: NO_RING_COUNT "
                        f"{no_ring} and record (reason, begun at (0, 0)) {seen}, expected {want}")
        model = env.build_model()
        check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
        if not report.ok():
            break
    env.note(f"(chirp start - RING_SETUP cycle, NO_RING_COUNT, record) {trials}")
    offsets = {t for t, _, _ in trials}
    if not {-1, 0} <= offsets:
        report.fail(f"chirp starts at {sorted(offsets)} cycles from RING_SETUP miss the boundary")
    finish(env, report)


@needs(FULL)
def test_stress_ring_setup_edge():
    harness.run("dv.tb.test_top_stress", "ring_setup_edge", name="stress_ring_setup_edge")


# =============================================================================
# FATAL_TIMEOUT changed while a burst waits
# =============================================================================
FATAL_SLACK = 64


@cocotb.test()
async def fatal_live(dut):
    """One cube write burst of a frame is never answered while FATAL_TIMEOUT
    is 4,000. At 3,000 cycles after its handshake FATAL_TIMEOUT is lowered to
    1,000, raised to 20,000 or set to 0 (interface specification, section
    5.9). Lowered, FATAL must come within 64 cycles of the new value taking
    effect; raised, 20,001 to 20,064 cycles after the handshake; at 0, not at
    all for 30,000 cycles, and then within 64 cycles of writing 4,000 again.
    Each trial ends with a hardware reset, and a last frame must be kept and
    match the model."""
    from dv.tb.regs import IRQ_FATAL
    env = TopEnv(dut, seed=601, latency=150, stall=0.2)
    case = {"name": "stress_fatal", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 601, "road": False}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(600_000, "FATAL_TIMEOUT changed live")
    report = Report(env)

    async def bring_up(timeout):
        await env.reset()
        env.irq_log = []
        await env.write(REG["FATAL_TIMEOUT"], timeout)
        await env.write(REG["IRQ_ENABLE"], IRQ_FATAL)
        await env.host.setup()
        await env.configure(cfg)
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    async def fatal_after(cycle, limit):
        """The cycle FATAL was set (a cycle before o_irq rose), or None."""
        waited = 0
        while waited < limit:
            rises = [c for c in env.irq_log if c > cycle]
            if rises:
                return rises[0] - 1
            await cycles(dut.clk, 50)
            waited += 50
        return None

    for change in (1_000, 20_000, 0):
        when = f"FATAL_TIMEOUT 4,000 -> {change:,}"
        await bring_up(4_000)
        env.dram.withhold("write", BASES[0], BASES[0] + cfg.cube_bytes, 20)
        sender = cocotb.start_soon(env.send(make_stream(case, cfg, samples, 1)))
        for _ in range(20_000):
            if env.dram.withheld:
                break
            await cycles(dut.clk, 10)
        if not env.dram.withheld:
            report.fail(f"{when}: no cube write was withheld")
            break
        handshake = env.dram.withheld[0].aw_cycle
        await cycles(dut.clk, handshake + 3_000 - env.cycle())
        await env.write(REG["FATAL_TIMEOUT"], change)
        applied = env.reg_log[-1][0] + 1
        if env.irq_log:
            report.fail(f"{when}: FATAL at cycle {env.irq_log[0] - 1}, before the change")
        if change == 1_000:
            fatal = await fatal_after(applied - 2, 2_000)
            ok = fatal is not None and applied <= fatal <= applied + FATAL_SLACK
            env.note(f"{when}: new value applies at cycle {applied}, FATAL at {fatal}")
            if not ok:
                report.fail(f"{when}: new value applies at cycle {applied}, FATAL at {fatal}, expected "
                            f"{applied} to {applied + FATAL_SLACK}")
        elif change == 20_000:
            fatal = await fatal_after(applied, 25_000)
            delay = fatal - handshake if fatal is not None else None
            env.note(f"{when}: FATAL {delay} cycles after the handshake")
            if delay is None or not change + 1 <= delay <= change + FATAL_SLACK:
                report.fail(f"{when}: FATAL {delay} cycles after the handshake, expected {change + 1} to "
                            f"{change + FATAL_SLACK}")
        else:
            fatal = await fatal_after(applied, 30_000)
            if fatal is not None:
                report.fail(f"{when}: FATAL at cycle {fatal} with the time-out off")
            await env.write(REG["FATAL_TIMEOUT"], 4_000)
            applied = env.reg_log[-1][0] + 1
            fatal = await fatal_after(applied - 2, 2_000)
            env.note(f"{when} -> 4,000: applies at cycle {applied}, FATAL at {fatal}")
            if fatal is None or not applied <= fatal <= applied + FATAL_SLACK:
                report.fail(f"FATAL_TIMEOUT 0 -> 4,000 after {env.cycle() - handshake} cycles of waiting: "
                            f"applies at cycle {applied}, FATAL at {fatal}, expected {applied} to "
                            f"{applied + FATAL_SLACK}")
        status, _ = await env.read(REG["STATUS"])
        if fatal is not None and not status & 1:
            report.fail(f"{when}: STATUS {status:#x} without FATAL after the interrupt")
        await sender
        env.dram.withheld.clear()
        env.dram.withhold_rules.clear()

    await bring_up(0x10_0000)
    env.host.start()
    await env.send(make_stream(case, cfg, samples, 1))
    model = await settle_records(env)
    if [f.kept for f in model.started()] != [True]:
        report.fail(f"last frame: {outcomes(model)}, expected one kept frame")
    env.dram.write_log = [b for b in env.dram.write_log if b.aw_cycle > env.reset_log[-1]]
    env.dram.read_log = [b for b in env.dram.read_log if b.ar_cycle > env.reset_log[-1]]
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_fatal_live():
    harness.run("dv.tb.test_top_stress", "fatal_live", name="stress_fatal_live")


# =============================================================================
# Chirp start at the CHIRP_GAP boundary
# =============================================================================
@cocotb.test()
async def gap_edge(dut):
    """CHIRP_GAP is 700 cycles, and the (1, 0) chirp start of a two-chirp radar
    frame comes 700 + k cycles after the (0, 0) one, k from -3 to 3. Before
    the boundary both chirps belong to one frame; at it or later the frame
    has ended by the time-out and the (1, 0) chirp begins a second frame
    (interface specification, section 5.1). Every record, T_LAST included,
    must match the model."""
    from dv.scene.stream import Stream
    env = TopEnv(dut, seed=611)
    case = {"name": "stress_gap_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 611, "road": False,
            "chirp_gap": 700}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(400_000, "chirp start at the gap boundary")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    trials = []
    for k in range(-3, 4):
        stream = Stream(start_cycle=0, seed=611)
        stream.chirp(0, 0, samples[0, 0], period=cfg.chirp_gap + k)
        stream.chirp(1, 0, samples[1, 0], period=chirp_period(cfg.n_s))
        stream.idle(2 * cfg.chirp_gap)
        before = len(env.host.captures)
        await env.send(stream)
        starts = [c for c, u, _ in env.beat_log if u & 1][-2:]
        # the records the block writes, counted once none has come for 5,000 cycles
        count = -1
        while count != len(env.host.captures):
            count = len(env.host.captures)
            await cycles(dut.clk, 5_000)
        frames = count - before
        trials.append((starts[1] - starts[0] - cfg.chirp_gap, frames))
        want = 2 if starts[1] - starts[0] >= cfg.chirp_gap else 1
        if frames != want:
            report.fail(f"second chirp start {starts[1] - starts[0]} cycles after the first with CHIRP_GAP "
                        f"{cfg.chirp_gap}: {frames} frames, expected {want}")
    env.note(f"(second chirp start - first - CHIRP_GAP, frames) {trials}")
    if not {-1, 0} <= {t for t, _ in trials}:
        report.fail(f"chirp starts at {sorted(t for t, _ in trials)} cycles from the gap miss the boundary")
    model = env.build_model()
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_gap_edge():
    harness.run("dv.tb.test_top_stress", "gap_edge", name="stress_gap_edge")


@cocotb.test()
async def gap_last_beat(dut):
    """CHIRP_GAP is 700 cycles. The (1, 0) chirp of a two-chirp radar frame
    sends its first 127 beats at once and its last beat 700 + k cycles after
    its chirp start, k from -4 to 2. Before the boundary the chirp is whole;
    from it on the frame has ended by the time-out, the chirp is short and
    zeroed, and the late beat lies outside any chirp (interface
    specification, sections 5.1 and 5.3). Every record must match the
    model."""
    from cocotbext.axi import AxiStreamFrame
    from dv.model.ingest import tuser_pack
    env = TopEnv(dut, seed=612)
    case = {"name": "stress_gap_beat", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 612, "road": False,
            "chirp_gap": 700}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(400_000, "last beat at the gap boundary")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    async def beats(loop, first, count, start):
        data = samples[loop, 0][:, first:first + count, :]
        payload = (np.transpose(data, (1, 0, 2)).reshape(-1) & 0xFFFF).astype("<u2").tobytes()
        tusers = [tuser_pack(start and i == 0, 0, loop) for i in range(count)]
        await env.source.send(AxiStreamFrame(payload, tuser=np.repeat(tusers, 16).tolist()))
        await env.source.wait()

    trials = []
    for k in range(-4, 3):
        await beats(0, 0, cfg.n_s, True)
        await cycles(dut.clk, chirp_period(cfg.n_s))
        await beats(1, 0, cfg.n_s - 1, True)
        start = next(c for c, u, _ in reversed(env.beat_log) if u & 1)
        await cycles(dut.clk, start + cfg.chirp_gap + k - env.cycle())
        await beats(1, cfg.n_s - 1, 1, False)
        last = env.beat_log[-1][0]
        trials.append(last - start - cfg.chirp_gap)
        await cycles(dut.clk, 2 * cfg.chirp_gap)
    model = env.build_model()
    await env.wait_records(len(model.started()), 100_000)
    model = env.build_model()
    env.note(f"last beat - chirp start - CHIRP_GAP: {trials}")
    if not {-1, 0} <= set(trials):
        report.fail(f"last beats at {trials} cycles from the gap miss the boundary")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_gap_last_beat():
    harness.run("dv.tb.test_top_stress", "gap_last_beat", name="stress_gap_last_beat")


@cocotb.test()
async def ring_resetup_edge(dut):
    """A ring of four is set up with two descriptors, and RING_SETUP is
    written again at one cycle after another around the (0, 0) chirp start
    of a two-chirp radar frame. A chirp start before the write's cycle (the
    cycle before BVALID) makes the frame live, so the write must be refused
    with SLVERR and change nothing: the frame takes descriptor 0 and is
    dropped with MISSING. From the write's cycle on the chirp start sees the
    new ring with COUNT 0, so the write must be accepted and the frame
    dropped with NO_DESCRIPTOR, its record waiting for the next doorbell
    (interface specification, sections 4.2 and 10). Either way exactly one
    record must come, and RING_STATUS must then read HEAD and TAIL 1."""
    env = TopEnv(dut, seed=593, ring_size=4)
    case = {"name": "stress_resetup", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 593, "road": False}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(600_000, "RING_SETUP again at a frame start")
    report = Report(env)
    ring = env.host
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await ring.setup(count=2)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    two = make_stream(dict(case, lose_last=cfg.n_l - 2), cfg, samples, 1, gap=2 * period)
    # a first frame takes the COMMIT
    await env.send(two)
    trials = []
    for lead in range(-6, 5):
        for _ in range(100):
            ring.poll()
            status, _ = await env.read(REG["STATUS"])
            if not status & (STATUS_ACQUIRING | STATUS_PROCESSING | STATUS_LIVE):
                break
            await cycles(dut.clk, 200)
        await ring.setup(count=2)
        planned = env.cycle() + 100
        sender = cocotb.start_soon(env.send(two, offset=planned))
        await cycles(dut.clk, planned + lead - env.cycle())
        resp = await env.write(REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE, expect=None)
        logged = env.reg_log[-1][0]
        await sender
        beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
        if resp == 0:
            # the ring was set up anew: its descriptors are handed over again
            ring.tail = ring.given = ring.collected = 0
            for i in range(ring.ring_size):
                ring.put_descriptor(i, ring.slot_descriptor(i))
            await ring.give(2)
        for _ in range(100):
            ring.poll()
            if ring.captures:
                break
            await cycles(dut.clk, 200)
        record = ring.captures[0].record if ring.captures else None
        reason = drop_name(record["reason"]) if record else None
        index = ring.captures[0].index if ring.captures else None
        await cycles(dut.clk, 2_000)
        ring.poll()
        status, _ = await env.read(REG["RING_STATUS"])
        offset = beat - logged
        trials.append((offset, resp, reason, index, f"{status:#x}"))
        want = (0, "DROP_NO_DESCRIPTOR") if offset >= 0 else (SLVERR, "DROP_MISSING")
        if (resp, reason) != want or index != 0 or len(ring.captures) != 1 or status & 0xFFFF != 0x0101:
            report.fail(f"chirp start {offset:+d} cycles from the RING_SETUP write's cycle: resp {resp}, record "
                        f"{reason} in descriptor {index}, {len(ring.captures)} records, RING_STATUS {status:#x}; "
                        f"expected resp {want[0]}, {want[1]} in descriptor 0, one record, HEAD and TAIL 1")
    env.note(f"(chirp start - RING_SETUP cycle, resp, record, descriptor, RING_STATUS) {trials}")
    if not {-1, 0} <= {t[0] for t in trials}:
        report.fail(f"chirp starts at {sorted(t[0] for t in trials)} cycles from RING_SETUP miss the boundary")
    finish(env, report)


@needs(FULL)
def test_stress_ring_resetup_edge():
    harness.run("dv.tb.test_top_stress", "ring_resetup_edge", name="stress_ring_resetup_edge")


async def collect(ring, count, tries=100):
    for _ in range(tries):
        ring.poll()
        if len(ring.captures) >= count:
            return
        await cycles(ring.env.dut.clk, 200)


@cocotb.test()
async def ring_setup_idle_chirp(dut):
    """With ENABLE and RING_READY at 1, no frame live and two descriptors
    given, a chirp start with an out-of-range loop or TX index begins no
    frame, and RING_SETUP is written at one cycle after another around it.
    In the cycle after the chirp start the write must be refused with SLVERR
    and change nothing, and one cycle earlier or later it must be accepted and
    empty the ring (interface specification, sections 4.2 and 10). Each trial
    starts from a soft reset with ENABLE kept. The response, CTRL, STATUS,
    RING_STATUS and NO_RING_COUNT after the write, and the records and ring
    of the two radar frames that follow, must match the model."""
    from dv.scene.stream import Stream
    env = TopEnv(dut, seed=594, ring_size=4)
    case = {"name": "stress_ring_idle_chirp", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 594, "road": False}
    cfg = make_config(case)
    samples, _ = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(3_000_000, "RING_SETUP after a chirp start that begins no frame")
    report = Report(env)
    ring = env.host
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)

    def radar_frame():
        stream = Stream(start_cycle=0, seed=594)
        stream.chirp(0, 0, samples[0, 0], period=period)
        stream.chirp(1, 0, samples[1, 0], period=period)
        stream.idle(cfg.chirp_gap + period)
        return stream

    trials = []
    for lead in range(-3, 3):
        for loop, tx in ((40, 0), (0, 2)):
            when = f"index ({loop}, {tx}), lead {lead:+d}"
            await soft_reset_at(env, report, when, True)
            # the model restarts from reset values: commit the set again
            await env.configure(cfg)
            await ring.setup(count=2)
            stray = Stream(start_cycle=0, seed=594)
            stray.chirp(loop, tx, samples[0, 0], period=period)
            planned = env.cycle() + 100
            sender = cocotb.start_soon(env.send(stray, offset=planned))
            await cycles(dut.clk, planned + lead - env.cycle())
            resp = await env.write(REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE, expect=None)
            logged = env.reg_log[-1][0]
            await sender
            beat = next(c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1)
            offset = beat - logged

            # registers after the write, before the next chirp start
            seen = {}
            for name in ("CTRL", "STATUS", "RING_STATUS", "NO_RING_COUNT"):
                seen[name], _ = await env.read(REG[name])
            model = env.build_model()
            want = model.reg_outcomes[-1][3]
            if model.reg_outcomes[-1][:3] != (logged, REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE):
                report.fail(f"{when}: last write in the model is {model.reg_outcomes[-1]}")
            if want is None or resp != want:
                report.fail(f"{when}: chirp start {offset:+d} cycles from the RING_SETUP write's cycle: "
                            f"resp {resp}, model {want}")
            if model.started():
                report.fail(f"{when}: the model begins a frame at the chirp start ({outcomes(model)})")
            for name, got in seen.items():
                expected = model.reg_read(REG[name])
                mask = STATUS_COMMIT_PEND | STATUS_RING_READY if name == "STATUS" else 0xFFFF_FFFF
                if expected is None or (got ^ expected) & mask:
                    report.fail(f"{when}: {name} = {got:#x} after the write, model "
                                f"{'unknown' if expected is None else f'{expected:#x}'}")

            # two radar frames: the first finds the ring as the write left it
            await env.send(radar_frame())
            if resp == 0:
                # the ring was set up anew: its descriptors are handed over again
                ring.tail = ring.given = ring.collected = 0
                for i in range(ring.ring_size):
                    ring.put_descriptor(i, ring.slot_descriptor(i))
                await ring.give(2)
            await collect(ring, 1)
            await env.send(radar_frame())
            await collect(ring, 2)
            await cycles(dut.clk, 2_000)
            ring.poll()
            status, _ = await env.read(REG["RING_STATUS"])
            model = env.build_model()
            check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
            if len(model.started()) != 2:
                report.fail(f"{when}: the model begins {len(model.started())} frames, expected 2")
            model.set_quiet()
            expected = model.reg_read(REG["RING_STATUS"])
            if status != expected:
                report.fail(f"{when}: RING_STATUS = {status:#x} after the two records, model {expected:#x}")
            trials.append((loop, tx, offset, resp, outcomes(model), f"{status:#x}"))
            if not report.ok():
                break
        if not report.ok():
            break
    env.note(f"(loop, tx, chirp start - RING_SETUP cycle, resp, frames, RING_STATUS) {trials}")
    for loop, tx in ((40, 0), (0, 2)):
        offsets = {t[2] for t in trials if t[:2] == (loop, tx)}
        if not {-2, -1, 0} <= offsets:
            report.fail(f"index ({loop}, {tx}): chirp starts at {sorted(offsets)} cycles from RING_SETUP miss "
                        f"the boundary")
    finish(env, report)


@needs(FULL)
def test_stress_ring_setup_idle_chirp():
    harness.run("dv.tb.test_top_stress", "ring_setup_idle_chirp", name="stress_ring_setup_idle_chirp")


# =============================================================================
# AXI4-Lite with stalls on every channel while frames run
# =============================================================================
# registers that a write while frames run leaves without effect on them
HARMLESS = list(STAGED_MASK) + ["FATAL_TIMEOUT", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE"]


async def writer(env, rng, log):
    """Write a random value to a register that no frame uses until the next
    COMMIT or RING_SETUP, every few tens of cycles."""
    while True:
        await cycles(env.dut.clk, rng.randrange(30, 300))
        name = rng.choice(HARMLESS)
        value = rng.getrandbits(32)
        if name == "FATAL_TIMEOUT":
            value = 0x10_0000 + rng.randrange(0x10_0000)
        issued = env.cycle()
        await env.write(REG[name], value)
        log.append((issued, env.reg_log[-1][0], REG[name], value))


@cocotb.test()
async def axil_stalls(dut):
    """Three 128 x 32 x 2 radar frames back to back while the AXI4-Lite master
    stalls AW, W and AR valid and B and R ready at random on 40 % of the
    cycles, a random register is read every few tens of cycles and a random
    staged or ring register, which no frame takes without a COMMIT or a
    RING_SETUP, is written every few tens of cycles. Every response must be
    OKAY, every read value one that the writes allow, and every frame must
    match the model."""
    seed = 621
    env = TopEnv(dut, seed=seed, latency=250, stall=0.3, ring_size=4)
    case = {"name": "stress_axil", "n_s": 128, "n_l": 32, "n_tx": 2, "seed": seed, "speed": 9.0, "field": True}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(1_500_000, "AXI4-Lite stalls")
    report = Report(env)
    reads, writes = [], []
    await env.reset()
    since = env.reset_log[-1]
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    pauses = random.Random(seed + 1)
    for channel in (env.axil.write_if.aw_channel, env.axil.write_if.w_channel, env.axil.write_if.b_channel,
                    env.axil.read_if.ar_channel, env.axil.read_if.r_channel):
        channel.set_pause_generator(stall_generator(random.Random(pauses.random()), 0.4))
    cocotb.start_soon(reader(env, random.Random(seed + 2), reads, {}))
    cocotb.start_soon(writer(env, random.Random(seed + 3), writes))
    await env.send(make_stream(case, cfg, samples, 3, gap=period))
    model = await settle_records(env)
    env.note(f"outcomes {outcomes(model)}, {len(writes)} writes")
    if [f.kept for f in model.started()] != [True] * 3:
        report.fail(f"outcomes {outcomes(model)}, expected three kept frames")
    check_all(env, model, report, BASES)
    check_reads(env, report, reads, model, since, env.host.ring_size, writes=writes)
    finish(env, report)


@needs(FULL)
def test_stress_axil_stalls():
    harness.run("dv.tb.test_top_stress", "axil_stalls", name="stress_axil_stalls")


# =============================================================================
# DC estimate across a frame dropped at its start
# =============================================================================
@cocotb.test()
async def dc_drop_k(dut):
    """Frame 0 is kept with DC_CTRL.SHIFT 4 on a ring of one descriptor that
    the host keeps. Frame 1 takes a set with SHIFT 2 and is dropped at its
    start with NO_DESCRIPTOR, so it clears the estimate and makes 2 the K in
    use. Frame 2 keeps SHIFT 2 and must start from the cleared estimate;
    frame 3 must carry frame 2's estimate (interface specification, section
    7.1). RX 2 carries an offset of 1,500 LSB so that the estimate matters,
    and every cube and record must match the model."""
    env = TopEnv(dut, seed=631, ring_size=1)
    case = {"name": "stress_dc_k", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 631, "speed": 10.0, "field": True,
            "dc_shift": 4}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    samples[:, :, 2, :, :] += 1_500
    env.watchdog(900_000, "DC estimate across a drop")
    report = Report(env)
    ring = env.host
    ring.auto_return = False
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await ring.setup(count=1)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    async def collect(count):
        for _ in range(2_000):
            ring.poll()
            if len(ring.captures) >= count:
                return True
            await cycles(dut.clk, 200)
        report.fail(f"{len(ring.captures)} records, expected {count}")
        return False

    async def hand_back():
        cap = ring.captures[-1]
        ring.put_descriptor(cap.index, ring.slot_descriptor(cap.index))
        await ring.give(1)

    await env.send(make_stream(case, cfg, samples, 1))
    await collect(1)
    await stage_registers(env, cfg.copy(dc_shift=2))
    await env.send(make_stream(case, cfg, samples, 1))
    await hand_back()
    await collect(2)
    await hand_back()
    await env.send(make_stream(case, cfg, samples, 1))
    await collect(3)
    await hand_back()
    await env.send(make_stream(case, cfg, samples, 1))
    await collect(4)
    model = env.build_model()
    got = outcomes(model)
    env.note(f"outcomes {got}, K {[f.cfg.dc_shift for f in model.started()]}")
    if got != [(0, "kept"), (1, "DROP_NO_DESCRIPTOR"), (2, "kept"), (3, "kept")]:
        report.fail(f"outcomes {got}, expected kept, NO_DESCRIPTOR, kept, kept")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_stress_dc_drop_k():
    harness.run("dv.tb.test_top_stress", "dc_drop_k", name="stress_dc_drop_k")


@cocotb.test()
async def disable_edge(dut):
    """A two-chirp radar frame is acquiring when ENABLE is written to 0 at one
    cycle after another around the (0, 0) chirp start of the next radar
    frame. A chirp start in the cycle before BVALID rises, or later, sees
    ENABLE 0: it ends the acquiring frame, is discarded and begins nothing.
    An earlier one begins a frame, which then goes on acquiring (interface
    specification, section 5.1). Every record must match the model."""
    from dv.scene.stream import Stream
    env = TopEnv(dut, seed=641)
    case = {"name": "stress_disable_edge", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 641, "road": False,
            "chirp_gap": 3_000}
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(600_000, "ENABLE falling at a chirp start")
    report = Report(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    env.host.start()
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    trials = []
    for lead in range(-6, 4):
        stream = Stream(start_cycle=0, seed=641)
        stream.chirp(0, 0, samples[0, 0], period=period)
        stream.chirp(1, 0, samples[1, 0], period=2 * period)
        second = stream.cycle
        stream.chirp(0, 0, samples[0, 0], period=period)
        stream.chirp(1, 0, samples[1, 0], period=period)
        stream.idle(cfg.chirp_gap + period)
        planned = env.cycle() + 100
        before = len(env.build_model().started())
        sender = cocotb.start_soon(env.send(stream, offset=planned))
        await cycles(dut.clk, planned + second + lead - env.cycle())
        await env.write(REG["CTRL"], 0)
        logged = env.reg_log[-1][0]
        await sender
        beat = [c for c, u, _ in env.beat_log if c >= planned - 10 and u & 1][2]
        model = env.build_model()
        begun = len(model.started()) - before
        trials.append((beat - logged, begun))
        await env.write(REG["CTRL"], CTRL_ENABLE)
        await cycles(dut.clk, 2 * period)
    model = env.build_model()
    await env.wait_records(len(model.started()), 200_000)
    model = env.build_model()
    env.note(f"(chirp start - CTRL write cycle, frames begun in the model) {trials}")
    if not {-1, 0} <= {t for t, _ in trials}:
        report.fail(f"chirp starts at {sorted(t for t, _ in trials)} cycles from the write miss the boundary")
    for offset, begun in trials:
        if begun != (1 if offset >= 0 else 2):
            report.fail(f"model begins {begun} frames with the chirp start {offset:+d} cycles from the write, "
                        f"so the case does not test the boundary")
    check_all(env, model, report, BASES, cube=False, cellmap=False, outputs=False)
    finish(env, report)


@needs(FULL)
def test_stress_disable_edge():
    harness.run("dv.tb.test_top_stress", "disable_edge", name="stress_disable_edge")
