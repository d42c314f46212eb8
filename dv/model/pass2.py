# =============================================================================
# pass2.py : ego, mapper, image, target list and grid
# =============================================================================

import math
from dataclasses import dataclass, field

import numpy as np

from .fixed import log2q_array, rnd, round_half_away, sat

SPEC_READY = True

ATAN24 = [round_half_away(2 ** 24 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(24)]
COMP = 159188
TURN24 = 1 << 24
SPEED_MIN = 98_304
SPEED_MAX = 2_621_440
ASIN_T = np.array([round_half_away(32768 * math.asin(s / 1024) / math.pi) for s in range(1025)],
                  dtype=np.int64)
COS_T = np.array([min(32767, round_half_away(32768 * math.sqrt(1 - (s / 1024) ** 2))) for s in range(1025)],
                 dtype=np.int64)
EXP_T = np.array([round_half_away(256 * 2 ** (m / 256)) for m in range(256)], dtype=np.int64)
OFF = {1: 0, 2: 256, 3: 171}

# health bits
H_GOOD = 1 << 0
H_IN_RANGE = 1 << 1
H_SPEED_FRESH = 1 << 2
H_YAW_FRESH = 1 << 3
H_SRC_CAN = 1 << 4


class NotSpecified(NotImplementedError):
    pass


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def s24(z):
    """24-bit angle as a signed value (array or scalar)."""
    z = np.asarray(z, dtype=np.int64) & (TURN24 - 1)
    return np.where(z >= (1 << 23), z - TURN24, z)


def wrap16(a):
    a = np.asarray(a, dtype=np.int64) & 0xFFFF
    return np.where(a >= 32768, a - 65536, a)


def wrap11(a):
    return ((np.asarray(a, dtype=np.int64) + 1024) % 2048) - 1024


def comp(v, s):
    return rnd(np.asarray(v, dtype=np.int64) * COMP, s)


# =============================================================================
# CORDIC (section 9.2)
# =============================================================================
def cordic_rot(x, y, z, n):
    """ROT(x, y, z, N): turn (x, y) by the 24-bit angle z. Arrays broadcast."""
    x = np.array(x, dtype=np.int64)
    y = np.array(y, dtype=np.int64)
    z = np.asarray(z, dtype=np.int64) & (TURN24 - 1)
    x, y, z = np.broadcast_arrays(x, y, z)
    x = x.copy()
    y = y.copy()
    flip = ((z >> 23) & 1) != ((z >> 22) & 1)
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = s24(np.where(flip, z + (1 << 23), z))
    for i in range(n):
        d = np.where(z >= 0, 1, -1)
        x, y = x - d * (y >> i), y + d * (x >> i)
        z = z - d * ATAN24[i]
    return x, y, z


def cordic_vec(x, y, n):
    """VEC(x, y, N): returns (x, z) with z the angle modulo 2^24."""
    x = np.array(x, dtype=np.int64)
    y = np.array(y, dtype=np.int64)
    neg = x < 0
    z = np.where(neg, 1 << 23, 0).astype(np.int64)
    x = np.where(neg, -x, x)
    y = np.where(neg, -y, y)
    for i in range(n):
        d = np.where(y < 0, 1, -1)
        x, y = x - d * (y >> i), y + d * (x >> i)
        z = z - d * ATAN24[i]
    return x, z & (TURN24 - 1)


def arcsine(x_c):
    """Double-rotation arcsine of section 9.9: x_c Q2.22 -> 24-bit angle A."""
    x_c = np.asarray(x_c, dtype=np.int64)
    big_x = np.full(x_c.shape, 1 << 24, dtype=np.int64)
    big_y = np.zeros(x_c.shape, dtype=np.int64)
    t = 4 * x_c
    e = -t
    z = np.zeros(x_c.shape, dtype=np.int64)
    for i in range(1, 23):
        d = np.where(big_x >= 0, np.where(e < 0, 1, -1), np.where(big_y >= 0, -1, 1))
        xs = big_x >> (i - 1)
        ys = big_y >> (i - 1)
        nx = big_x - (big_x >> (2 * i)) - d * ys
        ny = big_y - (big_y >> (2 * i)) + d * xs
        ne = e + d * xs - (big_y >> (2 * i)) - (t >> (2 * i))
        t = t + (t >> (2 * i))
        big_x, big_y, e = nx, ny, ne
        z = z + 2 * d * ATAN24[i]
    return z


# =============================================================================
# Ego (sections 9.3 to 9.5)
# =============================================================================
SINE_LIM = 896
DET_MIN = 1 << 22
TOL = 96
TOL_SHIFT = 6
MIN_INLIERS = 16
NARROW = 1
JUMP_GATE = 131_072
ACC_STEP = 825
AGE_SHIFT = 20
AGE_MAX = 65_535
REF_MAX = 32_767
GATE_MAX = 65_535
MOUNT_X_MIN = 256
YAW_MAX = 128                  # Q8.8 rad/s, gate of a CAN reference with stale CAN yaw
RADAR_YAW_MAX = (1 << 23) - 1
HYPOTHESES = 64
LFSR_TAPS = 0x8020_0003

H_SRC_RADAR = 1 << 5
H_YAW_HELD = 1 << 6
H_YAW_RADAR = 1 << 7
H_FIT_VALID = 1 << 8
H_DISAGREE = 1 << 9
H_JUMP = 1 << 10
H_PRED_CAN = 1 << 11
H_PRED_PREV = 1 << 12
H_INLIERS_LSB = 13

# pose source of the result
POSE_RESULT = 0
POSE_CAN = 1
POSE_KEPT = 2
POSE_NONE = 3


@dataclass
class EgoResult:
    vx: int
    vy: int
    speed: int
    heading: int
    health: int
    good: bool
    in_range: bool
    yaw: int
    fit: object = None
    pose_src: int = None
    pose_speed: int = None
    pose_heading: int = None
    pose_yaw: int = None

    def __post_init__(self):
        # results built without a pose move the grid only when good
        if self.pose_src is None:
            self.pose_src = POSE_RESULT if self.good else POSE_NONE
        if self.pose_speed is None:
            moved = self.pose_src == POSE_RESULT
            self.pose_speed = self.speed if moved else 0
            self.pose_heading = self.heading if moved else 0
            self.pose_yaw = self.yaw if moved else 0

    def quality(self, pose_advanced=True):
        """Quality bits 10 to 15; the pose bits only when the grid pass moved the pose."""
        from .ingest import Q_CAN_STALE, Q_EGO_NOT_GOOD, Q_POSE_CAN, Q_POSE_KEPT, Q_SPEED_RANGE
        q = 0
        if pose_advanced and self.pose_src == POSE_CAN:
            q |= 1 << Q_POSE_CAN
        if pose_advanced and self.pose_src == POSE_KEPT:
            q |= 1 << Q_POSE_KEPT
        if not self.good:
            q |= 1 << Q_EGO_NOT_GOOD
        if not self.in_range:
            q |= 1 << Q_SPEED_RANGE
        if not (self.health & H_SPEED_FRESH) or not (self.health & H_YAW_FRESH):
            q |= 1 << Q_CAN_STALE
        return q


@dataclass
class Previous:
    """Last result delivered with GOOD = 1 (section 9.5.1)."""
    vx: int
    vy: int
    time: int
    speed: int = None
    heading: int = None
    yaw: int = 0

    def __post_init__(self):
        if self.speed is None:
            self.speed, self.heading = speed_heading(self.vx, self.vy)


@dataclass
class FitResult:
    valid: bool = False
    vx: int = 0
    vy: int = 0
    entries: int = 0
    inliers: int = 0               # K_F
    best: int = None
    counts: list = field(default_factory=list)
    near: list = field(default_factory=list)
    first: object = None           # first refit pass
    second: object = None          # second refit pass
    yaw: int = None                # radar yaw rate, None when it does not exist
    forward: int = None            # f^F, forward speed at the reference point


@dataclass
class RefitPass:
    k: int = 0
    solvable: bool = False
    vx: int = 0
    vy: int = 0


def fresh(ts, t, max_age):
    ts &= (1 << 64) - 1
    t &= (1 << 64) - 1
    distance = t - ts if ts <= t else ts - t
    return distance <= max_age


def can_velocity(cfg, can, omega=None):
    """Section 9.3: sensor velocity (v_x, v_y) from CAN, and the yaw rate.

    omega replaces the CAN yaw rate when given (CAN_YAW stale).
    """
    v_c = int(sat(signed(can["speed"], 32), 24))
    if omega is None:
        omega = int(sat(signed(can["yaw"], 32), 24))
    u_x = int(sat(v_c - int(rnd(omega * cfg.mount_y, 8)), 24))
    u_y = int(sat(int(rnd(omega * cfg.mount_x, 8)), 24))
    x_r, y_r, _ = cordic_rot(16 * u_x, 16 * u_y, -256 * cfg.mount_yaw, 20)
    v_x = int(sat(comp(x_r, 22), 24))
    v_y = int(sat(comp(y_r, 22), 24))
    return v_x, v_y, omega


def speed_heading(v_x, v_y):
    x_v, z_v = cordic_vec(16 * v_x, 16 * v_y, 20)
    speed = min((1 << 24) - 1, int(comp(x_v, 22)))
    heading = int(rnd(int(z_v), 8)) % 65536
    return speed, heading


class Lfsr:
    def __init__(self, seq):
        q = seq % 65536
        self.state = 65536 * q + (65535 - q)

    def draw(self):
        for _ in range(16):
            self.state = (self.state >> 1) ^ LFSR_TAPS if self.state & 1 else self.state >> 1
        return self.state & 0xFFFF


def fit_list(cfg, detections, prediction):
    """Section 9.5.2: entries (c, s, w) from (r, d, word) detections in arrival order."""
    if not detections:
        return np.zeros((0, 3), dtype=np.int64)
    words = np.array([w for _, _, w in detections], dtype=np.int64)
    d = np.array([dd for _, dd, _ in detections], dtype=np.int64)
    g = prediction is not None
    vx10, vy10 = (int(rnd(prediction[0], 6)), int(rnd(prediction[1], 6))) if g else (0, 0)
    cells = unwrap(cfg, words, d, g, vx10, vy10)
    keep = (cells["det"] == 1) & (np.abs(cells["sigma"]) <= SINE_LIM)
    if g:
        keep &= 4 * np.abs(cells["v_r"] - cells["v_p0"]) <= cfg.vel_span
    sigma = cells["sigma"][keep]
    c = COS_T[np.abs(sigma)]
    w = sat(rnd(cells["v_r"][keep], 8), 16)
    return np.stack([c, sigma, w], axis=1).astype(np.int64)


def residual_ok(entries, u_x, u_y, tau):
    c, s, w = entries[:, 0], entries[:, 1], entries[:, 2]
    return np.abs(32768 * w + u_x * c + 32 * u_y * s) <= 32768 * tau


def tolerance(u_x, u_y):
    return TOL + ((abs(u_x) + abs(u_y)) >> TOL_SHIFT)


def inliers(entries, u_x, u_y):
    return residual_ok(entries, u_x, u_y, tolerance(u_x, u_y))


def refit(entries, sel):
    """Section 9.5.5: one least-squares pass over the selected entries."""
    cc = [int(v) for v in entries[sel, 0]]
    ss = [int(v) for v in entries[sel, 1]]
    ww = [int(v) for v in entries[sel, 2]]
    out = RefitPass(k=len(cc))
    s_cc = sum(x * x for x in cc)
    s_ss = sum(x * x for x in ss)
    s_cs = sum(x * y for x, y in zip(cc, ss))
    s_wc = sum(x * y for x, y in zip(ww, cc))
    s_ws = sum(x * y for x, y in zip(ww, ss))
    a_ = s_cc >> 16
    b_ = s_ss >> 6
    e_ = s_cs >> 11
    u_ = s_wc >> 9
    v_ = s_ws >> 4
    delta = a_ * b_ - e_ * e_
    x_ = u_ * b_ - v_ * e_
    y_ = v_ * a_ - u_ * e_
    if delta <= 0:
        return out
    mag_x = (65536 * abs(x_)) // delta
    mag_y = (65536 * abs(y_)) // delta
    out.vx = -mag_x if x_ > 0 else mag_x
    out.vy = -mag_y if y_ > 0 else mag_y
    out.solvable = (out.k >= MIN_INLIERS and 16 * delta >= a_ * b_
                    and mag_x < (1 << 23) - 1 and mag_y < (1 << 23) - 1)
    return out


def clamp_q8(v):
    return max(-REF_MAX, min(REF_MAX, int(rnd(v, 8))))


def radar_fit(entries, seq, reference=None, gate=0):
    """Sections 9.5.3 to 9.5.5: hypotheses, consensus and two refit passes.

    reference: (r_x, r_y) in Q8.8 m/s, or None; gate: G_R in Q8.8 m/s.
    """
    m = len(entries)
    result = FitResult(entries=m, counts=[0] * HYPOTHESES, near=[False] * HYPOTHESES)
    if m < 2:
        return result
    lfsr = Lfsr(seq)
    c = [int(v) for v in entries[:, 0]]
    s = [int(v) for v in entries[:, 1]]
    w = [int(v) for v in entries[:, 2]]
    hyps = [None] * HYPOTHESES
    for j in range(HYPOTHESES):
        r1 = lfsr.draw()
        r2 = lfsr.draw()
        if j == 0 and reference is not None:
            hyps[0] = reference
            result.near[0] = True
            result.counts[0] = int(inliers(entries, *reference).sum())
            continue
        a = (r1 * m) >> 16
        b = a + 1 + ((r2 * (m - 1)) >> 16)
        if b >= m:
            b -= m
        det = c[a] * s[b] - s[a] * c[b]
        n_x = 32 * (w[b] * s[a] - w[a] * s[b])
        n_y = w[a] * c[b] - w[b] * c[a]
        if abs(det) < DET_MIN:
            continue
        mag_x = (1024 * abs(n_x)) // abs(det)
        mag_y = (1024 * abs(n_y)) // abs(det)
        if mag_x >= 32767 or mag_y >= 32767:
            continue
        u_x = -mag_x if (n_x < 0) != (det < 0) else mag_x
        u_y = -mag_y if (n_y < 0) != (det < 0) else mag_y
        hyps[j] = (u_x, u_y)
        result.counts[j] = int(inliers(entries, u_x, u_y).sum())
        result.near[j] = (reference is None
                          or abs(u_x - reference[0]) + abs(u_y - reference[1]) <= gate)

    # reference when it holds enough inliers, then best near it, then best overall
    counts = result.counts

    def enough(n):
        return n >= MIN_INLIERS and 4 * n >= m

    best = counts.index(max(counts))
    near = [j for j in range(HYPOTHESES) if result.near[j]]
    if reference is not None and enough(counts[0]):
        best = 0
    elif near:
        best_near = max(near, key=lambda j: (counts[j], -j))
        if enough(counts[best_near]):
            best = best_near
    if counts[best] == 0:
        return result
    result.best = best

    first = refit(entries, inliers(entries, *hyps[best]))
    result.first = first
    result.inliers = first.k
    if not (first.solvable and 4 * first.k >= m):
        return result
    u_x, u_y = clamp_q8(first.vx), clamp_q8(first.vy)
    second = refit(entries, residual_ok(entries, u_x, u_y, tolerance(u_x, u_y) >> NARROW))
    result.second = second
    result.inliers = second.k
    if second.solvable:
        result.valid = True
        result.vx, result.vy = second.vx, second.vy
    return result


def age_units(t_last, t_prev):
    """n of section 9.5.1: age of the kept result in units of 2^AGE_SHIFT ns."""
    t_last &= (1 << 64) - 1
    t_prev &= (1 << 64) - 1
    age = t_last - t_prev if t_prev <= t_last else 0
    return min(age >> AGE_SHIFT, AGE_MAX)


def jump_gate(t_last, t_prev):
    return JUMP_GATE + ACC_STEP * age_units(t_last, t_prev)


def reference_gate(ego_gate, t_last, t_prev):
    """G_R of the kept result as the reference (Q8.8 m/s)."""
    return min(GATE_MAX, ego_gate + ((ACC_STEP * age_units(t_last, t_prev)) >> 8))


def lever_gate(cfg):
    """G_R of the CAN velocity as the reference while CAN yaw is stale (Q8.8 m/s)."""
    return min(GATE_MAX, cfg.ego_gate + ((YAW_MAX * (abs(cfg.mount_x) + abs(cfg.mount_y))) >> 8))


def predicts(t_last, previous, vel_span):
    """P of section 9.5.1: the kept result predicts while 4·J < VEL_SPAN."""
    return previous is not None and 4 * jump_gate(t_last, previous.time) < vel_span


def fit_vehicle(cfg, v_x, v_y):
    """(u_x^F, u_y^F) of section 9.5.7: the fit velocity in the vehicle frame."""
    x_y, y_y, _ = cordic_rot(16 * v_x, 16 * v_y, 256 * cfg.mount_yaw, 20)
    return int(sat(comp(x_y, 22), 24)), int(sat(comp(y_y, 22), 24))


def radar_yaw(cfg, v_x, v_y):
    """Section 9.5.7: yaw rate (Q8.16 rad/s) from the fit velocity, None without one."""
    if abs(cfg.mount_x) < MOUNT_X_MIN:
        return None
    _, u_y = fit_vehicle(cfg, v_x, v_y)
    mag = min(RADAR_YAW_MAX, (256 * abs(u_y)) // abs(cfg.mount_x))
    return -mag if (u_y < 0) != (cfg.mount_x < 0) else mag


def forward_speed(cfg, v_x, v_y, yaw):
    """f^F of section 9.5.7 with the result's yaw rate ω_R, exact."""
    u_x, _ = fit_vehicle(cfg, v_x, v_y)
    return u_x + int(rnd(yaw * cfg.mount_y, 8))


def ego(cfg, can, t_last, detections=(), seq=0, previous=None):
    """can: dict speed, speed_ts, yaw, yaw_ts (register values); t_last: frame T_LAST;
    detections: (r, d, word) in arrival order; previous: Previous or None."""
    v_c = int(sat(signed(can["speed"], 32), 24))
    speed_fresh = fresh(can["speed_ts"], t_last, cfg.can_max_age)
    yaw_fresh = fresh(can["yaw_ts"], t_last, cfg.can_max_age)
    can_ok = speed_fresh and yaw_fresh
    kept = previous is not None
    prev_ok = predicts(t_last, previous, cfg.vel_span)

    # a stale CAN yaw rate is replaced by the kept one, or by 0
    if yaw_fresh:
        omega = None
    else:
        omega = previous.yaw if prev_ok else 0
    vx_can, vy_can, omega = can_velocity(cfg, can, omega)

    # prediction for the unwrap, reference and gate for the consensus
    if speed_fresh:
        prediction = (vx_can, vy_can)
    elif prev_ok:
        prediction = (previous.vx, previous.vy)
    else:
        prediction = None
    if can_ok:
        ref_v, gate = (vx_can, vy_can), cfg.ego_gate
    elif kept:
        ref_v, gate = (previous.vx, previous.vy), reference_gate(cfg.ego_gate, t_last, previous.time)
    elif speed_fresh:
        ref_v, gate = (vx_can, vy_can), lever_gate(cfg)
    else:
        ref_v, gate = None, None
    reference = (clamp_q8(ref_v[0]), clamp_q8(ref_v[1])) if ref_v is not None else None
    fit = radar_fit(fit_list(cfg, list(detections), prediction), seq, reference, gate or 0)
    if fit.valid:
        fit.yaw = radar_yaw(cfg, fit.vx, fit.vy)

    # yaw rate: CAN, then radar, then held
    yaw_radar = not yaw_fresh and fit.yaw is not None
    yaw_held = not yaw_fresh and fit.yaw is None
    yaw = omega if yaw_fresh else (fit.yaw if yaw_radar else 0)
    if fit.valid:
        fit.forward = forward_speed(cfg, fit.vx, fit.vy, yaw)

    # fusion and gates
    v_x, v_y = (fit.vx, fit.vy) if fit.valid else (vx_can, vy_can)
    disagree_ref = (fit.valid and ref_v is not None
                    and abs(fit.vx - ref_v[0]) + abs(fit.vy - ref_v[1]) > 256 * gate)
    disagree_speed = fit.valid and speed_fresh and abs(fit.forward - v_c) > 256 * cfg.ego_gate
    disagree = disagree_ref or disagree_speed
    jump = (not can_ok and kept
            and abs(v_x - previous.vx) + abs(v_y - previous.vy) > jump_gate(t_last, previous.time))
    good = (fit.valid or can_ok) and (speed_fresh or kept) and not disagree and not jump
    speed, heading = speed_heading(v_x, v_y)
    in_range = SPEED_MIN <= speed <= SPEED_MAX

    health = ((H_GOOD * good) | (H_IN_RANGE * in_range) | (H_SPEED_FRESH * speed_fresh)
              | (H_YAW_FRESH * yaw_fresh) | (H_SRC_CAN * (not fit.valid)) | (H_SRC_RADAR * fit.valid)
              | (H_YAW_HELD * yaw_held) | (H_YAW_RADAR * yaw_radar)
              | (H_FIT_VALID * fit.valid) | (H_DISAGREE * disagree) | (H_JUMP * jump)
              | (H_PRED_CAN * speed_fresh) | (H_PRED_PREV * (not speed_fresh and prev_ok))
              | (min(7, fit.inliers >> 4) << H_INLIERS_LSB))

    # pose velocity of the grid
    if good:
        pose = (POSE_RESULT, speed, heading, yaw)
    elif speed_fresh:
        pose = (POSE_CAN, *speed_heading(vx_can, vy_can), omega)
    elif prev_ok:
        pose = (POSE_KEPT, previous.speed, previous.heading, omega)
    else:
        pose = (POSE_NONE, 0, 0, 0)
    return EgoResult(v_x, v_y, speed, heading, health, good, in_range, yaw, fit, *pose)


def next_previous(result, t_last, previous):
    """The kept previous result after a frame's ego stage."""
    if not result.good:
        return previous
    return Previous(result.vx, result.vy, t_last, result.speed, result.heading, result.yaw)


# =============================================================================
# Mapper (sections 9.6 to 9.12)
# =============================================================================
def v_pred(vx10, vy10, sigma):
    sigma = np.asarray(sigma, dtype=np.int64)
    return -rnd(vx10 * COS_T[np.abs(sigma)] + vy10 * 32 * sigma, 9)


@dataclass
class MapResult:
    v_r: np.ndarray
    k: np.ndarray
    sigma: np.ndarray
    theta_c: np.ndarray
    theta_out: np.ndarray
    dbs: np.ndarray
    mover: np.ndarray
    listed: np.ndarray
    image: np.ndarray          # [r, 600] uint16
    entries: list = field(default_factory=list)
    dbs_cells: int = 0


def unwrap(cfg, words, d, g, vx10, vy10):
    """Sections 9.7 and 9.8 for cell words with natural Doppler bins d (any shape)."""
    words = np.asarray(words, dtype=np.int64)
    d = np.asarray(d, dtype=np.int64)
    n_d = cfg.n_d
    n_bits = n_d.bit_length() - 1
    sine = (words >> 16) & 0xFFF
    sine = np.where(sine >= 2048, sine - 4096, sine)
    code = (words >> 28) & 3
    k_s = np.where(code == 1, 1, np.where(code == 3, -1, 0))
    conf = (words >> 30) & 1
    d_s = np.where(d < n_d // 2, d, d - n_d)
    span = cfg.vel_span
    v0 = rnd(d_s * span, n_bits)
    vp0 = v_pred(vx10, vy10, wrap11(sine))

    if not g:
        k = k_s.copy()
    else:
        full = np.ones(words.shape, dtype=bool)
        restrict = conf == 1
        if cfg.n_tx == 3:
            allowed = {0: np.where(restrict, k_s == 0, full), 1: np.where(restrict, k_s == 1, full),
                       -1: np.where(restrict, k_s == -1, full)}
        elif cfg.n_tx == 2:
            allowed = {0: np.where(restrict, k_s == 0, full), 1: np.where(restrict, k_s != 0, full),
                       -1: np.where(restrict, k_s != 0, full)}
        else:
            allowed = {0: full, 1: full, -1: full}
        best = np.full(words.shape, np.iinfo(np.int64).max, dtype=np.int64)
        k = np.zeros(words.shape, dtype=np.int64)
        for cand in (0, 1, -1):
            dist = np.abs(v0 + cand * span - vp0)
            take = allowed[cand] & (dist < best)
            k = np.where(take, cand, k)
            best = np.where(take, dist, best)
    v_r = v0 + k * span

    if cfg.n_tx == 3:
        h = ((k - k_s + 4) % 3) - 1
    elif cfg.n_tx == 2:
        h = (k - k_s) % 2
    else:
        h = np.zeros_like(k)
    sigma = wrap11(sine - h * OFF[cfg.n_tx])
    return {"v_r": v_r, "k": k, "k_s": k_s, "sigma": sigma, "v_p0": vp0, "conf": conf,
            "det": (words >> 31) & 1, "power": words & 0xFFFF}


def angle_tolerance(cfg):
    """ATOL' of section 9.10, widened for the smaller arrays."""
    atol = cfg.dbs_atol
    return {1: 3 * atol, 2: atol + (atol >> 1)}.get(cfg.n_tx, atol)


TWO_PI_Q13 = 51472             # round(2·pi·2^13)
BAND_ANGLE_MAX = 16384


def band_constants(cfg, speed):
    """R and H of section 9.10, fixed once a frame."""
    r = int(rnd(TWO_PI_Q13 * min(angle_tolerance(cfg), BAND_ANGLE_MAX), 13))
    h = int(rnd((speed >> 8) * r, 17))
    return r, h


def stationary_band(cfg, speed, vx10, vy10, sigma):
    """BAND of section 9.10 for cells of coarse sine sigma."""
    sigma = np.asarray(sigma, dtype=np.int64)
    r, h = band_constants(cfg, speed)
    t = rnd(np.abs(vx10 * 32 * sigma - vy10 * COS_T[np.abs(sigma)]), 17)
    return 256 * cfg.dbs_vtol + rnd((t + h) * r, 8)


def map_cells(cfg, words, ego_result, seq):
    """Pass 2 over the cell map words [r, d]."""
    words = np.asarray(words, dtype=np.int64)
    n_r, n_d = words.shape
    g = bool(ego_result.good)
    in_range = bool(ego_result.in_range)
    d = np.broadcast_to(np.arange(n_d), (n_r, n_d))
    vx10 = int(rnd(ego_result.vx, 6))
    vy10 = int(rnd(ego_result.vy, 6))
    cells = unwrap(cfg, words, d, g, vx10, vy10)
    v_r, k, sigma = cells["v_r"], cells["k"], cells["sigma"]
    conf, det, power = cells["conf"], cells["det"], cells["power"]
    theta_c = np.sign(sigma) * ASIN_T[np.abs(sigma)]
    vpred = v_pred(vx10, vy10, sigma)

    band = stationary_band(cfg, ego_result.speed, vx10, vy10, sigma)
    mover = g & (np.abs(v_r - vpred) > band)
    if in_range:
        recip = (1 << 40) // ego_result.speed
        x = sat(rnd(-v_r * recip, 18), 25)
        x_c = np.clip(x, -(1 << 22), 1 << 22)
        a16 = rnd(arcsine(x_c), 8)
        psi = ego_result.heading
        theta_p = (psi + (16384 - a16)) & 0xFFFF
        theta_m = (psi - (16384 - a16)) & 0xFFFF
        dp = np.abs(wrap16(theta_p - theta_c))
        dm = np.abs(wrap16(theta_m - theta_c))
        theta_d = np.where(dp <= dm, theta_p, theta_m)
        delta = np.minimum(dp, dm)
        x_ok = np.abs(x) <= (1 << 22) + 128 * cfg.dbs_xtol
        a_ok = delta <= angle_tolerance(cfg)
        dbs = g & (~mover) & x_ok & a_ok
        theta_out = np.where(dbs, wrap16(theta_d), theta_c)
    else:
        dbs = np.zeros(words.shape, dtype=bool)
        theta_out = theta_c.copy()

    image = splat(power, theta_out)
    listed = (det == 1) & ((g & mover) | (not g))
    entries = []
    for r, dd in zip(*np.nonzero(listed)):
        kk = int(k[r, dd])
        flags = (int(g and mover[r, dd])) | ((not g) << 1) | (int(conf[r, dd]) << 2) \
            | (int(dbs[r, dd]) << 3) | ((kk == 1) << 4) | ((kk == -1) << 5)
        entries.append(list_entry(int(r), int(dd), int(sat(rnd(v_r[r, dd], 8), 16)),
                                  int(theta_out[r, dd]), int(power[r, dd]), int(sigma[r, dd]),
                                  flags, seq))
    return MapResult(v_r, k, sigma, theta_c, theta_out, dbs, mover, listed, image, entries,
                     min(65535, int(dbs.sum())))


def contribution(power, weight):
    power = np.asarray(power, dtype=np.int64)
    return ((EXP_T[power & 0xFF] * weight) << (power >> 8)) >> 16


def splat(power, theta_out):
    """Image rows [r, 600] of log2q pixels from POWER and θ_out per cell."""
    power = np.asarray(power, dtype=np.int64)
    n_r = power.shape[0]
    u = 1440 * np.asarray(theta_out, dtype=np.int64) + 300 * 65536 - 32768
    j0 = u >> 16
    f = (u >> 8) & 0xFF
    acc = np.zeros((n_r, 600), dtype=np.int64)
    rows = np.broadcast_to(np.arange(n_r)[:, None], power.shape)
    for j, w in ((j0, 256 - f), (j0 + 1, f)):
        ok = (j >= 0) & (j < 600)
        np.add.at(acc, (rows[ok], j[ok]), contribution(power[ok], w[ok]))
    return log2q_array(acc)


def list_entry(r, d, v_r8, azimuth, power, sigma, flags, seq):
    data = bytearray(16)
    data[0:2] = (r & 0xFFFF).to_bytes(2, "little")
    data[2:4] = (d & 0xFFFF).to_bytes(2, "little")
    data[4:6] = (v_r8 & 0xFFFF).to_bytes(2, "little")
    data[6:8] = (azimuth & 0xFFFF).to_bytes(2, "little")
    data[8:10] = (power & 0xFFFF).to_bytes(2, "little")
    data[10:12] = (sigma & 0xFFFF).to_bytes(2, "little")
    data[12] = flags & 0xFF
    data[13] = 0
    data[14:16] = (seq & 0xFFFF).to_bytes(2, "little")
    return bytes(data)


def image_bytes(image):
    """Image rows as written: 600 pixels then 80 zero bytes, pitch 1280."""
    n_r = image.shape[0]
    out = np.zeros((n_r, 640), dtype="<u2")
    out[:, :600] = image
    return out.tobytes()


# =============================================================================
# Grid (sections 9.13, 9.14)
# =============================================================================
def pose_tau(t_last, t_prev):
    """τ of section 9.13 (Q0.24 s) between two frame times."""
    dt = t_last - t_prev
    dt = 0 if dt < 0 else min(dt, (1 << 30) - 1)
    return int(rnd(dt * 18014399, 30))


def pose_turn(yaw, tau):
    """Δφ of section 9.13 (24-bit angle) for a yaw rate held over τ."""
    return int(rnd(int(rnd(yaw * tau, 16)) * 2670177, 24))


def pose_of(ego_result):
    """(POSE_SRC, speed, heading, yaw rate) that move the grid pose.

    An ego input without pose fields (the grid unit testbench) moves the pose
    by its own velocity when good and holds it otherwise.
    """
    if hasattr(ego_result, "pose_src"):
        return (ego_result.pose_src, ego_result.pose_speed, ego_result.pose_heading,
                ego_result.pose_yaw)
    if ego_result.good:
        return POSE_RESULT, ego_result.speed, ego_result.heading, ego_result.yaw
    return POSE_RESULT, 0, ego_result.heading, 0


class Grid:
    """Grid pose and storage across frames."""

    def __init__(self):
        self.started = False
        self.restart_pending = False
        self.advanced = False

    def restart(self):
        self.started = False
        self.restart_pending = True

    def frame(self, cfg, ego_result, t_last, cells):
        """Advance, decay, map `cells` (r, θ_out, POWER arrays) and return the rows."""
        source, speed, heading, yaw = pose_of(ego_result)
        if source == POSE_NONE:
            self.restart()
        first = not self.started
        restart_flag = first and self.restart_pending
        self.advanced = not first
        if first:
            self.px = 1280 * cfg.mount_x
            self.py = 1280 * cfg.mount_y
            self.phi = 256 * cfg.mount_yaw
            self.store = np.zeros((256, 256), dtype=np.int64)      # [a (x), b (y)]
            self.started = True
            self.restart_pending = False
            old_wx, old_wy = self.origin()
        else:
            old_wx, old_wy = self.origin()
            tau = pose_tau(t_last, self.t_prev)
            dist = int(rnd(5 * speed * tau, 24))
            dphi = pose_turn(yaw, tau)
            x, y, _ = cordic_rot(dist, 0, self.phi + 256 * heading, 16)
            self.px += int(comp(x, 18))
            self.py += int(comp(y, 18))
            self.phi = (self.phi + dphi) & (TURN24 - 1)
            new_wx, new_wy = self.origin()
            a = np.arange(256)
            col_old = old_wx + ((a - old_wx) % 256)
            col_new = new_wx + ((a - new_wx) % 256)
            row_old = old_wy + ((a - old_wy) % 256)
            row_new = new_wy + ((a - new_wy) % 256)
            keep = (col_old == col_new)[:, None] & (row_old == row_new)[None, :]
            self.store = np.where(keep, np.maximum(self.store - cfg.grid_decay, 0), 0)
        self.t_prev = t_last

        r, theta, power = cells
        wx, wy = self.origin()
        rho = rnd(5 * np.asarray(r, dtype=np.int64) * cfg.range_bin, 8)
        x, y, _ = cordic_rot(rho, 0, self.phi + 256 * np.asarray(theta, dtype=np.int64), 16)
        qx = (self.px >> 8) + comp(x, 18)
        qy = (self.py >> 8) + comp(y, 18)
        i = qx >> 8
        j = qy >> 8
        inside = (i >= wx) & (i <= wx + 255) & (j >= wy) & (j <= wy + 255)
        for ii, jj, p in zip(i[inside], j[inside], np.asarray(power)[inside]):
            a, b = int(ii) % 256, int(jj) % 256
            if p > self.store[a, b]:
                self.store[a, b] = p
        return self.rows(), restart_flag

    def origin(self):
        return (self.px >> 16) - 128, (self.py >> 16) - 128

    def rows(self):
        wx, wy = self.origin()
        xs = (wx + np.arange(256)) % 256
        ys = (wy + np.arange(256)) % 256
        return self.store[np.ix_(xs, ys)].T.copy()           # [row y, column x]


def grid_bytes(rows):
    return np.asarray(rows, dtype="<u2").tobytes()
