# =============================================================================
# test_dma.py : tdbs_dma unit tests against a reordering AXI slave model
# =============================================================================

import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import common_files, ROOT, run
from dv.common.tb import start_clock

MASK40 = (1 << 40) - 1
WATCHDOG = 200_000


# =============================================================================
# AXI4 slave model
# =============================================================================
class AxiSlave:
    """Byte memory behind random ready, latency, reordering and interleaving."""

    def __init__(self, dut, rng, latency=(20, 200), p_ready=0.7, err_ranges=(), err_resp=2):
        self.dut = dut
        self.rng = rng
        self.mem = {}
        self.latency = latency
        self.p_ready = p_ready
        self.err_ranges = list(err_ranges)
        self.err_resp = err_resp
        self.aw_queue = []
        self.w_buffer = []
        self.b_pending = []
        self.r_pending = []
        self.cycle = 0
        self.log = []
        self.r_current = None
        self.b_current = None
        # Bursts (numbered from 1 in address order) whose response never comes
        self.hold_r = set()
        self.hold_b = set()
        self.ar_made = 0
        self.aw_made = 0

    def is_err(self, addr):
        return any(lo <= addr < hi for lo, hi in self.err_ranges)

    def write_bytes(self, addr, data):
        for i, b in enumerate(data):
            self.mem[addr + i] = b

    def read_bytes(self, addr, n):
        return bytes(self.mem.get(addr + i, 0) for i in range(n))

    def drive(self):
        d = self.dut
        d.i_m_axi_awready.value = int(self.rng.random() < self.p_ready)
        d.i_m_axi_wready.value = int(self.rng.random() < self.p_ready)
        d.i_m_axi_arready.value = int(self.rng.random() < self.p_ready)

        # B: oldest ready response of a random ID, in order within an ID
        self.b_current = None
        ready = [b for b in self.b_pending if b[0] <= self.cycle]
        if ready and self.rng.random() < self.p_ready:
            ids = sorted({b[1] for b in ready})
            bid = self.rng.choice(ids)
            self.b_current = next(b for b in self.b_pending if b[1] == bid)
            if self.b_current[0] > self.cycle:
                self.b_current = None
        d.i_m_axi_bvalid.value = int(self.b_current is not None)
        if self.b_current is not None:
            d.i_m_axi_bid.value = self.b_current[1]
            d.i_m_axi_bresp.value = self.b_current[2]

        # R: one beat of a random ready burst, bursts interleave across IDs
        self.r_current = None
        heads = {}
        for r in self.r_pending:
            if r["rid"] not in heads:
                heads[r["rid"]] = r
        ready = [r for r in heads.values() if r["time"] <= self.cycle]
        if ready and self.rng.random() < self.p_ready:
            self.r_current = self.rng.choice(ready)
        d.i_m_axi_rvalid.value = int(self.r_current is not None)
        if self.r_current is not None:
            r = self.r_current
            addr = r["addr"] + 16 * r["beat"]
            d.i_m_axi_rid.value = r["rid"]
            d.i_m_axi_rdata.value = int.from_bytes(self.read_bytes(addr, 16), "little")
            d.i_m_axi_rresp.value = self.err_resp if self.is_err(addr) else 0
            d.i_m_axi_rlast.value = int(r["beat"] == r["len"])

    def sample(self):
        """Called in ReadOnly: record the handshakes of the coming edge."""
        d = self.dut
        ev = []
        if int(d.o_m_axi_awvalid.value) and int(d.i_m_axi_awready.value):
            ev.append(("aw", int(d.o_m_axi_awid.value), int(d.o_m_axi_awaddr.value),
                       int(d.o_m_axi_awlen.value)))
        if int(d.o_m_axi_wvalid.value) and int(d.i_m_axi_wready.value):
            ev.append(("w", int(d.o_m_axi_wdata.value), int(d.o_m_axi_wstrb.value),
                       int(d.o_m_axi_wlast.value)))
        if int(d.o_m_axi_arvalid.value) and int(d.i_m_axi_arready.value):
            ev.append(("ar", int(d.o_m_axi_arid.value), int(d.o_m_axi_araddr.value),
                       int(d.o_m_axi_arlen.value)))
        if self.b_current is not None:
            assert int(d.o_m_axi_bready.value) == 1
            ev.append(("b",))
        if self.r_current is not None:
            assert int(d.o_m_axi_rready.value) == 1
            ev.append(("r",))
        return ev

    def commit(self, events):
        for ev in events:
            kind = ev[0]
            self.log.append((self.cycle,) + ev)
            if kind == "aw":
                _, awid, addr, length = ev
                assert (addr % 256) + 16 * (length + 1) <= 256, "burst crosses 256 B"
                self.aw_queue.append([awid, addr, length, 0])
            elif kind == "w":
                self.w_buffer.append(ev)
        # W may lead its AW on the bus; apply beats once their AW is known
        while self.w_buffer and self.aw_queue:
            _, data, strb, last = self.w_buffer.pop(0)
            head = self.aw_queue[0]
            addr = head[1] + 16 * head[3]
            for i in range(16):
                if (strb >> i) & 1:
                    self.mem[addr + i] = (data >> (8 * i)) & 0xFF
            assert last == int(head[3] == head[2]), "wlast position"
            head[3] += 1
            if last:
                self.aw_queue.pop(0)
                resp = self.err_resp if self.is_err(head[1]) else 0
                self.aw_made += 1
                when = self.cycle + self.rng.randint(*self.latency)
                if self.aw_made in self.hold_b:
                    when = 1 << 40
                self.b_pending.append((when, head[0], resp))
        for ev in events:
            kind = ev[0]
            if kind == "ar":
                _, arid, addr, length = ev
                assert (addr % 256) + 16 * (length + 1) <= 256, "burst crosses 256 B"
                self.ar_made += 1
                when = self.cycle + self.rng.randint(*self.latency)
                if self.ar_made in self.hold_r:
                    when = 1 << 40
                self.r_pending.append({"rid": arid, "addr": addr, "len": length, "beat": 0,
                                       "time": when})
            elif kind == "b":
                self.b_pending.remove(self.b_current)
            elif kind == "r":
                r = self.r_current
                r["beat"] += 1
                if r["beat"] > r["len"]:
                    self.r_pending.remove(r)


