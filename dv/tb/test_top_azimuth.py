# =============================================================================
# test_top_azimuth.py : isolated stationary points through the whole block
# =============================================================================

import math

import cocotb
import numpy as np

from dv.scene.scene import Mount, point_scene, quantize
from dv.tb import harness
from dv.tb.checks import Report, check_all
from dv.tb.env import CheckFailure, TopEnv
from dv.tb.scenario import BASES, make_config
from dv.tb.test_top_frames import run_frames
from dv.tb.units import FULL, long_case, needs
from dv.units.dbsm import dbsm_points

CASE = {"name": "azimuth_points", "n_s": 128, "n_l": 256, "n_tx": 1, "seed": 93, "frames": 1,
        "rfft_scale": dbsm_points.RFFT_SCALE, "dfft_scale": dbsm_points.DFFT_SCALE,
        "mount_x": 947, "mount_y": 230, "mount_yaw": 8192}


@cocotb.test()
async def azimuth_frame(dut):
    """One 128 x 256 frame of 20 dB points at 10 m/s, bit for bit, within the azimuth RMS target."""
    env = TopEnv(dut, seed=CASE["seed"])
    cfg = make_config(CASE)
    cfg.calibration = [(16384, 0)] * 12
    cfg.dbs_atol = dbsm_points.ATOL
    rows = range(dbsm_points.FIRST_BIN, cfg.n_r, dbsm_points.BIN_STEP)
    mount = Mount(x=CASE["mount_x"] / 256, y=CASE["mount_y"] / 256,
                  yaw=math.radians(CASE["mount_yaw"] * 360 / 65536))
    scene, truth = point_scene(CASE["seed"], mount, dbsm_points.SPEED, 0.0, rows, cfg.n_r,
                               dbsm_points.amplitude_for(dbsm_points.SNR_DB, cfg),
                               dbsm_points.NOISE_RMS, dbsm_points.BROADSIDE, dbsm_points.FOV)
    samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
    model = await run_frames(env, CASE, cfg, samples, scene)

    report = Report(env)
    check_all(env, model, report, BASES)
    if len(model.kept()) != 1 or len(env.host.captures) != 1:
        report.fail(f"{len(model.kept())} frames kept and {len(env.host.captures)} records, expected one")
    else:
        cap = env.host.captures[0]
        image = np.frombuffer(cap.image[:1280 * cfg.n_r], dtype="<u2").reshape(cfg.n_r, 640)[:, :600]
        err = dbsm_points.azimuth_errors(image.astype(np.int64), truth)
        rms = math.sqrt(np.mean(err ** 2))
        speed = cap.record["ego_speed"] / 65536
        heading = cap.record["ego_heading"] * 360 / 65536
        env.note(f"ego {speed:.3f} m/s at {heading:.2f} deg, health {cap.record['ego_health']:#06x}; "
                      f"{err.size} points: azimuth RMS {rms:.4f} deg, worst {np.abs(err).max():.4f} deg")
        if not cap.record["ego_health"] & 1:
            report.fail("ego health not GOOD, so no point was mapped by DBS")
        if not rms <= dbsm_points.TARGET_RMS:
            report.fail(f"azimuth RMS error {rms:.4f} deg over {dbsm_points.TARGET_RMS} deg")
    env.check()
    if not report.ok():
        raise CheckFailure("\n".join(report.lines[:40]))


@needs(FULL)
@long_case("one 128 x 256 frame, about 880,000 cycles and 7 minutes")
def test_azimuth_frame():
    harness.run("dv.tb.test_top_azimuth", "azimuth_frame", name="azimuth_frame")
