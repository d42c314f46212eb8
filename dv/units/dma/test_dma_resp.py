# =============================================================================
# test_dma_resp.py : record body errors and response time-out bounds
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.runner import common_files, ROOT, run
from dv.units.dma.test_dma import Bench, descriptor
from dv.units.dma.test_dma_soft import offer_record

RING = 0x10000
IMG, GRID, LIST = 0x20000, 0x40000, 0x60000
SLVERR, DECERR = 2, 3
STAMP_WRAP = 1 << 25
BURST_BEATS = 16

# FATAL rises in a cycle from h + T + 1 to h + T + 64. ctl registers the dma's
# level, so the level itself is seen from h + T to h + T + 63, and the bench
# asks for it after h + T as the lost-response case does.
FATAL_SPAN = 63


# =============================================================================
# Record body error
# =============================================================================
@cocotb.test()
async def test_record_body_error(dut):
    """A record whose body write fails ends with the error and leaves word 0 alone."""
    bench = Bench(dut, 71)
    await bench.start()
    for resp, index in ((SLVERR, 2), (DECERR, 5)):
        bench.slave.err_resp = resp
        failing = RING + 128 * index
        bench.slave.err_ranges = [(failing + 64, failing + 128)]
        bench.slave.write_bytes(failing, descriptor(1, IMG, GRID, LIST, 4))
        start = len(bench.slave.log)
        err = await bench.wait_for("o_rec_done_valid",
                                   hook=offer_record(bench, index, dict(seq=index)))
        assert err == 1, f"BRESP {resp} on the body not reported to ctl"

        # Word 0 is written only after an OKAY body, so the host still owns nothing new
        for _ in range(300):
            await bench.tick()
        aws = [e for e in bench.slave.log[start:] if e[1] == "aw"]
        assert [e[3] for e in aws] == [failing + 64], \
            f"BRESP {resp}: AW addresses {[hex(e[3]) for e in aws]}, expected the body only"
        word0 = int.from_bytes(bench.slave.read_bytes(failing, 4), "little")
        assert word0 == 1, f"BRESP {resp}: word 0 {word0:#x} after a failed body"
        assert int(dut.o_rec_ready.value) and int(dut.o_idle.value), "record writer not idle"

        # An error on word 0 itself is reported in the same way
        failing = RING + 128 * (index + 1)
        bench.slave.err_ranges = [(failing, failing + 16)]
        bench.slave.write_bytes(failing, descriptor(1, IMG, GRID, LIST, 4))
        err = await bench.wait_for("o_rec_done_valid",
                                   hook=offer_record(bench, index + 1, dict(seq=index + 1)))
        assert err == 1, f"BRESP {resp} on word 0 not reported to ctl"

        # The next record with OKAY responses completes as usual
        good = RING + 128 * (index + 2)
        bench.slave.err_ranges = []
        bench.slave.write_bytes(good, descriptor(1, IMG, GRID, LIST, 4))
        err = await bench.wait_for("o_rec_done_valid",
                                   hook=offer_record(bench, index + 2, dict(seq=index + 2)))
        assert err == 0
        word0 = int.from_bytes(bench.slave.read_bytes(good, 4), "little")
        assert word0 == 0b010, f"word 0 {word0:#x} of the record after the error"


