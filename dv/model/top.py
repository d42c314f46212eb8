# =============================================================================
# top.py : register file, frame sequencer and whole-block expectations
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import ingest as ing
from .config import CALIBRATION, DOPPLER_WINDOW, RANGE_WINDOW, REG, RESET, STAGED, STAGED_MASK, Config
from .cube import cube_read, cube_writes, rfft_frame
from .pass1 import pass1
from . import pass2 as p2
from .records import Descriptor, Record

OKAY = 0
SLVERR = 2

# CTRL, STATUS and IRQ bits
CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_SOFT_RESET = 1 << 2
CTRL_RING_SETUP = 1 << 3
STATUS_FATAL = 1 << 0
STATUS_RING_READY = 1 << 11
IRQ_FRAME = 1 << 0
IRQ_DROP = 1 << 1
IRQ_DESC_ERROR = 1 << 2
IRQ_RING_ERROR = 1 << 3
IRQ_FATAL = 1 << 4
IRQ_TABLE_BUSY = 1 << 5
IRQ_MASK = 0x3F

# record stage field of a WATCHDOG drop
STAGE_ACQ = 0
STAGE_PASS1 = 1
STAGE_EGO = 2
STAGE_PASS2 = 3
# drops decided after the frame acquired, taken from the observed record
PROCESSING_DROPS = (ing.DROP_WATCHDOG, ing.DROP_AXI_ERROR)

# The first frame after a reset takes sequence number SEQ_BASE.
SEQ_BASE = 0
QUEUE_KEPT = 16
CONTEXTS = 4
# cycles after a record's word-0 B response in which the block may not yet
# count the record as written at a frame start
WRITE_SLACK = 64
# cycles after the host sees DONE by which word 0's B response has surely returned
RETURN_SLACK = 5000
# cycles around an ego start taken from the master port within which a CAN write
# may fall on either side of the sample
EGO_START_SLACK = 64

# quality bits that depend on section 9 (ego, mapper, grid)
PASS2_QUALITY = ((1 << ing.Q_LIST_CAPPED) | (1 << ing.Q_EGO_NOT_GOOD) | (1 << ing.Q_SPEED_RANGE)
                 | (1 << ing.Q_CAN_STALE) | (1 << ing.Q_POSE_CAN) | (1 << ing.Q_POSE_KEPT))
PASS2_FIELDS = {"list_count", "ego_speed", "ego_heading", "ego_health"}

TABLE_RANGES = {
    "RANGE_WINDOW": (RANGE_WINDOW, 512),
    "DOPPLER_WINDOW": (DOPPLER_WINDOW, 256),
    "CALIBRATION": (CALIBRATION, 12),
}
NAME_OF = {offset: name for name, offset in REG.items()}


# bits of the ring registers (RING_BASE holds address bits 39:0)
RING_FIELDS = {"RING_BASE_LO": 0xFFFF_FFFF, "RING_BASE_HI": 0xFF, "RING_SIZE": 0x1FF}


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def table_value(name, word):
    if name == "CALIBRATION":
        return (s16(word), s16(word >> 16))
    return s16(word)


