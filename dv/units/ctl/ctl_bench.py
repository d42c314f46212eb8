# =============================================================================
# ctl_bench.py : tdbs_ctl testbench with unit stand-ins
# =============================================================================

import random
import re
from collections import defaultdict, deque
from pathlib import Path

from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.tb import start_clock

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "tdbs_regs.h"

# =============================================================================
# Interface layouts (tdbs_pkg types, first field is the most significant)
# =============================================================================
CFG_FIELDS = [
    ("n_samples", 10), ("n_loops", 9), ("n_tx", 2), ("rfft_scale", 9), ("dfft_scale", 8),
    ("cube_base0", 40), ("cube_base1", 40), ("cmap_base", 40), ("chirp_gap", 24),
    ("max_missing", 10), ("dc_shift", 4), ("sat_thresh", 10), ("sat_weight", 16),
    ("cfar_rank", 5), ("cfar_guard", 2), ("cfar_os_alpha", 16), ("cfar_ca_alpha", 16),
    ("alias_margin", 16), ("mount_x", 16), ("mount_y", 16), ("mount_yaw", 16),
    ("can_max_age", 32), ("ego_gate", 16), ("dbs_vtol", 16), ("dbs_atol", 16),
    ("dbs_xtol", 16), ("grid_decay", 16), ("wdog_pass1", 24), ("vel_span", 24),
    ("range_bin", 16), ("itfm_enable", 1), ("itfm_dilate", 2), ("itfm_factor", 8),
    ("itfm_whole", 4), ("wdog_acq", 24), ("wdog_ego", 24), ("wdog_pass2", 24),
]
CFG_W = sum(w for _, w in CFG_FIELDS)
CTX_FIELDS = [
    ("valid", 1), ("cfg", CFG_W), ("log2_nr", 4), ("log2_nd", 4), ("cube_buf", 1),
    ("rwin_bank", 1), ("dwin_bank", 1), ("cal_bank", 1), ("seq", 32), ("t_start", 64),
]
CTX_W = sum(w for _, w in CTX_FIELDS)
RECORD_FIELDS = [
    ("seq", 32), ("dropped", 1), ("reason", 4), ("stage", 2), ("quality", 16),
    ("start_kept", 1), ("t_start", 64), ("t_last", 64), ("list_count", 16), ("det_count", 11),
    ("ego_speed", 24), ("ego_heading", 16), ("ego_health", 16), ("missing", 10), ("crc", 10),
    ("short_long", 10), ("duplicate", 10), ("sat_rx", 10), ("rfft_sat", 16), ("dfft_sat", 16),
    ("itfm_bursts", 16),
]
ACQ_STAT_FIELDS = [
    ("tag", 2), ("t_last", 64), ("missing", 10), ("crc", 10), ("short_long", 10),
    ("duplicate", 10), ("sat_rx", 10), ("drop_missing", 1),
]
P1_STAT_FIELDS = [("tag", 2), ("det_count", 11), ("det_over", 16)]
P2_STAT_FIELDS = [("tag", 2), ("list_count", 16), ("list_over", 16), ("dbs_cells", 16)]
EGO_FIELDS = [
    ("tag", 2), ("vx", 24), ("vy", 24), ("speed", 24), ("heading", 16), ("yaw", 24), ("health", 16),
    ("good", 1), ("in_range", 1), ("pose_src", 2), ("pose_speed", 24), ("pose_heading", 16),
    ("pose_yaw", 24),
]
TBL_WR_FIELDS = [("sel", 2), ("bank", 1), ("index", 9), ("data", 32)]

CLAIM_OK, CLAIM_DESC_ERR, CLAIM_RING_ERR = 0, 1, 2


