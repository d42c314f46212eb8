# =============================================================================
# test_dbf.py : tdbs_dbf unit tests
# =============================================================================

import os
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock

from dv.units.dbf.dbf_bench import DEC_FIELDS, Bench, Frame, float_beamformer, unpack

FRAME_LIMIT = 400_000
SINE_BOUND = 24
FLOAT_BOUND = 6

# Four channels alone reach the sine bound only from 26 dB per channel
SNR_DB = {1: 26.0, 2: 20.0, 3: 20.0}


async def start(dut, seed, **kw):
    cocotb.start_soon(Clock(dut.i_clk, 3, unit="ns").start())
    bench = Bench(dut, seed, **kw)
    bench.init_signals()
    await bench.reset()
    return bench


async def run_frames(bench, frames):
    for frame in frames:
        bench.load_frame(frame)
    await bench.run_until(lambda: len(bench.done) == len(frames), FRAME_LIMIT * len(frames),
                          "p1_done")
    for _ in range(20):
        await bench.tick()


def check(bench, frames, log):
    bad = 0
    for frame in frames:
        bad += bench.check_frame(frame, log)
    assert [d[:2] for d in bench.done] == [(f.tag, 0) for f in frames], bench.done
    assert not bench.errors, bench.errors[:10]
    assert bench.aw_count == bench.b_count
    assert bench.w_waited == 0, f"W waited {bench.w_waited} cycles on a granted burst"
    assert bench.idle, "o_idle low after the frames"
    assert bad == 0, f"{bad} mismatches"


def check_bound(frame, log):
    """Section 8.9 bound against truth, and the fixed-point path against NumPy."""
    sigma, alias = frame.truth
    n_tx = frame.cfg.n_tx
    want_alias = alias if n_tx == 3 else (alias % 2 if n_tx == 2 else 0 * alias)
    float_sine, float_alias = float_beamformer(frame)
    float_err = np.abs(float_sine - 1024 * sigma)
    assert np.all(float_alias == want_alias), "float beamformer alias"
    assert float_err.max() <= SINE_BOUND, f"float beamformer sine error {float_err.max():.1f}"
    err = np.abs(frame.sine - 1024 * sigma)
    fixed_err = np.abs(frame.sine - float_sine)
    wrong = np.count_nonzero(frame.alias != want_alias)
    log.info("N_tx %d: max sine error %.1f LSB (float %.1f, fixed to float %.1f), "
             "%d wrong aliases", n_tx, err.max(), float_err.max(), fixed_err.max(), wrong)
    assert err.max() <= SINE_BOUND, f"sine error {err.max():.1f} LSB"
    assert fixed_err.max() <= FLOAT_BOUND, f"fixed to float {fixed_err.max():.1f} LSB"
    assert wrong == 0, f"{wrong} wrong alias hypotheses"


# =============================================================================
# Tests
# =============================================================================
async def frames_for(dut, n_tx, n_l, seed, **kw):
    bench = await start(dut, seed, **kw)
    rng = bench.rng
    random_frame = Frame(rng, tag=1, n_tx=n_tx, n_l=n_l, cal_bank=0)
    target_frame = Frame(rng, tag=2, n_tx=n_tx, n_l=n_l, cal_bank=1, unit_cal=True,
                         targets=True, cmap_base=0x00_8000_0000, snr_db=SNR_DB[n_tx])
    check_bound(target_frame, dut._log)
    frames = [random_frame, target_frame]
    await run_frames(bench, frames)
    check(bench, frames, dut._log)


@cocotb.test()
async def test_ntx1(dut):
    await frames_for(dut, 1, 32, 11)


@cocotb.test()
async def test_ntx2(dut):
    await frames_for(dut, 2, 40, 12, p_dec=0.3, p_w=0.4)


@cocotb.test()
async def test_ntx3(dut):
    await frames_for(dut, 3, 32, 13, p_dop=0.6)


