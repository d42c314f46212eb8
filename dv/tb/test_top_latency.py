# =============================================================================
# test_top_latency.py : last ADC beat to interrupt at 128 x 64 x 12
# =============================================================================

import os

import cocotb
import pytest

from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, make_config, make_samples
from dv.tb.test_top_frames import latency_target, run_frames
from dv.tb.units import FULL, needs

CASE = {"name": "latency", "n_s": 128, "n_l": 64, "n_tx": 3, "seed": 71, "speed": 15.0, "frames": 1}


@cocotb.test()
async def latency(dut):
    env = TopEnv(dut, seed=71, latency=200, stall=0.3)
    cfg = make_config(CASE)
    samples, scene = make_samples(CASE, cfg)
    model = await run_frames(env, CASE, cfg, samples, scene)
    report = Report(env)
    check_all(env, model, report, BASES)
    frame = model.kept()[0] if model.kept() else None
    if frame is None:
        report.fail("frame not kept")
    else:
        measured = env.latency(frame.end_cycle)
        target = latency_target(cfg)
        line = (f"latency 128 x 64 x 12: {measured} cycles from the last ADC beat to the interrupt, "
                f"target {target} (1.4 x {cfg.cube_samples} + 150000)")
        env.note(line)
        (harness.BUILD_DIR / "latency.txt").write_text(line + "\n")
        if measured is None or measured > target:
            report.fail(line)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
@pytest.mark.skipif(not os.environ.get("TDBS_LATENCY"),
                    reason="run by make latency; the frame tests print the same measurement")
def test_latency():
    harness.run("dv.tb.test_top_latency", "latency", name="latency")
