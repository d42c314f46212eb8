# =============================================================================
# test_top_dc.py : DC estimate carried across frames at the top
# =============================================================================

import dataclasses
import math
from contextlib import contextmanager

import cocotb
import numpy as np

from dv.model import ingest as ing
from dv.scene.impair import dc_offset
from dv.scene.objects import point
from dv.scene.scene import Ego, Scene, quantize
from dv.scene.stream import Stream, chirp_period, pack_tdata, unpack_tdata
from dv.tb import harness
from dv.tb.checks import WID_CMAP, Report, burst_bytes, check_all, frame_writes
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.regs import IRQ_ALL, REG
from dv.tb.scenario import BASES, make_config
from dv.tb.test_top_itfm import ITFM_RESET
from dv.tb.units import FULL, needs

POWER_DB = 0.5                     # mean power of the near range bins against the scene without offset
NEAR_BINS = 8

# A lone point beyond the near bins, so that they hold the noise and whatever offset is left
CASE = dict(name="dc_offset_carried", n_s=128, n_l=32, n_tx=1, seed=57, amplitude=2000.0, target=(30.0, 5.0),
            noise_rms=5.0, rfft_scale=0x000, dfft_scale=0x1F, dc_shift=8, itfm_ctrl=ITFM_RESET, frames=3,
            offset_rx=1, offset=2000)


# =============================================================================
# Stimulus
# =============================================================================
def frame_samples(case, cfg):
    """Quantized samples of every frame, each with its own noise, offset on one RX."""
    scene = Scene(ego=Ego(case.get("speed", 10.0), 0.0), seed=case["seed"], amplitude=case["amplitude"],
                  noise_rms=case["noise_rms"])
    scene.add(point(*case["target"]))
    frames = []
    for k in range(case["frames"]):
        chirps = dataclasses.replace(scene, seed=case["seed"] + k).chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
        dc_offset(chirps, case["offset_rx"], case["offset"])
        frames.append(quantize(chirps))
    return frames, scene


def dc_stream(case, cfg, frames):
    stream = Stream(start_cycle=0, seed=case["seed"])
    period = chirp_period(cfg.n_s)
    for samples in frames:
        stream.frame(samples, cfg.n_tx, period)
        stream.idle(8 * period)
    return stream


# =============================================================================
# Reference runs of the model
# =============================================================================
def model_of_beats(env, change):
    """The model fed with the block's logs, every ADC beat passed through `change`."""
    kept = env.beat_log
    env.beat_log = [(c, u, pack_tdata(change(unpack_tdata(d)))) for c, u, d in kept]
    try:
        return env.build_model()
    finally:
        env.beat_log = kept


@contextmanager
def estimate_cleared_every_frame():
    """The model with the estimators cleared at every frame start, as before the
    estimate was carried."""
    carried = ing.Ingest._dc_frame_start

    def cleared(self, k):
        self.dc_acc = np.zeros((4, 2), dtype=np.int64)
        self.dc_shift = k

    ing.Ingest._dc_frame_start = cleared
    try:
        yield
    finally:
        ing.Ingest._dc_frame_start = carried


# =============================================================================
# Measures
# =============================================================================
def block_cellmaps(env, kept):
    """The block's cell map of every kept frame as [r, d] words, None where not written whole."""
    bursts = frame_writes(env, WID_CMAP)
    maps = {}
    pos = 0
    for frame in kept:
        shape = frame.expect_pass1().power.shape
        need = 4 * shape[0] * shape[1]
        got = bytearray(need)
        filled = 0
        while filled < need and pos < len(bursts):
            data = burst_bytes(bursts[pos])
            offset = bursts[pos].addr - frame.cfg.cmap_base
            pos += 1
            if offset < 0 or offset + len(data) > need:
                break
            got[offset:offset + len(data)] = data
            filled += len(data)
        maps[frame.seq] = (np.frombuffer(bytes(got), dtype="<u4").reshape(shape).astype(np.int64)
                           if filled == need else None)
    return maps