@cocotb.test()
async def test_mode_change(dut):
    """Back-to-back frames of different TX counts and sizes, no idle between."""
    bench = await start(dut, 14, p_aw=0.3)
    rng = bench.rng
    frames = [Frame(rng, tag=3, n_tx=3, n_l=33, cal_bank=0),
              Frame(rng, tag=0, n_tx=1, n_l=32, cal_bank=1, cmap_base=0x01_0000_0100),
              Frame(rng, tag=1, n_tx=2, n_l=32, cal_bank=0, cmap_base=0x02_0000_0000)]
    # frames on one bank share its table
    frames[2].cfg.calibration = list(frames[0].cfg.calibration)
    frames[2]._expect()
    await run_frames(bench, frames)
    check(bench, frames, dut._log)


@cocotb.test()
async def test_flush(dut):
    """Flush in mid-frame, then a clean frame."""
    bench = await start(dut, 15, p_w=0.3, b_latency=(50, 200))
    rng = bench.rng
    dropped = Frame(rng, tag=2, n_tx=2, n_l=32, cal_bank=0)
    bench.load_frame(dropped)
    await bench.run_until(lambda: bench.aw_count >= 6 and bench.w_burst is not None,
                          FRAME_LIMIT, "cell-map traffic")
    bench.flush = 1
    aw_at_flush = bench.aw_count
    for _ in range(50):
        await bench.tick()
    await bench.run_until(lambda: bench.idle and not bench.b_pending and not bench.aw_fifo
                          and bench.w_burst is None, 20_000, "idle under flush")
    assert bench.aw_count - aw_at_flush <= 1, "new bursts during the flush"
    assert bench.aw_count == bench.b_count
    for _ in range(10):
        await bench.tick()
    bench.flush = 0
    assert not bench.done, "p1_done for a flushed frame"
    bench.drop_traffic()
    dut._log.info("flush: %d strobe-off beats", bench.strobe_off_beats)
    bench.mem = {}
    clean = Frame(rng, tag=3, n_tx=3, n_l=32, cal_bank=1)
    await run_frames(bench, [clean])
    check(bench, [clean], dut._log)


@cocotb.test()
async def test_flush_cycle_decision(dut):
    """A decision taken in the flush cycle is discarded. Ready is low from the next cycle
    until the cycle after the flush ends, and a clean frame follows."""
    bench = await start(dut, 19)
    rng = bench.rng
    dropped = Frame(rng, tag=1, n_tx=2, n_l=32, cal_bank=0)
    bench.load_frame(dropped)
    await bench.run_until(lambda: bench.dec_fire and bench.dec_pos >= 40, FRAME_LIMIT,
                          "a decision taken")
    # the decision of this cycle is taken in the flush's first cycle
    bench.flush = 1
    dut.i_flush.value = 1
    await bench.tick()
    for _ in range(20):
        assert not int(dut.o_dec_ready.value), "ready high during the flush"
        await bench.tick()
    await bench.run_until(lambda: bench.idle and not bench.b_pending and not bench.aw_fifo
                          and bench.w_burst is None, 20_000, "idle under flush")
    bench.flush = 0
    await bench.tick()
    assert not int(dut.o_dec_ready.value), "ready high in the cycle after the flush"
    assert not bench.done, "p1_done for a flushed frame"
    bench.drop_traffic()
    bench.mem = {}
    clean = Frame(rng, tag=2, n_tx=3, n_l=32, cal_bank=1)
    await run_frames(bench, [clean])
    check(bench, [clean], dut._log)


@cocotb.test()
async def test_soft_reset_sizes(dut):
    """Soft reset in mid-frame, then the largest Doppler size and the most rows."""
    bench = await start(dut, 16)
    rng = bench.rng
    bench.load_frame(Frame(rng, tag=0, n_tx=3, n_l=200, cal_bank=0))
    await bench.run_until(lambda: bench.aw_count >= 3, FRAME_LIMIT, "cell-map traffic")
    dut.i_soft_reset.value = 1
    await bench.run_until(lambda: bench.idle and not bench.b_pending and not bench.aw_fifo
                          and bench.w_burst is None, 20_000, "idle under soft reset")
    dut.i_soft_reset.value = 0
    assert not bench.done, "p1_done for an abandoned frame"
    bench.drop_traffic()
    bench.mem = {}
    frames = [Frame(rng, tag=1, n_tx=3, n_l=256, cal_bank=1),
              Frame(rng, tag=2, n_tx=1, n_l=32, n_s=400, cal_bank=0, cmap_base=0x40_0000_0000)]
    await run_frames(bench, frames)
    check(bench, frames, dut._log)


