# =============================================================================
# pass1.py : Doppler FFT, NCI, CFAR, beamformer and cell map
# =============================================================================

from dataclasses import dataclass

import numpy as np

from .fft import fft_fixed
from .fixed import SatCounter, log2q_array, rnd, sat, twiddle, twiddle_table

SAT_MAX = 65535
MAX_DET = 1024
NUM_BEAMS = 32
SQRT3_HALF = 28378


def signed_bin(d, n_d):
    d = np.asarray(d)
    return np.where(d < n_d // 2, d, d - n_d)


# =============================================================================
# Doppler FFT
# =============================================================================
def dfft(cfg, cube_re, cube_im, counter=None):
    """cube [r, l (N_d), v] -> Doppler spectra [r, d, v] in natural bin order."""
    if counter is None:
        counter = SatCounter()
    window = np.array(cfg.doppler_window[:cfg.n_d], dtype=np.int64)
    x_re = np.moveaxis(cube_re, 1, 2)                    # [r, v, l]
    x_im = np.moveaxis(cube_im, 1, 2)
    re, im = fft_fixed(x_re, x_im, window, cfg.n_d, cfg.dfft_scale, counter)
    return np.moveaxis(re, 2, 1), np.moveaxis(im, 2, 1), min(SAT_MAX, counter.count)


def dfft_output_order(cfg):
    """Order of dfft outputs within one column: (Doppler bin d, offset j, channel v)."""
    from .fixed import bitrev
    bits = cfg.n_d.bit_length() - 1
    return [(bitrev(p, bits), j, v) for p in range(cfg.n_d) for j in range(4) for v in range(cfg.n_ch)]


# =============================================================================
# NCI and CFAR
# =============================================================================
def nci(dop_re, dop_im):
    """Exact NCI power [r, d] over channels."""
    return (dop_re * dop_re + dop_im * dop_im).sum(axis=-1)


def cfar(cfg, power):
    """OS/CA CFAR on L = POWER [r, d]; returns (det kept, detected before cap, count over)."""
    n_r, n_d = power.shape
    g = cfg.cfar_guard
    offsets = np.concatenate([np.arange(g + 1, g + 13), -np.arange(g + 1, g + 13)])
    d_idx = (np.arange(n_d)[:, None] + offsets[None, :]) % n_d       # [d, 24]
    ref = power[:, d_idx]                                             # [r, d, 24]
    k = cfg.cfar_rank
    t_os = np.sort(ref, axis=-1)[:, :, k - 1]

    r_idx = np.clip(np.arange(n_r)[:, None] + np.array([-4, -3, -2, -1, 1, 2, 3, 4])[None, :], 0, n_r - 1)
    t_ca = power[r_idx, :].sum(axis=1) >> 3                           # [r, d]

    detected = (power > t_os + cfg.cfar_os_alpha) & (power > t_ca + cfg.cfar_ca_alpha)
    flat = detected.reshape(-1)
    order = np.cumsum(flat)
    kept = flat & (order <= MAX_DET)
    over = int(np.count_nonzero(flat & (order > MAX_DET)))
    return kept.reshape(n_r, n_d), detected, over


# =============================================================================
# Beamformer
# =============================================================================
def calibrate(cfg, x_re, x_im):
    """y_v = x_v * c_v in Q2.14; x [..., v]."""
    cal = np.array(cfg.calibration[:cfg.n_ch], dtype=np.int64)
    cr = cal[:, 0]
    ci = cal[:, 1]
    y_re = sat(rnd(x_re * cr - x_im * ci, 14), 16)
    y_im = sat(rnd(x_re * ci + x_im * cr, 14), 16)
    return y_re, y_im


def motion_correct(cfg, y_re, y_im, d):
    """TDM phase removal for alias 0; y [..., v], d natural Doppler bins broadcastable."""
    n_d = cfg.n_d
    k_step = 1536 // (n_d * cfg.n_tx)
    d_s = signed_bin(np.asarray(d), n_d)
    t = np.arange(cfg.n_ch) // 4
    e = (t[None, :] * (np.asarray(d_s).reshape(-1, 1)) * k_step) % 1536     # [cells, v]
    shape = y_re.shape
    y_re = y_re.reshape(-1, cfg.n_ch)
    y_im = y_im.reshape(-1, cfg.n_ch)
    e = np.broadcast_to(e, y_re.shape)
    c, s = twiddle_table(e, 1536)
    z_re = sat(rnd(y_re * c - y_im * s, 15), 16)
    z_im = sat(rnd(y_re * s + y_im * c, 15), 16)
    zero = e == 0
    z_re = np.where(zero, y_re, z_re)
    z_im = np.where(zero, y_im, z_im)
    return z_re.reshape(shape), z_im.reshape(shape)


_W32 = [twiddle(m0, 32) for m0 in range(8)]


def rot32(z_re, z_im, m):
    """rot(z, m) of section 8.6 with m an integer array broadcast with z."""
    m = np.asarray(m) % 32
    q = m // 8
    m0 = m % 8
    c = np.array([w[0] for w in _W32], dtype=np.int64)[m0]
    s = np.array([w[1] for w in _W32], dtype=np.int64)[m0]
    u_re = np.where(m0 == 0, z_re, rnd(z_re * c - z_im * s, 15))
    u_im = np.where(m0 == 0, z_im, rnd(z_re * s + z_im * c, 15))
    for turn in range(1, 4):
        sel = q >= turn
        u_re, u_im = np.where(sel, u_im, u_re), np.where(sel, -u_re, u_im)
    return u_re, u_im


def beam_spectra(cfg, z_re, z_im):
    """Partial spectra S_t[b]; z [cells, v] -> S [cells, tx, 32] (re, im)."""
    cells = z_re.shape[0]
    b = np.arange(NUM_BEAMS)
    s_re = np.zeros((cells, cfg.n_tx, NUM_BEAMS), dtype=np.int64)
    s_im = np.zeros((cells, cfg.n_tx, NUM_BEAMS), dtype=np.int64)
    for t in range(cfg.n_tx):
        for rx in range(4):
            v = 4 * t + rx
            u_re, u_im = rot32(z_re[:, v:v + 1], z_im[:, v:v + 1], (v * b[None, :]) % 32)
            s_re[:, t] += u_re
            s_im[:, t] += u_im
    return s_re, s_im


def hypotheses(cfg, s_re, s_im):
    """{k: (B re, B im)} per section 8.6, each [cells, 32]."""
    if cfg.n_tx == 1:
        return {0: (s_re[:, 0], s_im[:, 0])}
    if cfg.n_tx == 2:
        return {0: (s_re[:, 0] + s_re[:, 1], s_im[:, 0] + s_im[:, 1]),
                1: (s_re[:, 0] - s_re[:, 1], s_im[:, 0] - s_im[:, 1])}
    a_re = s_re[:, 1] + s_re[:, 2]
    a_im = s_im[:, 1] + s_im[:, 2]
    d_re = s_re[:, 1] - s_re[:, 2]
    d_im = s_im[:, 1] - s_im[:, 2]
    s0r = s_re[:, 0]
    s0i = s_im[:, 0]
    s3 = lambda x: rnd(x * SQRT3_HALF, 15)  # noqa: E731
    return {
        0: (s0r + a_re, s0i + a_im),
        1: (s0r - (a_re >> 1) + s3(d_im), s0i - (a_im >> 1) - s3(d_re)),
        -1: (s0r - (a_re >> 1) - s3(d_im), s0i - (a_im >> 1) + s3(d_re)),
    }


def _power(b_re, b_im):
    # values stay below 2^42, exact in int64
    return b_re * b_re + b_im * b_im


def choose(cfg, hyp):
    """Winner, CONF and SINE per cell; hyp from hypotheses()."""
    order = [k for k in (0, 1, -1) if k in hyp]
    powers = {k: _power(*hyp[k]) for k in order}
    peaks = {k: np.argmax(powers[k], axis=1) for k in order}
    peak_p = {k: powers[k][np.arange(len(peaks[k])), peaks[k]] for k in order}

    cells = len(peaks[0])
    win = np.zeros(cells, dtype=np.int64)
    best = peak_p[0].copy()
    for k in order[1:]:
        better = peak_p[k] > best
        win = np.where(better, k, win)
        best = np.where(better, peak_p[k], best)

    conf = np.zeros(cells, dtype=bool)
    if cfg.n_tx > 1:
        nxt = np.zeros(cells, dtype=np.int64)
        for k in order:
            other = np.where(win != k, peak_p[k], 0)
            nxt = np.maximum(nxt, other)
        conf = (log2q_array(best) - log2q_array(nxt)) > cfg.alias_margin

    idx = np.arange(cells)
    p_win = np.zeros((cells, NUM_BEAMS), dtype=np.int64)
    b_win = np.zeros(cells, dtype=np.int64)
    for k in order:
        sel = win == k
        p_win[sel] = powers[k][sel]
        b_win[sel] = peaks[k][sel]
    a = log2q_array(p_win[idx, (b_win - 1) % 32])
    c = log2q_array(p_win[idx, b_win])
    e = log2q_array(p_win[idx, (b_win + 1) % 32])
    num = e - a
    den = 2 * (2 * c - a - e)
    safe = np.where(den == 0, 1, den)
    delta = np.where(den == 0, 0, np.sign(num) * np.minimum(32, (64 * np.abs(num)) // safe))
    b_s = np.where(b_win < 16, b_win, b_win - 32)
    sine = 64 * b_s + delta
    return win, conf, sine


def beamform(cfg, dop_re, dop_im, d_bins):
    """Cells [cells, v] with natural Doppler bins -> (alias k, conf, sine)."""
    y_re, y_im = calibrate(cfg, dop_re, dop_im)
    z_re, z_im = motion_correct(cfg, y_re, y_im, d_bins)
    s_re, s_im = beam_spectra(cfg, z_re, z_im)
    return choose(cfg, hypotheses(cfg, s_re, s_im))


# =============================================================================
# Cell map
# =============================================================================
ALIAS_CODE = {0: 0, 1: 1, -1: 3}


def cell_words(power, sine, alias, conf, det):
    alias_code = np.where(alias == 1, 1, np.where(alias == -1, 3, 0))
    return ((np.asarray(power, dtype=np.int64) & 0xFFFF)
            | ((np.asarray(sine, dtype=np.int64) & 0xFFF) << 16)
            | (alias_code << 28)
            | (np.asarray(conf, dtype=np.int64) << 30)
            | (np.asarray(det, dtype=np.int64) << 31))


def decode_cell(word):
    word = int(word)
    sine = (word >> 16) & 0xFFF
    if sine & 0x800:
        sine -= 0x1000
    code = (word >> 28) & 3
    return {
        "power": word & 0xFFFF,
        "sine": sine,
        "alias": {0: 0, 1: 1, 3: -1, 2: None}[code],
        "conf": (word >> 30) & 1,
        "det": (word >> 31) & 1,
    }


@dataclass
class Pass1Result:
    dop_re: np.ndarray
    dop_im: np.ndarray
    power: np.ndarray          # [r, d] L values
    det: np.ndarray            # [r, d] kept detections
    det_count: int
    det_over: int
    alias: np.ndarray
    conf: np.ndarray
    sine: np.ndarray
    words: np.ndarray          # [r, d] uint32
    dfft_sat: int

    def cellmap_bytes(self):
        return self.words.astype("<u4").tobytes()

    def detections(self):
        """(r, d, word) of every kept detection in decision order."""
        rs, ds = np.nonzero(self.det)
        return [(int(r), int(d), int(self.words[r, d])) for r, d in zip(rs, ds)]


def pass1(cfg, cube_re, cube_im):
    """Whole pass 1 from the cube as read (section 8.1)."""
    dop_re, dop_im, dfft_sat = dfft(cfg, cube_re, cube_im)
    power = log2q_array(nci(dop_re, dop_im))
    det, _, over = cfar(cfg, power)
    n_r, n_d = power.shape
    d_bins = np.tile(np.arange(n_d), n_r)
    alias, conf, sine = beamform(cfg, dop_re.reshape(-1, cfg.n_ch), dop_im.reshape(-1, cfg.n_ch), d_bins)
    alias = alias.reshape(n_r, n_d)
    conf = conf.reshape(n_r, n_d)
    sine = sine.reshape(n_r, n_d)
    words = cell_words(power, sine, alias, conf, det).astype(np.uint32)
    return Pass1Result(dop_re, dop_im, power, det, int(det.sum()), over, alias, conf, sine, words, dfft_sat)