def near_power_db(power):
    """Mean linear power of the first NEAR_BINS range bins, from Q8.8 log2 POWER, in dB."""
    near = np.asarray(power[:NEAR_BINS], dtype=np.float64) / 256.0
    return 10.0 * math.log10(float(np.mean(np.exp2(near))))


def bursts_after_first(model):
    return [(f.seq, f.itfm_bursts) for f in model.kept()[1:]]


# =============================================================================
# Case
# =============================================================================
@cocotb.test()
async def dc_offset_carried(dut):
    """A 2,000 LSB offset on one RX with K = 8 is settled from the second frame on."""
    case = CASE
    env = TopEnv(dut, seed=case["seed"])
    cfg = make_config(case)
    frames, scene = frame_samples(case, cfg)
    stream = dc_stream(case, cfg, frames)
    env.watchdog(int(stream.arrays()[0][-1]) + 900_000 * case["frames"], case["name"])
    await env.reset()
    env.host.start()
    await env.write(REG["IRQ_ENABLE"], IRQ_ALL)
    await env.host.setup()
    await env.configure(cfg)
    await env.can(scene.can(0)["speed"], scene.can(0)["yaw"])
    await env.send(stream)
    model = env.build_model()
    await env.wait_records(len(model.started()), 900_000)
    model = env.build_model()

    report = Report(env)
    check_all(env, model, report, BASES)
    kept = model.kept()
    if len(kept) != case["frames"] or len(env.host.captures) != case["frames"]:
        report.fail(f"{len(kept)} frames kept and {len(env.host.captures)} records, "
                    f"expected {case['frames']}")

    # no interference flagged once the estimate has settled
    records = {c.record["seq"]: c.record for c in env.host.captures}
    for frame in kept:
        record = records.get(frame.seq)
        if record is None:
            continue
        env.note(f"frame {frame.seq}: record counts {record['itfm_bursts']} bursts, quality "
                 f"{record['quality']:#06x}, model {frame.itfm_bursts}")
        if frame is kept[0]:
            continue
        if record["itfm_bursts"] or record["quality"] & (1 << ing.Q_INTERFERENCE):
            report.fail(f"frame {frame.seq}: {record['itfm_bursts']} interference bursts with quality "
                        f"{record['quality']:#06x}, expected none after the first frame")

    # near range against the same scene without the offset
    def no_offset(beat):
        beat[case["offset_rx"]] -= case["offset"]
        return beat

    clean = model_of_beats(env, no_offset)
    with estimate_cleared_every_frame():
        old = env.build_model()
    env.model = model
    maps = block_cellmaps(env, kept)
    last = kept[-1] if kept else None
    seen = maps.get(last.seq) if last is not None else None
    clean_frames = clean.kept()
    if seen is None or len(clean_frames) != case["frames"]:
        report.fail("no cell map of the third frame, or the run without the offset kept "
                    f"{len(clean_frames)} frames")
    else:
        want = near_power_db(clean_frames[-1].expect_pass1().power)
        got = near_power_db(seen & 0xFFFF)
        old_db = near_power_db(old.kept()[-1].expect_pass1().power)
        env.note(f"frame {last.seq}: near-range power {got:.2f} dB, without the offset {want:.2f} dB, "
                 f"estimate cleared every frame {old_db:.2f} dB")
        if abs(got - want) > POWER_DB:
            report.fail(f"frame {last.seq}: near-range power {got:.2f} dB, {got - want:+.2f} dB from the "
                        f"scene without the offset, bound {POWER_DB} dB")

        # the case must tell a carried estimate from one cleared at every frame start
        old_bursts = bursts_after_first(old)
        env.note(f"estimate cleared every frame: bursts after the first frame {old_bursts}")
        if abs(old_db - want) <= POWER_DB and not any(n for _, n in old_bursts):
            report.fail("an estimate cleared at every frame start also meets both targets, "
                        "so the case cannot detect it")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


# =============================================================================
# pytest entries
# =============================================================================
@needs(FULL)
def test_dc_offset_carried():
    harness.run("dv.tb.test_top_dc", "dc_offset_carried", name="dc_offset_carried")
