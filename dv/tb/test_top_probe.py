# =============================================================================
# test_top_probe.py : top-level cases on combinations of frame events
# =============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge

from dv.model import ingest as ing
from dv.model.records import Descriptor
from dv.model.top import IRQ_DROP, IRQ_FRAME, IRQ_TABLE_BUSY, staged_writes
from dv.scene.stream import Stream, chirp_period
from dv.tb import harness
from dv.tb.checks import WID_RECORD, Report, check_all, drop_name
from dv.tb.clock import cycles
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import CTRL_COMMIT, CTRL_ENABLE, CTRL_SOFT_RESET, IRQ_ALL, REG, SLVERR
from dv.tb.scenario import BASES, hann, make_config, make_defects, make_samples, make_stream
from dv.tb.units import FULL, needs

POINT = {"name": "probe_point", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 241, "road": False}
ROAD = {"name": "probe_road", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 221, "speed": 9.0}


async def start(env, cfg, scene, service=True, count=None):
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    if service:
        env.host.start()
    await env.host.setup(count)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])


async def settle_records(env, limit=900_000):
    model = env.build_model()
    await env.wait_records(len(model.started()), limit)
    return env.build_model()


def outcomes(model):
    return [(f.seq, drop_name(f.drop) if f.drop else "kept") for f in model.started()]


def finish(env, report):
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


async def stage_registers(env, cfg, commit=True):
    """Staged registers only, then COMMIT with ENABLE kept."""
    for addr, value in staged_writes(cfg):
        if addr < 0x1000:
            await env.write(addr, value)
    if commit:
        await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)


async def poll_host(env, state):
    """Collect records from memory without the interrupt and return descriptors.
    While `state['paused']` is set nothing is polled, and `state['busy']` is
    clear."""
    host = env.host
    while True:
        await cycles(env.dut.clk, 300)
        if state.get("paused"):
            continue
        state["busy"] = True
        found = host.poll()
        if found:
            await host.give(len(found))
        state["busy"] = False


async def pause_host(env, state):
    state["paused"] = True
    while state.get("busy"):
        await cycles(env.dut.clk, 20)


# =============================================================================
# Frame sizes changed on every frame, no gap at the ADC
# =============================================================================
def boundary_gap(previous, following):
    """Cycles from the last chirp start of one frame to the first of the next:
    9·N_r of the earlier frame when N_r falls or the range scaling changes
    (interface specification, section 6.1), the chirp period otherwise."""
    n_r = 1 << (previous.n_s - 1).bit_length()
    n_r_next = 1 << (following.n_s - 1).bit_length()
    if n_r_next < n_r or following.rfft_scale != previous.rfft_scale:
        return max(9 * n_r, chirp_period(previous.n_s))
    return chirp_period(previous.n_s)


SWEEP = [
    {"name": "sweep_a", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 201, "speed": 9.0},
    {"name": "sweep_b", "n_s": 256, "n_l": 33, "n_tx": 2, "seed": 202, "speed": 9.0},
    {"name": "sweep_c", "n_s": 128, "n_l": 32, "n_tx": 3, "seed": 203, "speed": 9.0},
    {"name": "sweep_d", "n_s": 160, "n_l": 48, "n_tx": 1, "seed": 204, "speed": 9.0},
]


