# =============================================================================
# cube_model.py : cube layout and read order from the specification
# =============================================================================

import random

KIND_DATA = 0
KIND_CHIRP_END = 1
KIND_MISSING = 2
KIND_FRAME_END = 3

NUM_RX = 4
BEAT_BYTES = 16


def next_pow2(n):
    p = 1
    while p < n:
        p *= 2
    return p


def bit_reverse(value, bits):
    out = 0
    for i in range(bits):
        out |= ((value >> i) & 1) << (bits - 1 - i)
    return out


def bin_word(kind, tag=0, loop=0, tx=0, rx=0, rbin=0, last=0, drop=0, sample=0):
    """Harness encoding of one rbin_t beat."""
    return (kind | tag << 2 | loop << 4 | tx << 12 | rx << 14 | rbin << 16 | last << 25
            | drop << 26 | sample << 27)


def col_word(tag, col, loop, rsub, ch, first, last, lane0, lane1):
    """Harness encoding of one col_smp_t transfer."""
    return (lane0 | lane1 << 32 | last << 64 | first << 65 | ch << 66 | rsub << 70 | loop << 72
            | col << 80 | tag << 86)


def decode_col(word):
    return dict(tag=word >> 86 & 3, col=word >> 80 & 63, loop=word >> 72 & 255,
                rsub=word >> 70 & 3, ch=word >> 66 & 15, first=word >> 65 & 1,
                last=word >> 64 & 1, lane1=word >> 32 & 0xFFFFFFFF, lane0=word & 0xFFFFFFFF)


class CubeFrame:
    """One frame of range spectra and its cube as the specification defines it."""

    def __init__(self, rng, tag, buf, n_samples, n_loops, n_tx, bases, p_missing=0.0,
                 missing=(), received_only=None, drop=False, cut=None):
        self.tag = tag
        self.buf = buf
        self.n_samples = n_samples
        self.n_loops = n_loops
        self.n_tx = n_tx
        self.n_r = next_pow2(n_samples)
        self.n_d = next_pow2(n_loops)
        self.log2_nr = self.n_r.bit_length() - 1
        self.log2_nd = self.n_d.bit_length() - 1
        self.bases = bases
        self.base = bases[buf]
        self.drop = drop
        self.groups = (n_loops + 15) // 16
        self.received = {}
        for l in range(n_loops):
            for t in range(n_tx):
                self.received[l, t] = rng.random() >= p_missing
        for l, t in missing:
            self.received[l, t] = False
        if received_only is not None:
            for key in self.received:
                self.received[key] = key in received_only
        # A frame cut short sends its first `cut` positions and then FRAME_END, so the
        # positions after the cut are neither received nor reported missing
        self.cut = cut
        if cut is not None:
            for index, key in enumerate(self.positions()):
                if index >= cut:
                    self.received[key] = False
        # samples[l, t][rx][bin]
        self.samples = {}
        for (l, t), got in self.received.items():
            if got:
                self.samples[l, t] = [[rng.getrandbits(32) for _ in range(self.n_r)]
                                      for _ in range(NUM_RX)]

    def positions(self):
        return [(l, t) for l in range(self.n_loops) for t in range(self.n_tx)]

    # -------------------------------------------------------------------------
    # Section 6.2 layout
    # -------------------------------------------------------------------------
    def addr(self, r, l, t):
        g = self.groups
        return (self.base
                + ((((r // 8) * g + l // 16) * self.n_tx + t) * 8 + (l // 2) % 8) * 256
                + (8 * (l % 2) + r % 8) * 16)

    def size_bytes(self):
        return (self.n_r // 8) * self.groups * self.n_tx * 2048

    def sample(self, l, t, rx, r):
        if l >= self.n_loops or not self.received[l, t]:
            return 0
        return self.samples[l, t][rx][r]

    def beat(self, l, t, r):
        return sum(self.sample(l, t, rx, r) << (32 * rx) for rx in range(NUM_RX))

    def pair_written(self, p, t):
        loops = [l for l in (2 * p, 2 * p + 1) if l < self.n_loops]
        return any(self.received[l, t] for l in loops)

    def image(self):
        """Expected DRAM contents: beat address to value, written pairs only."""
        out = {}
        for p in range((self.n_loops + 1) // 2):
            for t in range(self.n_tx):
                if not self.pair_written(p, t):
                    continue
                for l in (2 * p, 2 * p + 1):
                    for r in range(self.n_r):
                        out[self.addr(r, l, t)] = self.beat(l, t, r)
        return out

    # -------------------------------------------------------------------------
    # rfft -> cube stream
    # -------------------------------------------------------------------------
    def bin_stream(self):
        # consecutive missing positions go as one run, its count in sample[9:0]
        run = None
        for index, (l, t) in enumerate(self.positions()):
            if self.cut is not None and index >= self.cut:
                break
            if not self.received[l, t]:
                run = run or [l, t, 0]
                run[2] += 1
                continue
            if run:
                yield bin_word(KIND_MISSING, self.tag, run[0], run[1], sample=run[2])
                run = None
            for rx in range(NUM_RX):
                for p in range(self.n_r):
                    k = bit_reverse(p, self.log2_nr)
                    yield bin_word(KIND_DATA, self.tag, l, t, rx, k, int(p == self.n_r - 1), 0,
                                   self.samples[l, t][rx][k])
        if run:
            yield bin_word(KIND_MISSING, self.tag, run[0], run[1], sample=run[2])
        yield bin_word(KIND_FRAME_END, self.tag, drop=int(self.drop))

    # -------------------------------------------------------------------------
    # Section 8.1 read order
    # -------------------------------------------------------------------------
    def col_stream(self):
        for c in range(self.n_r // 8):
            for l in range(self.n_d):
                for j in range(4):
                    for t in range(self.n_tx):
                        for rx in range(NUM_RX):
                            yield col_word(
                                self.tag, c, l, j, 4 * t + rx,
                                int(l == 0 and j == 0 and t == 0 and rx == 0),
                                int(l == self.n_d - 1 and j == 3 and t == self.n_tx - 1
                                    and rx == 3),
                                self.sample(l, t, rx, 8 * c + j),
                                self.sample(l, t, rx, 8 * c + 4 + j))

    def col_samples(self):
        return (self.n_r // 8) * self.n_d * 4 * 4 * self.n_tx


def forced_pairs(rng, n_loops, n_tx):
    """Missing positions that make one half-missing pair of each kind and one empty pair."""
    pairs = (n_loops - 1) // 2
    if pairs < 3:
        return []
    chosen = rng.sample(range(pairs), 3)
    t = rng.randrange(n_tx)
    return [(2 * chosen[0], t), (2 * chosen[1] + 1, t),
            (2 * chosen[2], t), (2 * chosen[2] + 1, t)]


def make_rng(seed):
    return random.Random(seed)
