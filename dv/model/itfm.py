# =============================================================================
# itfm.py : interference mitigation of the chirp store
# =============================================================================

import numpy as np

COUNT_MAX = 65535
NUM_CODES = 64
TAPER = [0, 988, 3833, 8192, 13539, 19229, 24576, 28935, 31780]


def fields(itfm_ctrl):
    """(enable, dilate, factor, whole) of ITFM_CTRL."""
    return (itfm_ctrl & 1, (itfm_ctrl >> 4) & 3, (itfm_ctrl >> 8) & 0xFF, (itfm_ctrl >> 16) & 0xF)


def magnitude(i, q):
    a, b = abs(int(i)), abs(int(q))
    return max(a, b) + (min(a, b) >> 1)


def magnitudes(x):
    """Magnitudes of int samples [..., part]."""
    a = np.abs(np.asarray(x[..., 0], dtype=np.int64))
    b = np.abs(np.asarray(x[..., 1], dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def level_code(a):
    """Quarter-octave level code c(a), element-wise."""
    a = np.asarray(a, dtype=np.int64)
    e = np.zeros(a.shape, dtype=np.int64)
    for bit in range(1, 17):
        e = np.where(a >= (1 << bit), bit, e)
    f = ((4 * a) >> e) - 4
    return np.where(a <= 1, 0, 4 * e + f)


def median_code(codes):
    """Smallest M with 2 * (h(0) + ... + h(M)) >= N, 0 for no samples."""
    codes = np.asarray(codes, dtype=np.int64)
    n = codes.size
    if n == 0:
        return 0
    cumulative = np.cumsum(np.bincount(codes, minlength=NUM_CODES))
    return int(np.flatnonzero(2 * cumulative >= n)[0])


def threshold(median, factor):
    """T_r of a median code: F * (9 + 2 f) * 2^e."""
    e, f = median >> 2, median & 3
    return factor * (9 + 2 * f) << e


class Mitigation:
    """Per-frame itfm settings, running levels and the frame's burst count."""

    def __init__(self, itfm_ctrl):
        self.enable, self.dilate, self.factor, self.whole = fields(itfm_ctrl)
        self.bursts = 0
        # running level per RX in quarter codes, None until set in the frame
        self.levels = [None] * 4

    def chirp(self, samples, n_s):
        """Flags of one chirp's stored samples (int [n, rx, part], n <= n_s).

        Returns (flags [n, rx] bool, whole [rx] bool). The medians count the
        first n_s samples only. The whole-chirp rule uses the running levels
        from before the chirp, and update() moves them once the chirp is kept.
        """
        x = np.asarray(samples, dtype=np.int64).reshape(-1, 4, 2)[:n_s]
        mags = magnitudes(x)
        codes = level_code(mags)
        medians = [median_code(codes[:, rx]) for rx in range(4)]
        flags = np.zeros(mags.shape, dtype=bool)
        whole = np.zeros(4, dtype=bool)
        if self.enable:
            for rx in range(4):
                flags[:, rx] = 128 * mags[:, rx] > threshold(medians[rx], self.factor)
            quietest = min(medians)
            whole = np.array([m > quietest + self.whole
                              or (level is not None and 4 * m > level + 4 * self.whole)
                              for m, level in zip(medians, self.levels)])
        self.medians = medians
        return flags, whole

    def update(self, whole):
        """Running levels after a chirp that is not zeroed; an RX zeroed whole keeps its level."""
        for rx, m in enumerate(self.medians):
            if whole[rx]:
                continue
            level = self.levels[rx]
            self.levels[rx] = 4 * m if level is None else level + ((4 * m - level) >> 2)

    def apply(self, y, flags, whole):
        """Zero and taper one RX of a kept chirp; y int [n_s, part]. Returns (y', bursts)."""
        if whole:
            return np.zeros_like(y), 1
        n_s = len(y)
        marked = np.flatnonzero(flags)
        if marked.size == 0:
            return y, 0
        idx = np.arange(n_s)
        dist = np.min(np.abs(idx[:, None] - marked[None, :]), axis=1)
        out = y.copy()
        zero = dist <= self.dilate
        out[zero] = 0
        edge = (dist > self.dilate) & (dist <= self.dilate + 8)
        taper = np.array(TAPER, dtype=np.int64)[np.where(edge, dist - self.dilate, 0)]
        weighted = (y * taper[:, None] + (1 << 14)) >> 15
        out[edge] = weighted[edge]
        runs = int(np.count_nonzero(zero[1:] & ~zero[:-1])) + int(zero[0])
        return out, runs

    def add(self, count):
        self.bursts = min(COUNT_MAX, self.bursts + count)
