# =============================================================================
# dbf_bench.py : stimulus, memory model and checks for tdbs_dbf
# =============================================================================

import math
import random

import numpy as np
from cocotb.triggers import FallingEdge

from dv.model import pass1
from dv.model.config import Config
from dv.model.fixed import bitrev

NUM_CTX = 4
MASK32 = (1 << 32) - 1
CELL_BYTES = 4
BURST_BYTES = 256


# =============================================================================
# Harness words, fields listed from the MSB down
# =============================================================================
CTX_WIDTHS = {"ntx": 2, "log2_nr": 4, "log2_nd": 4, "cal_bank": 1, "cmap_base": 40,
              "margin": 16}
DOP_FIELDS = [("tag", 2), ("col", 6), ("dop", 8), ("rsub", 2), ("ch", 4), ("first", 1),
              ("last", 1), ("lane1", 32), ("lane0", 32)]
DEC_FIELDS = [("tag", 2), ("range_bin", 9), ("dop", 8), ("power", 16), ("det", 1), ("last", 1)]
TBL_FIELDS = [("sel", 2), ("bank", 1), ("index", 9), ("data", 32)]
AW_FIELDS = [("addr", 40), ("len", 4)]
W_FIELDS = [("data", 128), ("strb", 16), ("last", 1)]
DET_FIELDS = [("tag", 2), ("range_bin", 9), ("dop", 8), ("word", 32), ("last", 1)]
TBL_CAL = 2


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def cplx_word(re, im):
    return (int(re) & 0xFFFF) | ((int(im) & 0xFFFF) << 16)


