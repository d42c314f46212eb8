# =============================================================================
# test_model_ego.py : radar fit, fusion and gates of the model
# =============================================================================

import math

import numpy as np
import pytest

from dv.model import pass2
from dv.model.config import Config

RNG_SEED = 20
FRAME_NS = 50_000_000


def cell_word(d_natural, sine, k, power=3000):
    code = {0: 0, 1: 1, -1: 3}[k]
    return (power | ((sine & 0xFFF) << 16) | (code << 28) | (1 << 30) | (1 << 31)), d_natural


def synthetic_detections(rng, cfg, vx, vy, n_static=48, movers=0.3, outliers=0.05, sine_noise=3.0):
    """(r, d, word) detections of a frame seen from a sensor moving at (vx, vy) m/s."""
    n_d = cfg.n_d
    span = cfg.vel_span / 65536
    n_total = int(round(n_static / (1 - movers - outliers)))
    kinds = ["static"] * n_static
    kinds += ["mover"] * int(round(n_total * movers))
    kinds += ["outlier"] * (n_total - len(kinds))
    rng.shuffle(kinds)
    out = []
    for r, kind in enumerate(kinds):
        theta = rng.uniform(-math.radians(60), math.radians(60))
        v_r = -(vx * math.cos(theta) + vy * math.sin(theta))
        if kind == "mover":
            v_r += rng.choice([-1, 1]) * rng.uniform(2.0, 8.0)
        if kind == "outlier":
            theta = rng.uniform(-math.radians(60), math.radians(60))
            v_r = rng.uniform(-span / 2, span / 2)
        bins = v_r / span * n_d
        d_round = int(round(bins))
        d = d_round % n_d
        d_s = d if d < n_d // 2 else d - n_d
        k = int(round((d_round - d_s) / n_d))
        k = max(-1, min(1, k))
        sine = int(round(1024 * math.sin(theta) + rng.normal(0, sine_noise)))
        word, d = cell_word(d, sine, k)
        out.append((r, d, word))
    return out


def can_of(speed, yaw=0.0, ts=0):
    return {"speed": int(round(speed * 65536)) & 0xFFFF_FFFF, "yaw": int(round(yaw * 65536)) & 0xFFFF_FFFF,
            "speed_ts": ts, "yaw_ts": ts}


def test_lfsr_draws_distinct_pairs():
    lfsr = pass2.Lfsr(5)
    assert lfsr.state == 65536 * 5 + 65530
    for m in (2, 3, 17, 1024):
        lfsr = pass2.Lfsr(m)
        for _ in range(64):
            r1, r2 = lfsr.draw(), lfsr.draw()
            a = (r1 * m) >> 16
            b = a + 1 + ((r2 * (m - 1)) >> 16)
            b = b - m if b >= m else b
            assert 0 <= a < m and 0 <= b < m and a != b


def test_lfsr_step():
    lfsr = pass2.Lfsr(0)
    state = 0xFFFF
    for _ in range(16):
        state = (state >> 1) ^ 0x8020_0003 if state & 1 else state >> 1
    assert lfsr.draw() == state & 0xFFFF


def test_fit_target_over_200_frames():
    """Speed within 0.1 m/s RMS and heading within 0.5 degrees RMS (requirements)."""
    rng = np.random.default_rng(RNG_SEED)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=8192)
    speed_err = []
    head_err = []
    for seq in range(200):
        speed = rng.uniform(2.0, 30.0)
        psi = rng.uniform(-math.radians(70), math.radians(70))
        vx, vy = speed * math.cos(psi), speed * math.sin(psi)
        dets = synthetic_detections(rng, cfg, vx, vy, n_static=int(rng.integers(40, 80)))
        # CAN disagrees by up to 0.3 m/s only, so it predicts without gating the fit out
        entries = pass2.fit_list(cfg, dets, (int((vx + 0.2) * 65536), int(vy * 65536)))
        fit = pass2.radar_fit(entries, seq)
        assert fit.valid, (seq, fit.inliers, fit.entries)
        got_speed, got_heading = pass2.speed_heading(fit.vx, fit.vy)
        speed_err.append(got_speed / 65536 - speed)
        head_err.append((got_heading * 360 / 65536 - math.degrees(psi) + 180) % 360 - 180)
    assert np.sqrt(np.mean(np.square(speed_err))) <= 0.1
    assert np.sqrt(np.mean(np.square(head_err))) <= 0.5


def fit_frame(rng, cfg, vx, vy, seq=3):
    return synthetic_detections(rng, cfg, vx, vy, n_static=60)


def test_disagreement_gate_clears_good():
    rng = np.random.default_rng(RNG_SEED + 1)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    dets = fit_frame(rng, cfg, 10.0, 0.0)
    agree = pass2.ego(cfg, can_of(10.1), 1000, dets, seq=3)
    assert agree.fit.valid and agree.good
    assert agree.health & pass2.H_SRC_RADAR and agree.health & pass2.H_FIT_VALID
    assert agree.health & pass2.H_PRED_CAN and not agree.health & pass2.H_SRC_CAN
    assert (agree.health >> 13) == min(7, agree.fit.inliers >> 4)
    far = pass2.ego(cfg, can_of(14.0), 1000, dets, seq=3)
    assert far.fit.valid and not far.good and far.health & pass2.H_DISAGREE
    assert abs(far.speed / 65536 - 10.0) < 0.2


def test_invariant_never_good_while_sources_disagree():
    """GOOD is 0 whenever the fit is valid, CAN fresh and the speeds differ beyond EGO_GATE."""
    rng = np.random.default_rng(RNG_SEED + 2)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    seen_valid = 0
    for trial in range(60):
        speed = rng.uniform(2.0, 20.0)
        can_speed = speed + rng.uniform(-2.0, 2.0)
        dets = fit_frame(rng, cfg, speed, rng.uniform(-2, 2))
        res = pass2.ego(cfg, can_of(can_speed), 1000, dets, seq=trial)
        if not res.fit.valid:
            continue
        seen_valid += 1
        can_speed_q, _ = pass2.speed_heading(*pass2.can_velocity(cfg, can_of(can_speed))[:2])
        fit_speed, _ = pass2.speed_heading(res.fit.vx, res.fit.vy)
        if abs(fit_speed - can_speed_q) > 256 * cfg.ego_gate:
            assert not res.good
    assert seen_valid > 40