@cocotb.test()
async def test_refresh_error_reset(dut):
    """Bank refresh, a SLVERR on one cell-map burst, and a reset in mid-traffic."""
    bench = await start(dut, 17)
    rng = bench.rng
    source = Frame(rng, tag=0, n_tx=2, n_l=64, cal_bank=0)
    bench.load_frame(source)
    bench.tbl_queue.append(("refresh", 1))
    await bench.run_until(lambda: bench.aw_count >= 4, FRAME_LIMIT, "first frame traffic")
    assert bench.refresh_busy >= 1, "refresh never reported busy"

    # reset in mid-frame; the interconnect port is reset with the block
    await bench.reset(3)
    bench.drop_traffic()
    bench.aw_fifo = []
    bench.w_burst = None
    bench.b_pending = []
    bench.aw_count = bench.b_count = 0
    bench.mem = {}
    await bench.tick()

    # tables keep their contents through reset, so bank 1 still holds the copy
    copied = Frame(rng, tag=3, n_tx=2, n_l=64, cal_bank=1)
    copied.cfg.calibration = list(source.cfg.calibration)
    copied._expect()
    bench.load_frame(copied, tables=False)
    bench.b_error_at = 5
    await bench.run_until(lambda: len(bench.done) == 1, FRAME_LIMIT, "p1_done")
    for _ in range(20):
        await bench.tick()
    assert bench.done[0][:2] == (3, 1), f"p1_done {bench.done}"
    bench.done = [(3, 0, 0)]
    check(bench, [copied], dut._log)


@cocotb.test()
async def test_full_rate(dut):
    """With every consumer ready, the input is not held back inside a frame."""
    bench = await start(dut, 18, p_dop=1.0, p_dec=1.0, p_aw=1.0, p_w=1.0, p_det=1.0,
                        b_latency=(200, 200))
    frame = Frame(bench.rng, tag=1, n_tx=1, n_l=32, cal_bank=0)
    await run_frames(bench, [frame])
    check(bench, [frame], dut._log)
    samples = len(frame.samples())
    dut._log.info("full rate: %d samples, %d stall cycles", samples, bench.dop_stalls)
    assert bench.dop_stalls <= samples // 100, f"{bench.dop_stalls} stall cycles"


# =============================================================================
# Short flush with detections queued or in flight
# =============================================================================
def taken_decision(bench):
    """Fields of the decision taken at the coming edge, or None."""
    if not bench.dec_fire:
        return None
    return unpack(DEC_FIELDS, bench.dec_queue[bench.dec_pos])


async def queue_full(bench, taken_at_flush=False):
    """ego stops taking detections until the queue and the decisions stall."""
    await bench.run_until(lambda: int(bench.dut.o_det_valid.value), FRAME_LIMIT,
                          "a queued detection")
    bench.p_det = 0.0
    for _ in range(150):
        await bench.tick()
    if taken_at_flush:
        bench.p_det = 1.0
        await bench.tick()
    return bool(int(bench.dut.o_det_valid.value))


async def in_flight(bench, delay):
    """A detected cell is taken while the holding register already has one."""
    bench.p_det = 1.0
    seen = []

    def detected_again():
        decision = taken_decision(bench)
        if decision and decision["det"]:
            seen.append(bench.cycle)
        return len(seen) >= 3 and seen[-1] == bench.cycle

    await bench.run_until(detected_again, FRAME_LIMIT, "a detected cell")
    for _ in range(delay + 1):
        await bench.tick()
    return True


async def final_queued(bench):
    """The frame's final detection, with last, waits in the queue."""
    await bench.run_until(lambda: (taken_decision(bench) or {}).get("last"), FRAME_LIMIT,
                          "the final decision")
    bench.p_det = 0.0
    for _ in range(4):
        await bench.tick()
    return bool(int(bench.dut.o_det_valid.value))


