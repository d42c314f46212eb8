# =============================================================================
# test_top_missing_random.py : random runs of missing chirps at the input rate
# =============================================================================

import os
import random

import cocotb
import pytest

from dv.model import ingest as ing
from dv.scene.stream import Defects, Stream
from dv.tb import harness
from dv.tb.checks import Report, check_all, drop_name
from dv.tb.clock import cycles
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config, make_samples
from dv.tb.test_top_missing_run import check_timing
from dv.tb.test_top_probe import stage_registers
from dv.tb.test_top_stress import jitter, soft_reset_at
from dv.tb.units import FULL, needs

RECORD_LIMIT = 900_000

# Input cycles a frame may take, which keeps a case near three minutes
FRAME_BUDGET = 100_000

# Memory timing that holds no cube write back (requirements: 16 bursts
# outstanding cover 200 cycles of latency at 30 % stalls)
LATENCY = (20, 201)
STALL = (0, 31)

# Seed, frames per segment and what else the case does
CASES = {
    "mixed_a":     {"seed": 401, "segments": [3], "n_tx": 2},
    "mixed_b":     {"seed": 402, "segments": [3], "n_tx": 3},
    "boundary":    {"seed": 403, "segments": [3], "n_tx": 2, "boundary": True},
    "size_fall":   {"seed": 404, "segments": [2, 1], "n_tx": 3, "sizes": "fall"},
    "size_rise":   {"seed": 405, "segments": [1, 2], "n_tx": 3, "sizes": "rise"},
    "soft_reset":  {"seed": 406, "segments": [1, 1, 2], "n_tx": 2, "soft_reset": 1},
}


# =============================================================================
# Sizes and runs
# =============================================================================
def period_of(n_s):
    """Fastest legal chirp spacing (interface specification, section 6.1)."""
    return 4 * (1 << (n_s - 1).bit_length()) + 16


def random_size(rng, n_s=None, n_tx=None):
    while True:
        size = {"n_s": n_s or rng.randint(128, 256), "n_l": rng.randint(32, 64), "n_tx": n_tx or rng.randint(1, 3)}
        if size["n_l"] * size["n_tx"] * period_of(size["n_s"]) <= FRAME_BUDGET:
            return size


def run_length(rng, n_tx):
    """Shorter than N_tx, exactly N_tx, or longer."""
    kind = rng.choice(["short", "equal", "long", "long"])
    if kind == "short" and n_tx > 1:
        return rng.randint(1, n_tx - 1)
    if kind == "long":
        return rng.randint(n_tx + 1, 3 * n_tx + 4)
    return n_tx


