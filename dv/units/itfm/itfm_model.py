# =============================================================================
# itfm_model.py : interference mitigation model, section 7.5
# =============================================================================

from dataclasses import dataclass

import numpy as np

TOK_DATA = 0
TOK_CHIRP_END = 1
TOK_MISSING = 2
TOK_FRAME_END = 3

NUM_RX = 4
NUM_CODES = 64
TAPER = (988, 3833, 8192, 13539, 19229, 24576, 28935, 31780)
TAPER_LEN = len(TAPER)
COUNT_MAX = 65535
ONE = 1 << 15


@dataclass
class ItfmCtrl:
    enable: int = 0
    dilate: int = 0
    factor: int = 0
    whole: int = 0

    @classmethod
    def from_word(cls, word):
        return cls(word & 1, (word >> 4) & 3, (word >> 8) & 0xFF, (word >> 16) & 0xF)

    def word(self):
        return self.enable | self.dilate << 4 | self.factor << 8 | self.whole << 16


RESET_CTRL = ItfmCtrl.from_word(0x000B_7021)
# The reset fields, in which mitigation is enabled
ON_CTRL = RESET_CTRL
OFF_CTRL = ItfmCtrl.from_word(0x000B_7020)


# =============================================================================
# Arithmetic
# =============================================================================
def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def magnitude(re, im):
    """max(|I|, |Q|) + (min(|I|, |Q|) >> 1), element-wise."""
    a = np.abs(np.asarray(re, dtype=np.int64))
    b = np.abs(np.asarray(im, dtype=np.int64))
    return np.maximum(a, b) + (np.minimum(a, b) >> 1)


def rnd15(x):
    return (np.asarray(x, dtype=np.int64) + (1 << 14)) >> 15


def weigh(x, weight):
    """sat_16(rnd_15(x * WEIGHT)) of section 7.2."""
    return np.clip(rnd15(np.asarray(x, dtype=np.int64) * weight), -32768, 32767)


def level_code(a):
    """Quarter-octave code 4e + f of a magnitude, element-wise."""
    a = np.asarray(a, dtype=np.int64)
    e = np.zeros(a.shape, dtype=np.int64)
    for bit in range(1, 17):
        e = np.where(a >= (1 << bit), bit, e)
    return np.where(a <= 1, 0, 4 * e + ((4 * a) >> e) - 4)


def rank_code(counts, share):
    """Smallest code C with share * (h(0) + ... + h(C)) >= N, 0 for no samples."""
    counts = np.asarray(counts, dtype=np.int64)
    total = int(counts.sum())
    if total == 0:
        return 0
    return int(np.flatnonzero(share * np.cumsum(counts) >= total)[0])


def median_code(counts):
    return rank_code(counts, 2)


def quartile_code(counts):
    return rank_code(counts, 4)


def bin_middle(code):
    """(9 + 2 f) * 2^e for code 4e + f."""
    return (9 + 2 * (code & 3)) << (code >> 2)


def flag_threshold(median, quartile, factor):
    """min(2 F B(M), 3 F B(Q))."""
    return min(2 * factor * bin_middle(median), 3 * factor * bin_middle(quartile))


def chirp_flags(mags, medians, quartiles, ctrl, levels=None):
    """Flags [rx, n] and whole-chirp decisions [rx] of one chirp.

    levels: running level per RX before the chirp (quarter codes), None where unset.
    """
    mags = np.asarray(mags, dtype=np.int64)
    if not ctrl.enable:
        return np.zeros(mags.shape, dtype=bool), [False] * len(medians)
    levels = levels or [None] * len(medians)
    flags = np.stack([256 * mags[rx] > flag_threshold(m, q, ctrl.factor)
                      for rx, (m, q) in enumerate(zip(medians, quartiles))])
    whole = [level is not None and 4 * m > level + 4 * ctrl.whole
             for m, level in zip(medians, levels)]
    return flags, whole


def next_levels(levels, quartiles, whole, gap):
    """Running levels after a chirp that ingest did not zero; gap is ITFM_CTRL.WHOLE."""
    out = list(levels)
    for rx, q in enumerate(quartiles):
        level = levels[rx]
        if whole[rx]:
            if level + gap < 4 * q:
                out[rx] = level + 1
        elif level is None:
            out[rx] = 4 * q
        else:
            out[rx] = level + ((4 * q - level) >> 2)
    return out


def chirp_codes(codes):
    """Median and quartile code per RX of one chirp's codes [rx, n]."""
    counts = [np.bincount(row, minlength=NUM_CODES) for row in codes]
    return [median_code(c) for c in counts], [quartile_code(c) for c in counts]


# =============================================================================
# Read-side weights
# =============================================================================
def sample_weights(flags, dilate):
    """Per-sample weight code: 0 zero, 1..8 taper index, None pass."""
    flags = np.asarray(flags, dtype=bool)
    n = len(flags)
    where = np.flatnonzero(flags)
    if len(where) == 0:
        return np.full(n, TAPER_LEN + 1 + dilate, dtype=np.int64)
    positions = np.arange(n)
    nearest = np.abs(positions[:, None] - where[None, :]).min(axis=1)
    return nearest - dilate