# =============================================================================
# Bench
# =============================================================================
INPUTS_ZERO = [
    "i_cube_aw_valid", "i_cube_w_valid", "i_cmw_aw_valid", "i_cmw_w_valid", "i_cube_ar_valid",
    "i_cmr_ar_valid", "i_img_valid", "i_grid_valid", "i_list_valid", "i_out_flush",
    "i_claim_valid", "i_rec_valid", "i_soft_reset",
]


class Bench:
    def __init__(self, dut, seed, **kw):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slave = AxiSlave(dut, self.rng, **kw)
        self.events = {}
        self.cycle = 0
        self.hooks = []

    async def start(self):
        d = self.dut
        # Reset and a low clock before the first evaluation, so that a random
        # initial state never meets an edge outside reset
        d.i_rst_n.value = Immediate(0)
        start_clock(d)
        for name in INPUTS_ZERO:
            getattr(d, name).value = 0
        for name in ["i_m_axi_awready", "i_m_axi_wready", "i_m_axi_bvalid", "i_m_axi_arready",
                     "i_m_axi_rvalid"]:
            getattr(d, name).value = 0
        d.i_fatal_timeout.value = 0
        d.i_ring_base.value = 0x10000
        d.i_rst_n.value = 0
        for cycle in range(4):
            await FallingEdge(d.i_clk)
            await ReadOnly()
            if cycle == 0:
                continue
            for name in ["o_m_axi_awvalid", "o_m_axi_wvalid", "o_m_axi_arvalid", "o_m_axi_bready",
                         "o_m_axi_rready"]:
                assert int(getattr(d, name).value) == 0, f"{name} high in reset"
        await FallingEdge(d.i_clk)
        d.i_rst_n.value = 1

    async def tick(self, hook_inputs=None):
        """One cycle: drive, let hooks drive client inputs, sample, commit."""
        d = self.dut
        await FallingEdge(d.i_clk)
        self.slave.cycle = self.cycle
        self.slave.drive()
        if hook_inputs:
            hook_inputs()
        await ReadOnly()
        ev = self.slave.sample()
        outs = {}
        for name in ["o_claim_done_valid", "o_rec_done_valid", "o_out_done_valid", "o_cube_r_valid",
                     "o_cmr_r_valid", "o_cube_b_valid", "o_cmw_b_valid"]:
            if int(getattr(d, name).value):
                outs[name] = self.snapshot(name)
        self.slave.commit(ev)
        self.cycle += 1
        assert self.cycle < WATCHDOG, "cycle watchdog"
        return outs

    def snapshot(self, name):
        d = self.dut
        if name == "o_claim_done_valid":
            return (int(d.o_claim_done_tag.value), int(d.o_claim_status.value))
        if name == "o_rec_done_valid":
            return int(d.o_rec_done_err.value)
        if name == "o_out_done_valid":
            return (int(d.o_out_done_tag.value), int(d.o_out_done_err.value),
                    int(d.o_list_count.value), int(d.o_list_over.value))
        if name == "o_cube_r_valid":
            return int(d.o_cube_r.value)
        if name == "o_cmr_r_valid":
            return int(d.o_cmr_r.value)
        return int(d.o_cube_b_resp.value)

    async def wait_for(self, name, limit=50_000, hook=None):
        for _ in range(limit):
            outs = await self.tick(hook)
            if name in outs:
                return outs[name]
        raise AssertionError(f"timeout waiting for {name}")


