# =============================================================================
# ingest.py : frame delimiting, chirp checks, DC removal and chirp store
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from .fixed import rnd, sat
from .itfm import Mitigation

TUSER_START = 1 << 0
TUSER_CRC = 1 << 11
CLIP_LO = -32768
CLIP_HI = 32767
COUNT_MAX = 1023
# chirp-start spacing the receiver must keep beyond 4·N_r (interface specification, section 6.1)
RATE_MARGIN = 16
# A chirp-start gap this long lets the range FFT of the largest size drain
# whatever backlog a faster stretch left, so the stream counts as legal again.
RATE_RECOVERY = 16 * 512

# quality bits
Q_CRC = 0
Q_SHORT_LONG = 1
Q_MISSING = 2
Q_DUPLICATE = 3
Q_SATURATION = 4
Q_INTERFERENCE = 5
Q_RFFT_SAT = 6
Q_DFFT_SAT = 7
Q_DET_CAPPED = 8
Q_LIST_CAPPED = 9
Q_EGO_NOT_GOOD = 10
Q_SPEED_RANGE = 11
Q_CAN_STALE = 12
Q_GRID_RESTART = 13
Q_POSE_CAN = 14
Q_POSE_KEPT = 15

# drop reasons
DROP_NONE = 0
DROP_BAD_CONFIG = 1
DROP_INPUT_OVERFLOW = 2
DROP_BUSY = 3
DROP_NO_DESCRIPTOR = 4
DROP_MISSING = 5
DROP_AXI_ERROR = 6
DROP_DESC_ERROR = 7
DROP_WATCHDOG = 8


def tuser_pack(start, tx, loop, crc=0):
    return (int(start) & 1) | ((tx & 3) << 1) | ((loop & 0xFF) << 3) | ((int(crc) & 1) << 11)


def tuser_fields(tuser):
    return (tuser & 1, (tuser >> 1) & 3, (tuser >> 3) & 0xFF, (tuser >> 11) & 1)


# =============================================================================
# Per-frame acquisition result
# =============================================================================
@dataclass
class AcqFrame:
    seq: int
    cfg: object
    start_cycle: int
    t_start: int
    acquiring: bool = True
    drop: int = DROP_NONE
    end_cycle: int = None
    t_last: int = 0
    end_kind: str = ""
    # counters
    missing: int = 0
    crc: int = 0
    short_long: int = 0
    duplicate: int = 0
    sat_rx: int = 0
    quality: int = 0
    itfm_bursts: int = 0
    # input rate: a chirp start came faster than section 6.1 allows while the
    # frame acquired, or since the last recovery gap before it
    fast_input: bool = False
    last_chirp_cycle: int = None
    # chirp store output, [loop, tx, rx, sample] for received positions
    received: np.ndarray = None
    samples_re: np.ndarray = None
    samples_im: np.ndarray = None
    accepted: list = field(default_factory=list)
    # DC accumulators [rx, part]
    dc_acc: np.ndarray = None
    mitigation: Mitigation = None

    def setup(self, itfm_levels=None):
        cfg = self.cfg
        shape = (cfg.n_l_even, cfg.n_tx)
        self.received = np.zeros(shape, dtype=bool)
        self.samples_re = np.zeros(shape + (4, cfg.n_s), dtype=np.int64)
        self.samples_im = np.zeros(shape + (4, cfg.n_s), dtype=np.int64)
        self.dc_acc = np.zeros((4, 2), dtype=np.int64)
        # settings and burst count of the frame, running levels of ingest
        self.mitigation = Mitigation(cfg.itfm_ctrl, itfm_levels)

    def count(self, name, bit, n=1):
        setattr(self, name, min(COUNT_MAX, getattr(self, name) + n))
        self.quality |= 1 << bit


@dataclass
class Chirp:
    frame: AcqFrame
    loop: int
    tx: int
    is_last: bool
    beats: int = 0
    crc: bool = False
    long: bool = False
    raw: list = field(default_factory=list)
    out: list = field(default_factory=list)


