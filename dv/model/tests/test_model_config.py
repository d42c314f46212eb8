# =============================================================================
# test_model_config.py : BAD_CONFIG drops at the frame start
# =============================================================================

import numpy as np
import pytest

from dv.model import ingest as ing
from dv.model.config import REG
from dv.model.records import Descriptor
from dv.model.top import CTRL_COMMIT, CTRL_ENABLE, CTRL_RING_SETUP, OKAY, TopModel

ZERO_BEAT = np.zeros((4, 2), dtype=np.int64)
# Chirp starts are further apart than the legal set's CHIRP_GAP, so that each
# ends the frame before it
START_SPACING = 5000


def time_of(cycle):
    return 1_000_000 + 3 * cycle


def frame_size(n_s, n_l, n_tx):
    return (n_tx << 28) | (n_l << 16) | n_s


# Legal set every case starts from
LEGAL = {
    "FRAME_SIZE":    frame_size(128, 32, 1),
    "CUBE_BASE0_LO": 0x0100_0000,
    "CUBE_BASE1_LO": 0x0200_0000,
    "CMAP_BASE_LO":  0x0300_0000,
    "CHIRP_GAP":     4000,
}

# =============================================================================
# Legal ranges of the staged fields
# =============================================================================
# Register, value written, and the field that makes the set out of range (None
# for a legal set). Every range is taken at both edges from both sides. Fields
# without a stated range are taken at the ends of their bits and stay legal,
# and bits outside the listed fields are not held.
BOUNDARIES = [
    # FRAME_SIZE.N_S, 128 to 512
    ("FRAME_SIZE",    frame_size(127, 32, 1),              "n_s"),
    ("FRAME_SIZE",    frame_size(128, 32, 1),              None),
    ("FRAME_SIZE",    frame_size(512, 32, 1),              None),
    ("FRAME_SIZE",    frame_size(513, 32, 1),              "n_s"),
    ("FRAME_SIZE",    frame_size(0, 32, 1),                "n_s"),
    ("FRAME_SIZE",    frame_size(1023, 32, 1),             "n_s"),
    # FRAME_SIZE.N_L, 32 to 256
    ("FRAME_SIZE",    frame_size(128, 31, 1),              "n_l"),
    ("FRAME_SIZE",    frame_size(128, 256, 1),             None),
    ("FRAME_SIZE",    frame_size(128, 257, 1),             "n_l"),
    ("FRAME_SIZE",    frame_size(128, 0, 1),               "n_l"),
    ("FRAME_SIZE",    frame_size(128, 511, 1),             "n_l"),
    # FRAME_SIZE.N_TX, 1 to 3
    ("FRAME_SIZE",    frame_size(128, 32, 0),              "n_tx"),
    ("FRAME_SIZE",    frame_size(512, 256, 3),             None),
    ("FRAME_SIZE",    0xC000_8000 | frame_size(128, 32, 1), None),
    # CUBE_BASE0, 256-byte aligned
    ("CUBE_BASE0_LO", 0x0100_0001,                         "cube_base0"),
    ("CUBE_BASE0_LO", 0x0100_0080,                         "cube_base0"),
    ("CUBE_BASE0_LO", 0x0100_00FF,                         "cube_base0"),
    ("CUBE_BASE0_LO", 0x0100_0100,                         None),
    ("CUBE_BASE0_LO", 0xFFFF_FF00,                         None),
    ("CUBE_BASE0_LO", 0,                                   None),
    ("CUBE_BASE0_HI", 0xFFFF_FFFF,                         None),
    # CUBE_BASE1, 256-byte aligned
    ("CUBE_BASE1_LO", 0x0200_0001,                         "cube_base1"),
    ("CUBE_BASE1_LO", 0x0200_0080,                         "cube_base1"),
    ("CUBE_BASE1_LO", 0xFFFF_FFFF,                         "cube_base1"),
    ("CUBE_BASE1_LO", 0xFFFF_FF00,                         None),
    ("CUBE_BASE1_HI", 0xFF,                                None),
    # CMAP_BASE, 256-byte aligned
    ("CMAP_BASE_LO",  0x0300_0001,                         "cmap_base"),
    ("CMAP_BASE_LO",  0x0300_0040,                         "cmap_base"),
    ("CMAP_BASE_LO",  0x0300_00FF,                         "cmap_base"),
    ("CMAP_BASE_LO",  0x0300_0100,                         None),
    ("CMAP_BASE_HI",  0xFF,                                None),
    # CHIRP_GAP, at least 16
    ("CHIRP_GAP",     15,                                  "chirp_gap"),
    ("CHIRP_GAP",     16,                                  None),
    ("CHIRP_GAP",     0,                                   "chirp_gap"),
    ("CHIRP_GAP",     0xFF_FFFF,                           None),
    ("CHIRP_GAP",     0xFF00_000F,                         "chirp_gap"),
    # SAT_CTRL.WEIGHT, at most 0x8000
    ("SAT_CTRL",      0x8000_0010,                         None),
    ("SAT_CTRL",      0x8001_0010,                         "sat_weight"),
    ("SAT_CTRL",      0xFFFF_03FF,                         "sat_weight"),
    ("SAT_CTRL",      0x0000_03FF,                         None),
    # CFAR_CTRL.RANK, 1 to 24, beside GUARD at 0 and 3
    ("CFAR_CTRL",     0x0000_0000,                         "cfar_rank"),
    ("CFAR_CTRL",     0x0000_0001,                         None),
    ("CFAR_CTRL",     0x0000_0318,                         None),
    ("CFAR_CTRL",     0x0000_0319,                         "cfar_rank"),
    ("CFAR_CTRL",     0x0000_031F,                         "cfar_rank"),
    ("CFAR_CTRL",     0xFFFF_FCF8,                         None),
    # fields without a stated range
    ("FFT_SCALE",     0xFFFF_FFFF,                         None),
    ("MAX_MISSING",   0,                                   None),
    ("MAX_MISSING",   0x3FF,                               None),
    ("DC_CTRL",       0xF,                                 None),
    ("CFAR_ALPHA",    0xFFFF_FFFF,                         None),
    ("ALIAS_MARGIN",  0,                                   None),
    ("MOUNT_POS",     0x8000_8000,                         None),
    ("MOUNT_YAW",     0xFFFF,                              None),
    ("CAN_MAX_AGE",   0,                                   None),
    ("EGO_GATE",      0,                                   None),
    ("DBS_TOL",       0,                                   None),
    ("DBS_XTOL",      0xFFFF,                              None),
    ("GRID_DECAY",    0xFFFF,                              None),
    ("WDOG_ACQ",      0,                                   None),
    ("WDOG_PASS1",    0,                                   None),
    ("WDOG_EGO",      0,                                   None),
    ("WDOG_PASS2",    0xFF_FFFF,                           None),
    ("VEL_SPAN",      0,                                   None),
    ("RANGE_BIN",     0,                                   None),
    ("ITFM_CTRL",     0,                                   None),
    ("ITFM_CTRL",     0xFFFF_FFFF,                         None),
]