def descriptor(own, img, grid, lst, cap):
    return ((own).to_bytes(8, "little") + img.to_bytes(8, "little") + grid.to_bytes(8, "little") +
            lst.to_bytes(8, "little") + cap.to_bytes(4, "little") + bytes(92))


async def claim(bench, tag, index):
    d = bench.dut
    state = {"sent": False}

    def hook():
        d.i_claim_valid.value = int(not state["sent"])
        d.i_claim_tag.value = tag
        d.i_claim_index.value = index
        state["sent"] = True

    return await bench.wait_for("o_claim_done_valid", hook=hook)


@cocotb.test()
async def test_claim_outputs_record(dut):
    """Claim, image, grid and list writes with capping, record write order."""
    bench = Bench(dut, 11)
    await bench.start()
    ring = 0x10000
    img, grid, lst = 0x20000, 0x40000, 0x60000
    bench.slave.write_bytes(ring + 128 * 3, descriptor(1, img, grid, lst, 5))
    tag, status = await claim(bench, 2, 3)
    assert (tag, status) == (2, 0), f"claim gave tag {tag} status {status}"

    rng = random.Random(5)
    rows = 3
    img_beats = [[rng.getrandbits(128) for _ in range(75)] for _ in range(rows)]
    grid_beats = [[rng.getrandbits(128) for _ in range(32)] for _ in range(256)]
    entries = [rng.getrandbits(128) for _ in range(7)]
    img_q = [(r, i, b) for r in range(rows) for i, b in enumerate(img_beats[r])]
    grid_q = [(r, b) for r in range(256) for b in grid_beats[r]]
    list_q = list(entries) + [None]
    done = {}

    # Drive streams with their own handshakes, checked in ReadOnly; a beat
    # once offered is held until it is taken
    offered = {"img": False, "grid": False, "list": False}
    for _ in range(60_000):
        await FallingEdge(dut.i_clk)
        bench.slave.cycle = bench.cycle
        bench.slave.drive()
        dut.i_img_valid.value = int(bool(img_q) and (offered["img"] or rng.random() < 0.8))
        if img_q:
            r, i, b = img_q[0]
            dut.i_img.value = (2 << 138) | (r << 130) | (int(len(img_q) == 1) << 128) | b
        dut.i_grid_valid.value = int(bool(grid_q) and (offered["grid"] or rng.random() < 0.8))
        if grid_q:
            r, b = grid_q[0]
            dut.i_grid.value = (2 << 137) | (r << 129) | (int(len(grid_q) == 1) << 128) | b
        dut.i_list_valid.value = int(bool(list_q) and (offered["list"] or rng.random() < 0.8))
        if list_q:
            e = list_q[0]
            entry = 0 if e is None else 1
            dut.i_list.value = (2 << 130) | (entry << 129) | (int(len(list_q) == 1) << 128) | (e or 0)
        await ReadOnly()
        ev = bench.slave.sample()
        for name, queue in (("img", img_q), ("grid", grid_q), ("list", list_q)):
            valid = int(getattr(dut, f"i_{name}_valid").value)
            taken = valid and int(getattr(dut, f"o_{name}_ready").value)
            offered[name] = bool(valid and not taken)
            if taken:
                queue.pop(0)
        if int(dut.o_out_done_valid.value):
            done["out"] = bench.snapshot("o_out_done_valid")
        bench.slave.commit(ev)
        bench.cycle += 1
        if "out" in done:
            break
    assert "out" in done, "out_done never came"
    assert done["out"] == (2, 0, 5, 2), f"out_done {done['out']}"

    mem = bench.slave
    for r in range(rows):
        for i in range(80):
            got = int.from_bytes(mem.read_bytes(img + 1280 * r + 16 * i, 16), "little")
            exp = img_beats[r][i] if i < 75 else 0
            assert got == exp, f"image row {r} beat {i}"
    for r in range(256):
        for i in range(32):
            got = int.from_bytes(mem.read_bytes(grid + 512 * r + 16 * i, 16), "little")
            assert got == grid_beats[r][i], f"grid row {r} beat {i}"
    for i in range(7):
        got = int.from_bytes(mem.read_bytes(lst + 16 * i, 16), "little")
        exp = entries[i] if i < 5 else 0
        assert got == exp, f"list entry {i}"

    # Record: body first, own word after the body's B
    rec_fields = dict(seq=0x1234, quality=0x00A5, t_start=0x1111222233334444, t_last=0x5555666677778888,
                      list_count=5, det_count=77, ego_speed=0x0ABCDE, ego_heading=0x4000,
                      ego_health=0x0003, missing=3, crc=2, short_long=1, duplicate=4, sat_rx=5,
                      rfft_sat=6, dfft_sat=7, itfm_bursts=9)
    rec = pack_record(rec_fields)
    state = {"sent": False}

    def rec_hook():
        dut.i_rec_valid.value = int(not state["sent"])
        dut.i_rec_index.value = 3
        dut.i_rec.value = rec
        if int(dut.o_rec_ready.value):
            state["sent"] = True

    start = len(mem.log)
    err = await bench.wait_for("o_rec_done_valid", hook=rec_hook)
    assert err == 0
    base = ring + 128 * 3
    body = mem.read_bytes(base + 64, 64)
    assert int.from_bytes(body[0:4], "little") == 0x1234
    status = int.from_bytes(body[4:8], "little")
    assert status == (0x00A5 << 16) | (1 << 7), f"status {status:#x}"
    assert int.from_bytes(body[8:16], "little") == rec_fields["t_start"]
    assert int.from_bytes(body[16:24], "little") == rec_fields["t_last"]
    assert int.from_bytes(body[24:28], "little") == (77 << 16) | 5
    assert int.from_bytes(body[28:32], "little") == 0x0ABCDE
    assert int.from_bytes(body[32:36], "little") == (0x0003 << 16) | 0x4000
    assert int.from_bytes(body[36:40], "little") == (1 << 20) | (2 << 10) | 3
    assert int.from_bytes(body[40:44], "little") == (5 << 10) | 4
    assert int.from_bytes(body[44:48], "little") == (7 << 16) | 6
    assert int.from_bytes(body[48:52], "little") == 9
    assert body[52:64] == bytes(12)
    word0 = int.from_bytes(mem.read_bytes(base, 4), "little")
    assert word0 == 0b010, f"word 0 {word0:#x}"
    assert int.from_bytes(mem.read_bytes(base + 8, 8), "little") == img, "host field overwritten"
    log = mem.log[start:]
    aws = [e for e in log if e[1] == "aw"]
    bs = [e for e in log if e[1] == "b"]
    assert len(aws) == 2 and aws[0][3] == base + 64 and aws[1][3] == base
    assert aws[1][0] > bs[0][0], "own word issued before the body's B"


