# =============================================================================
# test_p1_flush_ready.py : dfft and dbf input ready around a flush
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly

from dv.common.tb import reset, start_clock
from dv.units.dbf import dbf_bench
from dv.units.dbf.dbf_bench import AW_FIELDS, DET_FIELDS, TBL_FIELDS, W_FIELDS
from dv.units.dbf.dbf_bench import cplx_word, pack, unpack
from dv.units.p1.test_p1 import Frame, P1Bench, fmt_dop, hann_window, random_window

FLUSH = "i_flush"
SOFT = "i_soft_reset"
WATCHDOG = 60_000
FRAME_LIMIT = 20_000
QUIET = 2_000
SETTLE = 30


def first_difference(name, got, expected, fmt=str):
    if got == expected:
        return None
    for index, (g, e) in enumerate(zip(got, expected)):
        if g != e:
            return f"{name} {index} of {len(expected)}: seen {fmt(g)}, expected {fmt(e)}"
    return f"{name}: {len(got)} seen, {len(expected)} expected"


def ready_errors(trace, baseline, start, length, offered=None):
    """Ready against the flush table: cycle 0 as without the flush, low from 1 to n."""
    errors = []
    if trace[start] != baseline[start]:
        errors.append(f"ready {trace[start]} in cycle 0, {baseline[start]} without the flush")
    high = [k - start for k in range(start + 1, start + length + 1) if trace[k]]
    if high:
        errors.append(f"ready high in cycles {high[:6]} (n = {length})")
    if offered is not None:
        idle = [k - start for k in range(start, start + length + 1) if not offered[k]]
        if idle:
            errors.append(f"bench offered nothing in cycles {idle[:6]}")
    return errors