def test_jump_gate_and_previous_prediction():
    rng = np.random.default_rng(RNG_SEED + 3)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, can_max_age=1000)
    dets = fit_frame(rng, cfg, 8.0, 1.0)
    stale = can_of(8.0, ts=0)
    previous = pass2.Previous(8 << 16, 1 << 16, 1500)
    res = pass2.ego(cfg, stale, 2000, dets, seq=4, previous=previous)
    assert res.health & pass2.H_PRED_PREV and not res.health & pass2.H_PRED_CAN
    assert res.fit.valid and res.good and not res.health & pass2.H_JUMP
    assert pass2.next_previous(res, 2000, previous).time == 2000
    previous = pass2.Previous(12 << 16, 1 << 16, 1500)
    res = pass2.ego(cfg, stale, 2000, dets, seq=4, previous=previous)
    assert res.health & pass2.H_JUMP and not res.good
    assert pass2.next_previous(res, 2000, previous) is previous
    # a kept result older than CAN_MAX_AGE still predicts, and the jump gate holds
    res = pass2.ego(cfg, stale, 5000, dets, seq=4, previous=previous)
    assert res.health & pass2.H_PRED_PREV and not res.health & pass2.H_PRED_CAN
    assert res.health & pass2.H_JUMP and not res.good


def test_no_detections_uses_can():
    cfg = Config()
    res = pass2.ego(cfg, can_of(10.0, ts=900), 1000, [], seq=0)
    assert not res.fit.valid and res.good
    assert res.health & pass2.H_SRC_CAN and not res.health & (pass2.H_SRC_RADAR | pass2.H_FIT_VALID)
    res = pass2.ego(cfg, can_of(10.0, ts=1000 + cfg.can_max_age + 1), 1000, [], seq=0)
    assert not res.good


@pytest.mark.parametrize("movers", [0.6])
def test_fit_swamped_by_movers(movers):
    """A fit beside a traffic jam with 60% movers still finds the stationary band or gives up."""
    rng = np.random.default_rng(RNG_SEED + 4)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0)
    for seq in range(20):
        dets = synthetic_detections(rng, cfg, 10.0, 0.0, n_static=30, movers=movers, outliers=0.0)
        res = pass2.ego(cfg, can_of(10.0), 1000, dets, seq=seq)
        if res.fit.valid:
            assert abs(res.fit.vx / 65536 - 10.0) < 0.3 and abs(res.fit.vy / 65536) < 0.5


def jam_detections(rng, cfg, speed, jam_speed, n_static=24, n_jam=40):
    """Stationary detections and a jam of movers all at jam_speed (m/s) along the sensor x axis."""
    static = synthetic_detections(rng, cfg, speed, 0.0, n_static=n_static, movers=0.0, outliers=0.0)
    jam = synthetic_detections(rng, cfg, speed - jam_speed, 0.0, n_static=n_jam, movers=0.0,
                               outliers=0.0)
    dets = [(i, d, w) for i, (_, d, w) in enumerate(static + jam)]
    rng.shuffle(dets)
    return dets


def test_reference_hypothesis_and_near_choice():
    """With fresh CAN hypothesis 0 is the reference and the best near hypothesis wins."""
    rng = np.random.default_rng(RNG_SEED + 5)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    dets = jam_detections(rng, cfg, 10.0, 5.0)
    can = can_of(10.0)
    entries = pass2.fit_list(cfg, dets, pass2.can_velocity(cfg, can)[:2])
    vx_c, vy_c, _ = pass2.can_velocity(cfg, can)
    ref = (pass2.clamp_q8(vx_c), pass2.clamp_q8(vy_c))
    fit = pass2.radar_fit(entries, 3, ref, cfg.ego_gate)
    assert fit.near[0] and fit.counts[0] == int(pass2.inliers(entries, *ref).sum())
    overall = max(fit.counts)
    near_best = max(fit.counts[j] for j in range(64) if fit.near[j])
    assert overall > near_best >= 16, "the jam must outvote the stationary band"
    assert fit.near[fit.best] and fit.counts[fit.best] == near_best
    assert fit.valid and abs(fit.vx / 65536 - 10.0) < 0.3
    # without a reference the jam wins
    plain = pass2.radar_fit(entries, 3)
    assert plain.counts[plain.best] == max(plain.counts) and abs(plain.vx / 65536 - 5.0) < 0.5


def test_second_pass_narrow_band():
    rng = np.random.default_rng(RNG_SEED + 6)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0)
    dets = synthetic_detections(rng, cfg, 15.0, 2.0, n_static=60)
    entries = pass2.fit_list(cfg, dets, (15 << 16, 2 << 16))
    fit = pass2.radar_fit(entries, 9)
    first, second = fit.first, fit.second
    assert first.solvable and second is not None
    u_x, u_y = pass2.clamp_q8(first.vx), pass2.clamp_q8(first.vy)
    tau = (96 + ((abs(u_x) + abs(u_y)) >> 6)) >> 1
    c, s, w = entries[:, 0], entries[:, 1], entries[:, 2]
    narrow = np.abs(32768 * w + u_x * c + 32 * u_y * s) <= 32768 * tau
    assert second.k == int(narrow.sum())
    assert fit.inliers == second.k and (fit.vx, fit.vy) == (second.vx, second.vy)


def test_jump_gate_grows_with_age():
    assert pass2.jump_gate(1000, 1000) == 131_072
    assert pass2.jump_gate((5 << 20) + 7, 0) == 131_072 + 5 * 825
    assert pass2.jump_gate(1 << 62, 0) == 131_072 + 65_535 * 825
    assert pass2.jump_gate(10, 20) == 131_072
    # with fresh CAN the jump gate does not apply
    rng = np.random.default_rng(RNG_SEED + 7)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, can_max_age=1000)
    dets = fit_frame(rng, cfg, 8.0, 0.0)
    previous = pass2.Previous(12 << 16, 1 << 16, 1500)
    res = pass2.ego(cfg, can_of(8.0, ts=1900), 2000, dets, seq=4, previous=previous)
    assert res.fit.valid and res.good and not res.health & pass2.H_JUMP


