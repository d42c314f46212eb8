# =============================================================================
# dram.py : AXI4 memory with latency, stalls and out-of-order reads
# =============================================================================

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import AxiARSink, AxiAWSink, AxiBSource, AxiRSource, AxiWSink

from .clock import cycles

BEAT = 16
OKAY = 0
SLVERR = 2
DECERR = 3
# error range response that alternates SLVERR and DECERR between 256-byte blocks
MIXED = -1
FILL = 0xCD
FULL_STROBE = (1 << BEAT) - 1
# cycles from a response's due cycle to its handshake when the master is ready
RESPONSE_DELAY = 2


def stall_generator(rng, probability):
    while True:
        yield rng.random() < probability


@dataclass
class WriteBurst:
    awid: int
    addr: int
    beats: list                 # (data bytes, strobe)
    aw_cycle: int
    last_w_cycle: int = 0
    b_cycle: int = 0
    resp: int = OKAY
    held: bool = False


@dataclass
class ReadBurst:
    arid: int
    addr: int
    length: int
    ar_cycle: int
    ready: int
    sent: int = 0
    resp: int = OKAY
    done_cycle: int = 0
    held: bool = False


@dataclass
class DramStats:
    max_reads: int = 0
    max_writes: int = 0
    reads: int = 0
    writes: int = 0
    errors: list = field(default_factory=list)


