# =============================================================================
# test_dma_flush_hold.py : output writer bursts across a pass-2 flush
# =============================================================================

import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import run
from dv.units.dma.test_dma import INPUTS_ZERO, AxiSlave, Bench, claim, descriptor
from dv.units.dma.test_dma_flush import flush_files, frame_beats

RING = 0x10000
STREAMS = ("img", "grid", "list")
AXI_IDS = {"img": 2, "grid": 3, "list": 4}
OLD = dict(tag=1, index=1, img=0x20000, grid=0x40000, list=0x60000, cap=208, rows=4,
           entries=200)
NEW = dict(tag=2, index=2, img=0x80000, grid=0xC0000, list=0xE0000, cap=24, rows=3,
           entries=20)
FULL_STRB = 0xFFFF
BACKED_UP = 64
CASE_LIMIT = 120_000
STALL_FROM = 40


# =============================================================================
# Expected buffers
# =============================================================================
class Buffers:
    """Bursts and beat values that a frame's image, grid and list writes must have."""

    def __init__(self, frame, rng):
        self.frame = frame
        self.queues, img, grid, targets = frame_beats(frame["tag"], rng, frame["rows"],
                                                      frame["entries"])
        self.bursts = {}
        self.beats = {}
        for r in range(frame["rows"]):
            row = frame["img"] + 1280 * r
            for k in range(5):
                self.bursts[row + 256 * k] = ("img", 15)
            for i in range(80):
                self.beats[row + 16 * i] = (img[r][i] if i < 75 else 0, f"image row {r} beat {i}")
        for y in range(256):
            row = frame["grid"] + 512 * y
            for k in range(2):
                self.bursts[row + 256 * k] = ("grid", 15)
            for i in range(32):
                self.beats[row + 16 * i] = (grid[y][i], f"grid row {y} beat {i}")
        kept = min(frame["entries"], frame["cap"])
        for first in range(0, kept, 16):
            self.bursts[frame["list"] + 16 * first] = ("list", min(16, kept - first) - 1)
        for i in range(kept):
            self.beats[frame["list"] + 16 * i] = (targets[i], f"list entry {i}")

        self.values = {value for value, _ in self.beats.values()}

    def name(self, addr):
        return self.beats[addr][1] if addr in self.beats else f"{addr:#x}"


# =============================================================================
# AXI slave that records bursts instead of asserting
# =============================================================================
class HoldSlave(AxiSlave):
    def __init__(self, dut, rng, p_ready):
        super().__init__(dut, rng, latency=(20, 120), p_ready=p_ready)
        self.stall_aw = False
        self.stall_w = False
        self.aws = []
        self.ws = []
        self.open = []
        self.loose = []

    def drive(self):
        super().drive()
        if self.stall_aw:
            self.dut.i_m_axi_awready.value = 0
        if self.stall_w:
            self.dut.i_m_axi_wready.value = 0

    def commit(self, events):
        for ev in events:
            kind = ev[0]
            self.log.append((self.cycle,) + ev)
            if kind == "aw":
                _, awid, addr, length = ev
                burst = dict(cycle=self.cycle, id=awid, addr=addr, len=length, beats=[])
                self.aws.append(burst)
                self.open.append(burst)
            elif kind == "w":
                beat = (self.cycle,) + ev[1:]
                self.ws.append(beat)
                self.loose.append(beat)
            elif kind == "ar":
                _, arid, addr, length = ev
                self.r_pending.append({"rid": arid, "addr": addr, "len": length, "beat": 0,
                                       "time": self.cycle + self.rng.randint(*self.latency)})
            elif kind == "b":
                self.b_pending.remove(self.b_current)
            elif kind == "r":
                r = self.r_current
                r["beat"] += 1
                if r["beat"] > r["len"]:
                    self.r_pending.remove(r)

        # beats are counted against AWLEN, as a slave does
        while self.loose and self.open:
            burst = self.open[0]
            _, data, strb, last = self.loose.pop(0)
            addr = burst["addr"] + 16 * len(burst["beats"])
            burst["beats"].append((data, strb, last))
            for i in range(16):
                if (strb >> i) & 1:
                    self.mem[addr + i] = (data >> (8 * i)) & 0xFF
            if len(burst["beats"]) == burst["len"] + 1:
                self.open.pop(0)
                when = self.cycle + self.rng.randint(*self.latency)
                self.b_pending.append((when, burst["id"], 0))


