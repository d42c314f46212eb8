# =============================================================================
# env.py : top-level test environment around tdbs_tb_top
# =============================================================================

import logging
import os
import random

import cocotb
import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSource

from dv.common.tb import CLOCK_NS, start_clock
from dv.model.ingest import DROP_INPUT_OVERFLOW
from dv.tb.regs import CTRL_SOFT_RESET, REG
from dv.model.top import TopModel, staged_writes
from dv.scene.stream import unpack_tdata

from . import fcov
from .clock import cycles, timeout
from .dram import Dram
from .host import Host

TIME_BASE = 1_700_000_000_000_000_000
TIME_STEP = 3


class CheckFailure(AssertionError):
    pass


class TopEnv:
    """Clock, reset, bus models, host and the logs the model is fed from."""

    def __init__(self, dut, seed=1, latency=200, stall=0.3, ring_size=8, list_cap=64, axil=True):
        self.dut = dut
        self.seed = seed
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.rng = random.Random(seed)
        self.in_reset = True
        self.errors = []
        self.reg_log = []          # (cycle, addr, data, resp)
        self.beat_log = []         # (cycle, tuser, tdata)
        self.desc_log = []         # (cycle, index, Descriptor)
        self.reset_log = []        # cycles at which a reset began
        self.soft_resets = []      # stage in flight at each accepted SOFT_RESET write
        dut.time_base.value = Immediate(TIME_BASE)
        dut.stall_percent.value = Immediate(int(round(100 * stall)))
        dut.stall_seed.value = Immediate(self.rng.getrandbits(32))
        dut.rst_n.value = Immediate(0)
        dut.s_axis_tvalid.value = Immediate(0)
        start_clock(dut, CLOCK_NS, "clk")
        self.axil = None
        if axil:
            self.attach_axil()
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        # stalls are made in the wrapper, which costs no Python per cycle
        self.dram = Dram(dut, dut.clk, dut.rst_n, latency, 0.0, seed)
        self.host = Host(self, ring_size=ring_size, list_cap=list_cap)
        self.irq_log = []
        cocotb.start_soon(self._beat_monitor())
        cocotb.start_soon(self._irq_monitor())
        self.model = None
        # the model samples CAN at each kept frame's ego start, taken from the port
        self.ego_timing = True
        if fcov.ENABLED:
            cocotb.start_soon(self._coverage_at_end())

    def attach_axil(self):
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk, self.dut.rst_n,
                                  reset_active_level=False)

    # time
    def cycle(self):
        return int(self.dut.cycle.value)

    @staticmethod
    def time_of(cycle):
        return TIME_BASE + TIME_STEP * cycle

    def note(self, text):
        """A progress line that stays visible at the test's log level."""
        self.dut._log.warning(f"cycle {self.cycle()}: {text}")

    def fail(self, text):
        self.errors.append(text)
        self.dut._log.error(text)

    def check(self):
        errors = self.errors + [f"AXI: {e}" for e in self.dram.stats.errors]
        if errors:
            raise CheckFailure("; ".join(errors[:20]))

    # reset
    async def reset(self, cycles=4):
        self.in_reset = True
        self.dut.rst_n.value = 0
        self.dram.reset_state()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        # the cycle counter holds its initial value only after the first edge
        self.reset_log.append(self.cycle())
        self.dut.rst_n.value = 1
        self.in_reset = False

    def watchdog(self, cycles, what="test"):
        async def dog():
            await timeout(cycles)
            self.fail(f"watchdog: {what} still running after {cycles} cycles")
            raise CheckFailure(f"watchdog: {what} still running after {cycles} cycles")
        return cocotb.start_soon(dog())

    # registers
    async def write(self, addr, data, expect=0):
        issued = self.cycle()
        resp = await self.axil.write(addr, int(data).to_bytes(4, "little"))
        code = int(resp.resp)
        # The master resumes in the cycle in which BVALID is high, and the write
        # took effect in the cycle before (interface specification, section 5.1).
        self.reg_log.append((self.cycle() - 1, addr, int(data) & 0xFFFF_FFFF, code))
        # the stage is taken from the traffic at the write, before a test trims its logs
        if fcov.ENABLED and addr == REG["CTRL"] and data & CTRL_SOFT_RESET and code == 0:
            self.soft_resets.append(fcov.soft_reset_stage(self, issued))
        if expect is not None and code != expect:
            self.fail(f"write {addr:#06x} <- {int(data):#x}: resp {code}, expected {expect}")
        return code

    async def read(self, addr):
        resp = await self.axil.read(addr, 4)
        return int.from_bytes(resp.data, "little"), int(resp.resp)

    async def configure(self, cfg, commit=True, enable=True):
        """Stage `cfg` with its tables, then set COMMIT."""
        for addr, value in staged_writes(cfg):
            await self.write(addr, value)
        ctrl = (1 if enable else 0) | (2 if commit else 0)
        await self.write(REG["CTRL"], ctrl)

    async def can(self, speed, yaw, ts_speed=None, ts_yaw=None):
        now = self.time_of(self.cycle())
        ts_speed = now if ts_speed is None else ts_speed
        ts_yaw = now if ts_yaw is None else ts_yaw
        await self.write(REG["CAN_SPEED_TS_LO"], ts_speed & 0xFFFF_FFFF)
        await self.write(REG["CAN_SPEED_TS_HI"], ts_speed >> 32)
        await self.write(REG["CAN_SPEED"], speed & 0xFFFF_FFFF)
        await self.write(REG["CAN_YAW_TS_LO"], ts_yaw & 0xFFFF_FFFF)
        await self.write(REG["CAN_YAW_TS_HI"], ts_yaw >> 32)
        await self.write(REG["CAN_YAW"], yaw & 0xFFFF_FFFF)

    def log_descriptor(self, index, descriptor):
        self.desc_log.append((self.cycle(), index, descriptor))

    # ADC stream
    async def _beat_monitor(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
                self.beat_log.append((int(dut.cycle.value), int(dut.s_axis_tuser.value),
                                      int(dut.s_axis_tdata.value)))
            elif not int(dut.s_axis_tvalid.value):
                await RisingEdge(dut.s_axis_tvalid)

    async def _irq_monitor(self):
        while True:
            await RisingEdge(self.dut.irq)
            self.irq_log.append(self.cycle())

    async def _coverage_at_end(self):
        # cocotb cancels this task when the test ends, so the bins are sampled then
        try:
            await Event().wait()
        finally:
            fcov.write(self, os.path.basename(os.getcwd()))

    def latency(self, last_beat_cycle):
        """Cycles from a last ADC beat to the next interrupt."""
        later = [c for c in self.irq_log if c > last_beat_cycle]
        return later[0] - last_beat_cycle if later else None

    async def send(self, stream, offset=None):
        """Send a Stream's chirps, each at its scheduled cycle plus `offset`."""
        times, tusers, data = stream.arrays()
        if offset is None:
            offset = self.cycle() + 20 - int(times[0])
        starts = np.flatnonzero(tusers & 1)
        bounds = list(starts) + [len(times)]
        if bounds[0] != 0:
            bounds = [0] + bounds
        for a, b in zip(bounds[:-1], bounds[1:]):
            when = int(times[a]) + offset
            now = self.cycle()
            if when > now:
                await cycles(self.dut.clk, when - now)
            # RX r in bytes 4r to 4r+3 of a beat, I first, little endian
            payload = (np.asarray(data[a:b]) & 0xFFFF).astype("<u2").tobytes()
            # cocotbext-axi takes tuser per byte and drives the last byte's value
            per_byte = np.repeat(tusers[a:b], 16).tolist()
            await self.source.send(AxiStreamFrame(payload, tuser=per_byte))
        await self.source.wait()
        # the stream's closing idle keeps the chirp rate across back-to-back sends
        end = int(stream.cycle) + offset
        if end > self.cycle():
            await cycles(self.dut.clk, end - self.cycle())

    async def idle(self, count):
        await cycles(self.dut.clk, count)

    async def wait_records(self, count, timeout):
        """Wait until the host holds `count` records."""
        waited = 0
        while len(self.host.captures) < count:
            if waited > timeout:
                self.fail(f"{len(self.host.captures)} records after {timeout} cycles, expected {count}")
                return False
            await cycles(self.dut.clk, 500)
            waited += 500
        return True

    async def diagnose(self):
        """Registers and log sizes for a failure message."""
        parts = []
        for name in ("STATUS", "FRAME_COUNT", "DROP_COUNT", "RING_STATUS", "IRQ_STATUS", "CTRL"):
            value, _ = await self.read(REG[name])
            parts.append(f"{name}={value:#x}")
        starts = [(c, u) for c, u, _ in self.beat_log if u & 1]
        parts.append(f"chirp starts={len(starts)} first={starts[:2]} resets={self.reset_log} "
                     f"regs={len(self.reg_log)} first reg={self.reg_log[:1]}")
        parts.append(f"beats={len(self.beat_log)} records={len(self.host.captures)} "
                     f"writes={len(self.dram.write_log)} reads={len(self.dram.read_log)}")
        return " ".join(parts)

    # model
    def build_model(self, since_reset=True, memory_keeps_up=False):
        """Feed the logs since the last reset to a TopModel, in cycle order.
        `memory_keeps_up` tells the model that only a stream above the input
        rate may overflow."""
        fcov.before_model()
        start = self.reset_log[-1] if (since_reset and self.reset_log) else -1
        captures = {c.record["seq"]: c for c in self.host.captures}
        oracle = lambda seq: captures[seq].record["reason"] if seq in captures else None  # noqa: E731
        done = lambda seq: captures[seq].cycle if seq in captures else None  # noqa: E731
        stage = lambda seq: captures[seq].record["stage"] if seq in captures else None  # noqa: E731
        counted = lambda seq: not captures[seq].record["start_kept"] if seq in captures else None  # noqa: E731
        written = self._record_writes(captures)
        overflows = {seq: (c.record["t_last"] - TIME_BASE) // TIME_STEP for seq, c in captures.items()
                     if c.record["dropped"] and c.record["reason"] == DROP_INPUT_OVERFLOW and c.record["t_last"]}
        model = TopModel(self.time_of, oracle, done, stage, record_written=written.get, counted_of=counted,
                         memory_keeps_up=memory_keeps_up, overflow_at=overflows.get)
        events = []
        for cycle, addr, data, resp in self.reg_log:
            if cycle > start:
                events.append((cycle, 0, ("reg", addr, data, resp)))
        for cycle, index, descriptor in self.desc_log:
            if cycle > start:
                events.append((cycle, 1, ("desc", index, descriptor)))
        for cycle, tuser, tdata in self.beat_log:
            if cycle > start:
                events.append((cycle, 2, ("beat", tuser, tdata)))
        events.sort(key=lambda e: (e[0], e[1]))
        model.reg_mismatch = []
        # (cycle, addr, data, expected response or None, response) of every write
        model.reg_outcomes = []
        for cycle, _, event in events:
            if event[0] == "reg":
                _, addr, data, resp = event
                want = model.reg_write(cycle, addr, data)
                model.reg_outcomes.append((cycle, addr, data, want, resp))
                if want is None and addr == REG["RING_DOORBELL"] and resp == 0:
                    model.doorbell(cycle, data & 0x1FF)
                # a table write while frames are live is taken when the block accepts it
                if want is None and resp == 0:
                    model.table_store(addr, data)
                if want is not None and want != resp:
                    model.reg_mismatch.append((cycle, addr, data, want, resp))
                    # keep the model's ring count with the block's after a reported refusal
                    if addr == REG["RING_DOORBELL"] and want == 0:
                        model.count -= data & 0x1FF
            elif event[0] == "desc":
                model.set_descriptor(event[1], event[2])
            else:
                model.beat(cycle, event[1], unpack_tdata(event[2]))
        model.finish(self.cycle())
        if self.ego_timing:
            model.ego_start = self._ego_start_of(model)
        self.model = model
        return model

    def _record_writes(self, captures):
        """Cycle of the B response of each collected record's word 0."""
        from .checks import WID_RECORD
        word0 = {}
        for burst in self.dram.write_log:
            if burst.awid == WID_RECORD and not burst.addr & 0x7F:
                word0.setdefault(burst.addr, []).append(burst)
        written = {}
        for seq, cap in captures.items():
            bursts = [b for b in word0.get(self.host.ring_base + 128 * cap.index, []) if b.aw_cycle <= cap.cycle]
            if bursts and bursts[-1].b_cycle:
                written[seq] = bursts[-1].b_cycle
        return written

    def _ego_start_of(self, model):
        from .checks import ego_start_cycles
        found = {}

        def ego_start(seq):
            if "cycles" not in found:
                found["cycles"] = ego_start_cycles(self, model)
            return found["cycles"].get(seq)
        return ego_start
