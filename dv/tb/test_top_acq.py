# =============================================================================
# test_top_acq.py : acquisition through tdbs_top against the model
# =============================================================================

import os

import cocotb
import pytest

from dv.model import ingest as ing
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
