# =============================================================================
# config.py : staged register set and frame sizes
# =============================================================================

from dataclasses import dataclass, field, fields, replace

from .fixed import next_pow2

# =============================================================================
# Register offsets
# =============================================================================
REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "CTRL": 0x008,
    "STATUS": 0x00C,
    "IRQ_STATUS": 0x010,
    "IRQ_ENABLE": 0x014,
    "RING_DOORBELL": 0x018,
    "RING_STATUS": 0x01C,
    "RING_BASE_LO": 0x020,
    "RING_BASE_HI": 0x024,
    "RING_SIZE": 0x028,
    "FATAL_TIMEOUT": 0x02C,
    "FRAME_COUNT": 0x030,
    "DROP_COUNT": 0x034,
    "RING_ERROR_INFO": 0x038,
    "NO_RING_COUNT": 0x03C,
    "FRAME_SIZE": 0x040,
    "FFT_SCALE": 0x044,
    "CUBE_BASE0_LO": 0x048,
    "CUBE_BASE0_HI": 0x04C,
    "CUBE_BASE1_LO": 0x050,
    "CUBE_BASE1_HI": 0x054,
    "CMAP_BASE_LO": 0x058,
    "CMAP_BASE_HI": 0x05C,
    "CHIRP_GAP": 0x060,
    "MAX_MISSING": 0x064,
    "DC_CTRL": 0x068,
    "SAT_CTRL": 0x06C,
    "CFAR_CTRL": 0x070,
    "CFAR_ALPHA": 0x074,
    "ALIAS_MARGIN": 0x078,
    "MOUNT_POS": 0x080,
    "MOUNT_YAW": 0x084,
    "CAN_MAX_AGE": 0x088,
    "EGO_GATE": 0x08C,
    "DBS_TOL": 0x090,
    "DBS_XTOL": 0x094,
    "GRID_DECAY": 0x098,
    "WDOG_PASS1": 0x09C,
    "VEL_SPAN": 0x0A0,
    "RANGE_BIN": 0x0A4,
    "ITFM_CTRL": 0x0A8,
    "WDOG_ACQ": 0x0AC,
    "WDOG_EGO": 0x0B0,
    "WDOG_PASS2": 0x0B4,
    "CAN_SPEED_TS_LO": 0x100,
    "CAN_SPEED_TS_HI": 0x104,
    "CAN_SPEED": 0x108,
    "CAN_YAW_TS_LO": 0x10C,
    "CAN_YAW_TS_HI": 0x110,
    "CAN_YAW": 0x114,
}

RANGE_WINDOW = 0x1000
DOPPLER_WINDOW = 0x1800
CALIBRATION = 0x1C00
TABLES = {
    "RANGE_WINDOW": (RANGE_WINDOW, 512),
    "DOPPLER_WINDOW": (DOPPLER_WINDOW, 256),
    "CALIBRATION": (CALIBRATION, 12),
}

