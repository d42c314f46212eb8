# =============================================================================
# ego_fit_model.py : radar fit and fusion of section 9.5
# =============================================================================

from dataclasses import dataclass
from types import SimpleNamespace

import numpy as np

from dv.model import pass2
from dv.model.fixed import rnd, sat

HYPOTHESES = 64
SINE_LIMIT = 896
DET_MIN = 1 << 22
HYP_MAX = 32767
FIT_MAX = (1 << 23) - 1
TOL = 96
TOL_SHIFT = 6
MIN_INLIERS = 16
NARROW = 1
JUMP_GATE = 131_072
ACC_STEP = 825
AGE_SHIFT = 20
AGE_MAX = 65_535
GATE_MAX = 65_535
MOUNT_X_MIN = 256
YAW_MAX = 128
RADAR_YAW_MAX = (1 << 23) - 1
LFSR_TAPS = 0x80200003

H_GOOD = 1 << 0
H_IN_RANGE = 1 << 1
H_SPEED_FRESH = 1 << 2
H_YAW_FRESH = 1 << 3
H_SRC_CAN = 1 << 4
H_SRC_RADAR = 1 << 5
H_YAW_HELD = 1 << 6
H_YAW_RADAR = 1 << 7
H_FIT_VALID = 1 << 8
H_DISAGREE = 1 << 9
H_JUMP = 1 << 10
H_PRED_CAN = 1 << 11
H_PRED_PREV = 1 << 12

POSE_RESULT = 0
POSE_CAN = 1
POSE_KEPT = 2
POSE_NONE = 3


def s12(value):
    value = np.asarray(value, dtype=np.int64) & 0xFFF
    return np.where(value >= 2048, value - 4096, value)


# =============================================================================
# Hypothesis generator
# =============================================================================
class Lfsr:
    def __init__(self, seq):
        low = seq & 0xFFFF
        self.state = (low << 16) | (0xFFFF - low)

    def draw(self):
        for _ in range(16):
            self.state = (self.state >> 1) ^ (LFSR_TAPS if self.state & 1 else 0)
        return self.state & 0xFFFF


def pair(lfsr, m):
    r1 = lfsr.draw()
    r2 = lfsr.draw()
    a = (r1 * m) >> 16
    b = a + 1 + ((r2 * (m - 1)) >> 16)
    if b >= m:
        b -= m
    return a, b


def quotient(num, den, frac, limit):
    """sign(num·den)·floor(2^frac·|num| / |den|), None at or above limit."""
    mag = (abs(num) << frac) // abs(den)
    if mag >= limit:
        return None
    return -mag if (num < 0) != (den < 0) else mag