def check_bus(slave, old, new, start):
    """Every AXI-side rule of the output writes; returns the violations found."""
    wrong = []

    # lengths between WLAST beats against the AWLEN of each burst in order
    groups = []
    count = 0
    for _, _, _, last in slave.ws:
        count += 1
        if last:
            groups.append(count)
            count = 0
    wanted = [b["len"] + 1 for b in slave.aws if b["addr"] >= OLD["img"]]
    if groups != wanted:
        first = next((i for i, (g, w) in enumerate(zip(groups, wanted)) if g != w),
                     min(len(groups), len(wanted)))
        wrong.append(f"W beats to each WLAST {groups[first:first + 4]} against AWLEN + 1 "
                     f"{wanted[first:first + 4]} from burst {first}")
    if count:
        wrong.append(f"{count} W beats after the last WLAST")
    if slave.open:
        wrong.append(f"{len(slave.open)} bursts short of W beats at the end, first at "
                     f"{slave.open[0]['addr']:#x}")

    names = {v[0]: b.name(a) for b in (new, old) for a, v in b.beats.items()}
    seen = {}
    for index, burst in enumerate(slave.aws):
        addr = burst["addr"]
        if addr < OLD["img"]:
            continue
        owner = old if addr in old.bursts else new if addr in new.bursts else None
        where = f"burst {index} at {addr:#x} (AW in cycle {burst['cycle'] - start})"
        if owner is None:
            wrong.append(f"{where} is no burst of either frame")
            continue
        stream, length = owner.bursts[addr]
        tag = "old" if owner is old else "new"
        if burst["len"] != length:
            wrong.append(f"{where}: {tag} {stream} AWLEN {burst['len']}, expected {length}")
        if burst["id"] != AXI_IDS[stream]:
            wrong.append(f"{where}: AWID {burst['id']}, expected {AXI_IDS[stream]}")
        if addr in seen:
            wrong.append(f"{where}: written again after burst {seen[addr]}")
        seen[addr] = index
        for beat, (data, strb, last) in enumerate(burst["beats"]):
            if last != int(beat == burst["len"]):
                wrong.append(f"{where}: WLAST {last} on beat {beat} of {burst['len'] + 1}")
            if strb not in (0, FULL_STRB):
                wrong.append(f"{where}: partial strobes {strb:#06x} on beat {beat}")
            if strb == 0:
                if owner is new:
                    wrong.append(f"{where}: new frame beat {beat} with strobes off")
                continue
            beat_addr = addr + 16 * beat
            want = owner.beats.get(beat_addr)
            if want is None or data != want[0]:
                source = "new " if data in new.values else "old " if data in old.values else ""
                wrong.append(f"{where}: {tag} {owner.name(beat_addr)} holds "
                             f"{source}{names.get(data, 'unknown data')}")

    missing = [a for a in new.bursts if a not in seen]
    if missing:
        wrong.append(f"{len(missing)} bursts of the new frame never written, first "
                     f"{new.name(missing[0])}")
    return wrong


# =============================================================================
# One flush case
# =============================================================================
class HoldBench(Bench):
    """Bench whose clock is started once, so one test can run several cases."""

    async def start(self, clock=True):
        d = self.dut
        if clock:
            cocotb.start_soon(Clock(d.i_clk, 3, unit="ns").start())
        else:
            # the previous case ends in ReadOnly, where inputs cannot be set
            await FallingEdge(d.i_clk)
        for name in INPUTS_ZERO + ["i_m_axi_awready", "i_m_axi_wready", "i_m_axi_bvalid",
                                   "i_m_axi_arready", "i_m_axi_rvalid"]:
            getattr(d, name).value = 0
        d.i_fatal_timeout.value = 0
        d.i_ring_base.value = RING
        d.i_rst_n.value = 0
        for _ in range(4):
            await FallingEdge(d.i_clk)
        d.i_rst_n.value = 1


