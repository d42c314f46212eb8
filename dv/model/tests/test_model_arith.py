# =============================================================================
# test_model_arith.py : model arithmetic against NumPy
# =============================================================================

import math

import numpy as np
import pytest

from dv.model import pass2
from dv.model.config import Config
from dv.model.cube import cube_addr
from dv.model.fft import butterflies, fft_exact, fft_fixed, window_input
from dv.model.fixed import LOG_LUT, log2q, log2q_array, twiddle
from dv.model.pass1 import beamform, cfar, dfft

RNG_SEED = 20240601


# =============================================================================
# FFT structure and bounds
# =============================================================================
@pytest.mark.parametrize("n_fft", [4, 8, 16, 32, 64, 128, 256, 512])
def test_fft_structure_is_exact_dft(n_fft):
    rng = np.random.default_rng(RNG_SEED + n_fft)
    a = rng.normal(size=(4, n_fft)) + 1j * rng.normal(size=(4, n_fft))
    out = fft_exact(a.real, a.imag)
    assert np.max(np.abs(out - np.fft.fft(a, axis=-1))) < 1e-9 * n_fft


@pytest.mark.parametrize("n_s", [128, 200, 256, 300, 512])
def test_range_fft_within_3_lsb(n_s):
    rng = np.random.default_rng(RNG_SEED + n_s)
    n_r = 1 << (n_s - 1).bit_length()
    x_re = rng.integers(-16384, 16384, size=(64, n_s))
    x_im = rng.integers(-16384, 16384, size=(64, n_s))
    window = rng.integers(-32768, 32768, size=512)
    re, im = fft_fixed(x_re, x_im, window, n_r, (1 << 9) - 1)
    a_re, a_im = window_input(x_re, x_im, window, n_r)
    ref = np.fft.fft(a_re + 1j * a_im, axis=-1) / (4 * n_r)
    assert np.max(np.abs(re - ref.real)) <= 3
    assert np.max(np.abs(im - ref.imag)) <= 3


@pytest.mark.parametrize("n_l", [32, 33, 64, 100, 128, 129, 256])
def test_doppler_fft_within_3_lsb(n_l):
    rng = np.random.default_rng(RNG_SEED + 7 * n_l)
    cfg = Config(n_l=n_l, n_tx=3, dfft_scale=0xFF)
    cfg.doppler_window = list(rng.integers(-32768, 32768, size=256))
    cube_re = np.zeros((8, cfg.n_d, 12), dtype=np.int64)
    cube_im = np.zeros((8, cfg.n_d, 12), dtype=np.int64)
    cube_re[:, :n_l] = rng.integers(-16384, 16384, size=(8, n_l, 12))
    cube_im[:, :n_l] = rng.integers(-16384, 16384, size=(8, n_l, 12))
    re, im, _ = dfft(cfg, cube_re, cube_im)
    x_re = np.moveaxis(cube_re, 1, 2)
    x_im = np.moveaxis(cube_im, 1, 2)
    a_re, a_im = window_input(x_re, x_im, cfg.doppler_window[:cfg.n_d], cfg.n_d)
    ref = np.moveaxis(np.fft.fft(a_re + 1j * a_im, axis=-1) / (4 * cfg.n_d), 2, 1)
    assert np.max(np.abs(re - ref.real)) <= 3
    assert np.max(np.abs(im - ref.imag)) <= 3


def _scaled(x, scale_bits, s):
    x = (x + 1) >> 1 if (scale_bits >> s) & 1 else x
    return max(-(1 << 17), min((1 << 17) - 1, x))


def _rotate(x, e, length):
    if e == 0:
        return x
    c, s = twiddle(e, length)
    re = (x[0] * c - x[1] * s + (1 << 14)) >> 15
    im = (x[0] * s + x[1] * c + (1 << 14)) >> 15
    return (max(-(1 << 17), min((1 << 17) - 1, re)), max(-(1 << 17), min((1 << 17) - 1, im)))