async def cut_frame(dut, seed, setup, signal="flush", length=1):
    """Frame A is flushed or soft reset in the cycle after setup returns, and frame B
    follows. Returns a list of errors."""
    bench = Bench(dut, seed, b_latency=(20, 120))
    bench.init_signals()
    await bench.reset()
    rng = bench.rng
    cut = Frame(rng, tag=1, n_tx=2, n_l=32, cal_bank=0)
    follow = Frame(rng, tag=2, n_tx=rng.choice((1, 3)), n_l=32, cal_bank=1,
                   cmap_base=0x00_4000_0000)
    bench.load_tables(follow)
    bench.load_frame(cut)
    errors = []
    if not await setup(bench):
        errors.append("no detection queued at the flush")

    # the flush or soft reset covers cycles 0 to length - 1
    setattr(bench, signal, 1)
    getattr(dut, "i_" + signal).value = 1
    det_valid = []
    for _ in range(length - 1):
        await bench.tick()
        det_valid.append(int(dut.o_det_valid.value))
    setattr(bench, signal, 0)

    # what ego took up to here belongs to the flushed frame
    bench.drop_traffic()
    bench.p_det = 0.7
    await bench.tick()
    det_valid.append(int(dut.o_det_valid.value))
    if any(det_valid):
        errors.append(f"o_det_valid {det_valid} in cycles 1 to n")

    bench.mem = {}
    bench.load_frame(follow, tables=False)
    await bench.run_until(lambda: bench.done, FRAME_LIMIT, "p1_done of frame B")
    for _ in range(20):
        await bench.tick()
    seen = [x[:4] for x in bench.detections]
    want = follow.expected_detections()
    if seen != want:
        stale = sum(1 for x in seen if x[0] == cut.tag)
        errors.append(f"{len(seen)} detections after the flush, {len(want)} of frame B "
                      f"expected, {stale} of the flushed frame")
    elif [x[4] for x in bench.detections] != [0] * (len(want) - 1) + [1]:
        errors.append("last not on frame B's final detection only")
    try:
        check(bench, [follow], dut._log)
    except AssertionError as error:
        errors.append(str(error))
    bench.soft_reset = None
    dut.i_soft_reset.value = 0
    return errors


@cocotb.test()
async def test_flush_detection_queue(dut):
    """One-cycle flushes and soft resets while detections are queued or in flight: no
    detection of the flushed frame comes out, and the next frame is exact."""
    cocotb.start_soon(Clock(dut.i_clk, 3, unit="ns").start())
    cases = [
        ("queue full", queue_full, "flush", 1),
        ("queue full, one taken in cycle 0", lambda b: queue_full(b, True), "flush", 1),
        ("queue full, two-cycle flush", queue_full, "flush", 2),
        ("queue full, soft reset", queue_full, "soft_reset", 1),
        ("final detection queued", final_queued, "flush", 1),
        ("final detection queued, soft reset", final_queued, "soft_reset", 1),
    ]
    cases += [(f"detection in flight, flush {k} cycles after", lambda b, k=k: in_flight(b, k),
               "flush", 1) for k in range(4)]
    failures = []
    for seed, (name, setup, signal, length) in enumerate(cases, start=60):
        errors = await cut_frame(dut, seed, setup, signal, length)
        dut._log.info("%s: %s", name, "; ".join(errors) or "pass")
        failures += [f"{name}: {error}" for error in errors]
    assert not failures, f"{len(failures)} errors, first: {failures[0]}"


# =============================================================================
# Detection queue at the frame tail
# =============================================================================
TAIL_GAP = 8
TAIL_STALL = 200