async def flush_case(dut, seed, length, trigger, stall_aw=False, stall_w=False, release=20,
                     p_ready=0.7, delay=0, clock=True):
    """Cut the old frame's streams with a flush of `length` cycles and run the new frame.

    The flush starts in the cycle after `trigger` first returns True. With a stall,
    AXI acceptance is held off from cycle STALL_FROM until `release` cycles after the
    flush starts.
    """
    bench = HoldBench(dut, seed)
    bench.slave = HoldSlave(dut, bench.rng, p_ready)
    slave = bench.slave
    await bench.start(clock)
    rng = random.Random(seed + 1)
    for frame in (OLD, NEW):
        slave.write_bytes(RING + 128 * frame["index"],
                          descriptor(1, frame["img"], frame["grid"], frame["list"], frame["cap"]))
        status = await claim(bench, frame["tag"], frame["index"])
        assert status == (frame["tag"], 0), f"claim of descriptor {frame['index']}: {status}"
    old = Buffers(OLD, rng)
    new = Buffers(NEW, rng)

    start = bench.cycle
    queues = old.queues
    offered = dict.fromkeys(STREAMS, False)
    taken = dict.fromkeys(STREAMS, 0)
    backed = dict.fromkeys(STREAMS, 0)
    ready = {name: [] for name in STREAMS}
    state = dict(start=start, taken=taken, backed=backed, slave=slave, w_count=0,
                 w_mid=False)
    flush_at = None
    new_at = None
    done = None
    stalled = stall_aw or stall_w
    while done is None:
        assert bench.cycle - start < CASE_LIMIT, \
            f"out_done of the new frame not seen in {CASE_LIMIT} cycles (flush at {flush_at})"
        await FallingEdge(dut.i_clk)
        cycle = bench.cycle
        holding = stalled and cycle >= start + STALL_FROM and (flush_at is None
                                                        or cycle < flush_at + release)
        slave.stall_aw = holding and stall_aw
        slave.stall_w = holding and stall_w
        slave.cycle = cycle
        slave.drive()
        dut.i_out_flush.value = int(flush_at is not None and flush_at <= cycle < flush_at + length)
        if cycle == new_at:
            queues = new.queues
            offered = dict.fromkeys(STREAMS, False)
        for name in STREAMS:
            queue = queues[name]
            valid = bool(queue) and (cycle == new_at or offered[name] or rng.random() < 0.8)
            getattr(dut, f"i_{name}_valid").value = int(valid)
            if queue:
                getattr(dut, f"i_{name}").value = queue[0]

        await ReadOnly()
        events = slave.sample()
        for name in STREAMS:
            valid = int(getattr(dut, f"i_{name}_valid").value)
            up = int(getattr(dut, f"o_{name}_ready").value)
            ready[name].append(up)
            fire = valid and up
            offered[name] = bool(valid and not fire)
            backed[name] = backed[name] + 1 if valid and not up else 0
            if fire:
                queues[name].pop(0)
                if queues is old.queues:
                    taken[name] += 1
        for ev in events:
            if ev[0] == "w":
                state["w_count"] = 0 if ev[3] else state["w_count"] + 1
                state["w_mid"] = not ev[3] and state["w_count"] >= 1
        if int(dut.o_out_done_valid.value) and int(dut.o_out_done_tag.value) == NEW["tag"]:
            done = bench.snapshot("o_out_done_valid")
        slave.commit(events)
        bench.cycle += 1

        if flush_at is None and trigger(state, cycle):
            flush_at = cycle + 1
            new_at = flush_at + length + delay
        if cycle == flush_at:
            # the producers are flushed too and drop what they offered
            queues = {name: [] for name in STREAMS}
            offered = dict.fromkeys(STREAMS, False)

    # drain the last B responses
    def quiet():
        for name in STREAMS:
            getattr(dut, f"i_{name}_valid").value = 0

    for _ in range(2_000):
        await bench.tick(quiet)
        if not slave.b_pending and not slave.open and int(dut.o_idle.value):
            break

    dut._log.info(f"flush of {length} at cycle {flush_at - start} after {taken} old beats, "
                  f"{len(slave.aws)} bursts, {sum(1 for w in slave.ws if not w[2])} beats "
                  f"with strobes off")
    wrong = []
    if flush_at is not None:
        first = flush_at - start + 1
        n = flush_at - start + length
        for name in STREAMS:
            low = [c - first + 1 for c in range(first, n + 1) if ready[name][c]]
            if low:
                wrong.append(f"{name} ready high in flush cycles {low[:4]} (cycle n = {length})")
            if not ready[name][n + 1]:
                wrong.append(f"{name} ready low in cycle n + 1")
    wrong += check_bus(slave, old, new, start)
    kept = min(NEW["entries"], NEW["cap"])
    if done != (NEW["tag"], 0, kept, 0):
        wrong.append(f"out_done {done}, expected ({NEW['tag']}, 0, {kept}, 0)")
    for line in wrong[:12]:
        dut._log.error(line)
    assert not wrong, f"{len(wrong)} violations, first: {wrong[0]}"