def taper_rx(re, im, flags, dilate, whole):
    """x' of one RX of one chirp and its burst count."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if whole:
        return np.zeros_like(re), np.zeros_like(im), 1
    code = sample_weights(flags, dilate)
    out_re = re.copy()
    out_im = im.copy()
    zero = code <= 0
    out_re[zero] = 0
    out_im[zero] = 0
    for d in range(1, TAPER_LEN + 1):
        sel = code == d
        out_re[sel] = rnd15(re[sel] * TAPER[d - 1])
        out_im[sel] = rnd15(im[sel] * TAPER[d - 1])
    starts = zero & ~np.concatenate([[False], zero[:-1]])
    return out_re, out_im, int(np.count_nonzero(starts))


# =============================================================================
# Stream model
# =============================================================================
class ItfmModel:
    """ingest -> itfm items in, itfm -> rfft items out, in stream order.

    Items are dicts with kind, tag, loop, tx, index, data (128-bit beat),
    zero, rx_sat and drop. Outputs are tuples (kind, tag, loop, tx, rx, index,
    last, sample, drop).
    """

    def __init__(self, samples, ntx, weight, ctrl):
        self.samples = samples
        self.ntx = ntx
        self.weight = weight
        self.ctrl = ctrl
        self.chirp_counts = []
        self.medians = []
        self.quartiles = []
        self.reset()

    def reset(self):
        self.beats = {}
        self.counts = np.zeros((NUM_RX, NUM_CODES), dtype=np.int64)
        self.frame_count = 0
        self.levels = [None] * NUM_RX
        self.level_log = []

    def run(self, items):
        out = []
        for item in items:
            out += self.step(item)
        return out

    def step(self, item):
        kind = item["kind"]
        tag = item["tag"]
        ctrl = self.ctrl[tag]
        if kind == TOK_DATA:
            self._store(item)
            return []
        if kind == TOK_CHIRP_END:
            return self._chirp(item, ctrl)
        if kind == TOK_MISSING:
            return self._missing(item)
        return self._frame_end(item)

    def _store(self, item):
        word = item.get("data", 0)
        index = item["index"]
        lanes = []
        for rx in range(NUM_RX):
            lane = (word >> (32 * rx)) & 0xFFFF_FFFF
            lanes.append((signed16(lane), signed16(lane >> 16)))
        self.beats[index] = lanes
        if index < self.samples[item["tag"]]:
            for rx, (re, im) in enumerate(lanes):
                self.counts[rx, int(level_code(magnitude(re, im)))] += 1

    def _chirp(self, item, ctrl):
        tag = item["tag"]
        ns = self.samples[tag]
        medians = [median_code(self.counts[rx]) for rx in range(NUM_RX)]
        quartiles = [quartile_code(self.counts[rx]) for rx in range(NUM_RX)]
        self.medians.append(medians)
        self.quartiles.append(quartiles)
        self.counts[:] = 0
        out = []
        chirp_count = 0
        zero = item.get("zero", 0)
        rx_sat = item.get("rx_sat", 0)
        if not zero:
            re_all = np.array([[self.beats[i][rx][0] for i in range(ns)] for rx in range(NUM_RX)],
                              dtype=np.int64)
            im_all = np.array([[self.beats[i][rx][1] for i in range(ns)] for rx in range(NUM_RX)],
                              dtype=np.int64)
            flags, whole = chirp_flags(magnitude(re_all, im_all), medians, quartiles, ctrl,
                                       self.levels)
            self.levels = next_levels(self.levels, quartiles, whole, ctrl.whole)
        self.level_log.append(list(self.levels))
        for rx in range(NUM_RX):
            if zero:
                re = np.zeros(ns, dtype=np.int64)
                im = np.zeros(ns, dtype=np.int64)
            else:
                re, im, bursts = taper_rx(re_all[rx], im_all[rx], flags[rx], ctrl.dilate,
                                          whole[rx])
                chirp_count += bursts
                if rx_sat >> rx & 1:
                    re, im = weigh(re, self.weight[tag]), weigh(im, self.weight[tag])
            for index in range(ns):
                sample = ((int(im[index]) & 0xFFFF) << 16) | (int(re[index]) & 0xFFFF)
                out.append((TOK_DATA, tag, item["loop"], item["tx"], rx, index,
                            int(index == ns - 1), sample, 0))
        self.chirp_counts.append(chirp_count)
        self.frame_count = min(COUNT_MAX, self.frame_count + chirp_count)
        self.beats = {}
        return out

    def _missing(self, item):
        # a run stays one token, its position count in index
        return [(TOK_MISSING, item["tag"], item["loop"], item["tx"], 0, item["index"], 0, 0, 0)]

    def _frame_end(self, item):
        self.beats = {}
        self.counts[:] = 0
        count = self.frame_count
        self.frame_count = 0
        return [(TOK_FRAME_END, item["tag"], 0, 0, 0, 0, 0, count, item.get("drop", 0))]


# =============================================================================
# Whole-chirp arrays (scene measurements)
# =============================================================================
def mitigate_frame(re, im, ctrl, n_samples=None, levels=None):
    """Mitigate a frame given as (chirps, RX, N_s) int arrays, in chirp order.

    Returns the mitigated arrays and the frame's burst count. The clipping
    weight is not applied, and no chirp is zeroed by ingest. levels holds the
    running levels from the frames before and is updated in place; None
    stands for a frame right after a reset.
    """
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    n_chirps, n_rx, ns = re.shape
    ns = n_samples or ns
    out_re = re.copy()
    out_im = im.copy()
    mags = magnitude(re, im)[..., :ns]
    codes = level_code(mags)
    count = 0
    if levels is None:
        levels = [None] * n_rx
    for c in range(n_chirps):
        medians, quartiles = chirp_codes(codes[c])
        flags, whole = chirp_flags(mags[c], medians, quartiles, ctrl, levels)
        levels[:] = next_levels(levels, quartiles, whole, ctrl.whole)
        for rx in range(n_rx):
            out_re[c, rx, :ns], out_im[c, rx, :ns], bursts = taper_rx(
                re[c, rx, :ns], im[c, rx, :ns], flags[rx], ctrl.dilate, whole[rx])
            count += bursts
    return out_re, out_im, min(count, COUNT_MAX)