def pack_record(f):
    """record_t packing, most significant field first."""
    layout = [("seq", 32), ("dropped", 1), ("reason", 4), ("stage", 2), ("quality", 16),
              ("start_kept", 1), ("t_start", 64), ("t_last", 64), ("list_count", 16),
              ("det_count", 11), ("ego_speed", 24), ("ego_heading", 16), ("ego_health", 16),
              ("missing", 10), ("crc", 10), ("short_long", 10), ("duplicate", 10), ("sat_rx", 10),
              ("rfft_sat", 16), ("dfft_sat", 16), ("itfm_bursts", 16)]
    f = dict(f)
    f.setdefault("start_kept", 1)
    v = 0
    for name, width in layout:
        v = (v << width) | (f.get(name, 0) & ((1 << width) - 1))
    return v


@cocotb.test()
async def test_claim_refusals(dut):
    """Not owned, misaligned and read-error descriptors."""
    bench = Bench(dut, 23, err_ranges=[(0x10000 + 128 * 9, 0x10000 + 128 * 10)])
    await bench.start()
    ring = 0x10000
    bench.slave.write_bytes(ring + 128 * 1, descriptor(0, 0x20000, 0x40000, 0x60000, 4))
    bench.slave.write_bytes(ring + 128 * 2, descriptor(1, 0x20000, 0x40010, 0x60000, 4))
    bench.slave.write_bytes(ring + 128 * 4, descriptor(1, 0x20000, 0x40000, 0x60000, 4))
    assert await claim(bench, 0, 1) == (0, 1), "not-owned descriptor accepted"
    assert await claim(bench, 1, 2) == (1, 1), "misaligned descriptor accepted"
    assert await claim(bench, 3, 9) == (3, 2), "read error not reported as ring error"
    assert await claim(bench, 2, 4) == (2, 0), "good descriptor refused"