# =============================================================================
# Triggers
# =============================================================================
def at_cycle(offset):
    return lambda state, cycle: cycle - state["start"] >= offset


def queues_full(state, cycle):
    """Every stream has been refused for BACKED_UP cycles while offering a beat."""
    return all(state["backed"][name] >= BACKED_UP for name in STREAMS)


def w_mid_burst(state, cycle):
    return cycle - state["start"] > 400 and state["w_mid"]


def image_mid_burst(state, cycle):
    """The image writer holds 7 beats of a burst it has not finished collecting."""
    count = state["taken"]["img"]
    return count > 75 and (count % 75) % 16 == 7


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def full_queues_one_cycle(dut):
    """One-cycle flush with AW and W refused long enough to back every stream up."""
    await flush_case(dut, 101, 1, queues_full, stall_aw=True, stall_w=True)


@cocotb.test()
async def full_queues_w_refused(dut):
    """One-cycle flush with AW accepted and W refused, so granted bursts owe beats."""
    await flush_case(dut, 102, 1, queues_full, stall_w=True)


@cocotb.test()
async def full_queues_aw_refused(dut):
    """One-cycle flush with AW refused and W accepted."""
    await flush_case(dut, 103, 1, queues_full, stall_aw=True)


@cocotb.test()
async def full_queues_released_in_flush(dut):
    """A long flush over full queues, with AXI acceptance resuming in its middle."""
    await flush_case(dut, 104, 300, queues_full, stall_aw=True, stall_w=True, release=100)


@cocotb.test()
async def full_queues_late_release(dut):
    """One-cycle flush over full queues, AXI acceptance resuming 400 cycles later."""
    await flush_case(dut, 105, 1, queues_full, stall_aw=True, stall_w=True, release=400)


@cocotb.test()
async def lengths_one_two_long(dut):
    """Flushes of 1, 2 and 250 cycles in mid-frame under random AXI stalls."""
    for n, (seed, length, offset) in enumerate(((111, 1, 700), (112, 2, 900), (113, 250, 1100))):
        await flush_case(dut, seed, length, at_cycle(offset), p_ready=0.5, clock=n == 0)


@cocotb.test()
async def in_w_burst(dut):
    """Flushes of 1 and 2 cycles while a burst is half sent on W."""
    for n, (seed, length) in enumerate(((121, 1), (122, 2), (123, 1))):
        await flush_case(dut, seed, length, w_mid_burst, p_ready=0.4, clock=n == 0)


@cocotb.test()
async def in_collected_burst(dut):
    """One-cycle flush while the image writer has collected part of a burst."""
    for n, (seed, length) in enumerate(((131, 1), (132, 2))):
        await flush_case(dut, seed, length, image_mid_burst, p_ready=0.9, clock=n == 0)


@cocotb.test()
async def new_beats_late(dut):
    """The new frame's first beats arrive a few cycles after the flush falls."""
    for n, (seed, delay) in enumerate(((141, 1), (142, 3))):
        await flush_case(dut, seed, 1, queues_full, stall_aw=True, stall_w=True, delay=delay,
                         clock=n == 0)


# =============================================================================
# pytest entry
# =============================================================================
CASES = ["full_queues_one_cycle", "full_queues_w_refused", "full_queues_aw_refused",
         "full_queues_released_in_flush", "full_queues_late_release", "lengths_one_two_long",
         "in_w_burst", "in_collected_burst", "new_beats_late"]


@pytest.mark.parametrize("case", CASES)
def test_dma_flush_hold(case):
    run("tdbs_dma", name="tdbs_dma_flush_hold", sources=flush_files(), testcase=case)