RESET = {
    "ID": 0x5444_4253,
    "VERSION": 0x0001_0000,
    "CTRL": 0,
    "STATUS": 0,
    "IRQ_STATUS": 0,
    "IRQ_ENABLE": 0,
    "RING_STATUS": 0,
    "RING_BASE_LO": 0,
    "RING_BASE_HI": 0,
    "RING_SIZE": 0,
    "FATAL_TIMEOUT": 0x0010_0000,
    "FRAME_COUNT": 0,
    "DROP_COUNT": 0,
    "RING_ERROR_INFO": 0,
    "NO_RING_COUNT": 0,
    "FRAME_SIZE": 0x3100_0200,
    "FFT_SCALE": 0,
    "CUBE_BASE0_LO": 0,
    "CUBE_BASE0_HI": 0,
    "CUBE_BASE1_LO": 0,
    "CUBE_BASE1_HI": 0,
    "CMAP_BASE_LO": 0,
    "CMAP_BASE_HI": 0,
    "CHIRP_GAP": 0x0001_0000,
    "MAX_MISSING": 0x0000_0010,
    "DC_CTRL": 0,
    "SAT_CTRL": 0x0000_0010,
    "CFAR_CTRL": 0x0000_0112,
    "CFAR_ALPHA": 0x0300_0300,
    "ALIAS_MARGIN": 0x0000_0080,
    "MOUNT_POS": 0,
    "MOUNT_YAW": 0,
    "CAN_MAX_AGE": 0x05F5_E100,
    "EGO_GATE": 0x0000_0080,
    "DBS_TOL": 0x0100_0080,
    "DBS_XTOL": 0x0000_0148,
    "GRID_DECAY": 0x0000_0040,
    "WDOG_PASS1": 0x0040_0000,
    "VEL_SPAN": 0x0020_7230,
    "RANGE_BIN": 0x0000_199A,
    "ITFM_CTRL": 0x000B_7021,
    "WDOG_ACQ": 0x0001_0000,
    "WDOG_EGO": 0x0004_0000,
    "WDOG_PASS2": 0x0020_0000,
    "CAN_SPEED_TS_LO": 0,
    "CAN_SPEED_TS_HI": 0,
    "CAN_SPEED": 0,
    "CAN_YAW_TS_LO": 0,
    "CAN_YAW_TS_HI": 0,
    "CAN_YAW": 0,
}

# Bits that hold state in each staged register (fields of section 4.3)
STAGED_MASK = {
    "FRAME_SIZE": 0x3000_0000 | (0x1FF << 16) | 0x3FF,
    "FFT_SCALE": (0xFF << 16) | 0x1FF,
    "CUBE_BASE0_LO": 0xFFFF_FFFF,
    "CUBE_BASE0_HI": 0xFF,
    "CUBE_BASE1_LO": 0xFFFF_FFFF,
    "CUBE_BASE1_HI": 0xFF,
    "CMAP_BASE_LO": 0xFFFF_FFFF,
    "CMAP_BASE_HI": 0xFF,
    "CHIRP_GAP": 0xFF_FFFF,
    "MAX_MISSING": 0x3FF,
    "DC_CTRL": 0xF,
    "SAT_CTRL": (0xFFFF << 16) | 0x3FF,
    "CFAR_CTRL": (0x3 << 8) | 0x1F,
    "CFAR_ALPHA": 0xFFFF_FFFF,
    "ALIAS_MARGIN": 0xFFFF,
    "MOUNT_POS": 0xFFFF_FFFF,
    "MOUNT_YAW": 0xFFFF,
    "CAN_MAX_AGE": 0xFFFF_FFFF,
    "EGO_GATE": 0xFFFF,
    "DBS_TOL": 0xFFFF_FFFF,
    "DBS_XTOL": 0xFFFF,
    "GRID_DECAY": 0xFFFF,
    "WDOG_PASS1": 0xFF_FFFF,
    "VEL_SPAN": 0xFF_FFFF,
    "RANGE_BIN": 0xFFFF,
    "ITFM_CTRL": 0x000F_FF31,
    "WDOG_ACQ": 0xFF_FFFF,
    "WDOG_EGO": 0xFF_FFFF,
    "WDOG_PASS2": 0xFF_FFFF,
}
STAGED = list(STAGED_MASK)