def test_stale_yaw_held():
    cfg = Config(mount_x=950, mount_y=230, can_max_age=1000)
    can = can_of(10.0, yaw=0.2, ts=900)
    res = pass2.ego(cfg, can, 1000, [], seq=0)
    assert res.yaw == int(round(0.2 * 65536)) and not res.health & pass2.H_YAW_HELD
    can["yaw_ts"] = 0
    res = pass2.ego(cfg, can, 1500, [], seq=0)
    assert res.yaw == 0 and res.health & pass2.H_YAW_HELD


def test_reference_refitted_when_enough():
    """Hypothesis 0 is refitted whenever its count is enough, ahead of any near hypothesis."""
    rng = np.random.default_rng(RNG_SEED + 8)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    for seq in range(10):
        dets = jam_detections(rng, cfg, 10.0, 3.0)
        vx_c, vy_c, _ = pass2.can_velocity(cfg, can_of(10.0))
        entries = pass2.fit_list(cfg, dets, (vx_c, vy_c))
        ref = (pass2.clamp_q8(vx_c), pass2.clamp_q8(vy_c))
        fit = pass2.radar_fit(entries, seq, ref, cfg.ego_gate)
        n_0 = fit.counts[0]
        if n_0 >= 16 and 4 * n_0 >= len(entries):
            assert fit.best == 0
        assert fit.valid and abs(fit.vx / 65536 - 10.0) < 0.3


def test_reference_gate_grows_with_age():
    assert pass2.reference_gate(0x80, 1000, 1000) == 0x80
    assert pass2.reference_gate(0x80, (40 << 20) + 3, 0) == 0x80 + ((825 * 40) >> 8)
    assert pass2.reference_gate(0x80, 10, 20) == 0x80
    assert pass2.reference_gate(0xFF00, 1 << 62, 0) == 65_535


@pytest.mark.parametrize("age_ms", [50, 400, 3000])
def test_stale_can_consensus_held_to_kept_result(age_ms):
    """With stale CAN a jam of 62 % movers loses to the band around the last good result."""
    rng = np.random.default_rng(RNG_SEED + 9 + age_ms)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    t = 10_000_000_000
    previous = pass2.Previous(10 << 16, 0, t - age_ms * 1_000_000)
    stale = can_of(3.0, ts=t + cfg.can_max_age + 1)
    predicted = 4 * (131_072 + 825 * ((age_ms * 1_000_000) >> 20)) < cfg.vel_span
    for seq in range(10):
        dets = jam_detections(rng, cfg, 10.0, 4.0)
        res = pass2.ego(cfg, stale, t, dets, seq=seq, previous=previous)
        assert res.fit.best == 0, res.fit.counts
        assert res.good and res.health & pass2.H_FIT_VALID
        assert bool(res.health & pass2.H_PRED_PREV) == predicted
        assert abs(res.vx / 65536 - 10.0) < 0.3 and abs(res.vy / 65536) < 0.3


def test_stale_can_fit_beyond_widened_gate_not_good():
    """A fit that left the last good result by more than G_R is flagged and not good."""
    rng = np.random.default_rng(RNG_SEED + 10)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    t = 10_000_000_000
    stale = can_of(3.0, ts=t + cfg.can_max_age + 1)
    dets = fit_frame(rng, cfg, 11.5, 0.0)
    for age_ms, good in ((50, False), (1000, True)):
        previous = pass2.Previous(10 << 16, 0, t - age_ms * 1_000_000)
        gate = pass2.reference_gate(cfg.ego_gate, t, previous.time)
        res = pass2.ego(cfg, stale, t, dets, seq=5, previous=previous)
        assert res.fit.valid
        beyond = abs(res.fit.vx - previous.vx) + abs(res.fit.vy - previous.vy) > 256 * gate
        assert beyond == (not good) and bool(res.health & pass2.H_DISAGREE) == beyond
        assert res.good == good


def test_radar_yaw_rate_while_can_yaw_stale():
    rng = np.random.default_rng(RNG_SEED + 11)
    t = 10_000_000_000
    for mount_x, mount_yaw, omega in ((922, 8192, 0.2), (922, 8192, -0.3), (-700, 57344, 0.25)):
        cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=mount_x, mount_y=205, mount_yaw=mount_yaw)
        mx, my = mount_x / 256, 205 / 256
        g = mount_yaw * 2 * math.pi / 65536
        ux, uy = 12.0 - omega * my, omega * mx
        vx, vy = ux * math.cos(g) + uy * math.sin(g), -ux * math.sin(g) + uy * math.cos(g)
        dets = fit_frame(rng, cfg, vx, vy)
        can = can_of(12.0, yaw=omega, ts=t)
        can["yaw_ts"] = t + cfg.can_max_age + 1
        res = pass2.ego(cfg, can, t, dets, seq=2)
        assert res.fit.valid and res.health & pass2.H_YAW_RADAR and not res.health & pass2.H_YAW_HELD
        assert res.yaw == res.fit.yaw == pass2.radar_yaw(cfg, res.fit.vx, res.fit.vy)
        assert abs(res.yaw / 65536 - omega) < 0.05
    # no radar yaw rate with the mount within 1 m of the reference point
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=255, mount_y=205, mount_yaw=8192)
    res = pass2.ego(cfg, can, t, fit_frame(rng, cfg, 8.0, -8.0), seq=2)
    assert res.fit.valid and res.fit.yaw is None and res.yaw == 0
    assert res.health & pass2.H_YAW_HELD and not res.health & pass2.H_YAW_RADAR
    # with fresh CAN yaw both bits are clear and the CAN yaw rate is used
    can["yaw_ts"] = t
    res = pass2.ego(cfg, can, t, fit_frame(rng, cfg, 8.0, -8.0), seq=2)
    assert not res.health & (pass2.H_YAW_HELD | pass2.H_YAW_RADAR) and res.yaw == can["yaw"]


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_turn_heading_bound(seed):
    """Section 9.5.7 turn: grid heading within 0.5 degrees of the true turn at every frame."""
    from dv.units.ego import ego_scene
    rng = np.random.default_rng(seed)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=922, mount_y=205, mount_yaw=8192)
    cfg.log2_nd = 8
    speed, omega = 14.0, 0.2
    t0 = 10_000_000_000
    previous = None
    phi = 256 * cfg.mount_yaw
    for k in range(23):
        t = t0 + k * 50_000_000
        dets, _ = ego_scene.frame(rng, cfg, speed, omega, 60)
        can = ego_scene.can_values(speed, omega, t, yaw_age=0 if k < 3 else 200_000_000)
        res = pass2.ego(cfg, can, t, dets, seq=k, previous=previous)
        previous = pass2.next_previous(res, t, previous)
        if k:
            phi = (phi + pass2.pose_turn(res.pose_yaw, pass2.pose_tau(t, t - 50_000_000))) % (1 << 24)
        truth = cfg.mount_yaw * 360 / 65536 + math.degrees(omega * k * 0.05)
        error = (phi * 360 / (1 << 24) - truth + 180) % 360 - 180
        assert abs(error) <= 0.5, (k, error, hex(res.health))
        if k >= 3:
            assert res.health & pass2.H_YAW_RADAR