# =============================================================================
# dfft column input (tb_p1: dfft and cfar)
# =============================================================================
class DfftFlush:
    """Frame A is cut by a flush or soft reset, and frame B follows at once.

    A beat is offered in every cycle from the start of frame A until frame B
    has been taken: frame A's next beat up to cycle 0 of the flush, then
    frame B's beats from cycle 1. When the beat of cycle 0 is refused, the
    valid drops from cycle 1 to cycle n instead, because the dfft requires a
    refused beat to be held and a flushed cube offers none. Output stalls
    follow a fixed pattern, so a run without the flush gives the ready that
    cycle 0 must show.
    """

    def __init__(self, dut, seed=31):
        self.dut = dut
        rng = random.Random(seed)
        self.bench = P1Bench(dut, rng)
        self.windows = (random_window(rng), hann_window())
        self.frame_a = Frame(rng, 0, 32, 1, 0x1F, 0, 1, 18, 0x300, 0x300)
        self.frame_b = Frame(rng, 1, 32, 1, 0x0F, 1, 2, 12, 0x200, 0x180)
        self.dop_ready = [rng.random() < 0.85 for _ in range(WATCHDOG)]
        self.dec_ready = [rng.random() < 0.9 for _ in range(WATCHDOG)]
        self.expected = None
        self.baseline = None
        self.last_a = None

    async def start(self):
        await self.bench.start()
        await self.restart()
        self.bench.set_frame_ctx(self.frame_a)
        self.bench.set_frame_ctx(self.frame_b)
        self.expected = self.frame_b.expected(self.bench.windows)

    async def restart(self):
        dut = self.dut
        for name in (SOFT, FLUSH, "i_col_valid", "i_dbf_ready", "i_dec_ready"):
            getattr(dut, name).value = 0
        await reset(dut)
        await FallingEdge(dut.i_clk)
        for bank, values in enumerate(self.windows):
            await self.bench.load_window(bank, values)
        for _ in range(4):
            await FallingEdge(dut.i_clk)

    def item_at(self, cycle, start, pos, items_a):
        if start is None or cycle < start:
            return items_a[pos] if pos < len(items_a) else None
        # frame A has ended: any beat will do in cycle 0, it is discarded
        return items_a[pos] if pos < len(items_a) else items_a[-1]

    async def run(self, start=None, length=0, signal=FLUSH, limit=None):
        """One run from reset; start None records the baseline up to `limit`."""
        bench = self.bench
        dut = self.dut
        await self.restart()
        items_a = self.frame_a.inputs()
        items_b = self.frame_b.inputs()
        pos_a = pos_b = 0
        trace, offered = [], []
        dops, decs, sats, stats = [], [], [], []
        taken_in_flush = []
        refused = False
        driven = ()
        last_output = 0
        exp_dops, exp_decs, exp_sat, exp_stat = self.expected
        after = None if start is None else start + length + 1
        cycle = 0
        settle = SETTLE
        complete = False
        while True:
            if start is None and cycle >= limit:
                break
            if after is not None and len(decs) >= len(exp_decs) and len(stats) >= 1:
                settle -= 1
                complete = settle == 0
                if complete:
                    break
            if cycle >= WATCHDOG or (pos_b == len(items_b) and cycle - last_output > QUIET):
                break
            flushing = start is not None and start <= cycle < start + length
            dut.i_flush.value = int(flushing and signal == FLUSH)
            dut.i_soft_reset.value = int(flushing and signal == SOFT)
            if start is not None and cycle > start:
                item = items_b[pos_b] if pos_b < len(items_b) else None
                if refused and cycle <= start + length:
                    item = None
            else:
                item = self.item_at(cycle, start, pos_a, items_a)
            if item != driven:
                bench.drive_input(item)
                driven = item
            dut.i_dbf_ready.value = int(self.dop_ready[cycle])
            dut.i_dec_ready.value = int(self.dec_ready[cycle])

            await ReadOnly()
            ready = int(dut.o_col_ready.value)
            trace.append(ready)
            offered.append(item is not None)
            fire = item is not None and ready
            dop = dec = None
            if self.dop_ready[cycle] and int(dut.o_dop_valid.value) and int(dut.o_cfar_ready.value):
                dop = bench.read_dop()
            if self.dec_ready[cycle] and int(dut.o_dec_valid.value):
                dec = bench.read_dec()
            sat = stat = None
            if int(dut.o_sat_valid.value):
                sat = (int(dut.o_sat_tag.value), int(dut.o_sat_count.value))
            if int(dut.o_stat_valid.value):
                stat = (int(dut.o_stat_tag.value), int(dut.o_stat_det_count.value),
                        int(dut.o_stat_det_over.value))

            if fire:
                if start is not None and cycle > start:
                    if cycle <= start + length:
                        taken_in_flush.append(cycle - start)
                    pos_b += 1
                else:
                    pos_a += 1
                    if pos_a == len(items_a) and self.last_a is None and start is None:
                        self.last_a = cycle
            refused = refused or (cycle == start and not fire)
            if after is not None and cycle >= after:
                for value, store in ((dop, dops), (dec, decs), (sat, sats), (stat, stats)):
                    if value is not None:
                        store.append(value)
                        last_output = cycle
            await FallingEdge(dut.i_clk)
            cycle += 1

        bench.drive_input(None)
        dut.i_flush.value = 0
        dut.i_soft_reset.value = 0
        if start is None:
            self.baseline = trace
            return []

        errors = ready_errors(trace, self.baseline, start, length,
                              None if refused else offered)
        if taken_in_flush:
            errors.append(f"beats taken in flush cycles {taken_in_flush[:6]}")
        if not complete:
            errors.append(f"frame B incomplete in cycle {cycle}: {pos_b} of {len(items_b)} "
                          f"beats taken, {len(decs)} decisions")
        for error in (first_difference("Doppler sample", dops, exp_dops, fmt_dop),
                      first_difference("decision", decs, exp_decs),
                      first_difference("sat report", sats, [exp_sat]),
                      first_difference("stat report", stats, [exp_stat])):
            if error:
                errors.append(error)
        rise = next((k - start for k in range(start + 1, len(trace)) if trace[k]), None)
        self.dut._log.info(f"{signal[2:]} {length} at cycle {start}: ready {trace[start]} in "
                           f"cycle 0, high again in cycle {rise}, {len(errors)} errors")
        return errors