# =============================================================================
# Frame description
# =============================================================================
class Frame:
    """One pass-1 frame: Doppler spectra, CFAR decisions and expected words."""

    def __init__(self, rng, tag, n_tx, n_l, n_s=128, cmap_base=0x12_3450_0000,
                 cal_bank=0, margin=None, unit_cal=False, targets=False, n_cols=None,
                 snr_db=20.0):
        self.rng = rng
        self.tag = tag
        self.cfg = Config(n_s=n_s, n_l=n_l, n_tx=n_tx, cmap_base=cmap_base,
                          alias_margin=rng.randrange(0, 0x300) if margin is None else margin)
        self.cal_bank = cal_bank
        self.n_r = self.cfg.n_r
        self.n_d = self.cfg.n_d
        self.n_ch = self.cfg.n_ch
        self.n_cols = self.n_r // 8 if n_cols is None else n_cols
        np_rng = np.random.default_rng(rng.getrandbits(32))
        if unit_cal:
            self.cfg.calibration = [(16384, 0)] * 12
        else:
            self.cfg.calibration = [self._cal_word(np_rng) for _ in range(12)]
        self.truth = None
        if targets:
            self.dop_re, self.dop_im = self._targets(np_rng, snr_db)
        else:
            self.dop_re, self.dop_im = self._random(np_rng)
        self.power = np_rng.integers(0, 1 << 16, size=(self.n_r, self.n_d))
        self.det = np_rng.random((self.n_r, self.n_d)) < 0.04
        self._expect()

    @staticmethod
    def _cal_word(np_rng):
        kind = np_rng.integers(0, 4)
        if kind == 0:
            return (int(np_rng.integers(-32768, 32768)), int(np_rng.integers(-32768, 32768)))
        gain = 16384 * np_rng.uniform(0.7, 1.3)
        phase = np_rng.uniform(-math.pi, math.pi)
        return (int(round(gain * math.cos(phase))), int(round(gain * math.sin(phase))))

    def _random(self, np_rng):
        shape = (self.n_r, self.n_d, self.n_ch)
        scale = np.where(np_rng.random((self.n_r, self.n_d, 1)) < 0.2, 32768, 2000)
        re = np.clip(np.round(np_rng.uniform(-1, 1, shape) * scale), -32768, 32767)
        im = np.clip(np.round(np_rng.uniform(-1, 1, shape) * scale), -32768, 32767)
        re = re.astype(np.int64)
        im = im.astype(np.int64)

        # corner cells: silence, TX 0 alone (equal hypotheses), one channel,
        # and full-scale extremes
        kind = np_rng.integers(0, 20, size=(self.n_r, self.n_d))
        re[kind == 0] = 0
        im[kind == 0] = 0
        later_tx = np.zeros(self.n_ch, bool)
        later_tx[4:] = True
        re[(kind == 1)[..., None] & later_tx] = 0
        im[(kind == 1)[..., None] & later_tx] = 0
        one = np.zeros(self.n_ch, bool)
        one[0] = True
        re[(kind == 2)[..., None] & ~one] = 0
        im[(kind == 2)[..., None] & ~one] = 0
        extreme = np_rng.choice([-32768, 32767], size=shape)
        re = np.where((kind == 3)[..., None], extreme, re)
        im = np.where((kind == 3)[..., None], -extreme - 1, im)
        return re, im

    def _targets(self, np_rng, snr_db):
        """One point target a cell at the given SNR per channel, with random alias."""
        n_r, n_d, n_tx = self.n_r, self.n_d, self.cfg.n_tx
        sigma = np_rng.uniform(-0.9, 0.9, size=(n_r, n_d))
        alias = np_rng.integers(-1, 2, size=(n_r, n_d)) if n_tx > 1 else np.zeros((n_r, n_d), int)
        amp = np_rng.uniform(1000, 8000, size=(n_r, n_d))
        phase0 = np_rng.uniform(-math.pi, math.pi, size=(n_r, n_d))
        d_s = pass1.signed_bin(np.arange(n_d), n_d)[None, :]
        v = np.arange(self.n_ch)
        t = v // 4
        arg = (math.pi * v[None, None, :] * sigma[..., None]
               + 2 * math.pi * t[None, None, :] * (d_s[..., None] + alias[..., None] * n_d)
               / (n_d * n_tx) + phase0[..., None])
        x = amp[..., None] * np.exp(1j * arg)
        noise = (np_rng.normal(size=x.shape) + 1j * np_rng.normal(size=x.shape)) \
            * amp[..., None] * 10 ** (-snr_db / 20) / math.sqrt(2)
        x = x + noise
        self.truth = (sigma, alias)
        re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
        im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
        return re, im

    def _expect(self):
        cells = self.n_r * self.n_d
        d_bins = np.tile(np.arange(self.n_d), self.n_r)
        win, conf, sine = pass1.beamform(self.cfg, self.dop_re.reshape(cells, self.n_ch),
                                         self.dop_im.reshape(cells, self.n_ch), d_bins)
        self.alias = win.reshape(self.n_r, self.n_d)
        self.conf = conf.reshape(self.n_r, self.n_d)
        self.sine = sine.reshape(self.n_r, self.n_d)
        self.words = pass1.cell_words(self.power, self.sine, self.alias, self.conf,
                                      self.det).astype(np.int64)

    # ---------------------------------------------------------------------------
    def ctx_fields(self):
        return {"ntx": self.cfg.n_tx, "log2_nr": self.n_r.bit_length() - 1,
                "log2_nd": self.n_d.bit_length() - 1, "cal_bank": self.cal_bank,
                "cmap_base": self.cfg.cmap_base, "margin": self.cfg.alias_margin}

    def samples(self):
        """dop_smp_t words of every column in stream order, with column-end flags."""
        log2_nd = self.n_d.bit_length() - 1
        out = []
        for col in range(self.n_cols):
            first = True
            for p in range(self.n_d):
                d = bitrev(p, log2_nd)
                for j in range(4):
                    r0 = 8 * col + j
                    r1 = r0 + 4
                    for v in range(self.n_ch):
                        last = p == self.n_d - 1 and j == 3 and v == self.n_ch - 1
                        word = pack(DOP_FIELDS, {
                            "tag": self.tag, "col": col, "dop": d, "rsub": j, "ch": v,
                            "first": int(first), "last": int(last),
                            "lane0": cplx_word(self.dop_re[r0, d, v], self.dop_im[r0, d, v]),
                            "lane1": cplx_word(self.dop_re[r1, d, v], self.dop_im[r1, d, v]),
                        })
                        out.append((word, col if last else None))
                        first = False
        return out

    def decisions(self, rows):
        out = []
        for r in rows:
            for d in range(self.n_d):
                last = r == self.n_r - 1 and d == self.n_d - 1
                out.append(pack(DEC_FIELDS, {
                    "tag": self.tag, "range_bin": r, "dop": d, "power": self.power[r, d],
                    "det": int(self.det[r, d]), "last": int(last)}))
        return out

    def rows_after_column(self, col):
        """Rows decided when column col has ended (block schedule of pass 1)."""
        rows = []
        if col >= 1:
            rows += range(8 * (col - 1) + 4, 8 * col)
        rows += range(8 * col, 8 * col + 4)
        if col == self.n_r // 8 - 1:
            rows += range(8 * col + 4, 8 * col + 8)
        return rows

    def expected_detections(self):
        out = []
        for r in range(self.n_r):
            for d in range(self.n_d):
                if self.det[r, d]:
                    out.append((self.tag, r, d, int(self.words[r, d])))
        return out