@cocotb.test()
async def size_sweep(dut):
    """Each radar frame has its own N_s, N_l and N_tx. The next frame's set is
    staged and committed while the frame before acquires, and the next frame's
    first chirp follows the last chirp of the one before at the chirp rate, or
    9·N_r after it where N_r falls."""
    env = TopEnv(dut, seed=201)
    configs = [make_config(case) for case in SWEEP]
    # one table set for every frame: tables cannot be written while frames are live
    for cfg in configs:
        cfg.range_window = hann(256, 512)
        cfg.doppler_window = hann(48, 256)
        cfg.calibration = list(configs[0].calibration)
    samples = [make_samples(case, cfg) for case, cfg in zip(SWEEP, configs)]
    scene = samples[0][1]

    stream = Stream(start_cycle=0, seed=201)
    starts = []
    for k, (cfg, (data, _)) in enumerate(zip(configs, samples)):
        if k:
            stream.idle(boundary_gap(configs[k - 1], cfg) - chirp_period(configs[k - 1].n_s))
        starts.append(stream.cycle)
        stream.frame(data, cfg.n_tx, chirp_period(cfg.n_s))
    stream.idle(4 * chirp_period(512))
    env.watchdog(int(stream.cycle) + 1_500_000, "size sweep")
    report = Report(env)

    await start(env, configs[0], scene)
    offset = env.cycle() + 20
    sender = cocotb.start_soon(env.send(stream, offset=offset))
    for k, cfg in enumerate(configs[1:], start=1):
        # stage once the previous frame has started and taken its commit
        await cycles(dut.clk, max(1, offset + starts[k - 1] + 4 * chirp_period(512) - env.cycle()))
        await stage_registers(env, cfg)
        if env.cycle() >= offset + starts[k] - chirp_period(512):
            report.fail(f"staging of frame {k} did not finish inside frame {k - 1}")
    await sender

    model = await settle_records(env, 1_500_000)
    env.note(f"outcomes {outcomes(model)}")
    sizes = [(f.cfg.n_s, f.cfg.n_l, f.cfg.n_tx) for f in model.started()]
    want = [(c.n_s, c.n_l, c.n_tx) for c in configs]
    if sizes != want:
        report.fail(f"model frame sizes {sizes}, expected {want}")
    if len(model.kept()) < 2:
        report.fail(f"only {len(model.kept())} frames kept: {outcomes(model)}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_probe_size_sweep():
    harness.run("dv.tb.test_top_probe", "size_sweep", name="probe_size_sweep")


@cocotb.test()
async def size_shrink(dut):
    """512 samples a chirp, then 128. Every chirp starts 4·N_r + 96 cycles after
    the one before in its own frame, and the first 128-sample chirp 9·512
    cycles after the last 512-sample chirp, so both frames are kept."""
    env = TopEnv(dut, seed=205)
    first = make_config(dict(SWEEP[0], n_s=512, seed=205))
    second = make_config(dict(SWEEP[0], seed=206))
    for cfg in (first, second):
        cfg.range_window = [0x7FFF] * 512
    data_first, scene = make_samples(dict(SWEEP[0], n_s=512, seed=205), first)
    data_second, _ = make_samples(dict(SWEEP[0], seed=206), second)
    stream = Stream(start_cycle=0, seed=205)
    stream.frame(data_first, 1, chirp_period(512))
    stream.idle(boundary_gap(first, second) - chirp_period(512))
    boundary = stream.cycle
    stream.frame(data_second, 1, chirp_period(128))
    stream.idle(4 * chirp_period(512))
    env.watchdog(int(stream.cycle) + 1_000_000, "size shrink")
    report = Report(env)

    await start(env, first, scene)
    offset = env.cycle() + 20
    sender = cocotb.start_soon(env.send(stream, offset=offset))
    await cycles(dut.clk, 4 * chirp_period(512))
    await stage_registers(env, second)
    if env.cycle() >= offset + boundary:
        report.fail("staging of the second frame did not finish inside the first")
    await sender
    model = await settle_records(env)
    env.note(f"outcomes {outcomes(model)}")
    if [f.kept for f in model.started()] != [True, True]:
        report.fail(f"outcomes {outcomes(model)}, expected both frames kept")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_probe_size_shrink():
    harness.run("dv.tb.test_top_probe", "size_shrink", name="probe_size_shrink")


# =============================================================================
# Ring of one descriptor, late host, record queue past 16
# =============================================================================
async def late_host(env, state):
    """Poll the ring, and hand each descriptor back `state['delay']` cycles after
    its record was seen. Nothing is polled while a descriptor is out."""
    host = env.host
    while True:
        await cycles(env.dut.clk, 200)
        if state["paused"]:
            continue
        found = host.poll()
        if not found:
            continue
        await cycles(env.dut.clk, state["delay"])
        for cap in found:
            host.put_descriptor(cap.index, host.slot_descriptor(cap.index))
        await host.give(len(found))


def short_frames(case, cfg, samples, count):
    """`count` radar frames of two chirps each, (0, 0) and (1, 0)."""
    stream = Stream(start_cycle=0, seed=case["seed"])
    period = chirp_period(cfg.n_s)
    for _ in range(count):
        for loop in range(2):
            stream.chirp(loop, 0, samples[loop, 0], period=period)
    stream.idle(2 * period)
    return stream


@cocotb.test()
async def ring_of_one(dut):
    """A ring of one descriptor under 60 % stalls and 400-cycle latency. The host
    returns each descriptor 30,000 cycles late while radar frames arrive back to
    back, then 22 frame starts meet an empty ring so that records past the 16
    kept in the queue are counted, then a last frame is kept."""
    env = TopEnv(dut, seed=211, latency=400, stall=0.6, ring_size=1)
    case = dict(POINT, seed=211)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(3_000_000, "ring of one")
    report = Report(env)
    env.host.auto_return = False
    state = {"paused": False, "delay": 30_000}
    await start(env, cfg, scene, service=False)
    cocotb.start_soon(late_host(env, state))

    # back-to-back radar frames while the only descriptor comes back late
    await env.send(make_stream(case, cfg, samples, 4, gap=chirp_period(cfg.n_s)))
    model = await settle_records(env, 1_200_000)
    env.note(f"late host: {outcomes(model)}")

    # the host stops returning once the descriptor is back; two-chirp frames
    # then fill the record queue and more
    for _ in range(400):
        status, _ = await env.read(REG["RING_STATUS"])
        if status >> 16:
            break
        await cycles(dut.clk, 200)
    else:
        report.fail(f"the descriptor never came back: RING_STATUS {status:#x}")
    state["paused"] = True
    state["delay"] = 2_000
    await env.send(short_frames(case, cfg, samples, 22))
    await cycles(dut.clk, 20_000)
    status, _ = await env.read(REG["RING_STATUS"])
    drops, _ = await env.read(REG["DROP_COUNT"])
    state["paused"] = False
    model = await settle_records(env, 1_200_000)
    counted = [f.seq for f in model.started() if f.counted]
    env.note(f"queue: RING_STATUS {status:#x} DROP_COUNT {drops}, counted records {counted}")
    if len(counted) < 4:
        report.fail(f"only {len(counted)} records counted past the queue: the case missed its point")

    # a last frame through the same descriptor, once it is back
    for _ in range(400):
        status, _ = await env.read(REG["RING_STATUS"])
        if status >> 16:
            break
        await cycles(dut.clk, 200)
    await env.send(make_stream(case, cfg, samples, 1))
    model = await settle_records(env, 600_000)
    if not model.started()[-1].kept:
        report.fail(f"last frame not kept: {outcomes(model)[-1]}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_probe_ring_of_one():
    harness.run("dv.tb.test_top_probe", "ring_of_one", name="probe_ring_of_one")


# =============================================================================
# Soft reset with ENABLE kept while radar frames keep arriving
# =============================================================================
async def soft_reset_live(env, report, when):
    """Soft reset with ENABLE kept; returns the cycle at which the ADC port
    takes beats again, which is where the cleared state begins."""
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
    await env.write(REG["CTRL"], CTRL_ENABLE | CTRL_SOFT_RESET)
    waited = 0
    while "high" not in seen and waited < 400_000:
        await cycles(dut.clk, 10)
        waited += 10
    if "high" not in seen:
        watcher.cancel()
        report.fail(f"{when}: o_s_axis_tready did not fall and rise again ({seen})")
        finish(env, report)
    end = seen["high"]
    env.note(f"{when}: soft reset drained in {end - seen['low']} cycles")
    ctrl, _ = await env.read(REG["CTRL"])
    if ctrl & CTRL_SOFT_RESET or not ctrl & CTRL_ENABLE:
        report.fail(f"{when}: CTRL = {ctrl:#x} after o_s_axis_tready rose, expected ENABLE alone")
    if env.dram.outstanding_writes or env.dram.outstanding_reads:
        report.fail(f"{when}: soft reset ended with AXI responses outstanding")
    # the model restarts here with ENABLE set, as the block keeps it
    env.reset_log.append(end - 1)
    env.reg_log.append((end, REG["CTRL"], CTRL_ENABLE, 0))
    env.dram.write_log = [b for b in env.dram.write_log if b.aw_cycle >= end]
    env.dram.read_log = [b for b in env.dram.read_log if b.ar_cycle >= end]
    return end


async def recover(env, cfg, scene, host):
    """Stage the set and tables again and write CAN, then set the ring up."""
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.host.setup()
    host["paused"] = False


async def check_segment(env, report, when, no_ring=True):
    model = await settle_records(env)
    env.note(f"{when}: {outcomes(model)}")
    if not model.kept():
        report.fail(f"{when}: no frame kept after the soft reset: {outcomes(model)}")
    check_all(env, model, report, BASES)
    if no_ring:
        got, _ = await env.read(REG["NO_RING_COUNT"])
        if got != model.no_ring_count:
            report.fail(f"{when}: NO_RING_COUNT = {got}, model {model.no_ring_count}")
        if not got:
            report.fail(f"{when}: no chirp start came before the ring was set up again")
    return model


@cocotb.test()
async def soft_reset_streaming(dut):
    """A soft reset with ENABLE kept at a random point of the second frame's
    acquisition, while the first is processed, and another in the pass 2 of a
    frame while the next acquires. The ring is set up again in the middle of a
    radar frame, and every frame after each soft reset matches the model."""
    env = TopEnv(dut, seed=221)
    rng = random.Random(221)
    case = dict(ROAD, max_missing=31)
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    frame_cycles = cfg.n_l * cfg.n_tx * period
    env.watchdog(3_000_000, "soft reset while streaming")
    report = Report(env)
    host = {}
    await start(env, cfg, scene, service=False)
    cocotb.start_soon(poll_host(env, host))

    # first soft reset: frame 0 processing, frame 1 acquiring
    stream = make_stream(case, cfg, samples, 5, gap=period)
    sender = cocotb.start_soon(env.send(stream))
    await cycles(dut.clk, frame_cycles + rng.randrange(2 * period, frame_cycles - 2 * period))
    env.note("soft reset in the acquisition of frame 1")
    await pause_host(env, host)
    await soft_reset_live(env, report, "acquisition")
    await recover(env, cfg, scene, host)
    await sender
    await check_segment(env, report, "after the soft reset in acquisition")

    # second soft reset: one frame in pass 2, the next acquiring
    stream = make_stream(case, cfg, samples, 4, gap=period)
    writes = len(env.dram.write_log)
    sender = cocotb.start_soon(env.send(stream))
    found = False
    for _ in range(60_000):
        await cycles(dut.clk, 10)
        image = [b for b in env.dram.write_log[writes:] if b.awid == 2]
        if len(image) > 40:
            found = True
            break
    if not found:
        report.fail("the first frame of the second stream never reached pass 2")
        finish(env, report)
    await cycles(dut.clk, rng.randrange(0, 2_000))
    acquiring, _ = await env.read(REG["STATUS"])
    env.note(f"soft reset in pass 2, STATUS {acquiring:#x}")
    if not acquiring & (1 << 5):
        report.fail(f"STATUS {acquiring:#x}: no frame acquiring at the soft reset in pass 2")
    await pause_host(env, host)
    await soft_reset_live(env, report, "pass 2")
    await recover(env, cfg, scene, host)
    await sender
    await check_segment(env, report, "after the soft reset in pass 2")
    finish(env, report)


@needs(FULL)
def test_probe_soft_reset_streaming():
    harness.run("dv.tb.test_top_probe", "soft_reset_streaming", name="probe_soft_reset_streaming")


# =============================================================================
# Interrupt clear racing the record writes, and masking
# =============================================================================
class IrqWatch:
    """o_irq in every cycle, and the record word-0 B responses."""

    def __init__(self, env):
        self.env = env
        self.high = []
        cocotb.start_soon(self._sample())

    async def _sample(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq.value):
                self.high.append(int(dut.cycle.value))

    def word0_responses(self):
        return [b.b_cycle for b in self.env.dram.write_log
                if b.awid == WID_RECORD and not b.addr & 0x7F and b.b_cycle]

    def high_between(self, first, last):
        return [c for c in self.high if first < c <= last]


async def clear_storm(env, state, bits):
    """Write `bits` to IRQ_STATUS back to back while a record is being written."""
    while True:
        if not state["on"]:
            await cycles(env.dut.clk, 20)
            continue
        await env.write(REG["IRQ_STATUS"], bits)
        state["clears"].append(env.cycle())


@cocotb.test()
async def irq_race(dut):
    """IRQ_STATUS is cleared back to back through every record write of kept and
    BAD_CONFIG frames: every record's word 0 must still be followed by o_irq.
    Then, with IRQ_ENABLE 0, a kept and a dropped record must set FRAME and DROP
    without o_irq, which rises when each is enabled and falls when each is
    cleared."""
    env = TopEnv(dut, seed=231)
    case = dict(POINT, seed=231)
    cfg = make_config(case)
    bad = cfg.copy(n_s=100)
    samples, scene = make_samples(case, cfg)
    period = chirp_period(cfg.n_s)
    env.watchdog(2_500_000, "interrupt race")
    report = Report(env)
    watch = IrqWatch(env)
    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_TABLE_BUSY)
    await env.host.setup()
    cocotb.start_soon(poll_host(env, {}))

    # offset of a register write's effect from the cycle its write returns,
    # from a staged write refused while COMMIT is pending
    await env.configure(cfg)
    await env.write(REG["FRAME_SIZE"], cfg.to_regs()["FRAME_SIZE"], expect=SLVERR)
    refused = env.reg_log[-1][0]
    await cycles(dut.clk, 20)
    rise = next((c for c in watch.high if c > refused - 30), None)
    if rise is None:
        report.fail("no interrupt for a refused staged write")
        finish(env, report)
    effect = rise - 1 - refused
    env.note(f"register writes take effect {effect} cycles from the logged cycle")
    await env.write(REG["IRQ_STATUS"], IRQ_ALL)
    await env.write(REG["IRQ_ENABLE"], IRQ_FRAME | IRQ_DROP)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])

    storm = {"on": False, "clears": []}
    cocotb.start_soon(clear_storm(env, storm, IRQ_FRAME | IRQ_DROP))

    async def frame_with_storm(config, chirps):
        """Send one frame and clear IRQ_STATUS from its record's body write to
        300 cycles after its word-0 response."""
        if config is not None:
            await stage_registers(env, config)
        await env.send(make_stream(dict(case, lose_last=cfg.n_l - chirps), cfg, samples, 1))
        want = len(env.build_model().started())
        while True:
            bodies = [b for b in env.dram.write_log if b.awid == WID_RECORD and b.addr & 0x7F]
            answered = watch.word0_responses()
            storm["on"] = len(bodies) >= want
            if len(answered) >= want and env.cycle() > answered[want - 1] + 300:
                break
            await cycles(dut.clk, 20)
        storm["on"] = False
        await env.wait_records(want, 20_000)
        await cycles(dut.clk, 100)

    # kept, BAD_CONFIG, BAD_CONFIG, kept, BAD_CONFIG, kept
    plan = [(None, cfg.n_l), (bad, 1), (None, 1), (cfg, cfg.n_l), (bad, 1), (cfg, cfg.n_l)]
    for config, count in plan:
        await frame_with_storm(config, count)

    responses = watch.word0_responses()
    races = 0
    for b in responses:
        high = watch.high_between(b, b + 100)
        if not high:
            report.fail(f"record word 0 answered at cycle {b}: o_irq not high within 100 cycles")
            continue
        cause = high[0] - 1
        if any(abs(c + effect - cause) <= 1 for c in storm["clears"]):
            races += 1
    env.note(f"{len(responses)} records, {len(storm['clears'])} clears, {races} clears within a cycle of a cause")

    # masked: one kept and one dropped record raise nothing
    await env.write(REG["IRQ_ENABLE"], 0)
    await env.write(REG["IRQ_STATUS"], IRQ_ALL)
    mark = env.cycle()
    await stage_registers(env, cfg)
    await env.send(make_stream(case, cfg, samples, 1))
    await stage_registers(env, bad)
    await env.send(make_stream(dict(case, lose_last=cfg.n_l - 1), cfg, samples, 1))
    model = await settle_records(env)
    await cycles(dut.clk, 2_000)
    if watch.high_between(mark, env.cycle()):
        report.fail(f"o_irq high at cycle {watch.high_between(mark, env.cycle())[0]} with IRQ_ENABLE 0")
    status, _ = await env.read(REG["IRQ_STATUS"])
    if status != IRQ_FRAME | IRQ_DROP:
        report.fail(f"IRQ_STATUS {status:#x} after a kept and a dropped record, expected "
                    f"{IRQ_FRAME | IRQ_DROP:#x}")
    for bit in (IRQ_FRAME, IRQ_DROP):
        await env.write(REG["IRQ_ENABLE"], bit)
        enabled = env.reg_log[-1][0] + effect
        await cycles(dut.clk, 10)
        high = watch.high_between(enabled - 5, env.cycle())
        if not high or high[0] != enabled + 1:
            report.fail(f"IRQ_ENABLE {bit:#x} effective at cycle {enabled}: o_irq high from "
                        f"{high[0] if high else None}, expected {enabled + 1}")
        await env.write(REG["IRQ_STATUS"], bit)
        cleared = env.reg_log[-1][0] + effect
        await cycles(dut.clk, 10)
        late = watch.high_between(cleared + 1, env.cycle())
        if late:
            report.fail(f"IRQ_STATUS {bit:#x} cleared at cycle {cleared}: o_irq still high at {late[0]}")
    status, _ = await env.read(REG["IRQ_STATUS"])
    if status:
        report.fail(f"IRQ_STATUS {status:#x} after clearing FRAME and DROP")

    env.note(f"outcomes {outcomes(model)}")
    reasons = [f.drop for f in model.started()]
    want = [0, ing.DROP_BAD_CONFIG, ing.DROP_BAD_CONFIG, 0, ing.DROP_BAD_CONFIG, 0, 0, ing.DROP_BAD_CONFIG]
    if reasons != want:
        report.fail(f"model outcomes {outcomes(model)}, scenario expects {want}")
    check_all(env, model, report, BASES)
    finish(env, report)