async def dfft_sweep(dut, cases, signal=FLUSH, near_end=(), ready_before=1):
    """Run (offset, length) cases whose cycle 0 has ready_before in the baseline.

    Offsets in near_end count from frame A's last beat.
    """
    run = DfftFlush(dut)
    await run.start()
    await run.run(limit=12_000)
    assert run.last_a is not None, "frame A not taken in the baseline"
    cases = [(offset, length) for offset, length in cases]
    cases += [(run.last_a + offset, length) for offset, length in near_end]
    cases = [case for case in cases if run.baseline[case[0]] == ready_before]
    assert len(cases) >= 2, f"only {len(cases)} cases with ready {ready_before} in cycle 0"
    failures = []
    for offset, length in cases:
        errors = await run.run(offset, length, signal)
        if errors:
            failures.append(f"{signal[2:]} of {length} at cycle {offset}: " + "; ".join(errors))
    for line in failures:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {len(cases)} cases failed: {failures[0]}"


# Column 0 of frame A is offered in cycles 0 to 511. Ready is high there and
# first drops in cycle 553, when output stalls begin to hold the input back.
SWEEP = [(k, 1) for k in list(range(0, 3)) + list(range(508, 516)) + list(range(556, 580))]
LENGTHS = ([(k, 2) for k in range(509, 512)] + [(k, 5) for k in (511, 700)] + [(1300, 40)]
           + [(k, 2) for k in range(556, 562)] + [(572, 3), (573, 5)])
SOFT_CASES = [(510, 1), (511, 1), (512, 4), (900, 1), (560, 1), (561, 1), (572, 1), (573, 4)]
NEAR_END = [(-1, 1), (0, 1), (1, 1), (25, 1), (3, 5)]


@cocotb.test()
async def dfft_flush_sweep(dut):
    """One-cycle flushes at every cycle of three windows of frame A and near its end."""
    await dfft_sweep(dut, SWEEP, near_end=NEAR_END)


@cocotb.test()
async def dfft_flush_lengths(dut):
    """Flushes of 2, 5 and 40 cycles."""
    await dfft_sweep(dut, LENGTHS)


@cocotb.test()
async def dfft_soft_reset(dut):
    """Soft resets of 1 to 4 cycles in mid-frame and while the last column drains."""
    await dfft_sweep(dut, SOFT_CASES, signal=SOFT, near_end=[(2, 1), (30, 4)])


@cocotb.test()
async def dfft_ready_low_before(dut):
    """The same cases where ready is low in cycle 0, so the beat offered there is refused.
    The bench then drops its valid from cycle 1, as the cube does."""
    await dfft_sweep(dut, SWEEP + LENGTHS, ready_before=0)
    await dfft_sweep(dut, SOFT_CASES, signal=SOFT, ready_before=0)