# =============================================================================
# CAN speed gate, freshness after T and the held prediction
# =============================================================================
def test_fresh_can_speed_gates_jam_with_stale_yaw():
    """With CAN yaw stale and nothing kept, the straight-line CAN reference holds the
    consensus to the stationary band, and a fit off the band is never good."""
    rng = np.random.default_rng(RNG_SEED + 12)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    t = 10_000_000_000
    can = can_of(10.0, ts=t)
    can["yaw_ts"] = t - cfg.can_max_age - 1
    on_reference = 0
    for seq in range(10):
        dets = jam_detections(rng, cfg, 10.0, 5.0)
        res = pass2.ego(cfg, can, t, dets, seq=seq)
        assert res.health & pass2.H_SPEED_FRESH and not res.health & pass2.H_YAW_FRESH
        assert res.health & pass2.H_PRED_CAN
        assert not res.health & (pass2.H_PRED_PREV | pass2.H_JUMP)
        assert res.fit.near[0]
        if not res.fit.valid:
            continue
        beyond = abs(res.fit.forward - (10 << 16)) > 256 * cfg.ego_gate
        assert res.good == (not res.health & pass2.H_DISAGREE)
        if beyond:
            assert not res.good and res.health & pass2.H_DISAGREE
        if abs(res.fit.vx / 65536 - 5.0) < 0.5:
            assert not res.good
        on_reference += res.fit.best == 0
        if res.fit.best == 0:
            assert res.good and abs(res.vx / 65536 - 10.0) < 0.3
    assert on_reference >= 8, on_reference

    # without the reference the jam wins the same consensus
    entries = pass2.fit_list(cfg, dets, pass2.can_velocity(cfg, can, 0)[:2])
    plain = pass2.radar_fit(entries, 9)
    assert plain.valid and abs(plain.vx / 65536 - 5.0) < 0.5


def test_fit_good_against_fresh_can_speed_alone():
    """A fit on the stationary world passes the CAN speed gate with CAN yaw stale."""
    rng = np.random.default_rng(RNG_SEED + 13)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=922, mount_y=205, mount_yaw=8192, ego_gate=0x80)
    t = 10_000_000_000
    omega = 0.2
    mx, my = cfg.mount_x / 256, cfg.mount_y / 256
    g = cfg.mount_yaw * 2 * math.pi / 65536
    ux, uy = 12.0 - omega * my, omega * mx
    vx, vy = ux * math.cos(g) + uy * math.sin(g), -ux * math.sin(g) + uy * math.cos(g)
    for seq in range(5):
        dets = fit_frame(rng, cfg, vx, vy)
        for offset in (12.0, 13.0):
            can = can_of(offset, ts=t)
            can["yaw_ts"] = t - cfg.can_max_age - 1
            res = pass2.ego(cfg, can, t, dets, seq=seq)
            assert res.fit.valid and res.health & pass2.H_YAW_RADAR
            u_x, _ = pass2.fit_vehicle(cfg, res.fit.vx, res.fit.vy)
            assert res.fit.forward == u_x + int(pass2.rnd(res.yaw * cfg.mount_y, 8))
            assert abs(res.fit.forward / 65536 - 12.0) < 0.1
            assert res.good == (offset == 12.0)
            assert bool(res.health & pass2.H_DISAGREE) == (offset != 12.0)


def test_lever_gate_of_can_reference():
    cfg = Config(mount_x=947, mount_y=-230, ego_gate=0x80)
    assert pass2.lever_gate(cfg) == 0x80 + ((128 * (947 + 230)) >> 8) == 716
    assert pass2.lever_gate(Config(mount_x=0, mount_y=0, ego_gate=0x80)) == 0x80
    assert pass2.lever_gate(Config(mount_x=-32768, mount_y=-32768, ego_gate=0xFFFF)) == 65_535