# =============================================================================
# Helpers
# =============================================================================
def make_model(writes, descriptors=8, commit=True):
    model = TopModel(time_of)
    for name, value in writes:
        assert model.reg_write(0, REG[name], value) == OKAY
    model.reg_write(0, REG["RING_BASE_LO"], 0x10000)
    model.reg_write(0, REG["RING_SIZE"], 32)
    model.reg_write(0, REG["CTRL"], CTRL_RING_SETUP)
    for i in range(32):
        model.set_descriptor(i, Descriptor(True, 0x100000, 0x200000, 0x300000, 64))
    if descriptors:
        model.reg_write(0, REG["RING_DOORBELL"], descriptors)
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | (CTRL_COMMIT if commit else 0))
    return model


def chirp_start(model, loop=0, tx=0, after=START_SPACING):
    """One chirp-start beat after the last one; the frame it began, if any."""
    cycle = (model.ingest.last_start or 0) + after
    before = len(model.frames)
    model.beat(cycle, ing.tuser_pack(1, tx, loop), ZERO_BEAT)
    return model.frames[-1] if len(model.frames) > before else None


def outcome(frame):
    if frame is None:
        return "no frame"
    if frame.drop == ing.DROP_BAD_CONFIG:
        return "BAD_CONFIG"
    return "acquiring" if frame.acquiring and frame.drop == ing.DROP_NONE else f"drop {frame.drop}"


