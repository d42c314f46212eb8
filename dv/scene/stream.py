# =============================================================================
# stream.py : ADC beats with tuser and a cycle schedule
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from dv.model.ingest import tuser_pack


@dataclass
class Defects:
    """Stream defects of one frame, positions as (loop, tx)."""
    missing: set = field(default_factory=set)         # never sent
    duplicate: set = field(default_factory=set)       # sent twice in a row
    backward: dict = field(default_factory=dict)      # after (l, t) send an earlier index
    short: dict = field(default_factory=dict)         # (l, t) -> beats sent
    long: dict = field(default_factory=dict)          # (l, t) -> beats sent
    crc: dict = field(default_factory=dict)           # (l, t) -> beat index with CRC
    lose_first: int = 0                               # leading positions lost
    lose_last: int = 0                                # trailing positions lost
    repeat_last: bool = False                         # last index sent again after the frame


class Stream:
    """Collects beats as (cycle, tuser, data[4, 2]) in schedule order."""

    def __init__(self, start_cycle=200, seed=0):
        self.cycle = start_cycle
        self.cycles = []
        self.tusers = []
        self.data = []
        self.rng = np.random.default_rng(seed)

    def idle(self, cycles):
        self.cycle += int(cycles)

    def chirp(self, loop, tx, samples, n_beats=None, crc_beat=None, period=None, pause=0.0):
        """One chirp: samples is int [rx, n, 2]; beats back to back unless pause > 0."""
        n_s = samples.shape[1]
        n_beats = n_s if n_beats is None else n_beats
        start = self.cycle
        cycle = start
        for i in range(n_beats):
            if i < n_s:
                beat = samples[:, i, :]
            else:
                beat = self.rng.integers(-2000, 2000, size=(samples.shape[0], 2))
            self.cycles.append(cycle)
            self.tusers.append(tuser_pack(i == 0, tx, loop, crc_beat is not None and i == crc_beat))
            self.data.append(np.asarray(beat, dtype=np.int64))
            cycle += 1
            if pause and self.rng.random() < pause:
                cycle += int(self.rng.integers(1, 4))
        self.cycle = max(cycle, start + (period or 0))

    def frame(self, samples, n_tx, period, defects=None, pause=0.0, n_l=None):
        """A radar frame in (loop, tx) order; samples int [l, t, rx, n, 2]."""
        defects = defects or Defects()
        n_l = samples.shape[0] if n_l is None else n_l
        order = [(l, t) for l in range(n_l) for t in range(n_tx)]
        if defects.lose_first:
            order = order[defects.lose_first:]
        if defects.lose_last:
            order = order[:-defects.lose_last]
        for l, t in order:
            if (l, t) in defects.missing:
                self.idle(period)
                continue
            sends = [(l, t)]
            if (l, t) in defects.duplicate:
                sends.append((l, t))
            if (l, t) in defects.backward:
                sends.append(defects.backward[(l, t)])
            for sl, st in sends:
                n_beats = defects.short.get((sl, st), defects.long.get((sl, st)))
                self.chirp(sl, st, samples[sl, st], n_beats, defects.crc.get((sl, st)), period, pause)
        if defects.repeat_last:
            last = order[-1]
            self.chirp(last[0], last[1], samples[last[0], last[1]], None, None, period, pause)

    def arrays(self):
        data = np.array(self.data, dtype=np.int64).reshape(-1, 4, 2)
        return np.array(self.cycles, dtype=np.int64), np.array(self.tusers, dtype=np.int64), data


def pack_tdata(beat):
    """data[4, 2] -> 128-bit integer, RX r in bits 32r+31:32r, I low."""
    value = 0
    for r in range(4):
        word = (int(beat[r, 0]) & 0xFFFF) | ((int(beat[r, 1]) & 0xFFFF) << 16)
        value |= word << (32 * r)
    return value


def unpack_tdata(value):
    beat = np.zeros((4, 2), dtype=np.int64)
    for r in range(4):
        word = (value >> (32 * r)) & 0xFFFF_FFFF
        for p, shift in ((0, 0), (1, 16)):
            x = (word >> shift) & 0xFFFF
            beat[r, p] = x - 0x10000 if x & 0x8000 else x
    return beat


def chirp_period(n_s, margin=96):
    """Shortest chirp spacing the input rate allows, plus a margin."""
    n_r = 1 << (n_s - 1).bit_length()
    return 4 * n_r + margin