def test_reference_by_table(monkeypatch):
    """Reference and G_R for each row of the table of section 9.5.1."""
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=947, mount_y=230, mount_yaw=8192, ego_gate=0x80)
    t = 10_000_000_000
    seen = []
    real_fit = pass2.radar_fit

    def spy(entries, seq, reference=None, gate=0):
        seen.append((reference, gate))
        return real_fit(entries, seq, reference, gate)

    monkeypatch.setattr(pass2, "radar_fit", spy)
    kept = pass2.Previous(9 << 16, 1 << 16, t - 200_000_000, yaw=3000)
    kept_ref = (kept.vx, kept.vy)
    kept_gate = pass2.reference_gate(cfg.ego_gate, t, kept.time)
    stale = t - cfg.can_max_age - 1
    can = can_of(10.0, yaw=0.3, ts=t)
    fresh_ref = pass2.can_velocity(cfg, can)[:2]
    straight = pass2.can_velocity(cfg, can, 0)[:2]
    assert fresh_ref != straight
    # (speed_ts, yaw_ts, kept, reference, G_R)
    rows = [
        (t, t, None, fresh_ref, cfg.ego_gate),
        (t, t, kept, fresh_ref, cfg.ego_gate),
        (t, stale, kept, kept_ref, kept_gate),
        (stale, t, kept, kept_ref, kept_gate),
        (stale, stale, kept, kept_ref, kept_gate),
        (t, stale, None, straight, pass2.lever_gate(cfg)),
        (stale, t, None, None, 0),
        (stale, stale, None, None, 0),
    ]
    for speed_ts, yaw_ts, previous, ref_v, gate in rows:
        case = dict(can, speed_ts=speed_ts, yaw_ts=yaw_ts)
        seen.clear()
        pass2.ego(cfg, case, t, [], seq=0, previous=previous)
        want = None if ref_v is None else (pass2.clamp_q8(ref_v[0]), pass2.clamp_q8(ref_v[1]))
        assert seen == [(want, gate)], (speed_ts == t, yaw_ts == t, previous is not None)


def queue_detections(rng, cfg, speed, queue, n_static=24, n_queue=36):
    """Stationary detections and a queue moving at `queue` (m/s, vehicle frame) over ground,
    for a vehicle driving straight at `speed`."""
    g = cfg.mount_yaw * 2 * math.pi / 65536

    def sensor(x, y):
        return x * math.cos(g) + y * math.sin(g), -x * math.sin(g) + y * math.cos(g)

    vx, vy = sensor(speed, 0.0)
    jx, jy = sensor(*queue)
    static = synthetic_detections(rng, cfg, vx, vy, n_static=n_static, movers=0.0, outliers=0.0)
    moving = synthetic_detections(rng, cfg, vx - jx, vy - jy, n_static=n_queue, movers=0.0,
                                  outliers=0.0)
    dets = [(i, d, w) for i, (_, d, w) in enumerate(static + moving)]
    rng.shuffle(dets)
    return dets, (vx, vy)


def test_can_reference_while_can_yaw_stale():
    """A queue whose forward speed at the reference point equals the CAN speed wins the
    consensus without a reference and passes DIS_S with a wrong heading. The straight-line
    CAN reference with its lever-arm gate keeps every good result on the true heading."""
    rng = np.random.default_rng(RNG_SEED + 19)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=947, mount_y=230, mount_yaw=8192, ego_gate=0x80)
    t = 10_000_000_000
    can = can_of(10.0, yaw=0.6, ts=t)
    can["yaw_ts"] = 0
    queue_won = 0
    good = 0
    for seq in range(12):
        dets, truth = queue_detections(rng, cfg, 10.0, (0.97, -4.0))
        res = pass2.ego(cfg, can, t, dets, seq=seq)
        assert res.fit.near[0] and res.health & pass2.H_PRED_CAN
        heading = math.degrees(math.atan2(truth[1], truth[0]))
        error = (res.heading * 360 / 65536 - heading + 180) % 360 - 180
        if res.good:
            good += 1
            assert abs(error) <= 0.5, (seq, error, hex(res.health))

        # the same frame without a reference
        entries = pass2.fit_list(cfg, dets, pass2.can_velocity(cfg, can, 0)[:2])
        plain = pass2.radar_fit(entries, seq)
        if plain.valid:
            _, plain_heading = pass2.speed_heading(plain.vx, plain.vy)
            plain_error = (plain_heading * 360 / 65536 - heading + 180) % 360 - 180
            yaw = pass2.radar_yaw(cfg, plain.vx, plain.vy)
            forward = pass2.forward_speed(cfg, plain.vx, plain.vy, yaw)
            if abs(plain_error) > 5.0 and abs(forward - (10 << 16)) <= 256 * cfg.ego_gate:
                queue_won += 1
    assert good >= 10, good
    assert queue_won >= 6, queue_won


def test_no_good_without_can_speed_or_kept_result():
    rng = np.random.default_rng(RNG_SEED + 14)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    t = 10_000_000_000
    dets = fit_frame(rng, cfg, 9.0, 0.5)
    stale = can_of(9.0, ts=t - cfg.can_max_age - 1)
    res = pass2.ego(cfg, stale, t, dets, seq=6)
    assert res.fit.valid and not res.good
    assert not res.health & (pass2.H_DISAGREE | pass2.H_JUMP)
    previous = pass2.Previous(res.fit.vx, res.fit.vy, t - FRAME_NS)
    res = pass2.ego(cfg, stale, t, dets, seq=6, previous=previous)
    assert res.fit.valid and res.good
    # a fresh CAN yaw rate alone is no check of the fit either
    stale["yaw_ts"] = t
    res = pass2.ego(cfg, stale, t, dets, seq=6)
    assert res.fit.valid and not res.good


@pytest.mark.parametrize("offset", [1, 1000, 100_000_000])
def test_can_timestamp_after_frame_end_fresh(offset):
    cfg = Config()
    t = 10_000_000_000
    can = can_of(10.0, ts=t + offset)
    res = pass2.ego(cfg, can, t, [], seq=0)
    assert res.health & pass2.H_SPEED_FRESH and res.health & pass2.H_YAW_FRESH
    assert res.good and res.health & pass2.H_PRED_CAN
    assert not res.quality() & (1 << 12)


def test_can_freshness_both_sides():
    assert pass2.fresh(1000, 1000, 0)
    assert pass2.fresh(1500, 1000, 500) and not pass2.fresh(1501, 1000, 500)
    assert pass2.fresh(500, 1000, 500) and not pass2.fresh(499, 1000, 500)
    # 64-bit distance, no wrap around the counter
    assert not pass2.fresh((1 << 64) - 5, 5, (1 << 32) - 1)
    assert not pass2.fresh(5, (1 << 64) - 5, (1 << 32) - 1)
    assert pass2.fresh((1 << 64) - 5, (1 << 64) - 10, 5)