@dataclass
class FrameModel(ing.AcqFrame):
    ring_pos: int = None
    desc_index: int = None
    descriptor: Descriptor = None
    queued_at_start: bool = False
    queue_position: int = 0
    context: bool = False
    start_cycle_record: int = None
    counted: bool = False
    bad_fields: list = field(default_factory=list)
    drop_stage: int = None
    record_unknown: set = field(default_factory=set)
    _expect: dict = field(default_factory=dict)

    @property
    def kept(self):
        return self.acquiring and self.drop == ing.DROP_NONE

    def _processing_drop(self, rec):
        """A watchdog drop after the frame ended keeps the counts of the stages
        that completed; the dropped stage's own fields are not known."""
        stage = self.drop_stage
        rec.unknown -= {"missing", "crc", "short_long", "duplicate", "sat_rx", "itfm_bursts"}
        if stage >= STAGE_PASS1:
            rec.unknown.discard("rfft_sat")
            rec.rfft_sat = self.rfft_sat()
        if stage == STAGE_PASS1:
            rec.unknown |= {"det_count", "dfft_sat"}
        if stage >= STAGE_EGO:
            p1 = self.expect_pass1()
            rec.det_count = p1.det_count
            rec.dfft_sat = p1.dfft_sat
            rec.unknown |= PASS2_FIELDS

    # expected data of a kept frame
    def _range_bins(self):
        if "bins" not in self._expect:
            re, im, sat = rfft_frame(self.cfg, self.samples_re, self.samples_im)
            self._expect["bins"] = (re, im)
            self._expect["rfft_sat"] = sat
        return self._expect["bins"]

    def expect_cube(self, base):
        self._range_bins()
        if "cube" not in self._expect:
            self._expect["cube"] = {}
        if base not in self._expect["cube"]:
            re, im = self._expect["bins"]
            self._expect["cube"][base] = cube_writes(self.cfg, base, re, im, self.received)
        return self._expect["cube"][base]

    def rfft_sat(self):
        """Range saturations of the chirps closed so far; a chirp not closed
        before a drop holds zeros here."""
        self._range_bins()
        return self._expect["rfft_sat"]

    def expect_pass1(self):
        if "pass1" not in self._expect:
            self.expect_cube(0)
            re, im = self._expect["bins"]
            cre, cim = cube_read(self.cfg, re, im, self.received)
            self._expect["pass1"] = pass1(self.cfg, cre, cim)
        return self._expect["pass1"]

    def expect_record(self, with_pass1=True):
        rec = Record(seq=self.seq, t_start=self.t_start, start_kept=1)
        rec.missing = self.missing
        rec.crc = self.crc
        rec.short_long = self.short_long
        rec.duplicate = self.duplicate
        rec.sat_rx = self.sat_rx
        rec.quality = self.quality
        rec.t_last = self.t_last
        rec.itfm_bursts = self.itfm_bursts
        if self.drop != ing.DROP_NONE:
            rec.dropped = 1
            rec.reason = self.drop
            rec.stage = 0
            if not self.acquiring:
                # dropped at its start: nothing ran, zero counts and T_LAST
                rec.t_last = 0
                rec.unknown |= {"t_last"} if self.drop == ing.DROP_DESC_ERROR else set()
                if self.counted:
                    rec.start_kept = 0
                    rec.t_start = 0
            else:
                # the range and burst counts of the chirps closed before the drop
                rec.rfft_sat = self.rfft_sat()
                if rec.rfft_sat:
                    rec.quality |= 1 << ing.Q_RFFT_SAT
            if self.drop == ing.DROP_INPUT_OVERFLOW and self.end_kind == "drop":
                # dropped at the cycle of its T_LAST, so only the chirp counts are unknown
                rec.unknown |= {"missing", "crc", "short_long", "duplicate", "sat_rx", "stage"}
                rec.quality_unknown |= 0xFFFF & ~((1 << ing.Q_RFFT_SAT) | (1 << ing.Q_INTERFERENCE))
            elif self.drop in (ing.DROP_INPUT_OVERFLOW, ing.DROP_DESC_ERROR, ing.DROP_AXI_ERROR,
                               ing.DROP_WATCHDOG, ing.DROP_BUSY):
                rec.unknown |= {"missing", "crc", "short_long", "duplicate", "sat_rx", "t_last",
                                "rfft_sat", "stage", "itfm_bursts"}
                rec.quality_unknown |= 0xFFFF
            if self.drop == ing.DROP_WATCHDOG and self.end_cycle is not None and self.drop_stage is not None:
                self._processing_drop(rec)
            rec.unknown |= self.record_unknown
            return rec
        rec.rfft_sat = self.rfft_sat()
        if rec.rfft_sat:
            rec.quality |= 1 << ing.Q_RFFT_SAT
        if with_pass1:
            p1 = self.expect_pass1()
            rec.dfft_sat = p1.dfft_sat
            rec.det_count = p1.det_count
            if p1.dfft_sat:
                rec.quality |= 1 << ing.Q_DFFT_SAT
            if p1.det_over:
                rec.quality |= 1 << ing.Q_DET_CAPPED
        else:
            rec.unknown |= {"dfft_sat", "det_count"}
            rec.quality_unknown |= (1 << ing.Q_DFFT_SAT) | (1 << ing.Q_DET_CAPPED)
        if "pass2" in self._expect:
            out = self._expect["pass2"]
            ego = out["ego"]
            rec.ego_speed = ego.speed
            rec.ego_heading = ego.heading
            rec.ego_health = ego.health
            rec.quality |= ego.quality(pose_advanced=out["pose_advanced"])
            cap = self.descriptor.list_cap if self.descriptor is not None else 0
            rec.list_count = min(len(out["map"].entries), cap)
            if len(out["map"].entries) > cap:
                rec.quality |= 1 << ing.Q_LIST_CAPPED
            if out["grid_restart"]:
                rec.quality |= 1 << ing.Q_GRID_RESTART
        else:
            rec.unknown |= PASS2_FIELDS
            rec.quality_unknown |= PASS2_QUALITY | (1 << ing.Q_GRID_RESTART)
        rec.unknown |= self.record_unknown
        return rec


