# =============================================================================
# itfm.py : interference mitigation of the chirp store
# =============================================================================

import numpy as np

M_RESTART = 0xFFFFF
COUNT_MAX = 65535
TAPER = [0, 988, 3833, 8192, 13539, 19229, 24576, 28935, 31780]


def fields(itfm_ctrl):
    """(enable, dilate, factor, whole) of ITFM_CTRL."""
    return (itfm_ctrl & 1, (itfm_ctrl >> 4) & 3, (itfm_ctrl >> 8) & 0xFF, (itfm_ctrl >> 16) & 0xF)


def magnitude(i, q):
    a, b = abs(int(i)), abs(int(q))
    return max(a, b) + (min(a, b) >> 1)


class Tracker:
    """Running median of one RX with the two-sample threshold lag."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.m = M_RESTART
        self.k = 0
        self.history = []          # m(k-2), m(k-1)

    def sample(self, a, factor, enable):
        """Feed one magnitude; returns the burst flag."""
        m = self.m
        if self.k >= 2:
            lagged = self.history[0]
            flag = bool(enable) and 256 * a > factor * lagged
            move = 512 * a <= factor * lagged
        else:
            flag = False
            move = True
        if move:
            step = (m >> 4) + 1
            if 16 * a > m:
                m_next = min(m + step, M_RESTART)
            elif 16 * a < m:
                m_next = m - step
            else:
                m_next = m
        else:
            m_next = m
        self.history.append(m)
        if len(self.history) > 2:
            self.history.pop(0)
        self.m = m_next
        self.k += 1
        return flag


class Mitigation:
    """Per-frame itfm state: four trackers and the frame's burst count."""

    def __init__(self, itfm_ctrl):
        self.enable, self.dilate, self.factor, self.whole = fields(itfm_ctrl)
        self.trackers = [Tracker() for _ in range(4)]
        self.bursts = 0

    def chirp(self, samples, n_s):
        """Run the trackers over one chirp's DATA beats (int [n, rx, part], n <= n_s).

        Returns (flags [n, rx] bool, whole [rx] bool). The whole-chirp rule restarts
        the tracker of every RX that meets it, as at the chirp's CHIRP_END.
        """
        n = len(samples)
        flags = np.zeros((n, 4), dtype=bool)
        for rx in range(4):
            tracker = self.trackers[rx]
            for i in range(n):
                a = magnitude(samples[i][rx][0], samples[i][rx][1])
                flags[i, rx] = tracker.sample(a, self.factor, self.enable)
        counts = flags.sum(axis=0)
        whole = np.array([bool(self.enable) and 16 * int(c) > self.whole * n_s for c in counts])
        for rx in range(4):
            if whole[rx]:
                self.trackers[rx].restart()
        return flags, whole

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