# =============================================================================
# dbf decision input (tb_dbf: decisions driven directly)
# =============================================================================
class DbfFlush:
    """Frame A is cut while its decisions are offered, and frame B follows.

    Frame A's decision and Doppler sample are offered up to cycle 0. Both
    valids are low from cycle 1 to cycle n, because cfar and dfft are flushed
    over those cycles, and a decision offered there would have to be held
    and would be taken as a stale one in cycle n + 1. Frame B's samples start
    in cycle n + 1 and its decisions follow its column ends.
    """

    def __init__(self, dut, seed=41):
        self.dut = dut
        rng = random.Random(seed)
        self.seed = seed
        self.frame_a = dbf_bench.Frame(rng, tag=1, n_tx=1, n_l=32, cal_bank=0)
        self.frame_b = dbf_bench.Frame(rng, tag=2, n_tx=1, n_l=32, cal_bank=1,
                                       cmap_base=0x00_4000_0000)
        self.baseline = None
        self.dec_offered = None
        self.column_ends = []

    async def start(self):
        dut = self.dut
        start_clock(dut)
        for name in ("i_soft_reset", "i_flush", "i_tbl_wr_valid", "i_tbl_wr",
                     "i_tbl_refresh_valid", "i_tbl_refresh_bank", "i_dop_valid", "i_dop",
                     "i_dec_valid", "i_dec", "i_cm_aw_ready", "i_cm_w_ready", "i_cm_b_valid",
                     "i_cm_b_resp", "i_det_ready"):
            getattr(dut, name).value = Immediate(0)
        contexts = [{name: 0 for name in dbf_bench.CTX_WIDTHS} for _ in range(dbf_bench.NUM_CTX)]
        for frame in (self.frame_a, self.frame_b):
            contexts[frame.tag] = frame.ctx_fields()
        for name, width in dbf_bench.CTX_WIDTHS.items():
            value = 0
            for tag in reversed(range(dbf_bench.NUM_CTX)):
                value = (value << width) | contexts[tag][name]
            getattr(dut, "i_ctx_" + name).value = value

    async def restart(self):
        dut = self.dut
        for name in (SOFT, FLUSH, "i_dop_valid", "i_dec_valid", "i_cm_aw_ready", "i_cm_w_ready",
                     "i_cm_b_valid", "i_det_ready"):
            getattr(dut, name).value = 0
        await reset(dut, cycles=5)
        await FallingEdge(dut.i_clk)
        for frame in (self.frame_a, self.frame_b):
            for index, (re, im) in enumerate(frame.cfg.calibration):
                dut.i_tbl_wr_valid.value = 1
                dut.i_tbl_wr.value = pack(TBL_FIELDS, {"sel": dbf_bench.TBL_CAL,
                                                       "bank": frame.cal_bank, "index": index,
                                                       "data": cplx_word(re, im)})
                await FallingEdge(dut.i_clk)
        dut.i_tbl_wr_valid.value = 0
        for _ in range(4):
            await FallingEdge(dut.i_clk)

    async def run(self, start=None, length=0, signal=FLUSH, limit=None, until_idle=False):
        dut = self.dut
        await self.restart()
        rng = random.Random(self.seed)
        samples = self.frame_a.samples()
        decisions = []
        dop_pos = dec_pos = 0
        frame = self.frame_a
        trace, offered = [], []
        mem, aw_fifo, b_pending = {}, [], []
        w_burst = None
        errors = []
        detections, done = [], []
        end = None if start is None else start + length
        cycle = 0
        settle = SETTLE
        while True:
            if start is None and cycle >= limit:
                break
            if end is not None and cycle >= end + FRAME_LIMIT:
                errors.append(f"frame B incomplete in cycle {cycle}: {dop_pos} of "
                              f"{len(samples)} samples, {dec_pos} decisions, p1_done {done}")
                break
            if done and frame is self.frame_b and not b_pending and w_burst is None:
                settle -= 1
                if settle == 0:
                    break
            if end is not None and cycle == end and until_idle and not int(dut.o_idle.value):
                end += 1
            flushing = end is not None and start <= cycle < end
            dut.i_flush.value = int(flushing and signal == FLUSH)
            dut.i_soft_reset.value = int(flushing and signal == SOFT)
            if end is not None and cycle == end + 1:
                frame = self.frame_b
                samples = self.frame_b.samples()
                decisions = []
                dop_pos = dec_pos = 0

            # producers are flushed from cycle 1 to cycle n
            quiet = end is not None and start < cycle <= end
            dop_valid = dop_pos < len(samples) and not quiet
            dut.i_dop_valid.value = int(dop_valid)
            if dop_valid:
                dut.i_dop.value = samples[dop_pos][0]
            dec_valid = dec_pos < len(decisions) and not quiet
            dut.i_dec_valid.value = int(dec_valid)
            if dec_valid:
                dut.i_dec.value = decisions[dec_pos]
            aw_ready = rng.random() < 0.7
            w_open = w_burst is not None or bool(aw_fifo)
            w_ready = w_open and rng.random() < 0.8
            det_ready = rng.random() < 0.8
            b_valid = bool(b_pending) and b_pending[0] <= cycle
            dut.i_cm_aw_ready.value = int(aw_ready)
            dut.i_cm_w_ready.value = int(w_ready)
            dut.i_cm_b_valid.value = int(b_valid)
            dut.i_cm_b_resp.value = 0
            dut.i_det_ready.value = int(det_ready)

            await ReadOnly()
            ready = int(dut.o_dec_ready.value)
            trace.append(ready)
            offered.append(dec_valid)
            if dop_valid and int(dut.o_dop_ready.value):
                _, column = samples[dop_pos]
                dop_pos += 1
                if column is not None and (end is None or cycle < start or cycle > end):
                    decisions += frame.decisions(frame.rows_after_column(column))
                    if start is None:
                        self.column_ends.append(cycle)
            if dec_valid and ready:
                dec_pos += 1
            if aw_ready and int(dut.o_cm_aw_valid.value):
                aw = unpack(AW_FIELDS, int(dut.o_cm_aw.value))
                if aw["len"] != 15 or aw["addr"] % 256:
                    errors.append(f"AW {aw['addr']:#x} length {aw['len'] + 1}")
                aw_fifo.append(aw["addr"])
            if w_ready and int(dut.o_cm_w_valid.value):
                if w_burst is None:
                    w_burst = [aw_fifo.pop(0), 0]
                w = unpack(W_FIELDS, int(dut.o_cm_w.value))
                addr = w_burst[0] + 16 * w_burst[1]
                for byte in range(16):
                    if w["strb"] >> byte & 1:
                        mem[addr + byte] = (w["data"] >> (8 * byte)) & 0xFF
                if w["strb"] not in (0, 0xFFFF):
                    errors.append(f"partial strobes {w['strb']:#06x} at {addr:#x}")
                w_burst[1] += 1
                if w["last"] != (w_burst[1] == 16):
                    errors.append(f"WLAST {w['last']} on beat {w_burst[1]} at {w_burst[0]:#x}")
                if w_burst[1] == 16:
                    b_pending.append(cycle + rng.randint(5, 60))
                    w_burst = None
            if b_valid:
                b_pending.pop(0)
            if det_ready and int(dut.o_det_valid.value) and (end is None or cycle > end):
                det = unpack(DET_FIELDS, int(dut.o_det.value))
                detections.append((det["tag"], det["range_bin"], det["dop"], det["word"],
                                   det["last"]))
            if int(dut.o_p1_done_valid.value):
                done.append((int(dut.o_p1_done_tag.value), int(dut.o_p1_done_err.value)))
            await FallingEdge(dut.i_clk)
            cycle += 1

        dut.i_flush.value = 0
        dut.i_soft_reset.value = 0
        dut.i_dop_valid.value = 0
        dut.i_dec_valid.value = 0
        if start is None:
            self.baseline = trace
            self.dec_offered = offered
            return []

        length = end - start
        errors += ready_errors(trace, self.baseline, start, length)
        if not offered[start]:
            errors.append("bench offered no decision in cycle 0")
        if done != [(self.frame_b.tag, 0)]:
            errors.append(f"p1_done {done}, expected [({self.frame_b.tag}, 0)]")
        wrong = []
        base = self.frame_b.cfg.cmap_base
        for r in range(self.frame_b.n_r):
            for d in range(self.frame_b.n_d):
                addr = base + 4 * (r * self.frame_b.n_d + d)
                seen = [mem.get(addr + i) for i in range(4)]
                want = int(self.frame_b.words[r, d]) & 0xFFFFFFFF
                if None in seen or sum(b << (8 * i) for i, b in enumerate(seen)) != want:
                    wrong.append((r, d))
        if wrong:
            r, d = wrong[0]
            errors.append(f"{len(wrong)} cell words of frame B wrong, first ({r}, {d})")
        want_dets = [x + (0,) for x in self.frame_b.expected_detections()]
        if want_dets:
            want_dets[-1] = want_dets[-1][:4] + (1,)
        error = first_difference("detection", detections, want_dets)
        if error:
            errors.append(error)
        rise = next((k - start for k in range(start + 1, len(trace)) if trace[k]), None)
        self.dut._log.info(f"{signal[2:]} {length} at cycle {start}: ready {trace[start]} in "
                           f"cycle 0, high again in cycle {rise}, {len(errors)} errors")
        return errors


