# =============================================================================
# dbsm_points.py : isolated stationary points for the azimuth measurement
# =============================================================================

import math
from dataclasses import dataclass

import numpy as np

from dv.model import pass2
from dv.model.config import Config
from dv.model.cube import cube_read, rfft_frame
from dv.model.pass1 import pass1
from dv.scene.scene import Mount, point_scene, quantize

# =============================================================================
# Measurement constants
# =============================================================================
N_S           = 128
N_L           = 256
SPEED         = 10.0       # sensor speed over ground, m/s
SNR_DB        = 20.0
NOISE_RMS     = 16.0       # ADC noise per part, LSB
BROADSIDE     = 45.0       # largest distance from broadside, degrees
FOV           = 70.0       # largest distance from boresight, degrees
FIRST_BIN     = 6
BIN_STEP      = 4
WINDOW_DEG    = 1.5        # centroid half-width around the row peak
PIXEL_DEG     = 0.25
TARGET_RMS    = 0.25
ATOL          = 0x0300
RFFT_SCALE    = 0x003
DFFT_SCALE    = 0x00F

# first scene seed of each set of eight frames
SEED_BASES    = (100, 300)

# (N_tx, mount yaw in degrees, vehicle yaw rate in rad/s) of each frame
FRAMES = [
    (1, 90.0, 0.0),
    (1, 45.0, 0.3),
    (1, -60.0, 0.0),
    (1, 135.0, -0.3),
    (3, 90.0, 0.3),
    (3, 45.0, 0.0),
    (3, -60.0, -0.3),
    (3, 135.0, 0.0),
]

DEG = 65536 / 360


def hann(length, size):
    i = np.arange(size)
    w = 0.5 - 0.5 * np.cos(2 * np.pi * (i + 0.5) / length)
    w[length:] = 0
    return [int(v) for v in np.round(w * 32767)]


def point_config(n_tx):
    cfg = Config(n_s=N_S, n_l=N_L, n_tx=n_tx, rfft_scale=RFFT_SCALE, dfft_scale=DFFT_SCALE,
                 dbs_vtol=0x80, dbs_atol=ATOL, dbs_xtol=0x148)
    cfg.range_window = hann(N_S, 512)
    cfg.doppler_window = hann(N_L, 256)
    return cfg


def amplitude_for(snr_db, cfg):
    """ADC amplitude of a point whose range-Doppler cell is snr_db over the noise."""
    w_r = np.array(cfg.range_window[:cfg.n_s], dtype=np.float64)
    w_d = np.array(cfg.doppler_window[:cfg.n_l], dtype=np.float64)
    gain = (w_r.sum() ** 2 / (w_r ** 2).sum()) * (w_d.sum() ** 2 / (w_d ** 2).sum())
    return math.sqrt(10 ** (snr_db / 10) * 2 * NOISE_RMS ** 2 / gain)


# =============================================================================
# Frames
# =============================================================================
@dataclass
class PointFrame:
    cfg: Config
    words: np.ndarray          # cell map [r, d]
    ego: pass2.EgoResult
    truth: list                # (range bin, azimuth in degrees)
    heading: float             # direction of the sensor velocity, degrees
    pass1: object              # pass-1 model result


def ego_truth(vx, vy):
    """Ego result from the true sensor velocity (m/s, sensor frame)."""
    speed = math.hypot(vx, vy)
    q_vx = int(round(vx * 65536))
    q_vy = int(round(vy * 65536))
    q_speed = int(round(speed * 65536))
    heading = int(round(math.degrees(math.atan2(vy, vx)) * DEG)) & 0xFFFF
    in_range = pass2.SPEED_MIN <= q_speed <= pass2.SPEED_MAX
    health = pass2.H_GOOD | in_range << 1 | pass2.H_SPEED_FRESH | pass2.H_YAW_FRESH | pass2.H_SRC_CAN
    return pass2.EgoResult(q_vx, q_vy, q_speed, heading, health, True, in_range, 0)


def point_frame(n_tx, mount_yaw, yaw_rate, seed):
    """One frame of isolated stationary points at 20 dB, one every BIN_STEP range bins."""
    cfg = point_config(n_tx)
    mount = Mount(x=3.7, y=0.9, yaw=math.radians(mount_yaw))
    scene, truth = point_scene(seed, mount, SPEED, yaw_rate, range(FIRST_BIN, cfg.n_r, BIN_STEP),
                               cfg.n_r, amplitude_for(SNR_DB, cfg), NOISE_RMS, BROADSIDE, FOV)
    vx, vy = scene.sensor_velocity()
    heading = math.degrees(math.atan2(vy, vx))

    # acquisition and pass 1 on the ADC samples; DC removal and mitigation are off
    samples = quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))
    bins_re, bins_im, _ = rfft_frame(cfg, samples[..., 0], samples[..., 1])
    received = np.ones((cfg.n_l, cfg.n_tx), dtype=bool)
    cube_re, cube_im = cube_read(cfg, bins_re, bins_im, received)
    result = pass1(cfg, cube_re, cube_im)
    return PointFrame(cfg, result.words.astype(np.int64), ego_truth(vx, vy), truth, heading, result)


# =============================================================================
# Azimuth read-out
# =============================================================================
def pixel_angle(j):
    """Azimuth of the centre of pixel j, degrees."""
    return (np.asarray(j, dtype=np.float64) - 299.5) * PIXEL_DEG


def row_azimuth(row):
    """Power-weighted centroid of the pixels within WINDOW_DEG of the row's peak."""
    row = np.asarray(row, dtype=np.float64)
    peak = int(np.argmax(row))
    half = int(round(WINDOW_DEG / PIXEL_DEG))
    lo, hi = max(0, peak - half), min(row.size, peak + half + 1)
    weight = np.exp2(row[lo:hi] / 256.0)
    return float((weight * pixel_angle(np.arange(lo, hi))).sum() / weight.sum())


def azimuth_errors(image, truth):
    """Error of every point, degrees, wrapped to +-180."""
    out = []
    for r, theta in truth:
        err = row_azimuth(image[r]) - theta
        out.append((err + 180) % 360 - 180)
    return np.array(out)