class Dram:
    """Byte-addressed memory behind cocotbext-axi channel models.

    Every channel stalls with probability `stall`. Read bursts become ready
    `latency` cycles after AR and are returned beat by beat in random order
    across IDs (in order within an ID). B responses come `latency` cycles
    after the last W beat, in random order across IDs.
    """

    def __init__(self, dut, clock, reset, latency=200, stall=0.3, seed=1, prefix="m_axi", limit=16):
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.limit = limit
        self.rng = random.Random(seed)
        self.mem = {}
        self.write_log = []
        self.read_log = []
        # every burst of the run, kept when a test trims the logs above
        self.write_history = []
        self.read_history = []
        self.stats = DramStats()
        self.error_ranges = []          # (lo, hi, resp, kind)
        self.silent_ranges = []         # never answer (lo, hi)
        self.withhold_rules = []        # [kind, lo, hi, bursts to let pass]
        self.withheld = []              # bursts whose response is never given
        self.hold_rules = []            # [kind, lo, hi, bursts to let pass, cycles]
        self.held = []                  # bursts answered at a set cycle
        # After a held burst the rest of its ID goes first, one a cycle, so that
        # each of them is answered as early as AXI ordering allows.
        self.urgent = {"write": None, "read": None}
        self.blocked = {"write": set(), "read": set()}
        bus = AxiBus.from_prefix(dut, prefix)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        for channel in (self.aw, self.w, self.ar):
            channel.queue_occupancy_limit = 2
        # An address can wait in its sink's queue behind the W beats of the burst
        # before it, so each one is stamped with its handshake cycle.
        for channel in (self.aw, self.ar):
            channel._transaction_obj = self._stamped(channel._transaction_obj)
        self.b.queue_occupancy_limit = 1
        self.r.queue_occupancy_limit = 1
        if stall:
            for channel in (self.aw, self.w, self.b, self.ar, self.r):
                channel.set_pause_generator(stall_generator(random.Random(self.rng.random()), stall))
        self.pending_b = {}
        self.pending_r = {}
        self.b_event = Event()
        self.r_event = Event()
        self.outstanding_reads = 0
        self.outstanding_writes = 0
        self._tasks = []
        self._start()

    def _stamped(self, make):
        def stamp():
            txn = make()
            txn.cycle = self.cycle()
            return txn
        return stamp

    def _start(self):
        self._tasks = [cocotb.start_soon(self._write_process()), cocotb.start_soon(self._b_process()),
                       cocotb.start_soon(self._read_process()), cocotb.start_soon(self._r_process())]

    def reset_state(self):
        """The interconnect is reset with the block: drop every owed response and the
        rest of a write burst that was half received."""
        for task in self._tasks:
            task.cancel()
        self._start()
        self.pending_b.clear()
        self.pending_r.clear()
        self.blocked = {"write": set(), "read": set()}
        self.outstanding_reads = 0
        self.outstanding_writes = 0
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.clear()

    # backdoor
    def cycle(self):
        return int(self.dut.cycle.value)

    def read(self, addr, length):
        if addr % BEAT == 0 and length % BEAT == 0:
            blank = bytes([FILL] * BEAT)
            return b"".join(bytes(self.mem.get(a, blank)) for a in range(addr, addr + length, BEAT))
        out = bytearray(length)
        for i in range(length):
            beat = self.mem.get((addr + i) & ~(BEAT - 1))
            out[i] = beat[(addr + i) % BEAT] if beat is not None else FILL
        return bytes(out)

    def write(self, addr, data, strobe=None):
        if addr % BEAT == 0 and len(data) == BEAT and strobe in (None, FULL_STROBE):
            self.mem[addr] = bytearray(data)
            return
        for i, byte in enumerate(data):
            if strobe is not None and not (strobe >> ((addr + i) % BEAT)) & 1:
                continue
            base = (addr + i) & ~(BEAT - 1)
            beat = self.mem.get(base)
            if beat is None:
                beat = bytearray([FILL] * BEAT)
                self.mem[base] = beat
            beat[(addr + i) % BEAT] = byte

    def fill(self, addr, length, pattern):
        """Preset a region with a repeating byte pattern."""
        for offset in range(0, length, BEAT):
            self.mem[addr + offset] = bytearray(pattern[(offset // BEAT) % len(pattern)])

    def response_for(self, addr, kind):
        for lo, hi, resp, which in self.error_ranges:
            if lo <= addr < hi and which in (kind, "both"):
                if resp == MIXED:
                    # parity of the block number, so the next column or row flips it
                    return DECERR if bin(addr >> 8).count("1") % 2 else SLVERR
                return resp
        return OKAY

    def silent(self, addr):
        return any(lo <= addr < hi for lo, hi in self.silent_ranges)

    def withhold(self, kind, lo, hi, skip=0):
        """Never answer the burst after the first `skip` of `kind` in [lo, hi).
        Responses stay in order within an ID, so later bursts of its ID are not
        answered either; other IDs are answered as usual."""
        self.withhold_rules.append([kind, lo, hi, skip])

    def hold(self, kind, lo, hi, skip, after):
        """Answer the burst after the first `skip` of `kind` in [lo, hi) so that its
        B, or its last R beat, is taken `after` cycles after its address
        handshake. The timing is exact only while the master takes B and R in
        every cycle, and the held burst's beats then go back to back ahead of
        other IDs. Later bursts of its ID wait behind it."""
        self.hold_rules.append([kind, lo, hi, skip, after])

    def _hold(self, kind, burst):
        for rule in self.hold_rules:
            if rule[0] == kind and rule[1] <= burst.addr < rule[2]:
                if rule[3] == 0:
                    self.hold_rules.remove(rule)
                    self.held.append(burst)
                    burst.held = True
                    return rule[4]
                rule[3] -= 1
        return None

    def _withheld(self, kind, burst):
        ident = burst.awid if kind == "write" else burst.arid
        if ident in self.blocked[kind]:
            return True
        for rule in self.withhold_rules:
            if rule[0] == kind and rule[1] <= burst.addr < rule[2]:
                if rule[3] == 0:
                    self.withhold_rules.remove(rule)
                    self.withheld.append(burst)
                    self.blocked[kind].add(ident)
                    return True
                rule[3] -= 1
        return False

    def error(self, text):
        self.stats.errors.append(text)

    # protocol checks shared by AW and AR
    def _check_addr(self, kind, txn, prefix):
        addr = int(getattr(txn, prefix + "addr"))
        length = int(getattr(txn, prefix + "len")) + 1
        size = int(getattr(txn, prefix + "size"))
        burst = int(getattr(txn, prefix + "burst"))
        if size != 4:
            self.error(f"{kind} size {size}")
        if burst != 1:
            self.error(f"{kind} burst type {burst}")
        if length > 16:
            self.error(f"{kind} length {length}")
        if addr % BEAT:
            self.error(f"{kind} address {addr:#x} not beat aligned")
        if (addr // 256) != ((addr + length * BEAT - 1) // 256):
            self.error(f"{kind} {addr:#x}+{length} crosses 256 bytes")
        if int(getattr(txn, prefix + "cache")) != 0b0011:
            self.error(f"{kind} cache {int(getattr(txn, prefix + 'cache'))}")
        if int(getattr(txn, prefix + "prot")) != 0 or int(getattr(txn, prefix + "lock")) != 0:
            self.error(f"{kind} prot or lock set")
        return addr, length

    # write channel
    async def _write_process(self):
        while True:
            aw = await self.aw.recv()
            aw_cycle = aw.cycle
            addr, length = self._check_addr("AW", aw, "aw")
            burst = WriteBurst(int(aw.awid), addr, [], aw_cycle)
            self.outstanding_writes += 1
            self.stats.writes += 1
            self.stats.max_writes = max(self.stats.max_writes, self.outstanding_writes)
            if self.outstanding_writes > self.limit:
                self.error(f"{self.outstanding_writes} writes outstanding")
            burst.resp = self.response_for(addr, "write")
            for n in range(length):
                w = await self.w.recv()
                data = int(w.wdata).to_bytes(BEAT, "little")
                strobe = int(w.wstrb)
                if int(w.wlast) != (n == length - 1):
                    self.error(f"wlast wrong on beat {n} of {length} at {addr:#x}")
                burst.beats.append((data, strobe))
                if burst.resp == OKAY:
                    self.write(addr + n * BEAT, data, strobe)
            burst.last_w_cycle = self.cycle()
            self.write_log.append(burst)
            self.write_history.append(burst)
            if self.silent(addr) or self._withheld("write", burst):
                continue
            due = burst.last_w_cycle + self.latency
            after = self._hold("write", burst)
            if after is not None:
                # the response process takes two cycles to reach the bus
                due = burst.aw_cycle + after - RESPONSE_DELAY
            self.pending_b.setdefault(burst.awid, deque()).append((due, burst))
            self.b_event.set()

    async def _b_process(self):
        edge = RisingEdge(self.clock)
        while True:
            if not any(self.pending_b.values()):
                self.b_event.clear()
                await self.b_event.wait()
            now = self.cycle()
            ready = [q for q in self.pending_b.values() if q and q[0][0] <= now]
            if not ready:
                # Later bursts are due later still, so sleep to the earliest. A held
                # burst breaks that order, so the queues are then looked at every cycle.
                due = min(q[0][0] for q in self.pending_b.values() if q)
                held = any(b.held for q in self.pending_b.values() for _, b in q)
                await cycles(self.clock, 1 if held else max(1, due - now))
                continue
            if not self.b.full():
                queue = self._first(ready, "write", lambda q: q[0][1])
                _, burst = queue.popleft()
                txn = self.b._transaction_obj()
                txn.bid = burst.awid
                txn.bresp = burst.resp
                burst.b_cycle = now
                await self.b.send(txn)
                self.outstanding_writes -= 1
            await edge

    def _first(self, ready, kind, head):
        """The queue to answer from: a held burst, then the rest of its ID, then any."""
        held = [q for q in ready if head(q).held]
        if held:
            self.urgent[kind] = head(held[0]).awid if kind == "write" else head(held[0]).arid
            return held[0]
        ident = self.urgent[kind]
        same = [q for q in ready if (head(q).awid if kind == "write" else head(q).arid) == ident]
        if same:
            return same[0]
        self.urgent[kind] = None
        return self.rng.choice(ready)

    # read channel
    async def _read_process(self):
        while True:
            ar = await self.ar.recv()
            now = self.cycle()
            addr, length = self._check_addr("AR", ar, "ar")
            burst = ReadBurst(int(ar.arid), addr, length, ar.cycle, now + self.latency)
            burst.resp = self.response_for(addr, "read")
            self.outstanding_reads += 1
            self.stats.reads += 1
            self.stats.max_reads = max(self.stats.max_reads, self.outstanding_reads)
            if self.outstanding_reads > self.limit:
                self.error(f"{self.outstanding_reads} reads outstanding")
            self.read_log.append(burst)
            self.read_history.append(burst)
            if self.silent(addr) or self._withheld("read", burst):
                continue
            after = self._hold("read", burst)
            if after is not None:
                burst.ready = burst.ar_cycle + after - (burst.length - 1) - RESPONSE_DELAY
            self.pending_r.setdefault(burst.arid, deque()).append(burst)
            self.r_event.set()

    async def _r_process(self):
        edge = RisingEdge(self.clock)
        while True:
            if not any(self.pending_r.values()):
                self.r_event.clear()
                await self.r_event.wait()
            now = self.cycle()
            ready = [q for q in self.pending_r.values() if q and q[0].ready <= now]
            if not ready:
                due = min(q[0].ready for q in self.pending_r.values() if q)
                held = any(b.held for q in self.pending_r.values() for b in q)
                await cycles(self.clock, 1 if held else max(1, due - now))
                continue
            if not self.r.full():
                queue = self._first(ready, "read", lambda q: q[0])
                burst = queue[0]
                txn = self.r._transaction_obj()
                txn.rid = burst.arid
                txn.rdata = int.from_bytes(self.read(burst.addr + burst.sent * BEAT, BEAT), "little")
                txn.rresp = burst.resp
                txn.rlast = int(burst.sent == burst.length - 1)
                burst.sent += 1
                if burst.sent == burst.length:
                    queue.popleft()
                    self.outstanding_reads -= 1
                    burst.done_cycle = now
                await self.r.send(txn)
            await edge

    def writes_by_id(self, awid):
        return [b for b in self.write_log if b.awid == awid]