def test_prediction_held_while_jump_gate_under_quarter_span():
    vel_span = 0x20_7230
    units = (vel_span // 4 - 131_072) // 825
    limit = (units + 1) << 20
    previous = pass2.Previous(0, 0, 1000)
    assert 4 * pass2.jump_gate(1000 + limit - 1, 1000) < vel_span
    assert pass2.predicts(1000 + limit - 1, previous, vel_span)
    assert not pass2.predicts(1000 + limit, previous, vel_span)
    assert pass2.predicts(500, previous, vel_span)
    assert not pass2.predicts(1000, None, vel_span)
    # a span too small for the jump gate at age 0 never predicts
    assert not pass2.predicts(1000, previous, 4 * 131_072)


def wrapped_detections(rng, cfg, speed, n_static=40, limit=math.radians(30)):
    """Stationary detections seen at N_tx 1, no wrap count in the cell words."""
    n_d = cfg.n_d
    span = cfg.vel_span / 65536
    out = []
    for r in range(n_static):
        theta = rng.uniform(-limit, limit)
        v_r = -speed * math.cos(theta)
        d = int(round(v_r / span * n_d)) % n_d
        sine = int(round(1024 * math.sin(theta) + rng.normal(0, 2.0)))
        word, d = cell_word(d, sine, 0)
        out.append((r, d, word))
    return out


def test_prediction_held_through_frames_not_good():
    """Above half the span at N_tx 1 the fit recovers after two frames not good with CAN stale."""
    rng = np.random.default_rng(RNG_SEED + 15)
    cfg = Config(n_s=512, n_l=256, n_tx=1, mount_yaw=0, ego_gate=0x80)
    speed = 20.0
    assert speed > cfg.vel_span / 65536 / 2
    t0 = 10_000_000_000
    fresh_can = can_of(speed, ts=t0)
    res = pass2.ego(cfg, fresh_can, t0, wrapped_detections(rng, cfg, speed), seq=0)
    assert res.good and res.fit.valid and abs(res.vx / 65536 - speed) < 0.2
    previous = pass2.next_previous(res, t0, None)

    # sensor blind for two frames, CAN stale
    for k in (1, 2):
        t = t0 + k * FRAME_NS
        stale = can_of(speed, ts=t - cfg.can_max_age - 1)
        res = pass2.ego(cfg, stale, t, [], seq=k, previous=previous)
        assert not res.good and res.health & pass2.H_PRED_PREV
        previous = pass2.next_previous(res, t, previous)
    assert previous.time == t0

    t = t0 + 3 * FRAME_NS
    assert t - t0 > cfg.can_max_age
    stale = can_of(speed, ts=t - cfg.can_max_age - 1)
    res = pass2.ego(cfg, stale, t, wrapped_detections(rng, cfg, speed), seq=3, previous=previous)
    assert res.health & pass2.H_PRED_PREV and not res.health & pass2.H_PRED_CAN
    assert res.fit.valid and res.good
    assert abs(res.vx / 65536 - speed) < 0.2 and abs(res.vy / 65536) < 0.2


def test_both_models_agree():
    """The unit model and the block model give the same result frame by frame."""
    from dv.units.ego import ego_fit_model
    rng = np.random.default_rng(RNG_SEED + 16)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=922, mount_y=205, mount_yaw=8192, ego_gate=0x80)
    cfg.log2_nd = cfg.n_d.bit_length() - 1
    unit = ego_fit_model.EgoModel()
    previous = None
    seen = set()
    sources = set()
    t0 = 10_000_000_000
    omega = 0.05
    mx, my = cfg.mount_x / 256, cfg.mount_y / 256
    g = cfg.mount_yaw * 2 * math.pi / 65536
    ux, uy = 9.0 - omega * my, omega * mx
    vx, vy = ux * math.cos(g) + uy * math.sin(g), -ux * math.sin(g) + uy * math.cos(g)
    plan = [(300, 300), (0, 0), (0, 300), (300, 300), (-60, 0), (300, 0), (300, 300), (300, 300), (0, -300),
            (-300, -300), (0, 0), (300, 300), (300, 300)]
    for k, (speed_age, yaw_age) in enumerate(plan):
        t = t0 + k * FRAME_NS
        if k % 3 == 2:
            dets = jam_detections(rng, cfg, 9.0, 4.0)
        else:
            dets = synthetic_detections(rng, cfg, vx, vy, n_static=40)
        can = can_of(9.0 + 0.8 * (k % 2), yaw=omega)
        can["speed_ts"] = (t - speed_age * 1_000_000) % (1 << 64)
        can["yaw_ts"] = (t - yaw_age * 1_000_000) % (1 << 64)
        block = pass2.ego(cfg, can, t, dets, seq=k, previous=previous)
        previous = pass2.next_previous(block, t, previous)
        got, _ = unit.frame(cfg, k, can, t, dets)
        seen.add((block.good, bool(block.health & pass2.H_DISAGREE), bool(block.health & pass2.H_PRED_PREV)))
        fields = ("vx", "vy", "speed", "heading", "health", "good", "yaw", "pose_src", "pose_speed",
                  "pose_heading", "pose_yaw")
        assert [getattr(got, f) for f in fields] == [getattr(block, f) for f in fields], k
        sources.add(block.pose_src)
    assert {(True, False, False), (False, True, False)} <= seen and any(p for _, _, p in seen), seen
    assert sources == {pass2.POSE_RESULT, pass2.POSE_CAN, pass2.POSE_KEPT, pass2.POSE_NONE}, sources


