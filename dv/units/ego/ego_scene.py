# =============================================================================
# ego_scene.py : synthetic detection lists with known sensor velocity
# =============================================================================

import math
from types import SimpleNamespace

import numpy as np

from dv.model import pass2

SPAN = 0x207230
LOG2_ND = 8
N_TX = 3
MOUNT_X = 921
MOUNT_Y = 205
MOUNT_YAW = 8192
MAX_AGE = 100_000_000
GATE = 0x80
FRAME_NS = 50_000_000
SINE_NOISE = 10.0


def config(**changes):
    cfg = dict(mount_x=MOUNT_X, mount_y=MOUNT_Y, mount_yaw=MOUNT_YAW, can_max_age=MAX_AGE,
               ego_gate=GATE, vel_span=SPAN, n_tx=N_TX, log2_nd=LOG2_ND)
    cfg.update(changes)
    return SimpleNamespace(**cfg)


def sensor_velocity(cfg, speed, yaw_rate):
    """Velocity of the sensor in its own frame, double precision."""
    mx = cfg.mount_x / 256
    my = cfg.mount_y / 256
    ux = speed - yaw_rate * my
    uy = yaw_rate * mx
    g = cfg.mount_yaw * 2 * math.pi / 65536
    return ux * math.cos(g) + uy * math.sin(g), -ux * math.sin(g) + uy * math.cos(g)


def cell_word(rng, cfg, v_r, sigma, conf_rate=0.6):
    """Cell word of a point with radial velocity v_r (m/s) and sine sigma."""
    n_d = 1 << cfg.log2_nd
    step = cfg.vel_span / 65536 / n_d
    d = int(round(v_r / step))
    k = (d + n_d // 2) // n_d
    dop = (d - k * n_d) % n_d
    k = max(-1, min(1, k))
    conf = int(rng.random() < conf_rate)
    if conf or rng.random() < 0.5:
        k_s = k
    else:
        k_s = int(rng.choice([c for c in (-1, 0, 1) if c != k]))
    if cfg.n_tx == 3:
        h = ((k - k_s + 4) % 3) - 1
    elif cfg.n_tx == 2:
        h = (k - k_s) % 2
        if h == 0:
            k_s = k
    else:
        h = 0
        k_s = 0
        conf = 0
    s = int(round(1024 * sigma + rng.normal(0, SINE_NOISE)))
    sine = int(pass2.wrap11(s + h * pass2.OFF[cfg.n_tx])) & 0xFFF
    code = {0: 0, 1: 1, -1: 3}[k_s]
    power = int(rng.integers(0x0800, 0x3000))
    return dop, (1 << 31) | (conf << 30) | (code << 28) | (sine << 16) | power


def frame(rng, cfg, speed, yaw_rate, stationary, mover_share=0.30, outlier_share=0.05,
          jam=None, fov=70.0):
    """Detections (range, dop, word) in decision order and the true sensor velocity.

    jam: velocity (m/s, vehicle x axis) shared by all movers, which then stand on the left.
    """
    vx, vy = sensor_velocity(cfg, speed, yaw_rate)
    total = stationary / (1.0 - mover_share - outlier_share)
    movers = int(round(total * mover_share))
    outliers = int(round(total * outlier_share))
    g = cfg.mount_yaw * 2 * math.pi / 65536
    dets = []
    for _ in range(stationary):
        theta = math.radians(rng.uniform(-fov, fov))
        v_r = -(vx * math.cos(theta) + vy * math.sin(theta))
        dets.append(cell_word(rng, cfg, v_r, math.sin(theta)))
    for _ in range(movers):
        theta = math.radians(rng.uniform(-fov, fov))
        if jam is None:
            offset = rng.uniform(1.0, 12.0) * rng.choice([-1, 1])
            v_r = -(vx * math.cos(theta) + vy * math.sin(theta)) + offset
        else:
            theta = math.radians(rng.uniform(5.0, fov))
            own = jam + rng.normal(0, 0.15)
            jx, jy = own * math.cos(g), -own * math.sin(g)
            v_r = -((vx - jx) * math.cos(theta) + (vy - jy) * math.sin(theta))
        dets.append(cell_word(rng, cfg, v_r, math.sin(theta)))
    n_d = 1 << cfg.log2_nd
    for _ in range(outliers):
        word = (1 << 31) | (int(rng.integers(0, 4)) << 28) | (int(rng.integers(0, 2)) << 30) \
            | ((int(rng.integers(-1024, 1024)) & 0xFFF) << 16) | int(rng.integers(0x0800, 0x3000))
        dets.append((int(rng.integers(0, n_d)), word))
    ranges = rng.integers(0, 512, len(dets))
    order = np.lexsort((np.array([d[0] for d in dets]), ranges))
    return [(int(ranges[i]), dets[i][0], dets[i][1]) for i in order], (vx, vy)


def q16(value):
    return int(round(value * 65536)) & 0xFFFFFFFF


def can_values(speed, yaw_rate, t_last, age=0, yaw_age=None):
    yaw_age = age if yaw_age is None else yaw_age
    return dict(speed=q16(speed), speed_ts=(t_last - age) & (2 ** 64 - 1), yaw=q16(yaw_rate),
                yaw_ts=(t_last - yaw_age) & (2 ** 64 - 1))


def errors(result, truth):
    """Speed error (m/s) and heading error (degrees) of an ego result."""
    vx, vy = truth
    speed_err = result.speed / 65536 - math.hypot(vx, vy)
    head = math.degrees(math.atan2(vy, vx))
    head_err = (result.heading * 360 / 65536 - head + 180) % 360 - 180
    return speed_err, head_err
