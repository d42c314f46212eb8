# =============================================================================
# p1_ref.py : Doppler FFT, NCI and CFAR reference for the pass-1 unit test
# =============================================================================
"""A second frame-level reference of the Doppler FFT (section 8.2, through the
project model's fft_fixed) and of NCI, log2 and CFAR (sections 8.3 and 8.4),
written from the specification. The test holds the project's pass-1 model to
it, and builds the expected stream order from it.
"""

import numpy as np

from dv.model.fft import fft_fixed
from dv.model.fixed import SatCounter, bitrev_perm, log2q_array

MAX_DET = 1024


def next_pow2(n):
    return 1 << (int(n) - 1).bit_length()


def doppler(cube_re, cube_im, window, n_d, scale):
    """Doppler spectra of a cube (range, loop, channel).

    Returns (re, im) of shape (range, n_d, channel) in natural bin order and the
    frame's saturation count.
    """
    n_r, n_l, n_ch = cube_re.shape
    x_re = np.zeros((n_r, n_ch, n_d), dtype=np.int64)
    x_im = np.zeros((n_r, n_ch, n_d), dtype=np.int64)
    x_re[:, :, :n_l] = np.transpose(cube_re, (0, 2, 1))
    x_im[:, :, :n_l] = np.transpose(cube_im, (0, 2, 1))
    counter = SatCounter()
    y_re, y_im = fft_fixed(x_re, x_im, np.asarray(window[:n_d]), n_d, scale, counter)
    return np.transpose(y_re, (0, 2, 1)), np.transpose(y_im, (0, 2, 1)), counter.count


def dop_stream(y_re, y_im):
    """Expected dop_smp_t payloads of a frame in stream order.

    Each entry is (col, dop, rsub, ch, first, last, lane0, lane1) with the lane
    words packed as I in bits 15:0 and Q in bits 31:16.
    """
    n_r, n_d, n_ch = y_re.shape
    stages = n_d.bit_length() - 1
    perm = bitrev_perm(stages)
    words = ((y_im & 0xFFFF) << 16) | (y_re & 0xFFFF)
    out = []
    for col in range(n_r // 8):
        for pos in range(n_d):
            d = int(perm[pos])
            for rsub in range(4):
                for ch in range(n_ch):
                    first = int(pos == 0 and rsub == 0 and ch == 0)
                    last = int(pos == n_d - 1 and rsub == 3 and ch == n_ch - 1)
                    out.append((col, d, rsub, ch, first, last,
                                int(words[8 * col + rsub, d, ch]),
                                int(words[8 * col + 4 + rsub, d, ch])))
    return out


def decision_list(level, det):
    """(range, dop, power, det, last) of every cell in range then Doppler order."""
    n_r, n_d = level.shape
    out = []
    for r in range(n_r):
        for d in range(n_d):
            last = int(r == n_r - 1 and d == n_d - 1)
            out.append((r, d, int(level[r, d]), int(det[r, d]), last))
    return out


def cfar(y_re, y_im, guard, rank, os_alpha, ca_alpha):
    """Decisions of a frame in range then Doppler order.

    Returns a list of (range, dop, power, det, last), the kept detection
    count and the number of detections over the cap.
    """
    nci = (y_re * y_re + y_im * y_im).sum(axis=2)
    level = log2q_array(nci)
    n_r, n_d = level.shape

    # ordered statistic along Doppler, circular
    refs = []
    for i in range(guard + 1, guard + 13):
        refs.append(np.roll(level, -i, axis=1))
        refs.append(np.roll(level, i, axis=1))
    t_os = np.sort(np.stack(refs), axis=0)[rank - 1]

    # cell average along range, clamped at the ends
    rows = np.arange(n_r)
    total = np.zeros_like(level)
    for i in (-4, -3, -2, -1, 1, 2, 3, 4):
        total += level[np.clip(rows + i, 0, n_r - 1)]
    t_ca = total >> 3

    raw = (level > t_os + os_alpha) & (level > t_ca + ca_alpha)
    out = []
    kept = 0
    over = 0
    for r in range(n_r):
        for d in range(n_d):
            det = bool(raw[r, d])
            if det:
                if kept < MAX_DET:
                    kept += 1
                else:
                    over += 1
                    det = False
            last = int(r == n_r - 1 and d == n_d - 1)
            out.append((r, d, int(level[r, d]), int(det), last))
    return out, kept, over