def test_both_models_agree_on_can_reference_and_kept_pose():
    """Both models on the CAN reference with stale CAN yaw from reset, and on a kept pose
    velocity turned by a fresh CAN yaw rate."""
    from dv.units.ego import ego_fit_model
    rng = np.random.default_rng(RNG_SEED + 20)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_x=947, mount_y=230, mount_yaw=8192, ego_gate=0x80)
    cfg.log2_nd = cfg.n_d.bit_length() - 1
    unit = ego_fit_model.EgoModel()
    previous = None
    t0 = 10_000_000_000
    rows = set()
    # (reset first, CAN speed age, CAN yaw age, stationary count), ages in ms
    plan = [(True, 0, 300, 24), (False, 0, 300, 24), (True, 0, 300, 24), (False, 300, 0, 4),
            (False, 300, 0, 4), (True, 0, 300, 4), (False, 300, 300, 24), (False, 0, 300, 24)]
    for k, (restart, speed_age, yaw_age, count) in enumerate(plan):
        if restart:
            unit.reset()
            previous = None
        t = t0 + k * FRAME_NS
        dets, _ = queue_detections(rng, cfg, 10.0, (0.97, -4.0), n_static=count)
        can = can_of(10.0 + 0.05 * k, yaw=0.2)
        can["speed_ts"] = t - speed_age * 1_000_000
        can["yaw_ts"] = t - yaw_age * 1_000_000
        kept = previous is not None
        block = pass2.ego(cfg, can, t, dets, seq=k, previous=previous)
        previous = pass2.next_previous(block, t, previous)
        got, _ = unit.frame(cfg, k, can, t, dets)
        fields = ("vx", "vy", "speed", "heading", "health", "good", "yaw", "pose_src", "pose_speed",
                  "pose_heading", "pose_yaw")
        assert [getattr(got, f) for f in fields] == [getattr(block, f) for f in fields], k
        if speed_age == 0 and yaw_age and not kept:
            rows.add("can reference")
        if block.pose_src == pass2.POSE_KEPT and block.health & pass2.H_YAW_FRESH:
            rows.add("kept pose turned")
    assert rows == {"can reference", "kept pose turned"}, rows


# =============================================================================
# Stale CAN yaw rate and the pose velocity
# =============================================================================
def stale_yaw(can, t, cfg):
    can["yaw_ts"] = t - cfg.can_max_age - 1
    return can


def test_stale_yaw_rate_replaced_in_can_velocity():
    """A stale CAN yaw rate is replaced by the kept one while it predicts, else by 0."""
    cfg = Config(mount_x=922, mount_y=205, mount_yaw=8192)
    t = 10_000_000_000
    can = stale_yaw(can_of(12.0, yaw=0.3, ts=t), t, cfg)
    raw = pass2.can_velocity(cfg, can)[:2]
    straight = pass2.can_velocity(cfg, can, 0)[:2]
    assert raw != straight

    res = pass2.ego(cfg, can, t, [], seq=1)
    assert (res.vx, res.vy) == straight and not res.good
    assert res.health & pass2.H_PRED_CAN and not res.health & pass2.H_PRED_PREV
    assert res.pose_src == pass2.POSE_CAN and res.pose_yaw == 0

    kept_yaw = int(0.1 * 65536)
    previous = pass2.Previous(12 << 16, 0, t - FRAME_NS, yaw=kept_yaw)
    res = pass2.ego(cfg, can, t, [], seq=1, previous=previous)
    assert (res.vx, res.vy) == pass2.can_velocity(cfg, can, kept_yaw)[:2]
    assert res.pose_src == pass2.POSE_CAN and res.pose_yaw == kept_yaw

    # a kept result past its prediction age no longer lends its yaw rate
    old = pass2.Previous(12 << 16, 0, t - 4_000_000_000, yaw=kept_yaw)
    assert not pass2.predicts(t, old, cfg.vel_span)
    res = pass2.ego(cfg, can, t, [], seq=1, previous=old)
    assert (res.vx, res.vy) == straight and res.pose_yaw == 0


def test_pose_source_by_preference():
    rng = np.random.default_rng(RNG_SEED + 17)
    cfg = Config(n_s=512, n_l=256, n_tx=3, mount_yaw=0, ego_gate=0x80)
    t = 10_000_000_000
    q_can, q_kept, q_not_good = 1 << 14, 1 << 15, 1 << 10

    # good result moves the pose itself
    res = pass2.ego(cfg, can_of(10.0, yaw=0.05, ts=t), t, [], seq=0)
    assert res.good and res.pose_src == pass2.POSE_RESULT
    assert (res.pose_speed, res.pose_heading, res.pose_yaw) == (res.speed, res.heading, res.yaw)
    assert not res.quality() & (q_can | q_kept)

    # a fit beyond the gate of a fresh CAN speed: the CAN velocity moves the pose
    dets = fit_frame(rng, cfg, 10.0, 0.0)
    can = can_of(14.0, yaw=0.05, ts=t)
    res = pass2.ego(cfg, can, t, dets, seq=3)
    assert res.fit.valid and not res.good and res.health & pass2.H_DISAGREE
    vx_c, vy_c, omega = pass2.can_velocity(cfg, can)
    assert res.pose_src == pass2.POSE_CAN and res.pose_yaw == omega
    assert (res.pose_speed, res.pose_heading) == pass2.speed_heading(vx_c, vy_c)
    assert abs(res.speed / 65536 - 10.0) < 0.2 and abs(res.pose_speed / 65536 - 14.0) < 0.01
    assert res.quality() & (q_can | q_kept | q_not_good) == q_can | q_not_good

    # stale CAN, kept result predicting: the kept result moves the pose
    stale = can_of(10.0, ts=t - cfg.can_max_age - 1)
    previous = pass2.Previous(9 << 16, 1 << 15, t - FRAME_NS, yaw=-3000)
    res = pass2.ego(cfg, stale, t, [], seq=4, previous=previous)
    assert not res.good and res.pose_src == pass2.POSE_KEPT
    assert (res.pose_speed, res.pose_heading, res.pose_yaw) == \
        (previous.speed, previous.heading, previous.yaw)
    assert (previous.speed, previous.heading) == pass2.speed_heading(9 << 16, 1 << 15)
    assert res.quality() & (q_can | q_kept) == q_kept

    # a fresh CAN yaw rate turns the kept pose velocity
    for yaw in (0.12, -200.0):
        turning = can_of(10.0, yaw=yaw, ts=t - cfg.can_max_age - 1)
        turning["yaw_ts"] = t
        res = pass2.ego(cfg, turning, t, [], seq=4, previous=previous)
        assert not res.good and res.pose_src == pass2.POSE_KEPT
        assert res.health & pass2.H_YAW_FRESH and not res.health & pass2.H_SPEED_FRESH
        assert (res.pose_speed, res.pose_heading) == (previous.speed, previous.heading)
        assert res.pose_yaw == int(pass2.sat(pass2.signed(turning["yaw"], 32), 24)) != previous.yaw

    # nothing to move the pose
    for kept in (None, pass2.Previous(9 << 16, 0, t - 4_000_000_000)):
        res = pass2.ego(cfg, stale, t, [], seq=4, previous=kept)
        assert not res.good and res.pose_src == pass2.POSE_NONE
        assert (res.pose_speed, res.pose_heading, res.pose_yaw) == (0, 0, 0)
        assert not res.quality() & (q_can | q_kept)