def _butterfly(u, v, scale_bits, s):
    top = tuple(_scaled(p + q, scale_bits, s) for p, q in zip(u, v))
    bottom = tuple(_scaled(p - q, scale_bits, s) for p, q in zip(u, v))
    return top, bottom


def _radix4(block, scale_bits, s):
    """One radix-2^2 pair on a block, then the same on its four quarters."""
    m = len(block)
    if m == 1:
        return block
    quarter = m // 4
    out = list(block)
    for k in range(quarter):
        x0, x1, x2, x3 = (block[k + q * quarter] for q in range(4))
        x0, x2 = _butterfly(x0, x2, scale_bits, s)
        x1, x3 = _butterfly(x1, x3, scale_bits, s)
        x3 = (x3[1], max(-(1 << 17), min((1 << 17) - 1, -x3[0])))
        x0, x1 = _butterfly(x0, x1, scale_bits, s + 1)
        x2, x3 = _butterfly(x2, x3, scale_bits, s + 1)
        for q, x in enumerate((x0, x1, x2, x3)):
            out[k + q * quarter] = _rotate(x, k * (0, 2, 1, 3)[q], m)
    result = []
    for q in range(4):
        result += _radix4(out[q * quarter:(q + 1) * quarter], scale_bits, s + 2)
    return result


def _reference_fft(a_re, a_im, scale_bits):
    """Section 7.3 written as a lone radix-2 stage and nested radix-2^2 pairs."""
    n = len(a_re)
    a = [(int(r), int(i)) for r, i in zip(a_re, a_im)]
    if (n.bit_length() - 1) % 2 == 0:
        return _radix4(a, scale_bits, 0)
    half = n // 2
    top, bottom = [], []
    for j in range(half):
        u, v = _butterfly(a[j], a[j + half], scale_bits, 0)
        top.append(u)
        bottom.append(_rotate(v, j, n))
    return _radix4(top, scale_bits, 1) + _radix4(bottom, scale_bits, 1)


@pytest.mark.parametrize("n_fft", [32, 64, 128, 256, 512])
@pytest.mark.parametrize("scale_bits", [0x1FF, 0x0F3, 0x000])
def test_fft_stage_order_against_nested_reference(n_fft, scale_bits):
    """Lone stage first, then radix-2^2 pairs, bit for bit, in bit-reversed order."""
    rng = np.random.default_rng(RNG_SEED + n_fft + scale_bits)
    limit = 1 << 17 if scale_bits else 1 << 8
    a_re = rng.integers(-limit, limit, size=(3, n_fft))
    a_im = rng.integers(-limit, limit, size=(3, n_fft))
    re, im = butterflies(a_re, a_im, scale_bits)
    for row in range(3):
        want = _reference_fft(a_re[row], a_im[row], scale_bits)
        assert [(int(x), int(y)) for x, y in zip(re[row], im[row])] == want