# =============================================================================
# Response time-out
# =============================================================================
class Timed:
    """Cube client and AXI slave driven cycle by cycle, one burst at a time."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.cycle = 0
        self.fatal = []
        self.soft = []

    async def step(self, aw=None, w=None, ar=None, b=False, r=None, soft=0, timeout=None):
        """One cycle; returns the address handshakes seen in it."""
        d = self.dut
        await FallingEdge(d.i_clk)
        d.i_m_axi_awready.value = 1
        d.i_m_axi_wready.value = 1
        d.i_m_axi_arready.value = 1
        d.i_cube_aw_valid.value = int(aw is not None)
        if aw is not None:
            d.i_cube_aw.value = (aw << 4) | (BURST_BEATS - 1)
        d.i_cube_w_valid.value = int(w is not None)
        if w is not None:
            d.i_cube_w.value = (0xFFFF << 1) | int(w == BURST_BEATS - 1)
        d.i_cube_ar_valid.value = int(ar is not None)
        if ar is not None:
            d.i_cube_ar.value = (ar << 8) | ((BURST_BEATS - 1) << 4)
        d.i_m_axi_bvalid.value = int(b)
        d.i_m_axi_bid.value = 0
        d.i_m_axi_bresp.value = 0
        d.i_m_axi_rvalid.value = int(r is not None)
        d.i_m_axi_rid.value = 0
        d.i_m_axi_rresp.value = 0
        d.i_m_axi_rdata.value = 0
        d.i_m_axi_rlast.value = int(r == BURST_BEATS - 1)
        d.i_soft_reset.value = soft
        if timeout is not None:
            d.i_fatal_timeout.value = timeout
        await ReadOnly()
        taken = {}
        if int(d.o_m_axi_awvalid.value) and int(d.i_m_axi_awready.value):
            taken["aw"] = self.cycle
        if int(d.o_m_axi_arvalid.value) and int(d.i_m_axi_arready.value):
            taken["ar"] = self.cycle
        taken["aw_in"] = bool(aw is not None and int(d.o_cube_aw_ready.value))
        taken["w_in"] = bool(w is not None and int(d.o_cube_w_ready.value))
        taken["ar_in"] = bool(ar is not None and int(d.o_cube_ar_ready.value))
        if int(d.o_fatal.value):
            self.fatal.append(self.cycle)
        self.soft.append(soft)
        self.cycle += 1
        return taken

    async def idle(self, cycles, **kw):
        for _ in range(cycles):
            await self.step(**kw)

    async def issue(self, kind, addr=0x100000):
        """Hand one 16-beat burst to the cube client; return its bus handshake cycle."""
        handshake = None
        if kind == "w":
            aw_sent, beat = False, 0
            while handshake is None or beat < BURST_BEATS:
                got = await self.step(aw=None if aw_sent else addr,
                                      w=beat if beat < BURST_BEATS else None)
                aw_sent = aw_sent or got["aw_in"]
                beat += int(got["w_in"])
                handshake = got.get("aw", handshake)
        else:
            ar_sent = False
            while handshake is None:
                got = await self.step(ar=None if ar_sent else addr)
                ar_sent = ar_sent or got["ar_in"]
                handshake = got.get("ar")
        return handshake

    async def answer(self, kind, when, soft_until=None):
        """Give the burst's response so that its B or last R beat falls in cycle `when`."""
        first = when - (0 if kind == "w" else BURST_BEATS - 1)
        assert first > self.cycle, "response scheduled in the past"
        while self.cycle < first:
            await self.step(soft=int(soft_until is not None and self.cycle <= soft_until))
        if kind == "w":
            await self.step(b=True, soft=int(soft_until is not None))
        else:
            for beat in range(BURST_BEATS):
                await self.step(r=beat, soft=int(soft_until is not None))
        while soft_until is not None and self.cycle <= soft_until:
            await self.step(soft=1)


def check_window(fatal, h, timeout, answered, what):
    """FATAL for a burst from h answered in cycle `answered` (None: never)."""
    early = [c for c in fatal if h <= c <= h + timeout]
    assert not early, f"{what}: FATAL at +{early[0] - h} for T = {timeout}"
    late = answered is None or answered > h + timeout
    seen = [c for c in fatal if h + timeout < c <= h + timeout + FATAL_SPAN]
    if late:
        assert seen, f"{what}: answered at +{answered - h if answered else None}, " \
            f"no FATAL by +{timeout + FATAL_SPAN}"
    else:
        assert not seen and not [c for c in fatal if c > h], \
            f"{what}: answered at +{answered - h}, FATAL at +{(seen or fatal)[-1] - h}"


