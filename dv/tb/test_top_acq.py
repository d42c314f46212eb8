# =============================================================================
# test_top_acq.py : acquisition through tdbs_top against the model
# =============================================================================

import os

import cocotb
import numpy as np
import pytest

from dv.model import ingest as ing
from dv.scene.stream import Stream, chirp_period
from dv.tb.regs import IRQ_ALL, REG
from dv.tb import harness
from dv.tb.clock import cycles
from dv.tb.checks import Report, check_cube, check_records, check_record_order, drop_name, frame_writes, WID_CUBE
from dv.tb.env import TopEnv, CheckFailure
from dv.tb.scenario import BASES, load_cases, make_config, make_samples, make_stream
from dv.tb.stages import save_stage_times
from dv.tb.units import long_case, ACQUISITION, FULL, landed, needs

CASE_FILE = "acquisition.json"
CASES = load_cases(CASE_FILE)


async def settle_cube(env, quiet=3000, limit=400_000):
    """Wait until the cube writer has been idle for `quiet` cycles."""
    waited = 0
    last = -1
    still = 0
    while waited < limit:
        await cycles(env.dut.clk, 500)
        waited += 500
        count = len(env.dram.write_log)
        if count == last and env.dram.outstanding_writes == 0:
            still += 500
            if still >= quiet:
                return
        else:
            still = 0
        last = count
    env.fail("cube writes did not settle")


@cocotb.test()
async def acquisition(dut):
    """One case of acquisition.json per run, selected by TDBS_CASE."""
    case = next(c for c in CASES if c["name"] == os.environ["TDBS_CASE"])
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    stream = make_stream(case, cfg, samples)
    span = int(stream.arrays()[0][-1])
    # processing at about a cycle a cube sample, with room for the DRAM model
    processing = 2 * cfg.cube_samples + 600_000
    env.watchdog(span + processing + 200_000, case["name"])
    full = set(FULL) <= landed()

    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(stream)
    await settle_cube(env)

    model = env.build_model()
    started = model.started()
    if full or "expect_drop" in case:
        await env.wait_records(len(started), processing)
    model = env.build_model()
    report = Report(env)

    if "expect_drop" in case:
        first = model.frames[0]
        cap = env.host.captures[0] if env.host.captures else None
        want = getattr(ing, "DROP_" + case["expect_drop"])
        if cap is None or cap.record["reason"] != want or not cap.record["dropped"]:
            report.fail(f"expected a {case['expect_drop']} drop record, seen "
                        f"{cap.record if cap else 'no record'}")
        if first.drop != want:
            report.fail(f"model did not take the {case['expect_drop']} drop from the record")
    else:
        dropped = [(c.record["seq"], drop_name(c.record["reason"])) for c in env.host.captures
                   if c.record["dropped"]]
        if dropped:
            report.fail(f"frames dropped in a case that expects none: {dropped}")
    kept = model.kept()
    if not kept:
        report.fail("no frame was kept")
    check_cube(env, model, report, BASES, kept)
    if full:
        check_records(env, model, report)
        check_record_order(env, report)
        save_stage_times(env, BASES)
    if not frame_writes(env, WID_CUBE):
        report.fail("the cube writer wrote nothing")
    if not report.ok():
        env.fail(await env.diagnose())
        env.fail(f"model frames: {[(f.seq, f.drop, f.end_kind) for f in model.frames]}")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:30]))


@needs(ACQUISITION)
@pytest.mark.parametrize("name", [
    pytest.param(c["name"], marks=long_case(c["slow"])) if c.get("slow") else c["name"] for c in CASES])
def test_acquisition(name):
    harness.run("dv.tb.test_top_acq", "acquisition", extra_env={"TDBS_CASE": name}, name=f"acq_{name}")