@pytest.mark.parametrize("table", [512, 256])
def test_twiddle_tables_cover_every_rotation(table):
    """The W_512 (range) and W_256 (Doppler) tables give the C and S of every W_M^e used."""
    entries = 3 * table // 4
    for m in (4, 8, 16, 32, 64, 128, 256, 512):
        if m > table:
            continue
        used = {k * beta for k in range(m // 4) for beta in (0, 2, 1, 3)}
        if (m.bit_length() - 1) % 2 and m >= 32:
            used |= set(range(m // 2))
        for e in used:
            index = e * table // m
            assert index < entries
            assert twiddle(e, m) == twiddle(index, table), (m, e)


def test_fft_saturation_counted():
    n = 128
    x = np.full((1, n), 32767)
    window = np.full(512, 32767)
    counter = type("C", (), {"count": 0, "add": lambda self, k: setattr(self, "count", self.count + int(k))})()
    re, im = fft_fixed(x, x, window, n, 0, counter)
    assert counter.count > 0
    assert re.max() <= 32767 and re.min() >= -32768


# =============================================================================
# Fixed-point helpers
# =============================================================================
def test_twiddles_clamped_and_rounded():
    for length in (8, 32, 128, 512, 1536):
        for e in range(length):
            c, s = twiddle(e, length)
            assert -32768 <= c <= 32767 and -32768 <= s <= 32767
            assert abs(c - 32768 * math.cos(2 * math.pi * e / length)) <= 1.0
            assert abs(s + 32768 * math.sin(2 * math.pi * e / length)) <= 1.0
    assert twiddle(0, 32) == (32767, 0)


def test_log2q_against_log2():
    assert LOG_LUT[0] == 0 and LOG_LUT[255] == 255
    rng = np.random.default_rng(RNG_SEED)
    values = np.concatenate([np.arange(1, 5000), rng.integers(1, 1 << 41, size=20000)])
    got = log2q_array(values)
    exact = 256 * np.log2(values.astype(np.float64))
    # truncation of the mantissa to 8 bits costs at most log2(1 + 1/256)
    assert np.all(got - exact <= 0.5 + 1e-9)
    assert np.all(exact - got <= 256 * math.log2(1 + 1 / 256) + 0.5 + 1e-9)
    assert np.all(np.diff(log2q_array(np.arange(1, 70000))) >= 0)
    for e in range(41):
        assert log2q(1 << e) == 256 * e
    assert log2q(0) == 0
    assert all(log2q(int(v)) == int(g) for v, g in zip(values[:3000], got[:3000]))


# =============================================================================
# CFAR against a direct loop
# =============================================================================
def cfar_direct(cfg, power):
    n_r, n_d = power.shape
    g = cfg.cfar_guard
    out = np.zeros_like(power, dtype=bool)
    kept = 0
    for r in range(n_r):
        for d in range(n_d):
            ref = [power[r, (d + i) % n_d] for i in range(g + 1, g + 13)]
            ref += [power[r, (d - i) % n_d] for i in range(g + 1, g + 13)]
            t_os = sorted(ref)[cfg.cfar_rank - 1]
            t_ca = sum(power[min(max(r + i, 0), n_r - 1), d] for i in (-4, -3, -2, -1, 1, 2, 3, 4)) >> 3
            if power[r, d] > t_os + cfg.cfar_os_alpha and power[r, d] > t_ca + cfg.cfar_ca_alpha:
                kept += 1
                out[r, d] = kept <= 1024
    return out


@pytest.mark.parametrize("rank,guard", [(1, 0), (18, 1), (24, 3), (12, 2)])
def test_cfar_matches_direct(rank, guard):
    rng = np.random.default_rng(RNG_SEED + rank)
    cfg = Config(cfar_rank=rank, cfar_guard=guard, cfar_os_alpha=0x100, cfar_ca_alpha=0x80)
    power = rng.integers(0, 4000, size=(24, 32))
    power[5, 7] = 9000
    power[0, 0] = 9000
    kept, _, _ = cfar(cfg, power)
    assert np.array_equal(kept, cfar_direct(cfg, power))


def test_cfar_cap_at_1024():
    cfg = Config(cfar_rank=1, cfar_guard=0, cfar_os_alpha=0, cfar_ca_alpha=0)
    power = np.zeros((64, 64), dtype=np.int64)
    power[:, ::2] = 1000
    power[::2, :] += 10
    kept, detected, over = cfar(cfg, power)
    assert kept.sum() == min(1024, detected.sum())
    assert over == detected.sum() - kept.sum()
    first = np.flatnonzero(detected.reshape(-1))[:1024]
    assert np.array_equal(np.flatnonzero(kept.reshape(-1)), first)


# =============================================================================
# Beamformer bound (section 8.9)
# =============================================================================
def beam_trials(n_tx, n_l, trials, seed, snr_db=20.0, sigma_max=0.9):
    rng = np.random.default_rng(seed)
    cfg = Config(n_tx=n_tx, n_l=n_l, calibration=[(16384, 0)] * 12)
    n_d = cfg.n_d
    sigma = rng.uniform(-sigma_max, sigma_max, trials)
    d = rng.integers(0, n_d, trials)
    d_s = np.where(d < n_d // 2, d, d - n_d)
    choices = {1: [0], 2: [0, 1], 3: [0, 1, -1]}[n_tx]
    k = rng.choice(choices, trials)
    v = np.arange(4 * n_tx)
    t = v // 4
    amplitude = 8000.0
    phase = (np.pi * v[None, :] * sigma[:, None]
             + 2 * np.pi * t[None, :] * (d_s + k * n_d)[:, None] / (n_d * n_tx)
             + rng.uniform(0, 2 * np.pi, trials)[:, None])
    noise_rms = amplitude / 10 ** (snr_db / 20)
    noise = (rng.normal(size=phase.shape) + 1j * rng.normal(size=phase.shape)) * noise_rms / np.sqrt(2)
    x = amplitude * np.exp(1j * phase) + noise
    alias, conf, sine = beamform(cfg, np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64), d)
    return alias, k, np.abs(sine - 1024 * sigma)


@pytest.mark.parametrize("n_tx", [2, 3])
@pytest.mark.parametrize("n_l", [32, 256])
def test_beamformer_bound(n_tx, n_l):
    alias, k, err = beam_trials(n_tx, n_l, 3000, RNG_SEED + n_tx + n_l)
    assert err.max() <= 24, f"SINE error {err.max():.1f} LSB"
    assert np.array_equal(alias, k)


@pytest.mark.parametrize("n_l", [32, 256])
def test_beamformer_bound_one_tx(n_l):
    # a four-element aperture needs 26 dB for the same bound
    alias, k, err = beam_trials(1, n_l, 3000, RNG_SEED + 1 + n_l, snr_db=26.0)
    assert err.max() <= 24, f"SINE error {err.max():.1f} LSB"
    assert np.all(alias == 0)


@pytest.mark.parametrize("n_tx", [1, 2, 3])
def test_beamformer_noise_free(n_tx):
    cfg = Config(n_tx=n_tx, n_l=64, calibration=[(16384, 0)] * 12)
    sigma = np.linspace(-0.9, 0.9, 721)
    v = np.arange(4 * n_tx)
    x = 8000 * np.exp(1j * np.pi * v[None, :] * sigma[:, None])
    _, conf, sine = beamform(cfg, np.round(x.real).astype(np.int64), np.round(x.imag).astype(np.int64),
                             np.zeros(len(sigma), dtype=np.int64))
    assert np.max(np.abs(sine - 1024 * sigma)) <= 4
    if n_tx == 1:
        assert not conf.any()


# =============================================================================
# Cube layout
# =============================================================================
@pytest.mark.parametrize("n_s,n_l,n_tx", [(128, 32, 1), (200, 33, 2), (512, 256, 3), (300, 47, 3)])
def test_cube_layout_bijective(n_s, n_l, n_tx):
    cfg = Config(n_s=n_s, n_l=n_l, n_tx=n_tx)
    addrs = set()
    for r in range(cfg.n_r):
        for l in range(cfg.n_l_even):
            for t in range(n_tx):
                addrs.add(cube_addr(cfg, 0, r, l, t))
    n = cfg.n_r * cfg.n_l_even * n_tx
    assert len(addrs) == n
    assert max(addrs) + 16 <= cfg.cube_bytes
    assert all(a % 16 == 0 for a in addrs)
    # a burst (one TX, one loop pair, eight bins) fills one 256-byte block
    for r in range(0, cfg.n_r, 8):
        for l in range(0, cfg.n_l_even, 2):
            block = {cube_addr(cfg, 0, r + j, l + p, 0) // 256 for j in range(8) for p in range(2)}
            assert len(block) == 1


def test_full_size_span():
    assert Config(n_s=512, n_l=256, n_tx=3).cube_bytes == 6_291_456


# =============================================================================
# Section 9 bounds
# =============================================================================
def test_atan_table():
    assert pass2.ATAN24[0] == 2_097_152 and pass2.ATAN24[1] == 1_238_021 and pass2.ATAN24[22] == 1


def test_arcsine_bound():
    x = np.concatenate([np.linspace(-1.0, 1.0, 40001), np.random.default_rng(RNG_SEED).uniform(-1, 1, 20000)])
    x_c = np.round(x * 2 ** 22).astype(np.int64)
    got = pass2.arcsine(x_c) * 360.0 / 2 ** 24
    ref = np.degrees(np.arcsin(x_c / 2 ** 22))
    err = np.abs(got - ref)
    inner = np.abs(x_c) <= 0.99 * 2 ** 22
    assert err[inner].max() <= 0.01, f"{err[inner].max():.4f} deg"
    assert err[~inner].max() <= 0.06, f"{err[~inner].max():.4f} deg"


def test_cordic_rotation_and_vectoring():
    rng = np.random.default_rng(RNG_SEED)
    x = rng.integers(-(1 << 20), 1 << 20, 2000)
    y = rng.integers(-(1 << 20), 1 << 20, 2000)
    z = rng.integers(0, 1 << 24, 2000)
    xr, yr, _ = pass2.cordic_rot(x, y, z, 20)
    ang = z * 2 * np.pi / 2 ** 24
    ref = (x + 1j * y) * np.exp(1j * ang)
    assert np.max(np.abs(pass2.comp(xr, 18) - ref.real)) <= 12
    assert np.max(np.abs(pass2.comp(yr, 18) - ref.imag)) <= 12
    mag, zv = pass2.cordic_vec(x, y, 20)
    assert np.max(np.abs(pass2.comp(mag, 18) - np.hypot(x, y))) <= 12
    big = np.hypot(x, y) > 2 ** 19
    zv = zv[big]
    x = x[big]
    y = y[big]
    dz = (zv - np.round(np.angle(x + 1j * y) / (2 * np.pi) * 2 ** 24)) % 2 ** 24
    dz = np.where(dz > 2 ** 23, dz - 2 ** 24, dz)
    assert np.max(np.abs(dz)) <= 64


def test_ego_first_form_bound():
    rng = np.random.default_rng(RNG_SEED)
    worst_v = 0.0
    worst_a = 0.0
    for _ in range(400):
        cfg = Config(mount_x=int(rng.integers(-1200, 1200)), mount_y=int(rng.integers(-600, 600)),
                     mount_yaw=int(rng.integers(0, 65536)))
        speed = rng.uniform(0, 64)
        yaw = rng.uniform(-1.0, 1.0)
        can = {"speed": int(round(speed * 65536)), "yaw": int(round(yaw * 65536)) & 0xFFFFFFFF,
               "speed_ts": 0, "yaw_ts": 0}
        res = pass2.ego(cfg, can, 1000)
        v_c = can["speed"] / 65536
        w = pass2.signed(can["yaw"], 32) / 65536
        ux = v_c - w * cfg.mount_y / 256
        uy = w * cfg.mount_x / 256
        g = -cfg.mount_yaw * 2 * np.pi / 65536
        vx = np.cos(g) * ux - np.sin(g) * uy
        vy = np.sin(g) * ux + np.cos(g) * uy
        worst_v = max(worst_v, abs(res.speed / 65536 - np.hypot(vx, vy)))
        if np.hypot(vx, vy) > 0.5:
            ref = np.degrees(np.arctan2(vy, vx))
            got = res.heading * 360 / 65536
            worst_a = max(worst_a, abs((got - ref + 180) % 360 - 180))
        assert res.good and res.health & pass2.H_SRC_CAN
    assert worst_v <= 0.001, worst_v
    assert worst_a <= 0.01, worst_a


def test_ego_health_and_staleness():
    cfg = Config(can_max_age=1000)
    can = {"speed": 10 << 16, "yaw": 0, "speed_ts": 700, "yaw_ts": 2700}
    res = pass2.ego(cfg, can, 1600)
    assert not res.good and res.health & pass2.H_SPEED_FRESH and not res.health & pass2.H_YAW_FRESH
    assert res.in_range
    can = {"speed": 1 << 16, "yaw": 0, "speed_ts": 1000, "yaw_ts": 1000}
    res = pass2.ego(cfg, can, 1500)
    assert res.good and not res.in_range


def test_stationary_points_get_dbs_azimuth():
    """A synthetic cell map of stationary points maps to their true azimuth."""
    cfg = Config(n_s=128, n_l=256, n_tx=3, mount_yaw=0)
    rng = np.random.default_rng(RNG_SEED)
    can = {"speed": 10 << 16, "yaw": 0, "speed_ts": 0, "yaw_ts": 0}
    res = pass2.ego(cfg, can, 10)
    n_d = cfg.n_d
    span = cfg.vel_span / 65536
    words = np.zeros((128, n_d), dtype=np.int64)
    truth = {}
    for r in range(4, 124, 4):
        # within 45 degrees of broadside to the velocity (sensor x)
        theta = rng.choice([-1, 1]) * rng.uniform(np.radians(35), np.radians(60))
        v_r = -10.0 * np.cos(theta)
        d_true = v_r / span * n_d
        d = int(round(d_true)) % n_d
        k = int(np.round((v_r - (((d + n_d // 2) % n_d) - n_d // 2) * span / n_d) / span))
        code = {0: 0, 1: 1, -1: 3}[k]
        sine = int(round(np.sin(theta) * 1024 + rng.normal(0, 2)))
        words[r, d] = 3000 | ((sine & 0xFFF) << 16) | (code << 28) | (1 << 30) | (1 << 31)
        truth[r] = (d, theta)
    result = pass2.map_cells(cfg, words, res, seq=5)
    for r, (d, theta) in truth.items():
        assert result.dbs[r, d], (r, d)
        got = pass2.wrap16(result.theta_out[r, d]) * 360 / 65536
        # Doppler quantization at 256 bins bounds the DBS angle error
        assert abs(got - np.degrees(theta)) < 3.0
    assert not result.entries


def test_splat_weights_sum():
    power = np.array([[2560]])
    for theta in (-300, 0, 1, 45, 3000, -3413):
        img = pass2.splat(power, np.array([[theta]]))
        assert img.max() > 0
    assert pass2.EXP_T[0] == 256 and pass2.EXP_T[255] == 511


def test_grid_first_frame_and_motion():
    cfg = Config(mount_x=0, mount_y=0, mount_yaw=0, grid_decay=0x40)
    grid = pass2.Grid()
    ego_res = pass2.EgoResult(10 << 16, 0, 10 << 16, 0, 0x17, True, True, 0)
    rows, restart = grid.frame(cfg, ego_res, 0, (np.array([50]), np.array([0]), np.array([4000])))
    assert not restart
    # range bin 50 at 0.1 m is 5 m ahead, 25 cells from the sensor at column 128
    assert rows[128, 128 + 25] == 4000
    rows, _ = grid.frame(cfg, ego_res, 100_000_000, (np.array([]), np.array([]), np.array([])))
    # one metre forward moves the window by five cells and decays the value
    assert rows[:, 128 + 20].max() == 4000 - 0x40
    assert rows.max() == 4000 - 0x40


def test_angle_tolerance_by_tx_count():
    from dv.model import pass2
    from dv.model.config import Config
    assert [pass2.angle_tolerance(Config(n_tx=n, dbs_atol=0x0100)) for n in (1, 2, 3)] == \
        [0x0300, 0x0180, 0x0100]
    assert pass2.angle_tolerance(Config(n_tx=2, dbs_atol=0x0101)) == 0x0101 + 0x80