# =============================================================================
# Bench: one cycle loop driving every interface at the falling edge
# =============================================================================
class Bench:
    def __init__(self, dut, seed, p_dop=0.9, p_dec=0.8, p_aw=0.6, p_w=0.7, p_det=0.7,
                 b_latency=(5, 60)):
        self.dut = dut
        self.rng = random.Random(seed)
        self.p_dop = p_dop
        self.p_dec = p_dec
        self.p_aw = p_aw
        self.p_w = p_w
        self.p_det = p_det
        self.b_latency = b_latency
        self.cycle = 0
        self.ctx = [{name: 0 for name in CTX_WIDTHS} for _ in range(NUM_CTX)]
        self.flush = 0
        self.soft_reset = None

        self.dop_queue = []
        self.dop_pos = 0
        self.dop_valid = 0
        self.dop_fire = False
        self.col_listeners = []
        self.dec_queue = []
        self.dec_pos = 0
        self.dec_valid = 0
        self.dec_fire = False
        self.tbl_queue = []

        self.mem = {}
        self.aw_fifo = []
        self.w_burst = None
        self.b_pending = []
        self.aw_count = 0
        self.b_count = 0
        self.strobe_off_beats = 0
        self.w_waited = 0
        self.detections = []
        self.done = []
        self.errors = []
        self.idle = 0
        self.b_error_at = None
        self.refresh_busy = 0
        self.dop_stalls = 0

    # ---------------------------------------------------------------------------
    def set_ctx(self, tag, fields):
        self.ctx[tag] = dict(fields)
        for name, width in CTX_WIDTHS.items():
            value = 0
            for t in reversed(range(NUM_CTX)):
                value = (value << width) | self.ctx[t][name]
            getattr(self.dut, "i_ctx_" + name).value = value

    def init_signals(self):
        dut = self.dut
        for name in ("i_soft_reset", "i_flush", "i_tbl_wr_valid", "i_tbl_wr",
                     "i_tbl_refresh_valid", "i_tbl_refresh_bank", "i_dop_valid", "i_dop",
                     "i_dec_valid", "i_dec", "i_cm_aw_ready", "i_cm_w_ready", "i_cm_b_valid",
                     "i_cm_b_resp", "i_det_ready"):
            getattr(dut, name).value = 0
        self.set_ctx(0, {name: 0 for name in CTX_WIDTHS})

    async def reset(self, cycles=5):
        for name in ("i_dop_valid", "i_dec_valid", "i_tbl_wr_valid", "i_tbl_refresh_valid",
                     "i_cm_b_valid", "i_cm_aw_ready", "i_cm_w_ready", "i_det_ready"):
            getattr(self.dut, name).value = 0
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    # ---------------------------------------------------------------------------
    async def tick(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        dut = self.dut
        rng = self.rng

        # transfers completed at the rising edge just passed
        if self.dop_fire:
            word, col_end = self.dop_queue[self.dop_pos]
            self.dop_pos += 1
            self.dop_valid = 0
            if col_end is not None:
                for listener in self.col_listeners:
                    listener(word, col_end)
        if self.dec_fire:
            self.dec_pos += 1
            self.dec_valid = 0

        # stream sources, valid held until the transfer
        # tables are written before the stream starts
        if (not self.dop_valid and self.dop_pos < len(self.dop_queue) and not self.tbl_queue
                and rng.random() < self.p_dop):
            self.dop_valid = 1
        dut.i_dop_valid.value = self.dop_valid
        if self.dop_valid:
            dut.i_dop.value = self.dop_queue[self.dop_pos][0]
        if not self.dec_valid and self.dec_pos < len(self.dec_queue) and rng.random() < self.p_dec:
            self.dec_valid = 1
        dut.i_dec_valid.value = self.dec_valid
        if self.dec_valid:
            dut.i_dec.value = self.dec_queue[self.dec_pos]
        if self.tbl_queue:
            kind, value = self.tbl_queue.pop(0)
            dut.i_tbl_wr_valid.value = int(kind == "wr")
            dut.i_tbl_refresh_valid.value = int(kind == "refresh")
            if kind == "wr":
                dut.i_tbl_wr.value = value
            else:
                dut.i_tbl_refresh_bank.value = value
        else:
            dut.i_tbl_wr_valid.value = 0
            dut.i_tbl_refresh_valid.value = 0
        dut.i_flush.value = self.flush
        if self.soft_reset is not None:
            dut.i_soft_reset.value = self.soft_reset

        self.dop_fire = bool(self.dop_valid and int(dut.o_dop_ready.value))
        if self.dop_valid and not self.dop_fire:
            self.dop_stalls += 1
        self.refresh_busy += int(dut.o_tbl_refresh_busy.value)
        self.dec_fire = bool(self.dec_valid and int(dut.o_dec_ready.value))

        # dfft and cfar drop their queued samples from the second cycle of a
        # flush or soft reset, and the unit discards what it takes in the first
        if self.flush or self.soft_reset or int(dut.i_soft_reset.value):
            self.drop_traffic()

        self._memory()
        self._detections()
        if int(dut.o_p1_done_valid.value):
            self.done.append((int(dut.o_p1_done_tag.value), int(dut.o_p1_done_err.value),
                              self.cycle))
        self.idle = int(dut.o_idle.value)

    def _memory(self):
        dut = self.dut
        rng = self.rng

        # a burst granted at the coming edge opens for W from the next cycle
        w_open = self.w_burst is not None or bool(self.aw_fifo)
        aw_ready = int(rng.random() < self.p_aw)
        dut.i_cm_aw_ready.value = aw_ready
        if aw_ready and int(dut.o_cm_aw_valid.value):
            aw = unpack(AW_FIELDS, int(dut.o_cm_aw.value))
            if aw["len"] != 15:
                self.errors.append(f"AW len {aw['len']}")
            if aw["addr"] % BURST_BYTES:
                self.errors.append(f"AW address {aw['addr']:#x} not burst aligned")
            self.aw_fifo.append(aw["addr"])
            self.aw_count += 1

        # W only for granted bursts; a granted burst's beats must be ready
        w_ready = int(w_open and rng.random() < self.p_w)
        dut.i_cm_w_ready.value = w_ready
        w_valid = int(dut.o_cm_w_valid.value)
        if w_open and not w_valid:
            self.w_waited += 1
        if w_ready and w_valid:
            if self.w_burst is None:
                self.w_burst = [self.aw_fifo.pop(0), 0]
            w = unpack(W_FIELDS, int(dut.o_cm_w.value))
            addr = self.w_burst[0] + 16 * self.w_burst[1]
            for byte in range(16):
                if w["strb"] >> byte & 1:
                    self.mem[addr + byte] = (w["data"] >> (8 * byte)) & 0xFF
            if w["strb"] == 0:
                self.strobe_off_beats += 1
            elif w["strb"] != 0xFFFF:
                self.errors.append(f"partial strobes {w['strb']:#x}")
            self.w_burst[1] += 1
            if w["last"] != (self.w_burst[1] == 16):
                self.errors.append(f"wlast {w['last']} on beat {self.w_burst[1]}")
            if self.w_burst[1] == 16:
                lo, hi = self.b_latency
                self.b_pending.append(self.cycle + rng.randint(lo, hi))
                self.w_burst = None
        elif w_valid and not w_open:
            self.errors.append("W valid without a granted burst")

        b_valid = 0
        if self.b_pending and self.b_pending[0] <= self.cycle:
            self.b_pending.pop(0)
            b_valid = 1
            self.b_count += 1
        dut.i_cm_b_valid.value = b_valid
        dut.i_cm_b_resp.value = 2 if b_valid and self.b_count == self.b_error_at else 0

    def _detections(self):
        dut = self.dut
        ready = int(self.rng.random() < self.p_det)
        dut.i_det_ready.value = ready
        if ready and int(dut.o_det_valid.value):
            det = unpack(DET_FIELDS, int(dut.o_det.value))
            self.detections.append((det["tag"], det["range_bin"], det["dop"], det["word"],
                                    det["last"]))

    # ---------------------------------------------------------------------------
    async def run_until(self, cond, limit, what):
        for _ in range(limit):
            await self.tick()
            if cond():
                return
        raise AssertionError(f"timeout waiting for {what} at cycle {self.cycle}")

    def drop_traffic(self):
        """Forget queued stimulus and bus state, as after a reset or a flush."""
        self.dop_queue = self.dop_queue[:self.dop_pos]
        self.dec_queue = self.dec_queue[:self.dec_pos]
        self.dop_valid = 0
        self.dec_valid = 0
        self.dop_fire = False
        self.dec_fire = False
        self.col_listeners = []
        self.detections = []
        self.done = []

    def load_tables(self, frame):
        """Queue the table writes of the frame's calibration bank."""
        for index, (re, im) in enumerate(frame.cfg.calibration):
            self.tbl_queue.append(("wr", pack(TBL_FIELDS, {
                "sel": TBL_CAL, "bank": frame.cal_bank, "index": index,
                "data": cplx_word(re, im)})))

    def load_frame(self, frame, decisions=True, tables=True):
        """Queue the frame's samples; its decisions follow the column ends."""
        self.set_ctx(frame.tag, frame.ctx_fields())
        if tables:
            self.load_tables(frame)
        self.dop_queue += frame.samples()
        if decisions:
            def on_column(word, col, frame=frame):
                if unpack(DOP_FIELDS, word)["tag"] == frame.tag:
                    self.dec_queue += frame.decisions(frame.rows_after_column(col))
            self.col_listeners.append(on_column)

    def cell_word(self, base, r, d, n_d):
        addr = base + (r * n_d + d) * CELL_BYTES
        if any(addr + i not in self.mem for i in range(4)):
            return None
        return sum(self.mem[addr + i] << (8 * i) for i in range(4))

    def check_frame(self, frame, log):
        """Compare every cell word and every detection of a finished frame."""
        base = frame.cfg.cmap_base
        bad = 0
        for r in range(frame.n_r):
            for d in range(frame.n_d):
                seen = self.cell_word(base, r, d, frame.n_d)
                want = int(frame.words[r, d]) & MASK32
                if seen != want:
                    if bad < 10:
                        log.error("cell (%d, %d): seen %s want %08x %s", r, d,
                                  None if seen is None else f"{seen:08x}", want,
                                  pass1.decode_cell(want))
                    bad += 1
        want_dets = frame.expected_detections()
        seen_dets = [x for x in self.detections if x[0] == frame.tag]
        if [x[:4] for x in seen_dets] != want_dets:
            log.error("detections differ: %d seen, %d expected", len(seen_dets), len(want_dets))
            bad += 1
        elif want_dets and [x[4] for x in seen_dets] != [0] * (len(want_dets) - 1) + [1]:
            log.error("last flag not on the final detection only")
            bad += 1
        return bad


# =============================================================================
# Floating-point beamformer (section 8.9 bound)
# =============================================================================
def float_beamformer(frame):
    """NumPy beamformer of a frame with unit calibration: (sine, alias) per cell."""
    n_tx, n_d = frame.cfg.n_tx, frame.n_d
    x = frame.dop_re + 1j * frame.dop_im
    d_s = pass1.signed_bin(np.arange(n_d), n_d)[None, :, None]
    t = (np.arange(frame.n_ch) // 4)[None, None, :]
    z = x * np.exp(-2j * np.pi * t * d_s / (n_d * n_tx))
    hyps = [0, 1, -1][:n_tx]
    best_p = None
    for k in hyps:
        zk = z * np.exp(-2j * np.pi * t * k / n_tx)
        spec = np.abs(np.fft.fft(zk, 32, axis=-1)) ** 2
        peak = spec.max(axis=-1)
        if best_p is None:
            best_p, best_spec, best_k = peak, spec, np.zeros(peak.shape, int)
        else:
            better = peak > best_p
            best_p = np.where(better, peak, best_p)
            best_spec = np.where(better[..., None], spec, best_spec)
            best_k = np.where(better, k, best_k)
    b = best_spec.argmax(axis=-1)
    lg = np.log2(np.maximum(best_spec, 1e-30))
    a = np.take_along_axis(lg, ((b - 1) % 32)[..., None], -1)[..., 0]
    c = np.take_along_axis(lg, b[..., None], -1)[..., 0]
    e = np.take_along_axis(lg, ((b + 1) % 32)[..., None], -1)[..., 0]
    den = 2 * (2 * c - a - e)
    delta = np.where(den > 0, (e - a) / np.where(den > 0, den, 1), 0.0)
    b_s = np.where(b < 16, b, b - 32)
    return 64 * (b_s + delta), best_k