def commit(model, name=None, value=None):
    if name is not None:
        assert model.reg_write(0, REG[name], value) == OKAY
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)


# =============================================================================
# Tests
# =============================================================================
@pytest.mark.parametrize("name,value,field", BOUNDARIES,
                         ids=[f"{n}_{v:x}" for n, v, _ in BOUNDARIES])
def test_boundary(name, value, field):
    model = make_model(list(LEGAL.items()) + [(name, value)])
    frame = chirp_start(model)
    if field is None:
        assert outcome(frame) == "acquiring", frame.bad_fields
        return
    assert outcome(frame) == "BAD_CONFIG"
    assert frame.bad_fields == [field]

    # record of a drop at the start: no counts, no T_LAST, start kept
    rec = frame.expect_record(with_pass1=False)
    assert (rec.dropped, rec.reason, rec.stage, rec.start_kept) == (1, ing.DROP_BAD_CONFIG, 0, 1)
    assert rec.t_last == 0 and rec.t_start == time_of(frame.start_cycle)
    assert not rec.unknown and rec.quality_unknown == 0 and rec.quality == 0
    assert (rec.missing, rec.crc, rec.short_long, rec.duplicate, rec.sat_rx) == (0, 0, 0, 0, 0)
    assert frame.desc_index == 0 and model.drop_count == 1


def test_set_is_checked_at_the_frame_start_that_takes_it():
    model = make_model(list(LEGAL.items()))
    assert outcome(chirp_start(model)) == "acquiring"

    # staged without COMMIT: the next frame keeps the previous set
    assert model.reg_write(0, REG["CFAR_CTRL"], 0x100) == OKAY
    frame = chirp_start(model)
    assert outcome(frame) == "acquiring" and frame.cfg.cfar_rank == 18

    # committed: dropped, and every frame after it until a legal set is committed
    commit(model)
    assert outcome(chirp_start(model)) == "BAD_CONFIG"
    assert outcome(chirp_start(model)) == "BAD_CONFIG"
    commit(model, "CFAR_CTRL", 0x101)
    frame = chirp_start(model)
    assert outcome(frame) == "acquiring" and frame.cfg.cfar_rank == 1


def test_reset_set_before_the_first_commit():
    model = make_model(list(LEGAL.items()) + [("SAT_CTRL", 0x8001_0000)], commit=False)
    frame = chirp_start(model)
    assert outcome(frame) == "acquiring"
    assert (frame.cfg.n_s, frame.cfg.n_l, frame.cfg.n_tx, frame.cfg.sat_weight) == (512, 256, 3, 0)
    commit(model)
    assert outcome(chirp_start(model, after=0x10000 + START_SPACING)) == "BAD_CONFIG"


def test_bad_config_ahead_of_no_descriptor():
    """BAD_CONFIG is decided before the descriptor count, and past 16 waiting
    records a drop is counted as NO_DESCRIPTOR whatever its reason."""
    model = make_model(list(LEGAL.items()) + [("CMAP_BASE_LO", 0x80)], descriptors=0)
    frames = [chirp_start(model) for _ in range(18)]
    assert [f.drop for f in frames[:16]] == [ing.DROP_BAD_CONFIG] * 16
    assert all(f.counted and f.drop == ing.DROP_NO_DESCRIPTOR for f in frames[16:])
    assert model.drop_count == 18


def test_out_of_range_index_begins_a_frame_only_for_bad_sizes():
    # sizes legal, rank not: the index waits as a duplicate of the next frame
    model = make_model(list(LEGAL.items()) + [("CFAR_CTRL", 0x119)])
    assert chirp_start(model, loop=40) is None
    assert outcome(chirp_start(model)) == "BAD_CONFIG"

    # N_L out of range: the same index begins a frame, which is dropped
    model = make_model(list(LEGAL.items()) + [("FRAME_SIZE", frame_size(128, 31, 1))])
    frame = chirp_start(model, loop=31)
    assert outcome(frame) == "BAD_CONFIG" and frame.bad_fields == ["n_l"]
