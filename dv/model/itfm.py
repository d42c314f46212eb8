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


def rank_code(codes, share):
    """Smallest C with share * (h(0) + ... + h(C)) >= N, 0 for no samples."""
    codes = np.asarray(codes, dtype=np.int64)
    n = codes.size
    if n == 0:
        return 0
    cumulative = np.cumsum(np.bincount(codes, minlength=NUM_CODES))
    return int(np.flatnonzero(share * cumulative >= n)[0])


def median_code(codes):
    return rank_code(codes, 2)


def quartile_code(codes):
    return rank_code(codes, 4)


def bin_middle(code):
    """B(C) = (9 + 2 f) * 2^e, eight times the middle of the code's bin."""
    return (9 + 2 * (code & 3)) << (code >> 2)


def threshold(median, quartile, factor):
    """T_r = min(2 F B(M), 3 F B(Q))."""
    return min(2 * factor * bin_middle(median), 3 * factor * bin_middle(quartile))


class Mitigation:
    """Per-frame itfm settings, the running levels and the frame's burst count."""

    def __init__(self, itfm_ctrl, levels=None):
        self.enable, self.dilate, self.factor, self.whole = fields(itfm_ctrl)
        self.bursts = 0
        # Running level per RX in quarter codes, None while V_r = 0. The list
        # belongs to ingest and is updated in place, so it outlives the frame.
        self.levels = [None] * 4 if levels is None else levels

    def chirp(self, samples, n_s):
        """Flags of one chirp's stored samples (int [n, rx, part], n <= n_s).

        Returns (flags [n, rx] bool, whole [rx] bool). The codes count the
        first n_s samples only. The whole-chirp rule uses the running levels
        from before the chirp, and update() moves them once the chirp is kept.
        """
        x = np.asarray(samples, dtype=np.int64).reshape(-1, 4, 2)[:n_s]
        mags = magnitudes(x)
        codes = level_code(mags)
        self.medians = [median_code(codes[:, rx]) for rx in range(4)]
        self.quartiles = [quartile_code(codes[:, rx]) for rx in range(4)]
        flags = np.zeros(mags.shape, dtype=bool)
        whole = np.zeros(4, dtype=bool)
        if self.enable:
            for rx in range(4):
                limit = threshold(self.medians[rx], self.quartiles[rx], self.factor)
                flags[:, rx] = 256 * mags[:, rx] > limit
            whole = np.array([level is not None and 4 * m > level + 4 * self.whole
                              for m, level in zip(self.medians, self.levels)])
        return flags, whole

    def update(self, whole):
        """Running levels after a chirp that is not zeroed by ingest."""
        for rx, q in enumerate(self.quartiles):
            level = self.levels[rx]
            if whole[rx]:
                # a zeroed RX creeps up by a quarter code while G under 4 Q
                if level + self.whole < 4 * q:
                    self.levels[rx] = level + 1
            elif level is None:
                self.levels[rx] = 4 * q
            else:
                self.levels[rx] = level + ((4 * q - level) >> 2)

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