# =============================================================================
# Block model
# =============================================================================
class TopModel:
    """Transaction-level model of the block.

    Feed it, in cycle order, the register writes (reg_write), the transferred
    ADC beats (beat) and the host's descriptors (set_descriptor), then call
    finish(). `oracle(seq)` may return the observed drop reason of a frame
    for the outcomes that depend on processing time (BUSY, INPUT_OVERFLOW);
    `record_cycle(seq)` returns the cycle a frame's record was handed back,
    `stage_of(seq)` the stage field of its record. `record_written(seq)` may
    give the cycle of the B response of the record's word 0, and
    `counted_of(seq)` whether the record has START_KEPT = 0; both settle
    frame starts that fall within WRITE_SLACK of a record write.
    `ego_start(seq)` may give the cycle of a kept frame's ego start, at which
    the block samples CAN; without it CAN is taken as it stood at the frame end.
    An observed INPUT_OVERFLOW is taken for any frame by default, because
    memory back-pressure can fill the cube staging behind a legal stream.
    With `memory_keeps_up` the caller states that the memory never held the
    cube writer back, so only a frame whose input broke the rate of the
    interface specification, section 6.1, may overflow.
    `overflow_at(seq)` may give the cycle of an INPUT_OVERFLOW drop (its
    T_LAST), from which the frame's later beats are discarded.
    """

    def __init__(self, time_of, oracle=None, record_cycle=None, stage_of=None, ego_start=None,
                 record_written=None, counted_of=None, memory_keeps_up=False, overflow_at=None):
        self.time_of = time_of
        self.memory_keeps_up = memory_keeps_up
        self.oracle = oracle or (lambda seq: None)
        self.overflow_at = overflow_at or (lambda seq: None)
        self.record_cycle = record_cycle or (lambda seq: None)
        self.record_written = record_written or (lambda seq: None)
        self.counted_of = counted_of or (lambda seq: None)
        self.stage_of = stage_of or (lambda seq: None)
        self.ego_start = ego_start or (lambda seq: None)
        # frames whose CAN sample is ambiguous: a value write within EGO_START_SLACK of the ego start
        self.can_ambiguous = []
        self.reset()

    # reset state
    def reset(self):
        self.regs = {name: RESET[name] for name in RESET}
        self.staged = {name: RESET[name] for name in STAGED}
        self.tables_staging = {
            "RANGE_WINDOW": [0] * 512,
            "DOPPLER_WINDOW": [0] * 256,
            "CALIBRATION": [(0, 0)] * 12,
        }
        self.tables_written = set()
        self.tables_active = {k: list(v) for k, v in self.tables_staging.items()}
        self.active = None
        self.enable = False
        self.commit = False
        self.irq_status = 0
        self.irq_enable = 0
        self.ring_base = 0
        self.ring_size = 0
        self.ring_ready = False
        self.no_ring_count = 0
        # cycle of the last chirp start seen with ENABLE and RING_READY at 1
        self.armed_start = None
        self.count = 0
        self.claims = 0
        self.frame_count = 0
        self.drop_count = 0
        self.can_shadow = {"CAN_SPEED_TS_LO": 0, "CAN_SPEED_TS_HI": 0, "CAN_YAW_TS_LO": 0, "CAN_YAW_TS_HI": 0}
        self.can_visible = {"CAN_SPEED_TS_LO": 0, "CAN_SPEED_TS_HI": 0, "CAN_SPEED": 0,
                            "CAN_YAW_TS_LO": 0, "CAN_YAW_TS_HI": 0, "CAN_YAW": 0}
        self.can_log = []
        self.descriptors = {}
        self.frames = []
        self.ring_epoch = 0
        self.queue = []
        self.ingest = ing.Ingest(self, self.time_of)
        self.quiet = True
        self.ego_previous = None
        self.grid = p2.Grid()
        self.grid_done = -1

    # register writes
    def reg_write(self, cycle, addr, data):
        """Apply a host write; returns the expected response (OKAY/SLVERR), or
        None where it depends on processing time."""
        self.ingest.advance(cycle)
        addr &= 0xFFFC
        for name, (base, entries) in TABLE_RANGES.items():
            if base <= addr < base + 4 * entries:
                if self.commit:
                    self.irq_status |= IRQ_TABLE_BUSY
                    return SLVERR
                if not self.quiet:
                    return None
                self.table_store(addr, data)
                return OKAY
        name = NAME_OF.get(addr)
        if name is None:
            return OKAY
        if name in STAGED_MASK:
            if self.commit:
                self.irq_status |= IRQ_TABLE_BUSY
                return SLVERR
            self.staged[name] = data & STAGED_MASK[name]
            return OKAY
        if name == "CTRL":
            if data & CTRL_RING_SETUP:
                # the frame start of a chirp start in the cycle before is not yet decided
                if self.armed_start == cycle - 1:
                    return SLVERR
                if not self.quiet:
                    return None
                # size 1 to 256 and a 128-byte aligned base (section 4.2)
                if not 1 <= self.regs["RING_SIZE"] <= 256 or self.regs["RING_BASE_LO"] & 0x7F:
                    return SLVERR
                self.ring_base = (self.regs["RING_BASE_HI"] << 32) | self.regs["RING_BASE_LO"]
                self.ring_size = self.regs["RING_SIZE"]
                self.count = 0
                self.claims = 0
                self.ring_epoch = len(self.frames)
                self.ring_ready = True
            self.enable = bool(data & CTRL_ENABLE)
            if data & CTRL_COMMIT:
                self.commit = True
            if data & CTRL_SOFT_RESET:
                self.soft_reset(cycle)
            return OKAY
        if name == "IRQ_STATUS":
            self.irq_status &= ~data & IRQ_MASK
            return OKAY
        if name == "IRQ_ENABLE":
            self.irq_enable = data & IRQ_MASK
            return OKAY
        if name == "RING_DOORBELL":
            n = data & 0x1FF
            if not self.ring_ready:
                return SLVERR
            # a descriptor stays owned until the B response of its word 0, which
            # comes a DRAM latency after the host can see DONE
            claimed = self.claims
            seen = [f for f in self.frames[self.ring_epoch:]
                    if f.ring_pos is not None and self.record_cycle(f.seq) is not None]
            surely_back = sum(1 for f in seen if self.record_cycle(f.seq) < cycle - RETURN_SLACK)
            if self.count + n + claimed - len(seen) > self.ring_size:
                return SLVERR
            if self.count + n + claimed - surely_back > self.ring_size:
                return None
            self.doorbell(cycle, n)
            return OKAY
        if name in ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE"):
            self.regs[name] = data & RING_FIELDS[name]
            return OKAY
        if name == "FATAL_TIMEOUT":
            self.regs[name] = data & 0xFF_FFFF
            return OKAY
        if name in self.can_shadow:
            self.can_shadow[name] = data
            return OKAY
        if name in ("CAN_SPEED", "CAN_YAW"):
            lo, hi = f"{name}_TS_LO", f"{name}_TS_HI"
            self.can_visible[lo] = self.can_shadow[lo]
            self.can_visible[hi] = self.can_shadow[hi]
            self.can_visible[name] = data
            self.can_log.append((cycle, name, data, (self.can_shadow[hi] << 32) | self.can_shadow[lo]))
            return OKAY
        return OKAY

    def table_store(self, addr, data):
        """Apply a table write that the block accepted; False outside the tables."""
        addr &= 0xFFFC
        for name, (base, entries) in TABLE_RANGES.items():
            if base <= addr < base + 4 * entries:
                self.tables_staging[name][(addr - base) // 4] = table_value(name, data)
                self.tables_written.add(name)
                return True
        return False

    def reg_read(self, addr):
        """Expected read value, or None where it depends on processing time."""
        addr &= 0xFFFC
        for base, entries in TABLE_RANGES.values():
            if base <= addr < base + 4 * entries:
                return 0
        name = NAME_OF.get(addr)
        if name is None:
            return 0
        if name in ("ID", "VERSION"):
            return RESET[name]
        if name in STAGED_MASK:
            return self.staged[name]
        if name == "CTRL":
            return int(self.enable) | (int(self.commit) << 1)
        if name == "IRQ_ENABLE":
            return self.irq_enable
        if name == "RING_DOORBELL":
            return 0
        if name in ("RING_BASE_LO", "RING_BASE_HI", "RING_SIZE", "FATAL_TIMEOUT"):
            return self.regs[name]
        if name in self.can_visible:
            return self.can_visible[name]
        if name == "NO_RING_COUNT":
            return self.no_ring_count
        if not self.quiet:
            return None
        if name == "STATUS":
            return (int(self.commit) << 2) | (STATUS_RING_READY if self.ring_ready else 0)
        if name == "IRQ_STATUS":
            return self.irq_status
        if name == "RING_STATUS":
            head = self.claims % max(self.ring_size, 1) if self.ring_size else 0
            return (self.count << 16) | (head << 8) | head
        if name == "FRAME_COUNT":
            return self.frame_count
        if name == "DROP_COUNT":
            return self.drop_count
        if name == "RING_ERROR_INFO":
            return 0
        return None

    def doorbell(self, cycle, n):
        """Apply an accepted doorbell write."""
        self.count += n
        self._drain_queue(cycle)

    # host side
    def set_descriptor(self, index, descriptor):
        self.descriptors[index] = descriptor

    def set_quiet(self, quiet=True):
        """The host saw every started frame's record: nothing is live."""
        self.quiet = quiet

    def soft_reset(self, cycle):
        self.ingest = ing.Ingest(self, self.time_of)
        self.count = 0
        self.claims = 0
        self.ring_epoch = len(self.frames)
        self.ring_ready = False
        self.no_ring_count = 0
        self.armed_start = None
        self.frame_count = 0
        self.drop_count = 0
        self.queue = []
        self.ego_previous = None
        self.grid = p2.Grid()

    # stream
    def beat(self, cycle, tuser, data):
        self._overflow_by(cycle)
        if int(tuser) & ing.TUSER_START and self.may_start():
            self.armed_start = cycle
        self.ingest.beat(cycle, tuser, data)

    def overflow(self, cycle):
        self.ingest.overflow(cycle)

    def _overflow_by(self, cycle):
        frame = self.ingest.frame
        if frame is None:
            return
        drop = self.overflow_at(frame.seq)
        if drop is not None and drop <= cycle:
            self.ingest.overflow(drop)

    def finish(self, cycle):
        self._overflow_by(cycle)
        self.ingest.finish(cycle)

    # frame start (called by ingest)
    def may_start(self):
        return self.enable and self.ring_ready

    def upcoming_config(self):
        """The set the next frame start would take."""
        if self.commit:
            return Config.from_regs(self.staged)
        if self.active is None:
            return Config.from_regs({})
        return self.active

    def frame_start(self, cycle, loop, tx):
        # no frame starts before the first RING_SETUP since the last reset
        if self.enable and not self.ring_ready:
            self.no_ring_count = min(self.no_ring_count + 1, 0xFFFF)
        if not self.may_start():
            return None
        seq = SEQ_BASE + self.frame_count
        self.frame_count += 1
        self.quiet = False

        if self.commit or self.active is None:
            tables = {}
            for name in TABLE_RANGES:
                if name in self.tables_written or self.active is None:
                    self.tables_active[name] = list(self.tables_staging[name])
                tables[name] = self.tables_active[name]
            self.tables_written = set()
            # before the first COMMIT a frame takes the reset values
            self.active = Config.from_regs(self.staged if self.commit else {}, tables)
            self.commit = False
        cfg = self.active.copy()

        frame = FrameModel(seq=seq, cfg=cfg, start_cycle=cycle, t_start=self.time_of(cycle))
        self.frames.append(frame)
        observed = self.oracle(seq)

        frame.bad_fields = cfg.out_of_range()
        if frame.bad_fields:
            self._drop_at_start(frame, ing.DROP_BAD_CONFIG, cycle)
        elif self.count == 0 or self.queue:
            self._drop_at_start(frame, ing.DROP_NO_DESCRIPTOR, cycle)
        elif self._contexts_full(cycle, observed):
            self._drop_at_start(frame, ing.DROP_BUSY, cycle)
        elif observed == ing.DROP_BUSY and self._busy_possible(cycle):
            self._drop_at_start(frame, ing.DROP_BUSY, cycle)
        elif self._counted_waiting(frame, cycle):
            self._drop_at_start(frame, ing.DROP_NO_DESCRIPTOR, cycle)
        else:
            self._claim(frame)
            frame.acquiring = True
            frame.context = True
            if frame.descriptor is not None and frame.descriptor.refused():
                frame.acquiring = False
                frame.drop = ing.DROP_DESC_ERROR
                self.irq_status |= IRQ_DESC_ERROR
                self.drop_count += 1
        return frame

    def _written(self, frame, cycle):
        """Whether the frame's record counts as written at a frame start in
        `cycle`: True or False when sure, None when it cannot be told."""
        written = self.record_written(frame.seq)
        if written is not None:
            if written + WRITE_SLACK < cycle:
                return True
            return False if written >= cycle else None
        done = self.record_cycle(frame.seq)
        return None if done is None else done < cycle

    def _contexts_full(self, cycle, observed):
        """Every context is held by a frame whose record is not written. A
        start that may fall either side of a record write follows the record:
        BUSY, or NO_DESCRIPTOR when the queue turned it into a count."""
        holders = [f for f in self.frames[self.ring_epoch:-1] if f.context]
        surely = sum(1 for f in holders if self._written(f, cycle) is False)
        possibly = sum(1 for f in holders if not self._written(f, cycle))
        if surely >= CONTEXTS:
            return True
        return possibly >= CONTEXTS and observed in (ing.DROP_BUSY, ing.DROP_NO_DESCRIPTOR)

    def _counted_waiting(self, frame, cycle):
        """A counted record is still queued, so this start is counted too."""
        surely, possibly = self._unwritten_drops(cycle)
        if any(f.counted for f in surely):
            return True
        if any(f.counted for f in possibly):
            return bool(self.counted_of(frame.seq))
        return False

    def _busy_possible(self, cycle):
        held = 0
        for frame in self.frames[:-1]:
            if not frame.acquiring:
                continue
            done = self.record_cycle(frame.seq)
            if done is None or done >= cycle:
                held += 1
        return held >= 2

    def _claim(self, frame):
        frame.ring_pos = self.claims
        frame.desc_index = self.claims % self.ring_size
        frame.descriptor = self.descriptors.get(frame.desc_index)
        self.claims += 1
        self.count -= 1

    def _drop_at_start(self, frame, reason, cycle):
        frame.acquiring = False
        frame.drop = reason
        surely, possibly = self._unwritten_drops(cycle)
        frame.queue_position = len(surely)
        # past 16 waiting records, and while counted ones wait, only a count is kept
        if len(surely) >= QUEUE_KEPT or any(f.counted for f in surely):
            frame.counted = True
        elif len(surely) + len(possibly) >= QUEUE_KEPT or any(f.counted for f in possibly):
            frame.counted = bool(self.counted_of(frame.seq))
        if frame.counted:
            frame.drop = ing.DROP_NO_DESCRIPTOR
        self.drop_count += 1
        self.queue.append(frame)
        self._drain_queue(cycle)

    def _unwritten_drops(self, cycle):
        """Records of frames dropped at their start that are not yet written,
        as two lists: those surely queued, and those written within
        WRITE_SLACK of the start.

        A record that holds a descriptor still waits behind any earlier kept
        frame whose record is not written. Its own write decides when it is
        known."""
        surely = []
        possibly = []
        behind = False
        for frame in self.frames[self.ring_epoch:-1]:
            written = self._written(frame, cycle)
            if frame.acquiring:
                behind = behind or not written
                continue
            if frame in self.queue:
                surely.append(frame)
            elif written is False:
                surely.append(frame)
            elif written is None:
                known = self.record_written(frame.seq) is not None
                if known:
                    possibly.append(frame)
                elif behind:
                    surely.append(frame)
        return surely, possibly

    def _drain_queue(self, cycle):
        while self.queue and self.count > 0:
            self._claim(self.queue.pop(0))

    def frame_end(self, frame):
        observed = self.oracle(frame.seq)
        overflow_possible = frame.fast_input or not self.memory_keeps_up
        if frame.drop == ing.DROP_NONE and observed == ing.DROP_INPUT_OVERFLOW and overflow_possible:
            frame.drop = ing.DROP_INPUT_OVERFLOW
        elif frame.drop == ing.DROP_NONE and frame.acquiring and observed in PROCESSING_DROPS:
            frame.drop = observed
            frame.drop_stage = self.stage_of(frame.seq)
        if frame.drop != ing.DROP_NONE:
            self.drop_count += 1

    # pass 2 and grid, in sequence order
    def can_at(self, cycle):
        """Visible CAN pairs before `cycle`."""
        can = {"speed": 0, "speed_ts": 0, "yaw": 0, "yaw_ts": 0}
        for when, name, value, ts in self.can_log:
            if when >= cycle:
                break
            key = "speed" if name == "CAN_SPEED" else "yaw"
            can[key] = value
            can[key + "_ts"] = ts
        return can

    def can_sample_cycle(self, frame):
        """The ego start when it is known, the frame end otherwise."""
        start = self.ego_start(frame.seq)
        if start is None:
            return frame.end_cycle
        if any(abs(when - start) <= EGO_START_SLACK for when, *_ in self.can_log):
            self.can_ambiguous.append(frame.seq)
        return start

    def expect_pass2(self, upto_seq=None):
        """Ego, mapper and grid expectations for every kept frame up to `upto_seq`."""
        for frame in self.frames:
            if upto_seq is not None and frame.seq > upto_seq:
                break
            if frame.seq <= self.grid_done:
                continue
            if not frame.kept:
                # a drop in pass 2 comes after the grid pass began (section 5.4)
                if frame.acquiring and frame.drop in PROCESSING_DROPS and self.stage_of(frame.seq) == STAGE_PASS2:
                    self.grid.restart()
                continue
            p1 = frame.expect_pass1()
            ego = p2.ego(frame.cfg, self.can_at(self.can_sample_cycle(frame)), frame.t_last, p1.detections(),
                         frame.seq, self.ego_previous)
            self.ego_previous = p2.next_previous(ego, frame.t_last, self.ego_previous)
            mapped = p2.map_cells(frame.cfg, p1.words, ego, frame.seq)
            n_r, n_d = p1.words.shape
            cells = (np.repeat(np.arange(n_r), n_d), mapped.theta_out.reshape(-1), p1.power.reshape(-1))
            rows, restart = self.grid.frame(frame.cfg, ego, frame.t_last, cells)
            frame._expect["pass2"] = {"ego": ego, "map": mapped, "grid": rows, "grid_restart": restart,
                                      "pose_advanced": self.grid.advanced,
                                      "pose": (self.grid.px, self.grid.py, self.grid.phi)}
            self.grid_done = frame.seq
        return self

    # results
    def started(self):
        return list(self.frames)

    def kept(self):
        return [f for f in self.frames if f.kept]

    def by_seq(self, seq):
        for frame in self.frames:
            if frame.seq == seq:
                return frame
        return None


def staged_writes(cfg):
    """Register writes (offset, value) that stage `cfg`, tables included."""
    writes = [(REG[name], value) for name, value in cfg.to_regs().items()]
    for i, w in enumerate(cfg.range_window):
        writes.append((RANGE_WINDOW + 4 * i, w & 0xFFFF))
    for i, w in enumerate(cfg.doppler_window):
        writes.append((DOPPLER_WINDOW + 4 * i, w & 0xFFFF))
    for i, (cr, ci) in enumerate(cfg.calibration):
        writes.append((CALIBRATION + 4 * i, (cr & 0xFFFF) | ((ci & 0xFFFF) << 16)))
    return writes


def beats_from_arrays(cycles, tusers, data):
    """Iterate (cycle, tuser, data[4, 2]) from logged arrays."""
    for c, u, d in zip(cycles, tusers, np.asarray(data)):
        yield int(c), int(u), d