# =============================================================================
# Preparation: unwrap, shifted sine, usable list
# =============================================================================
def prepare(cfg, dets, pred):
    """dets: sequence of (range, dop, word). pred: (vx10, vy10) or None."""
    if len(dets) == 0:
        empty = np.zeros(0, dtype=np.int64)
        return SimpleNamespace(c=empty, s=empty, w=empty, usable=empty.astype(bool), k=empty,
                               sigma=empty, v=empty)
    dop = np.array([d[1] for d in dets], dtype=np.int64)
    word = np.array([d[2] for d in dets], dtype=np.int64)
    n_bits = cfg.log2_nd
    n_d = 1 << n_bits
    span = cfg.vel_span
    sine = s12(word >> 16)
    code = (word >> 28) & 3
    k_s = np.where(code == 1, 1, np.where(code == 3, -1, 0))
    conf = (word >> 30) & 1
    d_s = np.where(dop < n_d // 2, dop, dop - n_d)
    v0 = rnd(d_s * span, n_bits)

    if pred is None:
        k = k_s.copy()
        vp0 = None
    else:
        vp0 = pass2.v_pred(pred[0], pred[1], pass2.wrap11(sine))
        full = np.ones(word.shape, dtype=bool)
        restrict = conf == 1
        if cfg.n_tx == 3:
            allowed = {c: np.where(restrict, k_s == c, full) for c in (0, 1, -1)}
        elif cfg.n_tx == 2:
            allowed = {0: np.where(restrict, k_s == 0, full),
                       1: np.where(restrict, k_s != 0, full),
                       -1: np.where(restrict, k_s != 0, full)}
        else:
            allowed = {0: full, 1: full, -1: full}
        best = np.full(word.shape, np.iinfo(np.int64).max, dtype=np.int64)
        k = np.zeros(word.shape, dtype=np.int64)
        for cand in (0, 1, -1):
            dist = np.abs(v0 + cand * span - vp0)
            take = allowed[cand] & (dist < best)
            k = np.where(take, cand, k)
            best = np.where(take, dist, best)
    v = v0 + k * span

    if cfg.n_tx == 3:
        h = ((k - k_s + 4) % 3) - 1
    elif cfg.n_tx == 2:
        h = (k - k_s) % 2
    else:
        h = np.zeros_like(k)
    sigma = pass2.wrap11(sine - h * pass2.OFF[cfg.n_tx])
    usable = (np.abs(sigma) <= SINE_LIMIT) & (((word >> 31) & 1) == 1)
    if vp0 is not None:
        usable &= 4 * np.abs(v - vp0) <= span
    c = pass2.COS_T[np.abs(sigma)]
    w = sat(rnd(v, 8), 16)
    return SimpleNamespace(c=c, s=sigma, w=w, usable=usable, k=k, sigma=sigma, v=v)


# =============================================================================
# RANSAC and refit
# =============================================================================
def solve_pair(ea, eb):
    (ca, sa, wa), (cb, sb, wb) = ea, eb
    det = ca * sb - sa * cb
    if abs(det) < DET_MIN:
        return None
    num_x = 32 * (wb * sa - wa * sb)
    num_y = wa * cb - wb * ca
    ux = quotient(num_x, det, 10, HYP_MAX)
    uy = quotient(num_y, det, 10, HYP_MAX)
    if ux is None or uy is None:
        return None
    return ux, uy


def band(c, s, w, ux, uy, tau):
    r = (w << 15) + ux * c + 32 * uy * s
    return np.abs(r) <= (tau << 15)


def inliers(c, s, w, ux, uy):
    return band(c, s, w, ux, uy, TOL + ((abs(ux) + abs(uy)) >> TOL_SHIFT))


def q8_clamped(v):
    return max(-HYP_MAX, min(HYP_MAX, int(rnd(v, 8))))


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
    pose_src: int = POSE_NONE
    pose_speed: int = 0
    pose_heading: int = 0
    pose_yaw: int = 0


@dataclass
class Fit:
    valid: bool
    vx: int
    vy: int
    usable: int
    count: int                 # K_F
    best: int
    hyp: list
    counts: list = None
    near: list = None
    passes: list = None        # (K, solvable, vx, vy) of each refit pass run
    yaw: int = None            # radar yaw rate (Q8.16 rad/s) when it exists
    forward: int = None        # f^F (Q8.16 m/s) when the fit is valid


def least_squares(c, s, w, mask):
    """One refit pass: (K, solvable, vx, vy)."""
    cc, ss, ww = c[mask], s[mask], w[mask]
    k = int(mask.sum())
    s_cc = int(np.sum(cc * cc))
    s_ss = int(np.sum(ss * ss))
    s_cs = int(np.sum(cc * ss))
    s_wc = int(np.sum(ww * cc))
    s_ws = int(np.sum(ww * ss))
    a_ = s_cc >> 16
    b_ = s_ss >> 6
    e_ = s_cs >> 11
    p_ = s_wc >> 9
    q_ = s_ws >> 4
    delta = a_ * b_ - e_ * e_
    x_ = p_ * b_ - q_ * e_
    y_ = q_ * a_ - p_ * e_
    if not (k >= MIN_INLIERS and delta > 0 and 16 * delta >= a_ * b_):
        return k, False, 0, 0
    qx = quotient(x_, delta, 16, FIT_MAX)
    qy = quotient(y_, delta, 16, FIT_MAX)
    if qx is None or qy is None:
        return k, False, 0, 0
    return k, True, -qx, -qy


def radar_fit(c, s, w, seq, ref=None, gate=0):
    """Consensus and two refits; ref is the reference velocity (Q8.8) and gate its G_R."""
    m = len(c)
    lfsr = Lfsr(seq)
    counts = []
    hyps = []
    near = []
    for j in range(HYPOTHESES):
        if m < 2:
            counts.append(0)
            hyps.append(None)
            near.append(False)
            continue
        a, b = pair(lfsr, m)
        if j == 0 and ref is not None:
            sol = ref
        else:
            sol = solve_pair((int(c[a]), int(s[a]), int(w[a])), (int(c[b]), int(s[b]), int(w[b])))
        hyps.append(sol)
        counts.append(0 if sol is None else int(np.count_nonzero(inliers(c, s, w, *sol))))
        near.append(sol is not None and (ref is None or j == 0
                                         or abs(sol[0] - ref[0]) + abs(sol[1] - ref[1]) <= gate))
    top = max(counts) if counts else 0
    best = counts.index(top) if counts else -1
    near_counts = [n for n, g in zip(counts, near) if g]
    if ref is not None and m >= 2 and counts[0] >= MIN_INLIERS and 4 * counts[0] >= m:
        best, top = 0, counts[0]
    elif near_counts:
        top_near = max(near_counts)
        best_near = next(j for j in range(HYPOTHESES) if near[j] and counts[j] == top_near)
        if top_near >= MIN_INLIERS and 4 * top_near >= m:
            best, top = best_near, top_near
    fit = Fit(False, 0, 0, m, 0, -1, hyps, counts, near, [])
    if top == 0:
        return fit
    fit.best = best

    k1, ok1, vx1, vy1 = least_squares(c, s, w, inliers(c, s, w, *hyps[best]))
    fit.passes.append((k1, ok1, vx1, vy1))
    fit.count = k1
    if not (ok1 and 4 * k1 >= m):
        return fit
    ux, uy = q8_clamped(vx1), q8_clamped(vy1)
    tau = (TOL + ((abs(ux) + abs(uy)) >> TOL_SHIFT)) >> NARROW
    k2, ok2, vx2, vy2 = least_squares(c, s, w, band(c, s, w, ux, uy, tau))
    fit.passes.append((k2, ok2, vx2, vy2))
    fit.count = k2
    if ok2:
        fit.valid, fit.vx, fit.vy = True, vx2, vy2
    return fit


# =============================================================================
# Ego with the radar fit (sections 9.3 to 9.5)
# =============================================================================
def can_velocity(cfg, can, held_yaw=None):
    """CAN speed and yaw rate moved to the mount point, sensor frame (section 9.3).

    held_yaw stands in for the CAN yaw rate when that is stale.
    """
    omega = int(sat(pass2.signed(can["yaw"], 32), 24)) if held_yaw is None else held_yaw
    v_c = int(sat(pass2.signed(can["speed"], 32), 24))
    u_x = int(sat(v_c - int(rnd(omega * cfg.mount_y, 8)), 24))
    u_y = int(sat(int(rnd(omega * cfg.mount_x, 8)), 24))
    x_r, y_r, _ = pass2.cordic_rot(16 * u_x, 16 * u_y, -256 * cfg.mount_yaw, 20)
    return SimpleNamespace(vx=int(sat(pass2.comp(x_r, 22), 24)),
                           vy=int(sat(pass2.comp(y_r, 22), 24)), yaw=omega)


def vehicle_frame(cfg, vx, vy):
    """Fit velocity of the mount point turned into the vehicle frame (section 9.5.7)."""
    x_veh, y_veh, _ = pass2.cordic_rot(16 * vx, 16 * vy, 256 * cfg.mount_yaw, 20)
    return int(sat(pass2.comp(x_veh, 22), 24)), int(sat(pass2.comp(y_veh, 22), 24))


def radar_yaw(cfg, vx, vy):
    """Yaw rate from the lateral fit velocity of the mount point, no side slip (section 9.5.7)."""
    if abs(cfg.mount_x) < MOUNT_X_MIN:
        return None
    _, lateral = vehicle_frame(cfg, vx, vy)
    mag = min(RADAR_YAW_MAX, (abs(lateral) << 8) // abs(cfg.mount_x))
    return mag if (lateral >= 0) == (cfg.mount_x >= 0) or mag == 0 else -mag


def vectoring(vx, vy):
    """Speed and heading of a velocity (section 9.3)."""
    x_v, z_v = pass2.cordic_vec(16 * vx, 16 * vy, 20)
    return min((1 << 24) - 1, int(pass2.comp(x_v, 22))), int(rnd(int(z_v), 8)) % 65536


def can_fresh(ts, t_last, max_age):
    """A CAN timestamp within max_age of T on either side."""
    ts &= 2 ** 64 - 1
    t_last &= 2 ** 64 - 1
    return abs(t_last - ts) <= max_age


def age_count(t_last, t_prev):
    t_last &= 2 ** 64 - 1
    t_prev &= 2 ** 64 - 1
    age = t_last - t_prev if t_prev <= t_last else 0
    return min(age >> AGE_SHIFT, AGE_MAX)


class EgoModel:
    """The ego stage across frames; it keeps the last good result."""

    def __init__(self):
        self.prev = None

    def reset(self):
        self.prev = None

    def frame(self, cfg, seq, can, t_last, dets):
        speed_fresh = can_fresh(can["speed_ts"], t_last, cfg.can_max_age)
        yaw_fresh = can_fresh(can["yaw_ts"], t_last, cfg.can_max_age)
        can_ok = speed_fresh and yaw_fresh
        v_c = int(sat(pass2.signed(can["speed"], 32), 24))
        prev_ok = False
        if self.prev is not None:
            jump_gate = JUMP_GATE + ACC_STEP * age_count(t_last, self.prev["t"])
            prev_ok = 4 * jump_gate < cfg.vel_span
        held_yaw = None
        if not yaw_fresh:
            held_yaw = self.prev["yaw"] if prev_ok else 0
        can_res = can_velocity(cfg, can, held_yaw)

        if speed_fresh:
            pred = (int(rnd(can_res.vx, 6)), int(rnd(can_res.vy, 6)))
        elif prev_ok:
            pred = (int(rnd(self.prev["vx"], 6)), int(rnd(self.prev["vy"], 6)))
        else:
            pred = None
        # reference: CAN when fresh, else the kept result with its gate widened by age
        if can_ok:
            ref_v, gate = (can_res.vx, can_res.vy), cfg.ego_gate
        elif self.prev is not None:
            count = age_count(t_last, self.prev["t"])
            ref_v = (self.prev["vx"], self.prev["vy"])
            gate = min(GATE_MAX, cfg.ego_gate + ((ACC_STEP * count) >> 8))
        elif speed_fresh:
            # straight-line CAN velocity, gate widened by the lever arm of the largest yaw rate
            lever = abs(cfg.mount_x) + abs(cfg.mount_y)
            ref_v = (can_res.vx, can_res.vy)
            gate = min(GATE_MAX, cfg.ego_gate + ((YAW_MAX * lever) >> 8))
        else:
            ref_v, gate = None, 0
        ref = (q8_clamped(ref_v[0]), q8_clamped(ref_v[1])) if ref_v is not None else None
        prep = prepare(cfg, dets, pred)
        use = prep.usable
        fit = radar_fit(prep.c[use], prep.s[use], prep.w[use], seq, ref, gate)
        if fit.valid:
            fit.yaw = radar_yaw(cfg, fit.vx, fit.vy)

        if yaw_fresh:
            yaw = can_res.yaw
        elif fit.yaw is not None:
            yaw = fit.yaw
        else:
            yaw = 0
        yaw_radar = not yaw_fresh and fit.yaw is not None

        # forward speed at the reference point, lever arm removed with the result's yaw rate
        if fit.valid:
            forward_x, _ = vehicle_frame(cfg, fit.vx, fit.vy)
            fit.forward = forward_x + int(rnd(yaw * cfg.mount_y, 8))

        if fit.valid:
            vx, vy = fit.vx, fit.vy
        else:
            vx, vy = can_res.vx, can_res.vy
        disagree = fit.valid and ref_v is not None and \
            abs(fit.vx - ref_v[0]) + abs(fit.vy - ref_v[1]) > 256 * gate
        if fit.valid and speed_fresh and abs(fit.forward - v_c) > 256 * cfg.ego_gate:
            disagree = True
        jump = False
        if self.prev is not None and not can_ok:
            jump_gate = JUMP_GATE + ACC_STEP * age_count(t_last, self.prev["t"])
            jump = abs(vx - self.prev["vx"]) + abs(vy - self.prev["vy"]) > jump_gate
        good = (fit.valid or can_ok) and (speed_fresh or self.prev is not None) \
            and not disagree and not jump

        speed, heading = vectoring(vx, vy)
        in_range = pass2.SPEED_MIN <= speed <= pass2.SPEED_MAX
        health = (H_GOOD * good) | (H_IN_RANGE * in_range) \
            | (H_SPEED_FRESH * speed_fresh) | (H_YAW_FRESH * yaw_fresh) \
            | (H_YAW_HELD * (not yaw_fresh and not yaw_radar)) | (H_YAW_RADAR * yaw_radar) \
            | (H_SRC_RADAR if fit.valid else H_SRC_CAN) | (H_FIT_VALID * fit.valid) \
            | (H_DISAGREE * disagree) | (H_JUMP * jump) \
            | (H_PRED_CAN * speed_fresh) | (H_PRED_PREV * (prev_ok and not speed_fresh)) \
            | (min(7, fit.count >> 4) << 13)
        result = EgoResult(vx, vy, speed, heading, health, good, in_range, yaw)

        # pose velocity, best source first
        if good:
            pose = (POSE_RESULT, speed, heading, yaw)
        elif speed_fresh:
            pose = (POSE_CAN, *vectoring(can_res.vx, can_res.vy), can_res.yaw)
        elif prev_ok:
            pose = (POSE_KEPT, self.prev["speed"], self.prev["heading"], can_res.yaw)
        else:
            pose = (POSE_NONE, 0, 0, 0)
        result.pose_src, result.pose_speed, result.pose_heading, result.pose_yaw = pose
        if good:
            self.prev = dict(vx=vx, vy=vy, t=t_last, speed=speed, heading=heading, yaw=yaw)
        return result, SimpleNamespace(fit=fit, prep=prep, can=can_res, pred=pred)