@needs(FULL)
def test_probe_irq_race():
    harness.run("dv.tb.test_top_probe", "irq_race", name="probe_irq_race")


# =============================================================================
# Buffers at the top of the address space, field values at their limits
# =============================================================================
TOP = 1 << 40
# every buffer ends at the top or straddles a carry into bit 32, 33, 36 or 39
HIGH_RING = (1 << 32) - 128
HIGH_CUBE1 = (2 << 32) - 0x1_0000
HIGH_CMAP = (1 << 36) - 0x1_0000
HIGH_IMAGE = (1 << 39) - 0x8_0000
HIGH_GRID = 0xFF_0000_0000 - 0x1_0000
SLOT = 0x10_0000

# largest values: N_s and N_tx at their top, loops at their bottom
EDGE_HIGH = {"name": "edge_high", "n_s": 512, "n_l": 32, "n_tx": 3, "seed": 251, "speed": 12.0,
             "clip": [[3, 0, 1], [10, 2, 3]], "missing": [[5, 1], [20, 2]]}
# smallest values, with 256 loops and one TX
EDGE_LOW = {"name": "edge_low", "n_s": 128, "n_l": 256, "n_tx": 1, "seed": 252, "speed": 12.0}


def edge_sets():
    high = make_config(EDGE_HIGH)
    high = high.copy(
        rfft_scale=0x1FF, dfft_scale=0xFF, chirp_gap=0xFF_FFFF, max_missing=0x3FF, dc_shift=15,
        sat_thresh=0, sat_weight=0x8000, cfar_rank=24, cfar_guard=3, cfar_os_alpha=0xFFFF,
        cfar_ca_alpha=0xFFFF, alias_margin=0xFFFF, mount_x=0x7FFF, mount_y=0x7FFF, mount_yaw=0xFFFF,
        can_max_age=0xFFFF_FFFF, ego_gate=0xFFFF, dbs_vtol=0xFFFF, dbs_atol=0xFFFF, dbs_xtol=0xFFFF,
        grid_decay=0xFFFF, wdog_pass1=0xFF_FFFF, wdog_acq=0xFF_FFFF, wdog_ego=0xFF_FFFF,
        wdog_pass2=0xFF_FFFF, vel_span=0xFF_FFFF, range_bin=0xFFFF, itfm_ctrl=0x000F_FF31)
    low = make_config(EDGE_LOW)
    low = low.copy(
        rfft_scale=0, dfft_scale=0, max_missing=0, dc_shift=1, sat_thresh=0x3FF, sat_weight=0,
        cfar_rank=1, cfar_guard=0, cfar_os_alpha=0, cfar_ca_alpha=0, alias_margin=0, mount_x=-0x8000,
        mount_y=-0x8000, mount_yaw=0, can_max_age=0, ego_gate=0, dbs_vtol=0, dbs_atol=0, dbs_xtol=0,
        grid_decay=0, range_bin=1, itfm_ctrl=0)
    cube0 = TOP - high.cube_bytes
    for cfg in (high, low):
        cfg.cube_base0 = cube0
        cfg.cube_base1 = HIGH_CUBE1
        cfg.cmap_base = HIGH_CMAP
        # largest coefficients in every table
        cfg.range_window = [0x7FFF] * 512
        cfg.doppler_window = [0x7FFF] * 256
        cfg.calibration = [(0x7FFF, -0x8000)] + [(0x4000, 0)] * 11
    return high, low