# =============================================================================
# Range and burst counts of frames dropped in acquisition
# =============================================================================
# An unscaled range FFT saturates on the point's beat signal, and mitigation
# flags the three bursts.
LOUD = {"name": "drop_counts", "n_s": 128, "n_l": 32, "n_tx": 1, "seed": 61, "road": False,
        "rfft_scale": 0, "amplitude": 2000.0, "itfm_ctrl": 0x0008_6021, "max_missing": 0,
        "interference": [[2, 0, 1, 30, 16], [9, 0, 3, 70, 24], [17, 0, 0, 10, 20]]}
# loop not sent in the MISSING case
MISSING_LOOP = 14
# loops sent at the normal rate before the rest follow back to back as zeros
OVERFLOW_LOUD_LOOPS = 12


def overflow_stream(cfg, samples):
    """The first loops at the normal rate, then zero chirps back to back, which
    the chirp store cannot take. The chirps around the drop carry nothing to
    count, so the counts do not depend on the exact drop cycle."""
    stream = Stream(start_cycle=0, seed=LOUD["seed"])
    period = chirp_period(cfg.n_s)
    zeros = np.zeros_like(samples[0, 0])
    for loop in range(cfg.n_l):
        if loop < OVERFLOW_LOUD_LOOPS:
            stream.chirp(loop, 0, samples[loop, 0], period=period)
        else:
            stream.chirp(loop, 0, zeros, period=cfg.n_s)
    stream.idle(8 * period)
    return stream


@cocotb.test()
async def drop_counts(dut):
    """A frame dropped with MISSING at its end, or with INPUT_OVERFLOW during
    its acquisition, must carry the RFFT_SAT and ITFM_BURSTS of the chirps
    closed before the drop with quality bits RFFT_SAT and INTERFERENCE, as the
    model has them."""
    which = os.environ["TDBS_CASE"]
    case = dict(LOUD)
    if which == "missing":
        case["missing"] = [[MISSING_LOOP, 0]]
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    stream = make_stream(case, cfg, samples, 1) if which == "missing" else overflow_stream(cfg, samples)
    want_reason = ing.DROP_MISSING if which == "missing" else ing.DROP_INPUT_OVERFLOW
    env.watchdog(600_000, f"drop counts {which}")
    report = Report(env)

    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(stream)
    await env.wait_records(1, 300_000)
    await env.idle(2_000)
    model = env.build_model()

    cap = env.host.captures[0] if env.host.captures else None
    if cap is None or not cap.record["dropped"] or cap.record["reason"] != want_reason:
        report.fail(f"{which}: record {cap.record if cap else None}, expected a {drop_name(want_reason)} drop")
    frames = model.started()
    if [f.drop for f in frames] != [want_reason]:
        report.fail(f"{which}: model frames {[(f.seq, drop_name(f.drop)) for f in frames]}")
    else:
        rec = frames[0].expect_record()
        bits = (1 << ing.Q_RFFT_SAT) | (1 << ing.Q_INTERFERENCE)
        env.note(f"{which}: model RFFT_SAT {rec.rfft_sat} ITFM_BURSTS {rec.itfm_bursts} quality {rec.quality:#06x}; "
                 f"seen {cap.record['rfft_sat'] if cap else None} {cap.record['itfm_bursts'] if cap else None} "
                 f"{cap.record['quality'] if cap else 0:#06x}")
        # the case holds only if the model expects both counts
        if not rec.rfft_sat or not rec.itfm_bursts or rec.quality & bits != bits:
            report.fail(f"{which}: model RFFT_SAT {rec.rfft_sat} ITFM_BURSTS {rec.itfm_bursts} quality "
                        f"{rec.quality:#06x}, so the case tested nothing")
        if {"rfft_sat", "itfm_bursts"} & rec.unknown or rec.quality_unknown & bits:
            report.fail(f"{which}: the model leaves the counts open")
    check_records(env, model, report)
    check_record_order(env, report)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:30]))


@needs(FULL)
@pytest.mark.parametrize("case", ["missing", "overflow"])
def test_drop_record_counts(case):
    harness.run("dv.tb.test_top_acq", "drop_counts", extra_env={"TDBS_CASE": case}, name=f"drop_counts_{case}")