def test_kept_result_holds_pose_velocity():
    cfg = Config(mount_x=922, mount_y=205, mount_yaw=8192)
    t = 10_000_000_000
    res = pass2.ego(cfg, can_of(11.0, yaw=0.2, ts=t), t, [], seq=0)
    kept = pass2.next_previous(res, t, None)
    assert (kept.vx, kept.vy, kept.speed, kept.heading, kept.yaw, kept.time) == \
        (res.vx, res.vy, res.speed, res.heading, res.yaw, t)


def test_one_tx_above_span_with_stale_yaw_from_reset():
    """N_tx 1 at 25 m/s unwraps from the first frame with only the CAN speed fresh."""
    rng = np.random.default_rng(RNG_SEED + 18)
    cfg = Config(n_s=512, n_l=256, n_tx=1, mount_yaw=0, ego_gate=0x80)
    speed = 25.0
    assert speed > cfg.vel_span / 65536 / 2
    t0 = 10_000_000_000
    previous = None
    for k in range(6):
        t = t0 + k * FRAME_NS
        can = can_of(speed, yaw=0.4, ts=t)
        can["yaw_ts"] = 0
        res = pass2.ego(cfg, can, t, wrapped_detections(rng, cfg, speed), seq=k, previous=previous)
        previous = pass2.next_previous(res, t, previous)
        assert res.health & pass2.H_PRED_CAN and not res.health & pass2.H_YAW_FRESH
        assert res.fit.valid and res.good, (k, hex(res.health))
        assert abs(res.speed / 65536 - speed) <= 0.1 and abs(res.vy / 65536) < 0.2


# =============================================================================
# Grid pose on frames that are not good
# =============================================================================
def pose_result(speed, heading=0, yaw=0, source=pass2.POSE_RESULT):
    good = source == pass2.POSE_RESULT
    return pass2.EgoResult(speed << 16 if good else 0, 0, speed << 16 if good else 0, 0,
                           0x1F if good else 0x1E, good, good, 0, None, source,
                           speed << 16, heading, yaw)


def no_cells():
    return (np.array([], dtype=np.int64),) * 3


def test_grid_pose_moves_with_every_source():
    cfg = Config(mount_x=0, mount_y=0, mount_yaw=0, grid_decay=0x40)
    point = (np.array([50]), np.array([0]), np.array([4000]))
    reference = pass2.Grid()
    for n, source in enumerate((pass2.POSE_RESULT, pass2.POSE_CAN, pass2.POSE_KEPT)):
        grid = pass2.Grid()
        ego0 = pose_result(10, yaw=6554)
        grid.frame(cfg, ego0, 0, point)
        if n == 0:
            reference.frame(cfg, ego0, 0, point)
            want, _ = reference.frame(cfg, pose_result(10, yaw=6554), 100_000_000, no_cells())
        rows, restart = grid.frame(cfg, pose_result(10, yaw=6554, source=source), 100_000_000,
                                   no_cells())
        assert not restart
        assert (grid.px, grid.py, grid.phi) == (reference.px, reference.py, reference.phi)
        assert np.array_equal(rows, want)
        # one metre forward is five cells
        assert grid.px >> 16 == 5 and rows[:, 128 + 20].max() == 4000 - 0x40


def test_grid_restarts_without_pose_velocity():
    cfg = Config(mount_x=512, mount_y=-256, mount_yaw=4096, grid_decay=0x40)
    point = (np.array([50]), np.array([0]), np.array([4000]))
    grid = pass2.Grid()
    _, restart = grid.frame(cfg, pose_result(10), 0, point)
    assert not restart
    grid.frame(cfg, pose_result(10), 50_000_000, point)
    before = (grid.px, grid.py, grid.phi)
    rows, restart = grid.frame(cfg, pose_result(0, source=pass2.POSE_NONE), 100_000_000, no_cells())
    assert restart and not rows.any()
    assert (grid.px, grid.py, grid.phi) == (1280 * 512, 1280 * -256, 256 * 4096) != before
    rows, restart = grid.frame(cfg, pose_result(10), 150_000_000, point)
    assert not restart and rows.max() == 4000

    # a grid start that has no pose velocity is also reported
    fresh_grid = pass2.Grid()
    rows, restart = fresh_grid.frame(cfg, pose_result(0, source=pass2.POSE_NONE), 0, point)
    assert restart and rows.max() == 4000


def test_pose_bits_only_when_the_pose_advances():
    cfg = Config(mount_x=0, mount_y=0, mount_yaw=0, grid_decay=0x40)
    q_can = 1 << 14
    q_kept = 1 << 15
    grid = pass2.Grid()
    plan = [
        # (source, restart after a drop before the frame, pose advanced)
        (pass2.POSE_CAN, False, False),
        (pass2.POSE_CAN, False, True),
        (pass2.POSE_KEPT, False, True),
        (pass2.POSE_KEPT, True, False),
        (pass2.POSE_CAN, False, True),
        (pass2.POSE_NONE, False, False),
        (pass2.POSE_KEPT, False, True),
        (pass2.POSE_RESULT, True, False),
        (pass2.POSE_CAN, False, True),
    ]
    for n, (source, drop, advanced) in enumerate(plan):
        if drop:
            grid.restart()
        result = pose_result(10, source=source)
        grid.frame(cfg, result, n * 50_000_000, no_cells())
        assert grid.advanced == advanced, n
        bits = result.quality(pose_advanced=grid.advanced) & (q_can | q_kept)
        want = {pass2.POSE_CAN: q_can, pass2.POSE_KEPT: q_kept}.get(source, 0) if advanced else 0
        assert bits == want, n