async def dbf_sweep(dut, cases, signal=FLUSH):
    """Cases (column, offset, length, until_idle): the flush starts `offset` cycles after
    the first decision of that column's end is offered in the baseline run."""
    run = DbfFlush(dut)
    await run.start()
    await run.run(limit=2600)
    assert len(run.column_ends) >= 3, f"column ends in the baseline: {run.column_ends}"
    failures = []
    for column, offset, length, until_idle in cases:
        first = run.column_ends[column] + 1
        start = first + offset
        if not all(run.dec_offered[first:start + 1]):
            failures.append(f"case ({column}, {offset}) offers no decision at its start")
            continue
        errors = await run.run(start, length, signal, until_idle=until_idle)
        if errors:
            failures.append(f"{signal[2:]} of {length} at {offset} after column {column} "
                            f"(cycle {start}): " + "; ".join(errors))
    for line in failures:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {len(cases)} cases failed: {failures[0]}"


# Column 0's decisions are refused for about 30 cycles after they are first
# offered, then taken one a cycle. Its first cell-map burst is sent about 95
# to 115 cycles after that first offer. Column 1's decisions are taken at once.
@cocotb.test()
async def dbf_flush_sweep(dut):
    """One-cycle flushes over windows where decisions are refused, start to be
    taken, are taken back to back and while a cell-map burst is sent."""
    offsets = [(0, k) for k in [0, 1, 2] + list(range(27, 37)) + [60, 95, 98, 100, 101, 104]]
    offsets += [(1, k) for k in list(range(0, 8)) + [100, 200]]
    await dbf_sweep(dut, [(column, k, 1, False) for column, k in offsets])