def random_runs(rng, size, boundary_in=False, boundary_out=False):
    """Runs of one frame: leading, trailing and up to three inside the frame,
    each inside run with a received chirp either side."""
    positions = size["n_l"] * size["n_tx"]
    first = run_length(rng, size["n_tx"]) if boundary_in or rng.random() < 0.3 else 0
    last = run_length(rng, size["n_tx"]) if boundary_out or rng.random() < 0.3 else 0
    inside = []
    cursor = first + 1
    for _ in range(rng.randint(1, 3)):
        length = run_length(rng, size["n_tx"])
        room = positions - last - 1 - length - cursor
        if room < 1:
            break
        start = cursor + rng.randrange(min(room, positions // 3))
        inside.append((start, length))
        cursor = start + length + 1
    return {"first": first, "last": last, "inside": inside}


def missing_count(runs):
    return runs["first"] + runs["last"] + sum(h for _, h in runs["inside"])


def plan_case(name):
    """Segments of frames with sizes, runs, MAX_MISSING and CHIRP_GAP."""
    spec = CASES[name]
    rng = random.Random(spec["seed"])
    sizes = []
    for index, _ in enumerate(spec["segments"]):
        if spec.get("sizes") == "fall":
            sizes.append(random_size(rng, rng.randint(129, 256) if index == 0 else 128,
                                     spec["n_tx"] if index == 0 else None))
        elif spec.get("sizes") == "rise":
            sizes.append(random_size(rng, 128 if index == 0 else rng.randint(129, 256),
                                     spec["n_tx"] if index == 0 else None))
        else:
            sizes.append(random_size(rng, n_tx=spec["n_tx"]) if index == 0 else sizes[0])
    segments = []
    for index, count in enumerate(spec["segments"]):
        frames = []
        for k in range(count):
            boundary = spec.get("boundary") and k < count - 1
            runs = random_runs(rng, sizes[index], boundary_in=frames and frames[-1]["boundary"],
                               boundary_out=boundary)
            if spec.get("soft_reset") == index:
                # one long run in the middle for the soft reset to land in
                positions = sizes[index]["n_l"] * sizes[index]["n_tx"]
                runs = {"first": 0, "last": 0, "inside": [(positions // 3, 12)]}
            runs["boundary"] = bool(boundary)
            frames.append(runs)
        segments.append(frames)

    # A CHIRP_GAP half a period past the longest inside run ends no frame on
    # its own, and keeps every frame end half a period from a chirp start
    longest = max(h for frames in segments for runs in frames for _, h in runs["inside"])
    periods = [period_of(s["n_s"]) for s in sizes]
    counts = [missing_count(runs) for frames in segments for runs in frames]
    # the largest count drops its frame and the next one sits at or just under the limit
    max_missing = sorted(counts)[-2] + rng.randint(0, 1)
    return {"name": name, "seed": spec["seed"], "sizes": sizes, "segments": segments,
            "chirp_gap": (longest + 1) * max(periods) + min(periods) // 2,
            "max_missing": max_missing, "latency": rng.randrange(*LATENCY), "stall": rng.randrange(*STALL)}


def expected_outcomes(plan, frames):
    """(drop reason, MISSING) of each frame by the interface specification,
    sections 5.1 and 5.3."""
    got = []
    for runs in frames:
        count = missing_count(runs)
        got.append((ing.DROP_MISSING if count > plan["max_missing"] else ing.DROP_NONE, count))
    return got


def case_config(plan, index):
    size = plan["sizes"][index]
    case = dict(size, name=plan["name"], seed=plan["seed"] + index, max_missing=plan["max_missing"],
                chirp_gap=plan["chirp_gap"])
    return case, make_config(case)


def build_stream(plan, index, samples, stream=None):
    """The segment's frames at the fastest legal rate. A trailing run leaves its
    slots empty before the next frame's (0, 0); a run across a boundary waits
    past CHIRP_GAP, so that the later frame begins at its first received chirp."""
    size = plan["sizes"][index]
    period = period_of(size["n_s"])
    stream = stream or Stream(start_cycle=0, seed=plan["seed"])
    frames = plan["segments"][index]
    for k, runs in enumerate(frames):
        missing = {divmod(p, size["n_tx"]) for start, h in runs["inside"] for p in range(start, start + h)}
        stream.frame(samples, size["n_tx"], period,
                     Defects(missing=missing, lose_first=runs["first"], lose_last=runs["last"]))
        if k == len(frames) - 1:
            break
        stream.idle(after_frame(plan, period, runs["last"], frames[k + 1]["first"]))
    return stream


def after_frame(plan, period, last, first):
    """Idle cycles between a frame's last received chirp slot and the next
    frame's first chirp. A frame that loses its end ends by CHIRP_GAP when the
    next one also loses its start, and no chirp start falls within 64 cycles
    of the CHIRP_GAP boundary."""
    since = (last + (first if last else 0) + 1) * period
    if last and first:
        since = max(since, plan["chirp_gap"] + 64)
    if abs(since - plan["chirp_gap"]) < 64:
        since = plan["chirp_gap"] + 64
    return since - period


def segment_gap(plan, index):
    """Idle cycles after segment `index`, from its last chirp start slot, for
    the next segment's sizes (interface specification, section 6.1)."""
    earlier, later = plan["sizes"][index], plan["sizes"][index + 1]
    n_r = 1 << (earlier["n_s"] - 1).bit_length()
    last = plan["segments"][index][-1]
    if (1 << (later["n_s"] - 1).bit_length()) >= n_r:
        return after_frame(plan, period_of(earlier["n_s"]), last["last"], plan["segments"][index + 1][0]["first"])
    # a fall of N_r waits for the earlier frame's end and its range FFTs
    if last["last"]:
        end = plan["chirp_gap"]
        return max(9 * n_r, end + 5 * n_r) - period_of(earlier["n_s"])
    return 9 * n_r - period_of(earlier["n_s"])


# =============================================================================
# Checks
# =============================================================================
def frame_starts_of(plan, index):
    """Chirp starts sent in segment `index`."""
    size = plan["sizes"][index]
    positions = size["n_l"] * size["n_tx"]
    return sum(positions - missing_count(r) for r in plan["segments"][index])


async def wait_starts(env, count, limit=2_000_000):
    for _ in range(limit // 10):
        if sum(1 for _, u, _ in env.beat_log if u & 1) >= count:
            return True
        await cycles(env.dut.clk, 10)
    return False


async def settle(env):
    model = env.build_model(memory_keeps_up=True)
    await env.wait_records(len(model.started()), RECORD_LIMIT)
    return env.build_model(memory_keeps_up=True)


def check_segments(env, model, report, plan, frames, label):
    got = [(f.drop, f.missing) for f in model.started()]
    want = expected_outcomes(plan, frames)
    if got != want:
        report.fail(f"{label}: model outcomes {got}, the plan expects {want}")
    for cap in env.host.captures:
        rec = cap.record
        env.note(f"{label} frame {rec['seq']}: {drop_name(rec['reason']) if rec['dropped'] else 'kept'}, "
                 f"MISSING {rec['missing']}, quality {rec['quality']:#06x}")
    check_all(env, model, report, BASES)


# =============================================================================
# Test
# =============================================================================
@cocotb.test()
async def missing_random(dut):
    """One case of CASES per run, selected by TDBS_CASE."""
    name = os.environ["TDBS_CASE"]
    plan = plan_case(name)
    spec = CASES[name]
    env = TopEnv(dut, seed=plan["seed"], latency=plan["latency"], stall=plan["stall"] / 100)
    env.watchdog(6_000_000, name)
    report = Report(env)
    env.note(f"{name}: sizes {plan['sizes']}, MAX_MISSING {plan['max_missing']}, CHIRP_GAP {plan['chirp_gap']}, "
             f"latency {plan['latency']}, stalls {plan['stall']} %")
    for index, frames in enumerate(plan["segments"]):
        for runs in frames:
            env.note(f"segment {index}: runs {runs}")

    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    cocotb.start_soon(jitter(env, random.Random(plan["seed"] + 1),
                             {"latency": (plan["latency"] // 2, plan["latency"] + 1),
                              "stall": (plan["stall"] // 2, plan["stall"] + 1)}))

    if spec.get("sizes"):
        await sizes_changing(env, report, plan)
    elif spec.get("soft_reset") is not None:
        await reset_in_run(env, report, plan, spec["soft_reset"])
    else:
        case, cfg = case_config(plan, 0)
        samples, scene = make_samples(case, cfg)
        await env.configure(cfg)
        await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
        stream = build_stream(plan, 0, samples)
        stream.idle(4 * period_of(cfg.n_s))
        await env.send(stream)
        check_timing(env, stream, report)
        model = await settle(env)
        check_segments(env, model, report, plan, plan["segments"][0], name)

    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


async def sizes_changing(env, report, plan):
    """Two segments of different sizes in one stream. The later set is staged
    and committed once the earlier segment's last frame has begun."""
    first, cfg0 = case_config(plan, 0)
    second, cfg1 = case_config(plan, 1)
    samples0, scene = make_samples(first, cfg0)
    samples1, _ = make_samples(second, cfg1)
    await env.configure(cfg0)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    stream = build_stream(plan, 0, samples0)
    stream.idle(segment_gap(plan, 0))
    build_stream(plan, 1, samples1, stream)
    stream.idle(4 * period_of(cfg1.n_s))
    sender = cocotb.start_soon(env.send(stream))
    size = plan["sizes"][0]
    before_last = frame_starts_of(plan, 0) - (size["n_l"] * size["n_tx"] - missing_count(plan["segments"][0][-1]))
    if not await wait_starts(env, before_last + 1):
        report.fail("the earlier segment's last frame never began")
    await stage_registers(env, cfg1)
    await sender
    check_timing(env, stream, report)
    model = await settle(env)
    frames = plan["segments"][0] + plan["segments"][1]
    sizes = [(f.cfg.n_s, f.cfg.n_l, f.cfg.n_tx) for f in model.started()]
    want = [(s["n_s"], s["n_l"], s["n_tx"]) for s, part in zip(plan["sizes"], plan["segments"]) for _ in part]
    if sizes != want:
        report.fail(f"frame sizes {sizes}, the plan has {want}")
    check_segments(env, model, report, plan, frames, plan["name"])


async def reset_in_run(env, report, plan, index):
    """Segment 0 is checked whole. In segment `index` a soft reset is written
    in the middle of a long run, with ENABLE cleared, and the ring is set up
    again before the last segment, which is checked on its own."""
    case, cfg = case_config(plan, 0)
    samples, scene = make_samples(case, cfg)
    period = period_of(cfg.n_s)
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    stream = build_stream(plan, 0, samples)
    stream.idle(4 * period)
    await env.send(stream)
    model = await settle(env)
    check_segments(env, model, report, plan, plan["segments"][0], "before the soft reset")

    stream = build_stream(plan, index, samples)
    stream.idle(4 * period)
    times = stream.arrays()[0]
    offset = env.cycle() + 20 - int(times[0])
    start, length = plan["segments"][index][0]["inside"][0]
    # slot p of the frame begins p periods after its first chirp start
    middle = offset + int(times[0]) + (start + length // 2) * period + period // 3
    sender = cocotb.start_soon(env.send(stream, offset))
    await cycles(env.dut.clk, middle - env.cycle())
    starts = sum(1 for c, u, _ in env.beat_log if u & 1 and c >= offset + int(times[0]))
    if starts != start:
        report.fail(f"{starts} chirp starts before the soft reset, the run begins after {start}")
    await soft_reset_at(env, report, "middle of a run", keep_enable=False)
    await sender

    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    stream = build_stream(plan, index + 1, samples)
    stream.idle(4 * period)
    await env.send(stream)
    model = await settle(env)
    check_segments(env, model, report, plan, plan["segments"][index + 1], "after the soft reset")


@needs(FULL)
@pytest.mark.parametrize("name", CASES)
def test_missing_random(name):
    harness.run("dv.tb.test_top_missing_random", "missing_random", extra_env={"TDBS_CASE": name},
                name=f"missing_random_{name}")