# Legal range of each staged field of section 4.3 that has one, as (smallest,
# largest). A frame whose set breaks any of them is dropped with BAD_CONFIG.
LEGAL_RANGE = {
    "n_s":        (128, 512),
    "n_l":        (32, 256),
    "n_tx":       (1, 3),
    "chirp_gap":  (16, 0xFF_FFFF),
    "sat_weight": (0, 0x8000),
    "cfar_rank":  (1, 24),
}
SIZE_FIELDS = ("n_s", "n_l", "n_tx")
BUFFER_FIELDS = ("cube_base0", "cube_base1", "cmap_base")
BUFFER_ALIGN = 256


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# =============================================================================
# Frame configuration
# =============================================================================
@dataclass
class Config:
    n_s: int = 512
    n_l: int = 256
    n_tx: int = 3
    rfft_scale: int = 0
    dfft_scale: int = 0
    cube_base0: int = 0
    cube_base1: int = 0
    cmap_base: int = 0
    chirp_gap: int = 0x10000
    max_missing: int = 16
    dc_shift: int = 0
    sat_thresh: int = 16
    sat_weight: int = 0
    cfar_rank: int = 18
    cfar_guard: int = 1
    cfar_os_alpha: int = 0x300
    cfar_ca_alpha: int = 0x300
    alias_margin: int = 0x80
    mount_x: int = 0
    mount_y: int = 0
    mount_yaw: int = 0
    can_max_age: int = 100_000_000
    ego_gate: int = 0x80
    dbs_vtol: int = 0x80
    dbs_atol: int = 0x100
    dbs_xtol: int = 0x148
    grid_decay: int = 0x40
    wdog_pass1: int = 0x40_0000
    vel_span: int = 0x20_7230
    range_bin: int = 0x199A
    itfm_ctrl: int = 0x000B_7021
    wdog_acq: int = 0x10_0000
    wdog_ego: int = 0x1_0000
    wdog_pass2: int = 0x40_0000
    # tables of the frame's bank
    range_window: list = field(default_factory=lambda: [0] * 512)
    doppler_window: list = field(default_factory=lambda: [0] * 256)
    calibration: list = field(default_factory=lambda: [(16384, 0)] * 12)

    # derived sizes
    @property
    def n_r(self):
        return next_pow2(self.n_s)

    @property
    def n_d(self):
        return next_pow2(self.n_l)

    @property
    def n_ch(self):
        return 4 * self.n_tx

    @property
    def n_l_even(self):
        return self.n_l + (self.n_l & 1)

    @property
    def groups(self):
        return -(-self.n_l // 16)

    @property
    def cube_bytes(self):
        return (self.n_r // 8) * self.groups * self.n_tx * 2048

    @property
    def cube_samples(self):
        return self.n_r * self.n_l * 4 * self.n_tx

    # BAD_CONFIG check
    def out_of_range(self):
        """Fields that break their legal range or alignment."""
        bad = [name for name, (low, high) in LEGAL_RANGE.items() if not low <= getattr(self, name) <= high]
        bad += [name for name in BUFFER_FIELDS if getattr(self, name) % BUFFER_ALIGN]
        return bad

    def valid(self):
        return not self.out_of_range()

    def sizes_valid(self):
        return not set(SIZE_FIELDS) & set(self.out_of_range())

    def copy(self, **changes):
        cfg = replace(self, **changes)
        cfg.range_window = list(self.range_window)
        cfg.doppler_window = list(self.doppler_window)
        cfg.calibration = list(self.calibration)
        for key, value in changes.items():
            setattr(cfg, key, value)
        return cfg

    # register image
    def to_regs(self):
        regs = {
            "FRAME_SIZE": (self.n_tx << 28) | (self.n_l << 16) | self.n_s,
            "FFT_SCALE": (self.dfft_scale << 16) | self.rfft_scale,
            "CUBE_BASE0_LO": self.cube_base0 & 0xFFFF_FFFF,
            "CUBE_BASE0_HI": self.cube_base0 >> 32,
            "CUBE_BASE1_LO": self.cube_base1 & 0xFFFF_FFFF,
            "CUBE_BASE1_HI": self.cube_base1 >> 32,
            "CMAP_BASE_LO": self.cmap_base & 0xFFFF_FFFF,
            "CMAP_BASE_HI": self.cmap_base >> 32,
            "CHIRP_GAP": self.chirp_gap,
            "MAX_MISSING": self.max_missing,
            "DC_CTRL": self.dc_shift,
            "SAT_CTRL": (self.sat_weight << 16) | self.sat_thresh,
            "CFAR_CTRL": (self.cfar_guard << 8) | self.cfar_rank,
            "CFAR_ALPHA": (self.cfar_ca_alpha << 16) | self.cfar_os_alpha,
            "ALIAS_MARGIN": self.alias_margin,
            "MOUNT_POS": ((self.mount_y & 0xFFFF) << 16) | (self.mount_x & 0xFFFF),
            "MOUNT_YAW": self.mount_yaw,
            "CAN_MAX_AGE": self.can_max_age,
            "EGO_GATE": self.ego_gate,
            "DBS_TOL": (self.dbs_atol << 16) | self.dbs_vtol,
            "DBS_XTOL": self.dbs_xtol,
            "GRID_DECAY": self.grid_decay,
            "WDOG_PASS1": self.wdog_pass1,
            "VEL_SPAN": self.vel_span,
            "RANGE_BIN": self.range_bin,
            "ITFM_CTRL": self.itfm_ctrl,
            "WDOG_ACQ": self.wdog_acq,
            "WDOG_EGO": self.wdog_ego,
            "WDOG_PASS2": self.wdog_pass2,
        }
        return regs

    @classmethod
    def from_regs(cls, regs, tables=None):
        g = lambda name: regs.get(name, RESET[name])  # noqa: E731
        fs = g("FFT_SCALE")
        cfg = cls(
            n_s=g("FRAME_SIZE") & 0x3FF,
            n_l=(g("FRAME_SIZE") >> 16) & 0x1FF,
            n_tx=(g("FRAME_SIZE") >> 28) & 0x3,
            rfft_scale=fs & 0x1FF,
            dfft_scale=(fs >> 16) & 0xFF,
            cube_base0=((g("CUBE_BASE0_HI") & 0xFF) << 32) | g("CUBE_BASE0_LO"),
            cube_base1=((g("CUBE_BASE1_HI") & 0xFF) << 32) | g("CUBE_BASE1_LO"),
            cmap_base=((g("CMAP_BASE_HI") & 0xFF) << 32) | g("CMAP_BASE_LO"),
            chirp_gap=g("CHIRP_GAP") & 0xFF_FFFF,
            max_missing=g("MAX_MISSING") & 0x3FF,
            dc_shift=g("DC_CTRL") & 0xF,
            sat_thresh=g("SAT_CTRL") & 0x3FF,
            sat_weight=(g("SAT_CTRL") >> 16) & 0xFFFF,
            cfar_rank=g("CFAR_CTRL") & 0x1F,
            cfar_guard=(g("CFAR_CTRL") >> 8) & 0x3,
            cfar_os_alpha=g("CFAR_ALPHA") & 0xFFFF,
            cfar_ca_alpha=(g("CFAR_ALPHA") >> 16) & 0xFFFF,
            alias_margin=g("ALIAS_MARGIN") & 0xFFFF,
            mount_x=s16(g("MOUNT_POS")),
            mount_y=s16(g("MOUNT_POS") >> 16),
            mount_yaw=g("MOUNT_YAW") & 0xFFFF,
            can_max_age=g("CAN_MAX_AGE"),
            ego_gate=g("EGO_GATE") & 0xFFFF,
            dbs_vtol=g("DBS_TOL") & 0xFFFF,
            dbs_atol=(g("DBS_TOL") >> 16) & 0xFFFF,
            dbs_xtol=g("DBS_XTOL") & 0xFFFF,
            grid_decay=g("GRID_DECAY") & 0xFFFF,
            wdog_pass1=g("WDOG_PASS1") & 0xFF_FFFF,
            vel_span=g("VEL_SPAN") & 0xFF_FFFF,
            range_bin=g("RANGE_BIN") & 0xFFFF,
            itfm_ctrl=g("ITFM_CTRL") & 0x000F_FF31,
            wdog_acq=g("WDOG_ACQ") & 0xFF_FFFF,
            wdog_ego=g("WDOG_EGO") & 0xFF_FFFF,
            wdog_pass2=g("WDOG_PASS2") & 0xFF_FFFF,
        )
        if tables is not None:
            cfg.range_window = list(tables["RANGE_WINDOW"])
            cfg.doppler_window = list(tables["DOPPLER_WINDOW"])
            cfg.calibration = list(tables["CALIBRATION"])
        return cfg


def config_fields():
    return [f.name for f in fields(Config)]
