# =============================================================================
# host.py : host model owning the descriptor ring
# =============================================================================

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import First, RisingEdge

from dv.tb.regs import REG
from dv.model.records import DONE, OWN, Descriptor, parse_record
from .regs import CTRL_ENABLE, CTRL_RING_SETUP

from .clock import cycles, timeout

RING_BASE = 0x0010_0000
IMAGE_BASE = 0x0400_0000
IMAGE_STRIDE = 0x0010_0000
GRID_BASE = 0x0800_0000
GRID_STRIDE = 0x0004_0000
LIST_BASE = 0x0900_0000
LIST_STRIDE = 0x0001_0000


@dataclass
class Capture:
    index: int
    cycle: int
    desc: bytes
    record: dict
    descriptor: Descriptor
    image: bytes = b""
    grid: bytes = b""
    list: bytes = b""
    list_raw: bytes = b""


@dataclass
class Host:
    env: object
    ring_size: int = 8
    list_cap: int = 64
    auto_return: bool = True
    image_rows: int = 512
    captures: list = field(default_factory=list)
    history: list = field(default_factory=list)
    descriptors: dict = field(default_factory=dict)
    tail: int = 0
    given: int = 0
    collected: int = 0
    irq_count: int = 0
    irq_causes: int = 0
    ring_base: int = RING_BASE

    def slot_descriptor(self, index, own=True):
        return Descriptor(own, IMAGE_BASE + index * IMAGE_STRIDE, GRID_BASE + index * GRID_STRIDE,
                          LIST_BASE + index * LIST_STRIDE, self.list_cap)

    def put_descriptor(self, index, descriptor):
        env = self.env
        self.descriptors[index] = descriptor
        env.dram.write(self.ring_base + 128 * index, descriptor.to_bytes())
        env.log_descriptor(index, descriptor)

    async def setup(self, count=None, enable=True, descriptor_fn=None):
        """Set the ring up and give `count` descriptors."""
        env = self.env
        count = self.ring_size if count is None else count
        await env.write(REG["RING_BASE_LO"], self.ring_base & 0xFFFF_FFFF)
        await env.write(REG["RING_BASE_HI"], self.ring_base >> 32)
        await env.write(REG["RING_SIZE"], self.ring_size)
        await env.write(REG["CTRL"], CTRL_RING_SETUP | (CTRL_ENABLE if enable else 0))
        self.tail = 0
        self.given = 0
        self.collected = 0
        self.captures = []
        for i in range(self.ring_size):
            descriptor = descriptor_fn(i) if descriptor_fn else self.slot_descriptor(i)
            self.put_descriptor(i, descriptor)
        if count:
            await self.give(count)

    async def give(self, count, retries=50):
        """Doorbell. A descriptor whose DONE the host has seen still counts as owned
        until the block has the B response of its word 0, so a refused doorbell is
        written again, as a driver would."""
        self.given += count
        resp = await self.env.write(REG["RING_DOORBELL"], count, expect=None)
        for _ in range(retries):
            if resp == 0:
                break
            await cycles(self.env.dut.clk, 50)
            resp = await self.env.write(REG["RING_DOORBELL"], count, expect=None)
        if resp != 0:
            self.env.fail(f"doorbell of {count} refused {retries + 1} times")
        return resp

    # record collection
    def poll(self):
        """Collect every record handed back since the last poll."""
        env = self.env
        found = []
        # only descriptors given to the block and not yet collected, because one
        # collected and not handed back still reads DONE when the ring wraps onto it
        for _ in range(min(self.ring_size, self.given - self.collected)):
            index = self.tail % self.ring_size
            desc = env.dram.read(self.ring_base + 128 * index, 128)
            word0 = int.from_bytes(desc[0:4], "little")
            if not word0 & DONE:
                break
            if word0 & OWN:
                env.fail(f"descriptor {index} has DONE with OWN still set")
            descriptor = self.descriptors.get(index)
            record = parse_record(desc)
            cap = Capture(index, env.cycle(), desc, record, descriptor)
            if descriptor is not None and not record["dropped"]:
                cap.image = env.dram.read(descriptor.image_addr, 1280 * self.image_rows)
                cap.grid = env.dram.read(descriptor.grid_addr, 512 * 256)
                count = record["list_count"]
                cap.list = env.dram.read(descriptor.list_addr, 16 * count)
                cap.list_raw = env.dram.read(descriptor.list_addr, 16 * (descriptor.list_cap + 1))
            self.captures.append(cap)
            self.history.append(cap)
            found.append(cap)
            self.tail += 1
            self.collected += 1
            if self.auto_return:
                self.put_descriptor(index, self.slot_descriptor(index))
        return found

    async def service(self):
        """Interrupt handler: clear the cause, collect, return descriptors."""
        env = self.env
        while True:
            if not int(env.dut.irq.value):
                await First(RisingEdge(env.dut.irq), timeout(2000))
            if env.in_reset:
                await cycles(env.dut.clk, 10)
                continue
            if int(env.dut.irq.value):
                self.irq_count += 1
                status, _ = await env.read(REG["IRQ_STATUS"])
                self.irq_causes |= status
                await env.write(REG["IRQ_STATUS"], status)
            found = self.poll()
            if found and self.auto_return:
                await self.give(len(found))

    def start(self):
        return cocotb.start_soon(self.service())