@cocotb.test()
async def dbf_flush_lengths(dut):
    """Flushes of 2 and 6 cycles, and flushes held until dbf is idle."""
    cases = [(0, k, 2, False) for k in (29, 30, 31, 32)] + [(1, k, 2, False) for k in (0, 1, 50)]
    cases += [(0, 26, 6, False), (0, 31, 6, False), (0, 90, 6, False), (1, 3, 6, False)]
    cases += [(0, 104, 2, False), (0, 31, 1, True), (0, 104, 1, True), (1, 10, 1, True)]
    await dbf_sweep(dut, cases)


@cocotb.test()
async def dbf_soft_reset(dut):
    """Soft resets of 1 and 4 cycles while decisions are offered."""
    cases = [(0, 2, 1, False), (0, 30, 1, False), (0, 31, 1, False), (1, 5, 1, False),
             (0, 104, 1, False), (0, 28, 4, False), (1, 40, 4, False), (1, 60, 1, True)]
    await dbf_sweep(dut, cases, signal=SOFT)


# =============================================================================
# pytest entry
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
DFFT_RTL = ["rtl/tdbs_dfft_twiddle_rom.sv", "rtl/tdbs_dfft_stage.sv", "rtl/tdbs_dfft_window.sv",
            "rtl/tdbs_dfft_out.sv", "rtl/tdbs_dfft.sv", "rtl/tdbs_cfar.sv",
            "rtl/tdbs_cfar_order.sv"]
DBF_RTL = ["rtl/tdbs_dbf_pkg.sv", "rtl/tdbs_dbf_quarter_rom.sv", "rtl/tdbs_dbf_cal.sv",
           "rtl/tdbs_dbf_front.sv", "rtl/tdbs_dbf_beam.sv", "rtl/tdbs_dbf_beam_acc.sv",
           "rtl/tdbs_dbf_beam_rotate.sv", "rtl/tdbs_dbf_beam_power.sv", "rtl/tdbs_dbf_beam_log.sv",
           "rtl/tdbs_dbf_beam_peak.sv", "rtl/tdbs_dbf_pick.sv",
           "rtl/tdbs_dbf_cmw.sv", "rtl/tdbs_dbf_merge.sv", "rtl/tdbs_dbf.sv"]
BENCHES = {
    "dfft": ("tb_p1", DFFT_RTL, ROOT / "dv/units/p1/tb_p1.sv",
             ["dfft_flush_sweep", "dfft_flush_lengths", "dfft_soft_reset",
              "dfft_ready_low_before"]),
    "dbf": ("tb_dbf", DBF_RTL, ROOT / "dv/units/dbf/tb_dbf.sv",
            ["dbf_flush_sweep", "dbf_flush_lengths", "dbf_soft_reset"]),
}
SEED = 5127


def run_bench(unit):
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    top, rtl, harness, cases = BENCHES[unit]
    build = ROOT / "build" / "p1_flush" / unit
    sources = common_files() + [ROOT / f for f in rtl] + [harness]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel=top, build_dir=build,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel=top, test_module="dv.units.p1.test_p1_flush_ready",
                       build_dir=build, test_dir=build, seed=SEED,
                       testcase=os.environ.get("P1_FLUSH_TESTCASE") or cases,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(build / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} {unit} flush tests failed"


def test_dfft_flush_ready():
    run_bench("dfft")


def test_dbf_flush_ready():
    run_bench("dbf")