def edge_descriptor():
    """Slot i: image across bit 39, grid across 0xFF_0000_0000, list from address
    0 up. Even slots take the largest list capacity and odd slots none."""
    def make(index, own=True):
        return Descriptor(own, HIGH_IMAGE + index * SLOT, HIGH_GRID + index * SLOT // 2,
                          index * SLOT, 0xFFFF if index % 2 == 0 else 0)
    return make


@cocotb.test()
async def edge_values(dut):
    """Two frames back to back with every buffer at the top of the 40-bit space
    or across a carry into the high address word: one with each staged field
    at its largest legal value, one with each at its smallest."""
    env = TopEnv(dut, seed=251)
    high, low = edge_sets()
    host = env.host
    host.ring_base = HIGH_RING
    host.slot_descriptor = edge_descriptor()
    data_high, scene = make_samples(EDGE_HIGH, high)
    data_low, _ = make_samples(EDGE_LOW, low)
    if high.cube_base1 < high.cube_base0 + high.cube_bytes and high.cube_base0 < high.cube_base1 + low.cube_bytes:
        raise CheckFailure("cube buffers overlap")

    stream = Stream(start_cycle=0, seed=251)
    stream.frame(data_high, high.n_tx, chirp_period(high.n_s), make_defects(EDGE_HIGH))
    # the range FFT drains the last 512-sample chirp before the first short one
    stream.idle(4 * chirp_period(high.n_s))
    boundary = stream.cycle
    stream.frame(data_low, low.n_tx, chirp_period(low.n_s))
    stream.idle(8 * chirp_period(low.n_s))
    env.watchdog(int(stream.cycle) + 2_000_000, "edge values")
    report = Report(env)

    await env.reset()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    host.start()
    await host.setup()
    await env.configure(high)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    offset = env.cycle() + 20
    sender = cocotb.start_soon(env.send(stream, offset=offset))
    await cycles(dut.clk, 8 * chirp_period(high.n_s))
    await stage_registers(env, low)
    if env.cycle() >= offset + boundary:
        report.fail("staging of the second frame did not finish inside the first")
    await sender

    model = await settle_records(env, 2_000_000)
    env.note(f"outcomes {outcomes(model)}")
    if [f.kept for f in model.started()] != [True, True]:
        report.fail(f"model outcomes {outcomes(model)}, expected two kept frames")
    check_all(env, model, report, (high.cube_base0, high.cube_base1))
    addresses = [b.addr for b in env.dram.write_log + env.dram.read_log]
    if any(a >= TOP for a in addresses):
        report.fail(f"access beyond the 40-bit space at {max(addresses):#x}")
    for cap in env.host.captures:
        env.note(f"frame {cap.record['seq']}: descriptor {cap.index}, quality {cap.record['quality']:#06x}, "
                 f"list {cap.record['list_count']}, detections {cap.record['det_count']}")
    finish(env, report)