# =============================================================================
# Ingest state machine
# =============================================================================
class Ingest:
    """Delimits frames from the beat stream and fills each frame's chirp store.

    The frame-start decision belongs to the controller: `ctl.frame_start(cycle,
    loop, tx)` returns an AcqFrame (acquiring or dropped at start) or None when
    no frame may start, and `ctl.frame_end(frame)` is told of each frame end.
    `ctl.may_start()` and `ctl.upcoming_config()` say whether a frame could start
    and with which sizes, for chirps that are counted before a frame starts.
    """

    def __init__(self, ctl, time_of):
        self.ctl = ctl
        self.time_of = time_of
        self.frame = None
        self.chirp = None
        self.last_start = None
        self.discard = None
        self.repeat_index = None
        self.repeat_gap = 0
        self.carry_duplicate = 0
        # itfm running levels, cleared only by a reset
        self.itfm_levels = [None] * 4
        # DC estimators [rx, part] and the K in use, from the last frame start
        self.dc_acc = np.zeros((4, 2), dtype=np.int64)
        self.dc_shift = 0
        # input rate: previous chirp start (cycle, N_r), a fault not yet
        # recovered, and the last frame that acquired (N_r, RFFT scale, last
        # chirp start, end)
        self.rate_previous = None
        self.rate_fault = False
        self.last_acquired = None

    # gap time-outs
    def advance(self, cycle):
        """Handle a CHIRP_GAP time-out that expires before `cycle`."""
        if self.last_start is None:
            return
        if self.frame is not None:
            # a chirp start in cycle c + CHIRP_GAP or later finds the frame ended
            limit = self.last_start + max(16, self.frame.cfg.chirp_gap)
            if cycle >= limit:
                self._close_chirp()
                self._end_frame(limit, "gap")
        if self.discard is not None:
            limit = self.last_start + max(16, self.discard)
            if cycle > limit:
                self.discard = None
        if self.repeat_index is not None:
            limit = self.last_start + max(16, self.repeat_gap)
            if cycle > limit:
                self.repeat_index = None

    def beat(self, cycle, tuser, data):
        """One transferred beat; data is int array [rx, part] of raw samples."""
        self.advance(cycle)
        start, tx, loop, crc = tuser_fields(int(tuser))
        if start:
            self._rate_check(cycle)
            self._chirp_start(cycle, loop, tx)
            if self.frame is not None and self.rate_fault:
                self.frame.fast_input = True
        chirp = self.chirp
        if chirp is None:
            return
        cfg = chirp.frame.cfg
        if crc:
            chirp.crc = True
        if chirp.beats < cfg.n_s:
            self._store(chirp, data)
            chirp.beats += 1
            if chirp.is_last and chirp.beats == cfg.n_s:
                self._close_chirp()
                self._end_frame(cycle, "last")
        else:
            chirp.long = True

    def overflow(self, cycle):
        """The acquiring frame is dropped with INPUT_OVERFLOW at `cycle`."""
        self._drop_acquiring(cycle, DROP_INPUT_OVERFLOW)

    def acq_drop(self, cycle, reason):
        self._drop_acquiring(cycle, reason)

    # input rate
    def _rate_check(self, cycle):
        """A chirp start closer than 4·N_r + 16 cycles to the one before, with
        the earlier chirp's N_r, marks every frame that acquires until a
        recovery gap. Spacing each start apart is stricter than the average
        that the receiver must keep, so a stream judged legal here is legal."""
        cfg = self.frame.cfg if self.frame is not None else self.ctl.upcoming_config()
        n_r = cfg.n_r if cfg.sizes_valid() else 512
        if self.rate_previous is not None:
            before, before_n_r = self.rate_previous
            spacing = cycle - before
            if spacing >= RATE_RECOVERY:
                self.rate_fault = False
            elif spacing < 4 * before_n_r + RATE_MARGIN:
                self.rate_fault = True
        self.rate_previous = (cycle, n_r)

    def _boundary_fast(self, frame, cycle):
        """A frame whose N_r falls or whose range scaling changes must begin
        9·N_r after the earlier frame's last chirp start and 5·N_r after its end."""
        last = self.last_acquired
        if last is None:
            return False
        n_r, scale, last_chirp, end = last
        if frame.cfg.n_r >= n_r and frame.cfg.rfft_scale == scale:
            return False
        return cycle < last_chirp + 9 * n_r or cycle < end + 5 * n_r

    # chirp starts
    def _chirp_start(self, cycle, loop, tx):
        self._close_chirp()
        self.last_start = cycle

        # a repeat of the last index of a frame that ended at its last position
        repeat = self.repeat_index
        if repeat is not None and (loop, tx) != repeat:
            self.repeat_index = None
            repeat = None

        if self.discard is not None:
            if (loop, tx) == (0, 0):
                self.discard = None
            elif (loop, tx) == self.discard_last:
                self.discard = None
                return
            else:
                return

        frame = self.frame
        if frame is not None:
            cfg = frame.cfg
            if loop >= cfg.n_l or tx >= cfg.n_tx:
                frame.count("duplicate", Q_DUPLICATE)
                return
            pos = loop * cfg.n_tx + tx
            if (loop, tx) == (0, 0):
                if frame.accepted == [0]:
                    frame.count("duplicate", Q_DUPLICATE)
                    return
                self._end_frame(cycle, "restart")
            elif pos <= frame.accepted[-1]:
                frame.count("duplicate", Q_DUPLICATE)
                return
            else:
                self._accept(frame, loop, tx)
                return

        if repeat is not None:
            if self.ctl.may_start():
                self.carry_duplicate += 1
            return

        # an out-of-range index begins no frame unless the next sizes are themselves out of range
        upcoming = self.ctl.upcoming_config()
        if upcoming.sizes_valid() and (loop >= upcoming.n_l or tx >= upcoming.n_tx):
            if self.ctl.may_start():
                self.carry_duplicate += 1
            return

        frame = self.ctl.frame_start(cycle, loop, tx)
        if frame is None:
            return
        cfg = frame.cfg
        self._dc_frame_start(cfg.dc_shift)
        if not frame.acquiring:
            # duplicates belong to the next frame that acquires; a refused
            # descriptor's frame did acquire until its drop
            if frame.drop == DROP_DESC_ERROR:
                self.carry_duplicate = 0
            self.discard = cfg.chirp_gap
            self.discard_last = (cfg.n_l - 1, cfg.n_tx - 1)
            return
        if self.carry_duplicate:
            frame.count("duplicate", Q_DUPLICATE, self.carry_duplicate)
            self.carry_duplicate = 0
        frame.setup(self.itfm_levels)
        if self._boundary_fast(frame, cycle):
            frame.fast_input = True
        self.frame = frame
        self._accept(frame, loop, tx)

    def _accept(self, frame, loop, tx):
        cfg = frame.cfg
        pos = loop * cfg.n_tx + tx
        frame.accepted.append(pos)
        frame.received[loop, tx] = True
        frame.last_chirp_cycle = self.last_start
        is_last = loop == cfg.n_l - 1 and tx == cfg.n_tx - 1
        self.chirp = Chirp(frame, loop, tx, is_last)

    # sample path
    def _dc_frame_start(self, k):
        """The estimators carry over between frame starts of the same K."""
        if k != self.dc_shift:
            self.dc_acc = np.zeros((4, 2), dtype=np.int64)
        self.dc_shift = k

    def _store(self, chirp, data):
        frame = chirp.frame
        x = np.asarray(data, dtype=np.int64).reshape(4, 2)
        chirp.raw.append(x.copy())
        k = frame.cfg.dc_shift
        if k == 0:
            y = x
        else:
            est = self.dc_acc >> k
            y = sat(x - est, 16)
            self.dc_acc = self.dc_acc + x - est
        frame.dc_acc = self.dc_acc
        chirp.out.append(y)

    def _close_chirp(self):
        chirp = self.chirp
        if chirp is None:
            return
        self.chirp = None
        frame = chirp.frame
        cfg = frame.cfg
        mitigation = frame.mitigation
        flags, whole = mitigation.chirp(chirp.out, cfg.n_s)
        zero = False
        if chirp.crc:
            frame.count("crc", Q_CRC)
            zero = True
        if chirp.beats < cfg.n_s or chirp.long:
            frame.count("short_long", Q_SHORT_LONG)
            zero = True
        raw = np.stack(chirp.raw)            # [n, rx, part]
        out = np.stack(chirp.out)
        clipped = np.any((raw == CLIP_LO) | (raw == CLIP_HI), axis=2)
        over = clipped.sum(axis=0) > cfg.sat_thresh
        for rx in range(4):
            if over[rx]:
                frame.count("sat_rx", Q_SATURATION)
        if zero:
            return
        mitigation.update(whole)
        bursts = 0
        for rx in range(4):
            y = out[:, rx, :]
            if mitigation.enable:
                y, runs = mitigation.apply(y, flags[:, rx], whole[rx])
                bursts += runs
            if over[rx]:
                y = sat(rnd(y * cfg.sat_weight, 15), 16)
            frame.samples_re[chirp.loop, chirp.tx, rx] = y[:, 0]
            frame.samples_im[chirp.loop, chirp.tx, rx] = y[:, 1]
        if bursts:
            mitigation.add(bursts)
            frame.itfm_bursts = mitigation.bursts
            frame.quality |= 1 << Q_INTERFERENCE

    # frame ends
    def _end_frame(self, cycle, kind):
        frame = self.frame
        if frame is None:
            return
        self.frame = None
        cfg = frame.cfg
        frame.end_cycle = cycle
        frame.t_last = self.time_of(cycle)
        frame.end_kind = kind
        positions = cfg.n_l * cfg.n_tx
        missing = positions - len(frame.accepted)
        if missing:
            frame.count("missing", Q_MISSING, missing)
        if missing > cfg.max_missing:
            frame.drop = DROP_MISSING
        if kind == "last":
            self.repeat_index = (cfg.n_l - 1, cfg.n_tx - 1)
            self.repeat_gap = cfg.chirp_gap
        self._acquired(frame, cycle)
        self.ctl.frame_end(frame)

    def _drop_acquiring(self, cycle, reason):
        frame = self.frame
        if frame is None:
            return
        self.chirp = None
        self.frame = None
        frame.drop = reason
        frame.end_cycle = cycle
        frame.t_last = self.time_of(cycle)
        frame.end_kind = "drop"
        cfg = frame.cfg
        self.discard = cfg.chirp_gap
        self.discard_last = (cfg.n_l - 1, cfg.n_tx - 1)
        self._acquired(frame, cycle)
        self.ctl.frame_end(frame)

    def _acquired(self, frame, cycle):
        self.last_acquired = (frame.cfg.n_r, frame.cfg.rfft_scale, frame.last_chirp_cycle, cycle)

    def finish(self, cycle):
        """Run time-outs up to `cycle` (end of stimulus)."""
        self.advance(cycle)