def pack(fields, **values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def header_defines(path=HEADER):
    """All '#define NAME value' lines of the register header."""
    defines = {}
    for line in path.read_text().splitlines():
        match = re.match(r"#define\s+(TDBS_\w+)\s+(0x[0-9A-Fa-f]+|\d+)\s*$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
    return defines


REGS = header_defines()
PULSES = [
    "i_frame_start", "i_overflow_valid", "i_frame_end_valid", "i_itfm_valid", "i_rfft_sat_valid",
    "i_cube_done_valid", "i_rd_done_valid", "i_dfft_sat_valid", "i_cfar_stat_valid",
    "i_p1_done_valid", "i_ego_valid", "i_p2_done_valid", "i_grid_done_valid",
    "i_out_done_valid", "i_claim_done_valid", "i_rec_done_valid", "i_chirp_start",
]


# =============================================================================
# Bench
# =============================================================================
class CtlBench:
    """One coroutine steps every cycle: inputs at the falling edge, then outputs."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.events = defaultdict(list)
        self.set_last = set()
        self.out = {}
        self.axil = AxilHost(self)
        self.dma = DmaStandIn(self)
        self.pipe = PipeStandIn(self)
        self.starts = []
        self.acquiring = False
        self.in_reset = False
        self.at_falling = True
        self.seen = set()
        start_clock(dut)

    # -------------------------------------------------------------------------
    # Scheduling
    # -------------------------------------------------------------------------
    def at(self, delay, **signals):
        """Drive the signals for one cycle, `delay` cycles from the current one."""
        assert delay >= 1
        self.events[self.cycle + delay].append(signals)

    def idle_inputs(self):
        dut = self.dut
        for name in PULSES:
            getattr(dut, name).value = 0
        dut.i_tbl_refresh_busy.value = 0
        dut.i_acquiring.value = 0
        dut.i_p1_idle.value = 1
        dut.i_ego_idle.value = 1
        dut.i_p2_idle.value = 1
        dut.i_dma_idle.value = 1
        dut.i_fatal.value = 0
        dut.i_chirp_start.value = 0
        dut.i_rec_ready.value = 0
        for name in ["i_frame_end_stat", "i_cfar_stat", "i_ego", "i_p2_stat", "i_list_count",
                     "i_list_over", "i_rfft_sat_count", "i_dfft_sat_count", "i_overflow_tag",
                     "i_itfm_tag", "i_itfm_count",
                     "i_rfft_sat_tag", "i_cube_done_tag", "i_cube_done_err", "i_rd_done_tag",
                     "i_rd_done_err", "i_dfft_sat_tag", "i_p1_done_tag", "i_p1_done_err",
                     "i_p2_done_tag", "i_p2_done_err", "i_grid_done_tag", "i_out_done_tag",
                     "i_out_done_err", "i_claim_done_tag", "i_claim_status", "i_rec_done_err"]:
            getattr(dut, name).value = 0
        self.axil.idle()

    async def reset(self, cycles=4, traffic=None):
        """Synchronous reset; `traffic` runs the host during reset to prove nothing is taken."""
        dut = self.dut
        if not self.at_falling:
            await FallingEdge(dut.i_clk)
        self.in_reset = True
        dut.i_rst_n.value = 0
        self.idle_inputs()
        dut.i_time_ns.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            if traffic:
                traffic()
            await ReadOnly()
            for name in ["o_s_axil_awready", "o_s_axil_wready", "o_s_axil_arready",
                         "o_s_axil_bvalid", "o_s_axil_rvalid"]:
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.in_reset = False
        self.events.clear()
        self.axil.clear()
        self.dma.clear()
        self.pipe.clear()
        self.starts = []
        self.acquiring = False
        self.seen = set()
        self.at_falling = True

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self):
        dut = self.dut
        if not self.at_falling:
            await FallingEdge(dut.i_clk)
        self.at_falling = False
        self.cycle += 1
        for name in self.set_last:
            getattr(dut, name).value = 0
        self.set_last = set()
        dut.i_time_ns.value = 1000 + 3 * self.cycle
        for signals in self.events.pop(self.cycle, []):
            for name, value in signals.items():
                getattr(dut, name).value = value
                if name in PULSES:
                    self.set_last.add(name)
        dut.i_acquiring.value = int(self.acquiring)
        self.dma.drive()
        self.pipe.drive()
        self.axil.drive()
        await ReadOnly()
        self.sample()
        self.axil.observe()
        self.dma.observe()
        self.pipe.observe()
        for name in ["o_p1_flush", "o_p2_flush", "o_out_flush", "o_acq_drop", "o_soft_reset"]:
            if self.out[name]:
                self.seen.add(name)

    # Control outputs must always be known. Data outputs are unreset
    # registers, which a netlist started from X holds unknown until written,
    # so an unknown one reads as -1 and fails any check that uses it.
    CONTROL = ["o_start_ok", "o_acq_enable", "o_claim_valid", "o_rec_valid", "o_p1_start_valid",
               "o_p1_flush", "o_ego_start_valid", "o_p2_start_valid", "o_p2_flush", "o_out_flush",
               "o_grid_restart", "o_acq_drop", "o_irq", "o_soft_reset", "o_discard_all",
               "o_tbl_wr_valid", "o_tbl_refresh_valid", "i_frame_start", "i_rec_ready"]
    DATA = ["o_start_tag", "o_claim_tag", "o_claim_index", "o_rec_index", "o_p1_start_tag",
            "o_ego_start_tag", "o_p2_start_tag", "o_tbl_refresh_bank", "o_ego_time", "o_frame_time"]

    @staticmethod
    def data(signal):
        value = signal.value
        return int(value) if value.is_resolvable else -1

    def sample(self):
        dut = self.dut
        o = {}
        for name in self.CONTROL:
            o[name] = int(getattr(dut, name).value)
        for name in self.DATA:
            o[name] = self.data(getattr(dut, name))
        cfg = self.data(dut.o_next_cfg)
        o["o_next_cfg"] = unpack(CFG_FIELDS, cfg) if cfg >= 0 else None
        o["o_rec"] = unpack(RECORD_FIELDS, int(dut.o_rec.value)) if o["o_rec_valid"] else None
        wr = self.data(dut.o_tbl_wr)
        o["o_tbl_wr"] = unpack(TBL_WR_FIELDS, wr) if wr >= 0 else None
        self.out = o

    def ctx(self, tag):
        # Only this context's bits must be known: the others may be unwritten
        bits = str(self.dut.o_ctx.value)
        end = len(bits) - CTX_W * tag
        ctx = unpack(CTX_FIELDS, int(bits[end - CTX_W:end], 2))
        ctx["cfg"] = unpack(CFG_FIELDS, ctx["cfg"])
        return ctx

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_for(self, predicate, limit=20000, what="condition"):
        for _ in range(limit):
            await self.step()
            if predicate():
                return
        raise AssertionError(f"timed out waiting for {what} at cycle {self.cycle}")

    # -------------------------------------------------------------------------
    # Host helpers
    # -------------------------------------------------------------------------
    async def write(self, addr, data):
        return await self.axil.write(addr, data)

    async def read(self, addr):
        return await self.axil.read(addr)

    async def setup_ring(self, size, base=0x8000_0000, doorbell=0):
        assert await self.write(REGS["TDBS_RING_BASE_LO"], base & 0xFFFF_FFFF) == 0
        assert await self.write(REGS["TDBS_RING_BASE_HI"], base >> 32) == 0
        assert await self.write(REGS["TDBS_RING_SIZE"], size) == 0
        assert await self.write(REGS["TDBS_CTRL"], 0x9) == 0, "RING_SETUP refused"
        if doorbell:
            assert await self.write(REGS["TDBS_RING_DOORBELL"], doorbell) == 0
        self.dma.ring_size = size

    async def enable(self):
        assert await self.write(REGS["TDBS_CTRL"], 0x1) == 0

    async def commit(self):
        assert await self.write(REGS["TDBS_CTRL"], 0x3) == 0

    # -------------------------------------------------------------------------
    # Ingest stand-in
    # -------------------------------------------------------------------------
    def frame_start(self, acq_cycles=40, stat=None, cube_err=False, overflow=False, delay=1):
        """Pulse i_frame_start now and schedule the acquisition of a kept frame.

        Must be called between step() calls; the pulse lands in the next cycle,
        whose o_start_ok and o_start_tag are the ones that count.
        """
        record = {"cycle": self.cycle + delay, "acq_cycles": acq_cycles, "stat": stat or {},
                  "cube_err": cube_err, "overflow": overflow}
        self.starts.append(record)
        self.starts.sort(key=lambda item: item["cycle"])
        self.at(delay, i_frame_start=1)
        return record

    def on_start(self, record):
        """Called in the cycle of the pulse with that cycle's decision."""
        record["ok"] = self.out["o_start_ok"]
        record["tag"] = self.out["o_start_tag"]
        record["cfg"] = self.out["o_next_cfg"]
        # T_START is the time of the chirp-start beat, a cycle before the pulse
        record["time"] = 1000 + 3 * (record["cycle"] - 1)
        record["seq"] = len([s for s in self.starts if "seq" in s])
        if record["ok"]:
            self.acquiring = True
            self.pipe.acquire(record)
        else:
            self.acquiring = False


# Cycles an AXI4-Lite access may take from its request to its response
AXIL_LIMIT = 2000


class AxilHost:
    """AXI4-Lite master with one write and one read in flight."""

    def __init__(self, bench):
        self.bench = bench
        self.clear()

    def clear(self):
        self.wr_queue = deque()
        self.rd_queue = deque()
        self.wr_cur = None
        self.rd_cur = None
        self.log = []

    def idle(self):
        dut = self.bench.dut
        for name in ["i_s_axil_awvalid", "i_s_axil_wvalid", "i_s_axil_bready",
                     "i_s_axil_arvalid", "i_s_axil_rready", "i_s_axil_awaddr",
                     "i_s_axil_wdata", "i_s_axil_araddr", "i_s_axil_awprot",
                     "i_s_axil_arprot"]:
            getattr(dut, name).value = 0
        dut.i_s_axil_wstrb.value = 0xF

    def drive(self):
        dut = self.bench.dut
        if self.wr_cur is None and self.wr_queue:
            self.wr_cur = self.wr_queue.popleft()
            self.wr_cur["start"] = self.bench.cycle
        if self.rd_cur is None and self.rd_queue:
            self.rd_cur = self.rd_queue.popleft()
            self.rd_cur["start"] = self.bench.cycle
        w = self.wr_cur
        dut.i_s_axil_awvalid.value = int(w is not None and not w["aw_done"])
        dut.i_s_axil_wvalid.value = int(w is not None and not w["w_done"])
        dut.i_s_axil_bready.value = int(bool(w is not None and w["aw_done"] and w["w_done"]))
        if w is not None:
            dut.i_s_axil_awaddr.value = w["addr"]
            dut.i_s_axil_wdata.value = w["data"]
            dut.i_s_axil_wstrb.value = w["strb"]
        r = self.rd_cur
        dut.i_s_axil_arvalid.value = int(r is not None and not r["ar_done"])
        dut.i_s_axil_rready.value = int(bool(r is not None and r["ar_done"]))
        if r is not None:
            dut.i_s_axil_araddr.value = r["addr"]

    def observe(self):
        dut = self.bench.dut
        cycle = self.bench.cycle
        w = self.wr_cur
        if w is not None:
            if not w["aw_done"] and int(dut.o_s_axil_awready.value):
                w["aw_done"] = cycle
            if not w["w_done"] and int(dut.o_s_axil_wready.value):
                w["w_done"] = cycle
            if w["aw_done"] and w["w_done"] and int(dut.o_s_axil_bvalid.value) and \
                    cycle > max(w["aw_done"], w["w_done"]):
                w["resp"] = int(dut.o_s_axil_bresp.value)
                w["b_cycle"] = cycle
                latency = cycle - max(w["aw_done"], w["w_done"])
                assert latency <= 4, f"write answered after {latency} cycles"
                self.log.append(w)
                self.wr_cur = None
        r = self.rd_cur
        assert not int(dut.o_s_axil_rvalid.value) or (r is not None and r["ar_done"]), \
            f"R response without a read at cycle {cycle}"
        if r is not None:
            if not r["ar_done"] and int(dut.o_s_axil_arready.value):
                r["ar_done"] = cycle
            elif r["ar_done"] and int(dut.o_s_axil_rvalid.value):
                r["data"] = int(dut.o_s_axil_rdata.value)
                r["resp"] = int(dut.o_s_axil_rresp.value)
                latency = cycle - r["ar_done"]
                assert latency <= 4, f"read answered after {latency} cycles"
                self.rd_cur = None

    def post_write(self, addr, data, strb=0xF):
        item = {"addr": addr, "data": data, "strb": strb, "aw_done": 0, "w_done": 0,
                "resp": None}
        self.wr_queue.append(item)
        return item

    def post_read(self, addr):
        item = {"addr": addr, "ar_done": 0, "data": None, "resp": None}
        self.rd_queue.append(item)
        return item

    async def write(self, addr, data, strb=0xF):
        item = self.post_write(addr, data, strb)
        for _ in range(AXIL_LIMIT):
            if item["resp"] is not None:
                return item["resp"]
            await self.bench.step()
        raise AssertionError(f"write of {addr:#x} not answered in {AXIL_LIMIT} cycles")

    async def read(self, addr):
        item = self.post_read(addr)
        for _ in range(AXIL_LIMIT):
            if item["resp"] is not None:
                assert item["resp"] == 0, f"read of {addr:#x} answered {item['resp']}"
                return item["data"]
            await self.bench.step()
        raise AssertionError(f"read of {addr:#x} not answered in {AXIL_LIMIT} cycles")


class DmaStandIn:
    """Descriptor claims and record writes with a host-owned ring."""

    def __init__(self, bench):
        self.bench = bench
        self.clear()

    def clear(self):
        self.ring_size = 0
        self.not_owned = set()
        self.ring_err_claims = set()
        self.rec_err_index = None
        self.claim_delay = (3, 12)
        self.rec_delay = (4, 20)
        self.ready_prob = 0.6
        self.claims = []
        self.records = []
        self.pending_rec = None
        self.rec_done_cycle = None
        self.idle_override = None

    def drive(self):
        dut = self.bench.dut
        dut.i_rec_ready.value = int(self.pending_rec is None and
                                    self.bench.rng.random() < self.ready_prob)
        if self.idle_override is not None:
            dut.i_dma_idle.value = self.idle_override
        else:
            dut.i_dma_idle.value = int(self.pending_rec is None)

    def observe(self):
        bench = self.bench
        out = bench.out
        if out["o_claim_valid"]:
            index = out["o_claim_index"]
            status = CLAIM_OK
            if index in self.ring_err_claims:
                status = CLAIM_RING_ERR
            elif index in self.not_owned:
                status = CLAIM_DESC_ERR
            self.claims.append((out["o_claim_tag"], index, status))
            bench.at(bench.rng.randint(*self.claim_delay), i_claim_done_valid=1,
                     i_claim_done_tag=out["o_claim_tag"], i_claim_status=status)
        if out["o_rec_valid"] and out["i_rec_ready"]:
            assert self.pending_rec is None
            rec = dict(out["o_rec"])
            rec["index"] = out["o_rec_index"]
            rec["cycle"] = bench.cycle
            err = int(self.rec_err_index == rec["index"])
            rec["err"] = err
            self.pending_rec = rec
            delay = bench.rng.randint(*self.rec_delay)
            self.rec_done_cycle = bench.cycle + delay
            bench.at(delay, i_rec_done_valid=1, i_rec_done_err=err)
        if self.pending_rec is not None and bench.cycle == self.rec_done_cycle:
            self.records.append(self.pending_rec)
            self.pending_rec = None


class PipeStandIn:
    """Acquisition and processing units reduced to their reports."""

    def __init__(self, bench):
        self.bench = bench
        self.clear()

    def clear(self):
        self.frames = {}
        self.hang = set()
        self.acq_hold = 8
        self.err = {}
        self.busy = {"p1": 0, "ego": 0, "p2": 0}
        self.flush_idle_delay = 5
        self.delays = (5, 30)
        self.refresh_cycles = 0
        self.refresh_busy = [0, 0, 0]
        self.refresh_log = []

    def acquire(self, record):
        bench = self.bench
        tag = record["tag"]
        self.frames[tag] = record
        n = record["acq_cycles"]
        stat = dict(record["stat"])
        stat.setdefault("t_last", 1000 + 3 * (bench.cycle + n))
        if record["overflow"]:
            bench.at(n // 2, i_overflow_valid=1, i_overflow_tag=tag)
        bench.at(n, i_frame_end_valid=1, i_frame_end_stat=pack(ACQ_STAT_FIELDS, tag=tag, **stat))
        record["end_cycle"] = bench.cycle + n
        # The range counts follow FRAME_END through itfm and rfft, dropped or not
        bench.at(n + 1, i_itfm_valid=1, i_itfm_tag=tag, i_itfm_count=record["stat"].get("itfm", 0))
        bench.at(n + 3, i_rfft_sat_valid=1, i_rfft_sat_tag=tag,
                 i_rfft_sat_count=record["stat"].get("rfft_sat", 0))
        cube_wait = self.acq_hold if "acq" in self.hang else 8
        record["cube_cycle"] = bench.cycle + n + cube_wait
        bench.at(n + cube_wait, i_cube_done_valid=1, i_cube_done_tag=tag,
                 i_cube_done_err=int(record["cube_err"]))

    def drive(self):
        dut = self.bench.dut
        dut.i_p1_idle.value = int(self.busy["p1"] == 0)
        dut.i_ego_idle.value = int(self.busy["ego"] == 0)
        dut.i_p2_idle.value = int(self.busy["p2"] == 0)
        dut.i_tbl_refresh_busy.value = sum(int(b > 0) << i for i, b in enumerate(self.refresh_busy))

    def delay(self):
        return self.bench.rng.randint(*self.delays)

    def observe(self):
        bench = self.bench
        out = bench.out
        if bench.acquiring and any(s.get("end_cycle") == bench.cycle for s in bench.starts):
            bench.acquiring = False
        for record in bench.starts:
            if record["cycle"] == bench.cycle and "ok" not in record:
                bench.on_start(record)
        if out["o_soft_reset"]:
            bench.acquiring = False
            for stage in self.busy:
                self.busy[stage] = min(self.busy[stage], self.flush_idle_delay)
        for stage in self.busy:
            if self.busy[stage] > 0 and self.busy[stage] != 1 << 30:
                self.busy[stage] -= 1
        flushing = {"p1": out["o_p1_flush"], "ego": out["o_p1_flush"], "p2": out["o_p2_flush"]}
        for stage, flush in flushing.items():
            if flush and self.busy[stage] == 1 << 30:
                self.busy[stage] = self.flush_idle_delay
        for i in range(3):
            if self.refresh_busy[i]:
                self.refresh_busy[i] -= 1
            if (out["o_tbl_refresh_valid"] >> i) & 1:
                self.refresh_log.append((bench.cycle, i, (out["o_tbl_refresh_bank"] >> i) & 1))
                self.refresh_busy[i] = self.refresh_cycles
        if out["o_p1_start_valid"]:
            self.start_p1(out["o_p1_start_tag"])
        if out["o_ego_start_valid"]:
            self.start_ego(out["o_ego_start_tag"])
        if out["o_p2_start_valid"]:
            self.start_p2(out["o_p2_start_tag"])

    def start_p1(self, tag):
        bench = self.bench
        frame = self.frames[tag]
        frame["p1_cycle"] = bench.cycle
        if "p1" in self.hang:
            self.busy["p1"] = 1 << 30
            return
        d = self.delay()
        self.busy["p1"] = d + 1
        err = self.err.get("p1", 0)
        bench.at(max(1, d // 2), i_rd_done_valid=1, i_rd_done_tag=tag)
        bench.at(max(1, d // 2) + 1, i_dfft_sat_valid=1, i_dfft_sat_tag=tag,
                 i_dfft_sat_count=frame["stat"].get("dfft_sat", 0))
        bench.at(d, i_cfar_stat_valid=1, i_cfar_stat=pack(
            P1_STAT_FIELDS, tag=tag, det_count=frame["stat"].get("det_count", 17),
            det_over=frame["stat"].get("det_over", 0)))
        bench.at(d + 1, i_p1_done_valid=1, i_p1_done_tag=tag, i_p1_done_err=err)

    def start_ego(self, tag):
        bench = self.bench
        frame = self.frames[tag]
        frame["ego_cycle"] = bench.cycle
        frame["ego_time"] = bench.out["o_ego_time"]
        if "ego" in self.hang:
            self.busy["ego"] = 1 << 30
            return
        d = self.delay()
        self.busy["ego"] = d
        ego = frame["stat"].get("ego", {"speed": 0x12345, "heading": 0x4000, "health": 0x1,
                                        "good": 1, "in_range": 1})
        bench.at(d, i_ego_valid=1, i_ego=pack(EGO_FIELDS, tag=tag, **ego))

    def start_p2(self, tag):
        bench = self.bench
        frame = self.frames[tag]
        frame["p2_cycle"] = bench.cycle
        frame["grid_restart"] = bench.out["o_grid_restart"]
        frame["frame_time"] = bench.out["o_frame_time"]
        if "p2" in self.hang:
            self.busy["p2"] = 1 << 30
            return
        d = self.delay()
        self.busy["p2"] = d + 2
        bench.at(d, i_p2_done_valid=1, i_p2_done_tag=tag, i_p2_done_err=self.err.get("p2", 0),
                 i_p2_stat=pack(P2_STAT_FIELDS, tag=tag))
        bench.at(d + 1, i_grid_done_valid=1, i_grid_done_tag=tag)
        bench.at(d + 2, i_out_done_valid=1, i_out_done_tag=tag,
                 i_out_done_err=self.err.get("out", 0),
                 i_list_count=frame["stat"].get("list_count", 5),
                 i_list_over=frame["stat"].get("list_over", 0))