@needs(FULL)
def test_probe_edge_values():
    harness.run("dv.tb.test_top_probe", "edge_values", name="probe_edge_values")


# =============================================================================
# Staged fields outside their legal range
# =============================================================================
# Each set breaks one range of the staged-field table. The model decides every
# frame's outcome, and a frame it drops at its start must cause no data burst.
RID_DESCRIPTOR = 17
ILLEGAL = {
    "rank_zero": {"cfar_rank": 0},
    "rank_over": {"cfar_rank": 25},
    "weight_over": {"sat_weight": 0x8001},
    "cube_misaligned": {"cube_base0": BASES[0] + 0x80},
    "cmap_misaligned": {"cmap_base": 0x00_0300_0040},
}
# the ranges that ILLEGAL leaves out, each at its first illegal value
ILLEGAL_MORE = {
    "samples_under": {"n_s": 127},
    "samples_over": {"n_s": 513},
    "loops_under": {"n_l": 31},
    "loops_over": {"n_l": 257},
    "tx_zero": {"n_tx": 0},
    "cube1_misaligned": {"cube_base1": BASES[1] + 0x01},
    "gap_under": {"chirp_gap": 15},
}


async def run_plan(env, report, case, cfg, samples, plan):
    """One radar frame of the legal stream for each (name, change) of `plan`,
    with the changed set committed before it."""
    first = 0
    for n, (name, change) in enumerate(plan):
        if n:
            await stage_registers(env, cfg.copy(**change))
        mark_w, mark_r = len(env.dram.write_log), len(env.dram.read_log)
        await env.send(make_stream(case, cfg, samples, 1))
        model = await settle_records(env, 600_000)
        if len(env.host.captures) < len(model.started()):
            break
        frames = model.started()[first:]
        first = len(model.started())
        captures = {c.record["seq"]: c.record for c in env.host.captures}
        want = [drop_name(f.drop) if f.drop else "kept" for f in frames]
        seen = [drop_name(captures[f.seq]["reason"]) if captures[f.seq]["dropped"] else "kept"
                for f in frames if f.seq in captures]
        env.note(f"{name}: model {want}, records {seen}")
        if not frames:
            report.fail(f"{name} {change}: no frame started")
            continue
        if change and frames[0].drop != ing.DROP_BAD_CONFIG:
            report.fail(f"{name} {change}: model outcome {want[0]}, the set is out of range")
        if seen != want:
            report.fail(f"{name} {change}: records {seen}, model {want}")
        if not any(f.acquiring for f in frames):
            traffic = ([b for b in env.dram.write_log[mark_w:] if b.awid != WID_RECORD]
                       + [b for b in env.dram.read_log[mark_r:] if b.arid != RID_DESCRIPTOR])
            if traffic:
                report.fail(f"{name}: {len(traffic)} data bursts for frames dropped at their start")
        await cycles(env.dut.clk, 5_000)
    model = env.build_model()
    check_all(env, model, report, BASES)
    return model