@cocotb.test()
async def test_cube_paths(dut):
    """Cube writes in order, cube reads on 16 IDs out of order, cell-map reads."""
    bench = Bench(dut, 37)
    await bench.start()
    rng = random.Random(9)
    bursts = [(0x100000 + 256 * i, [rng.getrandbits(128) for _ in range(16)]) for i in range(40)]
    aw_q = list(bursts)
    w_q = [(b, i) for _, beats in bursts for i, b in enumerate(beats)]
    b_count = [0]

    def wr_hook():
        dut.i_cube_aw_valid.value = int(bool(aw_q))
        if aw_q:
            dut.i_cube_aw.value = (aw_q[0][0] << 4) | 15
        dut.i_cube_w_valid.value = int(bool(w_q))
        if w_q:
            data, i = w_q[0]
            dut.i_cube_w.value = (data << 17) | (0xFFFF << 1) | int(i == 15)

    for _ in range(40_000):
        await FallingEdge(dut.i_clk)
        bench.slave.cycle = bench.cycle
        bench.slave.drive()
        wr_hook()
        await ReadOnly()
        ev = bench.slave.sample()
        if int(dut.i_cube_aw_valid.value) and int(dut.o_cube_aw_ready.value):
            aw_q.pop(0)
        if int(dut.i_cube_w_valid.value) and int(dut.o_cube_w_ready.value):
            w_q.pop(0)
        if int(dut.o_cube_b_valid.value):
            assert int(dut.o_cube_b_resp.value) == 0
            b_count[0] += 1
        bench.slave.commit(ev)
        bench.cycle += 1
        if b_count[0] == len(bursts):
            break
    assert b_count[0] == len(bursts), "cube B responses missing"
    await FallingEdge(dut.i_clk)
    dut.i_cube_aw_valid.value = 0
    dut.i_cube_w_valid.value = 0
    for addr, beats in bursts:
        for i, b in enumerate(beats):
            assert int.from_bytes(bench.slave.read_bytes(addr + 16 * i, 16), "little") == b

    # Reads: 40 bursts over 16 slots plus 6 cell-map bursts
    free = list(range(16))
    pending = {}
    got = {}
    ar_q = list(range(40))
    cmr_q = list(range(6))
    cmr_beats = []
    order_ok = True
    for _ in range(60_000):
        await FallingEdge(dut.i_clk)
        bench.slave.cycle = bench.cycle
        bench.slave.drive()
        dut.i_cube_ar_valid.value = int(bool(ar_q) and bool(free))
        if ar_q and free:
            dut.i_cube_ar.value = (bursts[ar_q[0]][0] << 8) | (15 << 4) | free[0]
        dut.i_cmr_ar_valid.value = int(bool(cmr_q))
        if cmr_q:
            dut.i_cmr_ar.value = (bursts[cmr_q[0]][0] << 8) | (15 << 4)
        await ReadOnly()
        ev = bench.slave.sample()
        if int(dut.i_cube_ar_valid.value) and int(dut.o_cube_ar_ready.value):
            slot = free.pop(0)
            pending[slot] = ar_q.pop(0)
            got[pending[slot]] = []
        if int(dut.i_cmr_ar_valid.value) and int(dut.o_cmr_ar_ready.value):
            cmr_q.pop(0)
        if int(dut.o_cube_r_valid.value):
            v = int(dut.o_cube_r.value)
            slot = (v >> 2) & 0xF
            data = v >> 6
            burst = pending[slot]
            got[burst].append(data)
            if v & 2:
                free.append(slot)
                del pending[slot]
        if int(dut.o_cmr_r_valid.value):
            cmr_beats.append(int(dut.o_cmr_r.value) >> 6)
        bench.slave.commit(ev)
        bench.cycle += 1
        if not ar_q and not pending and not cmr_q and len(cmr_beats) == 96:
            break
    for i, (_, beats) in enumerate(bursts):
        assert got.get(i) == beats, f"cube read burst {i}"
    exp_cmr = [b for i in range(6) for b in bursts[i][1]]
    assert cmr_beats == exp_cmr, "cell-map reads out of order"
    ids = [e[2] for e in bench.slave.log if e[1] == "ar"]
    assert len(set(i for i in ids if i < 16)) > 4, "reads did not use many IDs"