@cocotb.test()
async def test_timeout_bounds(dut):
    """A response at h + T sets no FATAL; one at h + T + 1 or later sets it by h + T + 64."""
    bench = Bench(dut, 79)
    await bench.start()
    timed = Timed(bench)
    rng = random.Random(83)
    timeout = 40
    await timed.idle(4, timeout=timeout)

    # Each offset twice per direction, from handshakes at random scan phases
    cases = [(kind, k) for kind in ("w", "r") for k in (0, 1, 2, 3, 5, 0, 1, 2, 3, 9)]
    rng.shuffle(cases)
    for kind, k in cases:
        await timed.idle(rng.randint(1, 23))
        timed.fatal = []
        h = await timed.issue(kind)
        await timed.answer(kind, h + timeout + k)
        await timed.idle(timeout + 80)
        check_window(timed.fatal, h, timeout, h + timeout + k, f"{kind} burst, response at h+T+{k}")

    # Stamps that straddle the wrap of the 25-bit cycle counter. The counter is
    # preset so that the wrap falls between the handshake and the response.
    for kind, k in (("w", 0), ("w", 1), ("r", 0), ("r", 1), ("w", 3), ("r", 3)):
        await FallingEdge(dut.i_clk)
        dut.now_r.value = STAMP_WRAP - 10 - rng.randint(0, 15)
        timed.fatal = []
        h = await timed.issue(kind)
        await timed.answer(kind, h + timeout + k)
        await timed.idle(timeout + 80)
        check_window(timed.fatal, h, timeout, h + timeout + k,
                     f"{kind} burst across the counter wrap, response at h+T+{k}")


@cocotb.test()
async def test_timeout_disabled_and_raised(dut):
    """FATAL_TIMEOUT 0 times nothing; a value written later times bursts from their start."""
    bench = Bench(dut, 89)
    await bench.start()
    timed = Timed(bench)
    await timed.idle(4, timeout=0)

    # Disabled: late responses and a long wait set nothing
    for kind in ("w", "r"):
        timed.fatal = []
        h = await timed.issue(kind)
        await timed.answer(kind, h + 700)
        await timed.idle(100)
        assert not timed.fatal, f"{kind} burst: FATAL with FATAL_TIMEOUT 0"

    # A burst that has waited 300 cycles when T = 100 is written is late at once
    for kind in ("w", "r"):
        timed.fatal = []
        h = await timed.issue(kind)
        await timed.idle(300 - (timed.cycle - h))
        written = timed.cycle
        await timed.step(timeout=100)
        await timed.idle(80)
        assert timed.fatal and written < timed.fatal[0] <= written + FATAL_SPAN + 1, \
            f"{kind} burst: FATAL {timed.fatal[:1]} after T written in cycle {written}"
        await timed.step(timeout=0)
        await timed.answer(kind, timed.cycle + 20)
        await timed.idle(40)


@cocotb.test()
async def test_timeout_drained_response(dut):
    """A late response drained by a soft reset sets no FATAL after the reset ends."""
    bench = Bench(dut, 97)
    await bench.start()
    timed = Timed(bench)
    timeout = 50
    await timed.idle(4, timeout=timeout)
    for kind in ("w", "r", "w", "r"):
        h = await timed.issue(kind)
        await timed.idle(timeout + 70 - (timed.cycle - h))
        assert timed.fatal, f"{kind} burst: no FATAL before the soft reset"

        # ctl drops its soft reset two cycles after the last response at the
        # earliest, and takes the dma's level from then on
        timed.fatal = []
        timed.soft = []
        first = timed.cycle
        response = first + 10 + BURST_BEATS
        await timed.answer(kind, response, soft_until=response + 1)
        await timed.idle(100)
        unmasked = [first + i for i, soft in enumerate(timed.soft)
                    if not soft and first + i in timed.fatal]
        assert not unmasked, f"{kind} burst answered in the drain: FATAL at " \
            f"+{unmasked[0] - response} after its response, outside the soft reset"


def test_dma_resp():
    files = [f for f in common_files()] + [
        ROOT / "rtl" / "tdbs_dma_age.sv",
        ROOT / "rtl" / "tdbs_dma_wr.sv",
        ROOT / "rtl" / "tdbs_dma_rd.sv",
        ROOT / "rtl" / "tdbs_dma_wbuf.sv",
        ROOT / "rtl" / "tdbs_dma_out.sv",
        ROOT / "rtl" / "tdbs_dma_ring.sv",
        ROOT / "rtl" / "tdbs_dma.sv",
    ]
    run("tdbs_dma", name="tdbs_dma_resp", sources=files)