@cocotb.test()
async def illegal_fields(dut):
    """One frame for each staged field set outside its legal range, between
    frames with a legal set."""
    env = TopEnv(dut, seed=261)
    case = dict(POINT, seed=261, clip=[[2, 0, 1]])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(2_000_000, "illegal fields")
    report = Report(env)
    await start(env, cfg, scene)

    plan = [("legal", {})] + list(ILLEGAL.items()) + [("legal again", {})]
    await run_plan(env, report, case, cfg, samples, plan)
    finish(env, report)


@needs(FULL)
def test_probe_illegal_fields():
    harness.run("dv.tb.test_top_probe", "illegal_fields", name="probe_illegal_fields")


@cocotb.test()
async def illegal_sizes(dut):
    """Frame sizes, the second cube base and CHIRP_GAP each outside its legal
    range in turn, with a legal frame after each."""
    env = TopEnv(dut, seed=262)
    case = dict(POINT, seed=262, clip=[[2, 0, 1]])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    env.watchdog(4_000_000, "illegal sizes")
    report = Report(env)
    await start(env, cfg, scene)

    plan = [("legal", {})]
    for name, change in ILLEGAL_MORE.items():
        plan += [(name, change), (f"legal after {name}", {})]
    await run_plan(env, report, case, cfg, samples, plan)
    finish(env, report)


@needs(FULL)
def test_probe_illegal_sizes():
    harness.run("dv.tb.test_top_probe", "illegal_sizes", name="probe_illegal_sizes")