@cocotb.test()
async def test_lost_response_timeout(dut):
    """FATAL within FATAL_TIMEOUT + 1 to + 63 cycles of a lost burst, among live traffic."""
    timeout = 300
    bench = Bench(dut, 53, latency=(20, 260))
    await bench.start()
    await FallingEdge(dut.i_clk)
    dut.i_fatal_timeout.value = timeout
    rng = random.Random(5)

    # Bursts: (handshake cycle, response cycle) per direction, matched in order per ID
    bursts = []
    open_ids = {}
    wr_addr = [0x100000 + 256 * i for i in range(400)]
    aw_q = list(wr_addr)
    w_q = [(rng.getrandbits(128), i) for _ in wr_addr for i in range(16)]
    free = list(range(16))
    ar_count = [0]
    aw_count = [0]
    fatal_cycles = []
    lost = {("r", 40), ("w", 70)}
    bench.slave.hold_r = {40}
    bench.slave.hold_b = {70}

    for _ in range(30_000):
        await FallingEdge(dut.i_clk)
        bench.slave.cycle = bench.cycle
        bench.slave.drive()
        dut.i_cube_aw_valid.value = int(bool(aw_q))
        if aw_q:
            dut.i_cube_aw.value = (aw_q[0] << 4) | 15
        dut.i_cube_w_valid.value = int(bool(w_q))
        if w_q:
            data, i = w_q[0]
            dut.i_cube_w.value = (data << 17) | (0xFFFF << 1) | int(i == 15)
        dut.i_cube_ar_valid.value = int(bool(free))
        if free:
            dut.i_cube_ar.value = (0x200000 << 8) | (15 << 4) | free[0]
        await ReadOnly()
        if int(dut.o_fatal.value):
            fatal_cycles.append(bench.cycle)
        ev = bench.slave.sample()
        if int(dut.i_cube_aw_valid.value) and int(dut.o_cube_aw_ready.value):
            aw_q.pop(0)
        if int(dut.i_cube_w_valid.value) and int(dut.o_cube_w_ready.value):
            w_q.pop(0)
        if int(dut.i_cube_ar_valid.value) and int(dut.o_cube_ar_ready.value):
            free.pop(0)
        if int(dut.o_cube_r_valid.value) and int(dut.o_cube_r.value) & 2:
            free.append((int(dut.o_cube_r.value) >> 2) & 0xF)
        for e in ev:
            if e[0] in ("ar", "aw"):
                kind = "r" if e[0] == "ar" else "w"
                count = ar_count if kind == "r" else aw_count
                count[0] += 1
                burst = {"kind": kind, "id": e[1], "h": bench.cycle, "r": None,
                         "lost": (kind, count[0]) in lost}
                bursts.append(burst)
                open_ids.setdefault((kind, e[1]), []).append(burst)
        if bench.slave.b_current is not None and ("b",) in ev:
            open_ids[("w", bench.slave.b_current[1])].pop(0)["r"] = bench.cycle
        if bench.slave.r_current is not None and ("r",) in ev:
            r = bench.slave.r_current
            if r["beat"] == r["len"]:
                open_ids[("r", r["rid"])].pop(0)["r"] = bench.cycle
        bench.slave.commit(ev)
        bench.cycle += 1
    end = bench.cycle

    # Reference: a burst is late when unanswered by h + timeout
    late = [b for b in bursts if b["r"] is None or b["r"] > b["h"] + timeout]
    assert any(b["lost"] for b in late) and len([b for b in bursts if b["lost"]]) == 2
    assert sum(1 for b in bursts if b["r"] is not None) > 500, "too little live traffic"
    fatal = set(fatal_cycles)
    for c in fatal_cycles:
        assert any(b["h"] + timeout < c and (b["r"] is None or b["r"] > b["h"] + timeout)
                   for b in late), f"FATAL at cycle {c} with no late burst"
    for b in late:
        if (b["r"] is None or b["r"] > b["h"] + timeout + 63) and b["h"] + timeout + 63 < end:
            window = range(b["h"] + timeout + 1, b["h"] + timeout + 64)
            assert any(c in fatal for c in window), \
                f"{b['kind']} burst ID {b['id']} from cycle {b['h']}: no FATAL by +{timeout + 63}"