async def tail_case(dut, seed, tail_dets):
    """ego stops taking detections just before the frame's final tail_dets cells,
    which are all detected and decided back to back. One detection ahead of a gap
    of TAIL_GAP cells leaves the holding register full and the queue empty there.
    Returns a list of errors."""
    bench = Bench(dut, seed, p_dec=1.0, p_aw=1.0, p_w=1.0, p_det=1.0, b_latency=(5, 20))
    bench.init_signals()
    await bench.reset()
    frame = Frame(bench.rng, tag=seed % 4, n_tx=1, n_l=32, cal_bank=0)
    cells = frame.n_r * frame.n_d
    det = frame.det.reshape(cells)
    first_tail = cells - tail_dets
    det[first_tail:] = True
    det[first_tail - TAIL_GAP:first_tail] = False
    det[first_tail - TAIL_GAP - 1] = True
    frame.det = det.reshape(frame.n_r, frame.n_d)
    frame._expect()
    bench.load_frame(frame)

    errors = []
    taken_at = []

    async def tick():
        count = len(bench.detections)
        await bench.tick()
        taken_at.extend([bench.cycle] * (len(bench.detections) - count))

    # ego ready low from the gap on
    while bench.dec_pos < first_tail - TAIL_GAP // 2:
        await tick()
        if bench.cycle > FRAME_LIMIT:
            return ["timeout before the frame tail"]
    bench.p_det = 0.0
    for _ in range(TAIL_STALL):
        await tick()
    if bench.done:
        errors.append(f"p1_done at cycle {bench.done[0][2]} with ego stalled")
    bench.p_det = 0.7
    while not bench.done and bench.cycle < FRAME_LIMIT:
        await tick()
    for _ in range(20):
        await tick()

    want = frame.expected_detections()
    seen = [x[:4] for x in bench.detections]
    if seen != want:
        lost = [x for x in want if x not in seen]
        errors.append(f"{len(seen)} detections of {len(want)}, lost {lost[:4]}")
    elif [x[4] for x in bench.detections] != [0] * (len(want) - 1) + [1]:
        errors.append("last not on the final detection only")
    if [d[:2] for d in bench.done] != [(frame.tag, 0)]:
        errors.append(f"p1_done {bench.done}")
    elif len(seen) < len(want):
        errors.append(f"p1_done at cycle {bench.done[0][2]} with {len(want) - len(seen)} "
                      f"detections never sent")
    elif taken_at and taken_at[-1] >= bench.done[0][2]:
        errors.append(f"p1_done at cycle {bench.done[0][2]}, final detection taken at "
                      f"cycle {taken_at[-1]}")
    try:
        check(bench, [frame], dut._log)
    except AssertionError as error:
        errors.append(str(error))
    return errors


@cocotb.test()
async def test_det_queue_tail(dut):
    """ego holds its ready low at the frame tail: the queue fills, every detection
    comes out in order, and p1_done follows the final one."""
    cocotb.start_soon(Clock(dut.i_clk, 3, unit="ns").start())
    failures = []
    for tail_dets in range(1, 7):
        errors = await tail_case(dut, 80 + tail_dets, tail_dets)
        dut._log.info("%d tail detections: %s", tail_dets, "; ".join(errors) or "pass")
        failures += [f"{tail_dets} tail detections: {error}" for error in errors]
    assert not failures, f"{len(failures)} errors, first: {failures[0]}"


# =============================================================================
# Flush in the frame tail
# =============================================================================
TAIL_CUTS = [(0, "flush"), (2, "soft_reset"), (3, "flush"), (10, "flush"), (80, "soft_reset"),
             (150, "flush")]


