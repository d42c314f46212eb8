# =============================================================================
# test_top_missing_run.py : runs of missing chirps at the input rate
# =============================================================================

import os

import cocotb
import numpy as np
import pytest

from dv.model import ingest as ing
from dv.model.config import RESET
from dv.scene.stream import Defects, Stream
from dv.tb import harness
from dv.tb.checks import Report, check_all, drop_name
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_samples
from dv.tb.units import FULL, needs

# Chirp starts at the fastest legal rate for N_r = 128, beats back to back
PERIOD = 4 * 128 + 16
RECORD_LIMIT = 600_000

# A run of empty chirp slots inside the frame (first position, length), at its
# start, at its end before the next frame, or across a frame boundary
CASES = {
    "inside_p2_h4":     {"seed": 300, "run": (2, 4)},
    "inside_p2_h5":     {"seed": 301, "run": (2, 5)},
    "inside_p7_h8":     {"seed": 302, "run": (7, 8)},
    "inside_p11_h16":   {"seed": 303, "run": (11, 16)},
    "inside_p3_h17":    {"seed": 304, "run": (3, 17)},
    "frame_start_h16":  {"seed": 305, "first": 16},
    "frame_end_h10":    {"seed": 306, "last": 10},
    "boundary_a12_b16": {"seed": 307, "boundary": True, "max_missing": 1023, "chirp_gap": 2000},
}

# Outcome of each frame by the interface specification, sections 5.1 and 5.3,
# as (drop reason, MISSING)
EXPECTED = {
    "inside_p2_h4":     [(ing.DROP_NONE, 4)],
    "inside_p2_h5":     [(ing.DROP_NONE, 5)],
    "inside_p7_h8":     [(ing.DROP_NONE, 8)],
    "inside_p11_h16":   [(ing.DROP_NONE, 16)],
    "inside_p3_h17":    [(ing.DROP_MISSING, 17)],
    "frame_start_h16":  [(ing.DROP_NONE, 16)],
    "frame_end_h10":    [(ing.DROP_NONE, 10), (ing.DROP_NONE, 0)],
    "boundary_a12_b16": [(ing.DROP_NONE, 20), (ing.DROP_NONE, 16)],
}

def make_case(name):
    spec = CASES[name]
    return {"name": name, "n_s": 128, "n_l": 32, "n_tx": 1, "seed": spec["seed"],
            "max_missing": spec.get("max_missing", 16), "chirp_gap": spec.get("chirp_gap", 30_000),
            "itfm_ctrl": RESET["ITFM_CTRL"]}


def build_stream(name, samples):
    spec = CASES[name]
    stream = Stream(start_cycle=0, seed=spec["seed"])
    if "run" in spec:
        first, length = spec["run"]
        stream.frame(samples, 1, PERIOD, Defects(missing={(l, 0) for l in range(first, first + length)}))
    elif "first" in spec:
        stream.frame(samples, 1, PERIOD, Defects(lose_first=spec["first"]))
    elif "last" in spec:
        # the trailing slots stay empty and the next frame's (0, 0) takes the slot after them
        stream.frame(samples, 1, PERIOD, Defects(lose_last=spec["last"]))
        stream.idle(spec["last"] * PERIOD)
        stream.frame(samples, 1, PERIOD)
    else:
        # frame A ends by its gap, frame B begins 50 cycles later at loop 16
        stream.frame(samples, 1, PERIOD, Defects(lose_last=20))
        stream.idle(2_000 + 50 - PERIOD)
        stream.frame(samples, 1, PERIOD, Defects(lose_first=16))
    stream.idle(4 * PERIOD)
    return stream


def check_timing(env, stream, report):
    """The beats on the port keep the schedule to the cycle."""
    planned = stream.arrays()[0]
    seen = np.array([c for c, _, _ in env.beat_log], dtype=np.int64)
    if len(seen) != len(planned):
        report.fail(f"{len(seen)} beats on the port, {len(planned)} planned")
        return
    shift = seen - planned
    if np.any(shift != shift[0]):
        i = int(np.flatnonzero(shift != shift[0])[0])
        report.fail(f"beat {i} at cycle {seen[i]}, {shift[i] - shift[0]} cycles off its schedule")


@cocotb.test()
async def missing_run(dut):
    """One case of CASES per run, selected by TDBS_CASE."""
    name = os.environ["TDBS_CASE"]
    case = make_case(name)
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    samples, scene = make_samples(case, cfg)
    stream = build_stream(name, samples)
    env.watchdog(int(stream.cycle) + RECORD_LIMIT + 100_000, name)
    report = Report(env)

    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(stream)
    check_timing(env, stream, report)

    # 200-cycle latency and 30 % stalls hold no cube write back, so an
    # overflow can only come from the input
    model = env.build_model(memory_keeps_up=True)
    await env.wait_records(len(model.started()), RECORD_LIMIT)
    model = env.build_model(memory_keeps_up=True)

    got = [(f.drop, f.missing) for f in model.started()]
    if got != EXPECTED[name]:
        report.fail(f"model outcomes {got}, the case expects {EXPECTED[name]}")
    frames = model.started()
    if CASES[name].get("boundary") and len(frames) == 2:
        ended, begun = frames
        if ended.end_kind != "gap" or begun.start_cycle - ended.end_cycle != 50:
            report.fail(f"frame 0 ended by {ended.end_kind} at cycle {ended.end_cycle} and frame 1 began at "
                        f"{begun.start_cycle}, expected a gap end 50 cycles before")
    for cap in env.host.captures:
        rec = cap.record
        env.note(f"frame {rec['seq']}: {drop_name(rec['reason']) if rec['dropped'] else 'kept'} "
                 f"(reason {rec['reason']}), MISSING {rec['missing']}, quality {rec['quality']:#06x}")
    check_all(env, model, report, BASES)
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
@pytest.mark.parametrize("name", CASES)
def test_missing_run(name):
    harness.run("dv.tb.test_top_missing_run", "missing_run", extra_env={"TDBS_CASE": name},
                name=f"missing_run_{name}")