@cocotb.test()
async def test_stalled_channel_timeout(dut):
    """FATAL when AR, AW or W waits FATAL_TIMEOUT cycles for its ready."""
    timeout = 200
    bench = Bench(dut, 61, latency=(20, 60))
    await bench.start()
    await FallingEdge(dut.i_clk)
    dut.i_fatal_timeout.value = timeout
    for channel in ["ar", "aw", "w"]:
        stall_from = bench.cycle + 50
        stall_to = stall_from + timeout + 150
        first_wait = None
        first_event = None
        fatal = []
        # Client requests are held until taken; each write is one beat
        held = {"ar": False, "aw": False}
        w_owed = 0
        while bench.cycle < stall_to + 400:
            await FallingEdge(dut.i_clk)
            bench.slave.cycle = bench.cycle
            bench.slave.drive()
            active = stall_from <= bench.cycle < stall_to
            if active:
                getattr(dut, f"i_m_axi_{channel}ready").value = 0
            dut.i_cube_ar_valid.value = int(held["ar"] or (channel == "ar" and active))
            dut.i_cube_ar.value = (0x200000 << 8) | (15 << 4)
            dut.i_cube_aw_valid.value = int(held["aw"] or (channel != "ar" and active))
            dut.i_cube_aw.value = 0x100000 << 4
            dut.i_cube_w_valid.value = int(w_owed > 0)
            dut.i_cube_w.value = (0xFFFF << 1) | 1
            await ReadOnly()
            for kind in ("ar", "aw"):
                valid = int(getattr(dut, f"i_cube_{kind}_valid").value)
                taken = valid and int(getattr(dut, f"o_cube_{kind}_ready").value)
                held[kind] = bool(valid and not taken)
                if taken and kind == "aw":
                    w_owed += 1
            if int(dut.i_cube_w_valid.value) and int(dut.o_cube_w_ready.value):
                w_owed -= 1
            ev = bench.slave.sample()
            waiting = int(getattr(dut, f"o_m_axi_{channel}valid").value) and \
                not int(getattr(dut, f"i_m_axi_{channel}ready").value)
            handshake = any(e[0] in ("ar", "aw") for e in ev)
            if bench.cycle >= stall_from:
                if waiting and first_wait is None:
                    first_wait = bench.cycle
                if (waiting or handshake) and first_event is None:
                    first_event = bench.cycle
            if int(dut.o_fatal.value):
                fatal.append(bench.cycle)
            bench.slave.commit(ev)
            bench.cycle += 1
        assert first_wait is not None, f"{channel} never waited"
        assert fatal, f"{channel}: no FATAL for a ready held low"
        # A burst whose address was taken may also expire, from its own handshake
        assert fatal[0] - first_event >= timeout + 1, \
            f"{channel}: FATAL early at +{fatal[0] - first_event}"
        assert fatal[0] - first_wait <= timeout + 63, \
            f"{channel}: FATAL late at +{fatal[0] - first_wait}"
        assert fatal[-1] < stall_to + 200, f"{channel}: FATAL after the traffic drained"

def test_dma():
    files = [f for f in common_files()] + [
        ROOT / "rtl" / "tdbs_dma_age.sv",
        ROOT / "rtl" / "tdbs_dma_wr.sv",
        ROOT / "rtl" / "tdbs_dma_rd.sv",
        ROOT / "rtl" / "tdbs_dma_wbuf.sv",
        ROOT / "rtl" / "tdbs_dma_out.sv",
        ROOT / "rtl" / "tdbs_dma_ring.sv",
        ROOT / "rtl" / "tdbs_dma.sv",
    ]
    run("tdbs_dma", name="tdbs_dma_unit", sources=files)