async def tail_cut(dut, seed, offset, signal):
    """Frame A's final decision is taken, and a one-cycle flush or soft reset comes
    offset cycles later, while its last bursts and responses are still owed. Frame B
    follows with another TX count. Returns a list of errors."""
    bench = Bench(dut, seed, p_dop=1.0, p_dec=1.0, p_aw=0.5, p_w=0.7, p_det=0.3,
                  b_latency=(120, 200))
    bench.init_signals()
    await bench.reset()
    rng = bench.rng
    cut = Frame(rng, tag=3, n_tx=2, n_l=32, cal_bank=0)
    follow = Frame(rng, tag=0, n_tx=3, n_l=32, cal_bank=1, cmap_base=0x00_4000_0000)
    bench.load_tables(follow)
    bench.load_frame(cut)
    await bench.run_until(lambda: bench.dec_pos == cut.n_r * cut.n_d, FRAME_LIMIT,
                          "the final decision")
    for _ in range(offset):
        await bench.tick()
    errors = []
    if bench.done:
        errors.append(f"p1_done {offset} cycles after the final decision, before the flush")

    # cycle 0
    setattr(bench, signal, 1)
    getattr(dut, "i_" + signal).value = 1
    aw_held = int(dut.o_cm_aw_valid.value)
    aw_at_flush = bench.aw_count
    await bench.tick()
    setattr(bench, signal, 0)
    bench.soft_reset = None
    dut.i_soft_reset.value = 0
    bench.drop_traffic()

    # cycles 1 to h, while the writer still owes beats or responses
    held = 0
    while not bench.idle:
        if int(dut.o_dec_ready.value) or int(dut.o_det_valid.value):
            errors.append(f"decision ready or detection valid in held cycle {held + 1}")
            break
        await bench.tick()
        held += 1
        if held > 5_000:
            errors.append("o_idle low 5,000 cycles after the flush")
            break
    if bench.aw_count - aw_at_flush > aw_held:
        errors.append(f"{bench.aw_count - aw_at_flush} AW taken from cycle 0, "
                      f"{aw_held} raised before it")
    if bench.done:
        errors.append(f"p1_done {bench.done} for the flushed frame")

    bench.drop_traffic()
    bench.mem = {}
    bench.load_frame(follow, tables=False)
    await bench.run_until(lambda: bench.done, FRAME_LIMIT, "p1_done of frame B")
    for _ in range(20):
        await bench.tick()
    try:
        check(bench, [follow], dut._log)
    except AssertionError as error:
        errors.append(str(error))
    dut._log.info("%s %d cycles after the final decision, held %d cycles: %s", signal, offset,
                  held, "; ".join(errors) or "pass")
    return errors


@cocotb.test()
async def test_flush_frame_tail(dut):
    """One-cycle flushes and soft resets between a frame's final decision and its
    p1_done, with cell-map bursts and responses owed: the writer holds the flush
    until it is idle, no p1_done follows, and the next frame is exact."""
    cocotb.start_soon(Clock(dut.i_clk, 3, unit="ns").start())
    failures = []
    for seed, (offset, signal) in enumerate(TAIL_CUTS, start=90):
        errors = await tail_cut(dut, seed, offset, signal)
        failures += [f"{signal} at +{offset}: {error}" for error in errors]
    assert not failures, f"{len(failures)} errors, first: {failures[0]}"


# =============================================================================
# Runner
# =============================================================================
ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "dbf"
RTL = ["rtl/tdbs_dbf_pkg.sv", "rtl/tdbs_dbf_quarter_rom.sv",
       "rtl/tdbs_dbf_cal.sv", "rtl/tdbs_dbf_front.sv", "rtl/tdbs_dbf_beam.sv",
       "rtl/tdbs_dbf_beam_acc.sv", "rtl/tdbs_dbf_beam_rotate.sv", "rtl/tdbs_dbf_beam_power.sv",
       "rtl/tdbs_dbf_beam_log.sv", "rtl/tdbs_dbf_beam_peak.sv", "rtl/tdbs_dbf_pick.sv",
       "rtl/tdbs_dbf_cmw.sv", "rtl/tdbs_dbf_merge.sv", "rtl/tdbs_dbf.sv"]
SEED = 20262


def test_dbf():
    from cocotb_tools.runner import get_results, get_runner

    from dv.common.runner import BUILD_ARGS, common_files

    sources = common_files() + [ROOT / f for f in RTL] + [Path(__file__).parent / "tb_dbf.sv"]
    sim = get_runner("verilator")
    sim.build(sources=[str(s) for s in sources], hdl_toplevel="tb_dbf", build_dir=BUILD,
              build_args=BUILD_ARGS + ["-j", "2"], timescale=("1ns", "1ps"), always=True)
    results = sim.test(hdl_toplevel="tb_dbf", test_module="dv.units.dbf.test_dbf",
                       build_dir=BUILD, test_dir=BUILD, seed=SEED,
                       testcase=os.environ.get("DBF_TESTCASE") or None,
                       plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
                       results_xml=str(BUILD / "results.xml"))
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {tests} dbf tests failed"
