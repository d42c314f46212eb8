# =============================================================================
# test_model_frames.py : frame delimiting, chirp checks and records
# =============================================================================

import numpy as np
import pytest

from dv.model import ingest as ing
from dv.model.config import REG, Config
from dv.model.records import Descriptor
from dv.model.top import (CTRL_COMMIT, CTRL_ENABLE, CTRL_RING_SETUP, OKAY, SLVERR, WRITE_SLACK, TopModel,
                          staged_writes)
from dv.model.cube import rfft_frame
from dv.scene.impair import interference_burst
from dv.scene.scene import Scene, quantize
from dv.scene.objects import point
from dv.scene.stream import Defects, Stream, chirp_period


def time_of(cycle):
    return 1_000_000 + 3 * cycle


def make_model(cfg, descriptors=8):
    model = TopModel(time_of)
    for addr, value in staged_writes(cfg):
        assert model.reg_write(0, addr, value) == OKAY
    model.reg_write(0, REG["RING_BASE_LO"], 0x10000)
    model.reg_write(0, REG["RING_SIZE"], 16)
    model.reg_write(0, REG["CTRL"], CTRL_RING_SETUP)
    for i in range(descriptors):
        model.set_descriptor(i, Descriptor(True, 0x100000, 0x200000, 0x300000, 64))
    model.reg_write(0, REG["RING_DOORBELL"], descriptors)
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    return model


def small_cfg(**kw):
    cfg = Config(n_s=128, n_l=32, n_tx=2, rfft_scale=0x1FF, dfft_scale=0xFF, chirp_gap=2000, max_missing=8)
    cfg.range_window = [16384] * 512
    cfg.doppler_window = [16384] * 256
    for key, value in kw.items():
        setattr(cfg, key, value)
    return cfg


def samples_for(cfg, seed=3):
    scene = Scene(seed=seed, noise_rms=20.0)
    scene.add(point(12.0, 3.0))
    return quantize(scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx))     # [l, t, rx, n, 2]


def run(model, stream, end_idle=5000):
    cycles, tusers, data = stream.arrays()
    for c, u, d in zip(cycles, tusers, data):
        model.beat(int(c), int(u), d)
    model.finish(int(cycles[-1]) + end_idle)
    return model.frames


def one_frame(defects=None, cfg=None, **kw):
    cfg = cfg or small_cfg(**kw)
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), defects)
    return model, run(model, stream), samples, stream


def test_clean_frame():
    model, frames, samples, stream = one_frame()
    assert len(frames) == 1
    f = frames[0]
    assert f.kept and f.end_kind == "last"
    assert f.received[:32].all() and f.missing == 0 and f.quality == 0
    assert np.array_equal(f.samples_re[:32], samples[..., 0])
    assert f.t_start == time_of(stream.cycles[0])
    assert f.t_last == time_of(stream.cycles[-1])
    rec = f.expect_record(with_pass1=False)
    assert rec.dropped == 0 and rec.seq == 0


def test_lost_first_and_last():
    _, frames, _, _ = one_frame(Defects(lose_first=1, lose_last=1))
    f = frames[0]
    assert f.missing == 2 and f.kept and f.end_kind == "gap"
    assert not f.received[0, 0] and not f.received[31, 1]


def test_missing_above_limit_drops():
    missing = {(l, 0) for l in range(3, 13)}
    _, frames, _, _ = one_frame(Defects(missing=missing))
    assert frames[0].drop == ing.DROP_MISSING and frames[0].missing == 10


def loud_samples(cfg, seed=5):
    """A point loud enough to saturate an unscaled range FFT, with bursts in loops 2 and 9."""
    scene = Scene(seed=seed, noise_rms=20.0)
    scene.add(point(12.0, 3.0))
    scene.amplitude = 2000.0
    raw = scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
    interference_burst(raw, 2, 0, 1, 30, 16, 20000.0)
    interference_burst(raw, 9, 1, 3, 70, 24, 20000.0)
    return quantize(raw)


def loud_frame(max_missing, missing=frozenset(), overflow_at=None):
    cfg = small_cfg(rfft_scale=0, max_missing=max_missing, itfm_ctrl=0x0008_6021)
    model = make_model(cfg)
    if overflow_at is not None:
        model.overflow_at = {0: overflow_at}.get
    samples = loud_samples(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), Defects(missing=set(missing)))
    return run(model, stream)[0], stream


def test_missing_drop_carries_range_and_burst_counts():
    """A frame dropped with MISSING at its end reports the RFFT_SAT and
    ITFM_BURSTS of all its chirps, as the same frame kept does."""
    kept, _ = loud_frame(1, {(6, 1)})
    dropped, _ = loud_frame(0, {(6, 1)})
    assert kept.kept and dropped.drop == ing.DROP_MISSING
    want = kept.expect_record(with_pass1=False)
    rec = dropped.expect_record(with_pass1=False)
    assert want.rfft_sat > 0 and want.itfm_bursts > 0
    assert not {"rfft_sat", "itfm_bursts"} & rec.unknown
    assert (rec.rfft_sat, rec.itfm_bursts) == (want.rfft_sat, want.itfm_bursts)
    bits = (1 << ing.Q_RFFT_SAT) | (1 << ing.Q_INTERFERENCE)
    assert rec.quality & bits == bits and not rec.quality_unknown & bits


def test_overflow_drop_counts_chirps_closed_before_it():
    """An INPUT_OVERFLOW drop at a known cycle counts the chirps closed before
    it; the chirp open at the drop and every later one are left out."""
    _, stream = loud_frame(0)
    starts = [c for c, u in zip(stream.cycles, stream.tusers) if u & ing.TUSER_START]
    # in the middle of position 24 (loop 12, TX 0), which closes position 23
    frame, _ = loud_frame(0, overflow_at=starts[24] + 40)
    assert frame.drop == ing.DROP_INPUT_OVERFLOW and frame.end_kind == "drop"
    assert frame.t_last == time_of(starts[24] + 40)
    rec = frame.expect_record(with_pass1=False)
    assert not {"rfft_sat", "itfm_bursts", "t_last"} & rec.unknown

    cfg = frame.cfg
    full, _ = loud_frame(0)
    re = full.samples_re.copy()
    im = full.samples_im.copy()
    for pos in range(24, cfg.n_l * cfg.n_tx):
        re[pos // cfg.n_tx, pos % cfg.n_tx] = 0
        im[pos // cfg.n_tx, pos % cfg.n_tx] = 0
    _, _, closed = rfft_frame(cfg, re, im)
    assert 0 < closed < full.rfft_sat()
    assert rec.rfft_sat == closed
    # the burst in loop 9 is in a closed chirp, and none is later
    assert rec.itfm_bursts == full.itfm_bursts > 0


def test_duplicate_backward_short_long_crc():
    d = Defects(duplicate={(2, 1)}, backward={(5, 0): (3, 1)}, short={(7, 0): 100}, long={(8, 1): 140},
                crc={(9, 0): 50})
    _, frames, samples, _ = one_frame(d)
    f = frames[0]
    assert f.duplicate == 2 and f.short_long == 2 and f.crc == 1 and f.missing == 0
    for l, t in [(7, 0), (8, 1), (9, 0)]:
        assert not f.samples_re[l, t].any()
    assert np.array_equal(f.samples_re[2, 1], samples[2, 1, ..., 0])
    bits = (1 << ing.Q_DUPLICATE) | (1 << ing.Q_SHORT_LONG) | (1 << ing.Q_CRC)
    assert f.quality == bits


def test_long_last_chirp_not_counted():
    _, frames, _, _ = one_frame(Defects(long={(31, 1): 150}))
    assert frames[0].short_long == 0 and frames[0].kept


def test_repeat_last_counts_for_next_frame():
    cfg = small_cfg()
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), Defects(repeat_last=True))
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    frames = run(model, stream)
    assert len(frames) == 2
    assert frames[0].duplicate == 0 and frames[1].duplicate == 1
    assert [f.seq for f in frames] == [0, 1]


def test_restart_on_loop_zero():
    cfg = small_cfg()
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), Defects(lose_last=5))
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    frames = run(model, stream)
    assert frames[0].end_kind == "restart" and frames[0].missing == 5
    assert frames[1].kept and frames[1].missing == 0


def test_dc_removal_recursion():
    cfg = small_cfg(dc_shift=4)
    model, frames, samples, _ = one_frame(cfg=cfg)
    f = frames[0]
    acc = np.zeros((4, 2), dtype=np.int64)
    for l in range(cfg.n_l):
        for t in range(cfg.n_tx):
            for n in range(cfg.n_s):
                x = samples[l, t, :, n, :]
                est = acc >> 4
                y = np.clip(x - est, -32768, 32767)
                acc = acc + x - est
                assert np.array_equal(f.samples_re[l, t, :, n], y[:, 0])
                assert np.array_equal(f.samples_im[l, t, :, n], y[:, 1])


def dc_reference(frames_samples, shifts):
    """Expected DC-removed samples of frames acquired back to back, with the
    estimators cleared wherever K differs from the previous frame's."""
    acc = np.zeros((4, 2), dtype=np.int64)
    previous = None
    out = []
    for samples, k in zip(frames_samples, shifts):
        if k != previous:
            acc = np.zeros((4, 2), dtype=np.int64)
        previous = k
        y = np.array(samples)
        n_l, n_tx, _, n_s, _ = samples.shape
        for l in range(n_l):
            for t in range(n_tx):
                for n in range(n_s):
                    if k == 0:
                        continue
                    x = samples[l, t, :, n, :]
                    est = acc >> k
                    y[l, t, :, n, :] = np.clip(x - est, -32768, 32767)
                    acc = acc + x - est
        out.append(y)
    return out


def run_with_writes(model, stream, writes, end_idle=5000):
    """Beats and register writes in cycle order; writes is [(cycle, addr, value)]."""
    cycles, tusers, data = stream.arrays()
    pending = sorted(writes, key=lambda w: w[0])
    for c, u, d in zip(cycles, tusers, data):
        while pending and pending[0][0] <= c:
            apply_write(model, *pending.pop(0))
        model.beat(int(c), int(u), d)
    for write in pending:
        apply_write(model, *write)
    model.finish(int(cycles[-1]) + end_idle)
    return model.frames


def apply_write(model, cycle, addr, value):
    if addr == REG["CTRL"] and value & CTRL_RING_SETUP:
        model.set_quiet()
    assert model.reg_write(cycle, addr, value) == OKAY


def dc_frames(shifts, offset=1500, soft_reset_before=None):
    """Frames with a DC offset, DC_CTRL.SHIFT staged before each frame."""
    cfg = small_cfg(dc_shift=shifts[0])
    model = make_model(cfg)
    stream = Stream()
    writes = []
    inputs = []
    for index, k in enumerate(shifts):
        if index:
            stream.idle(3000)
            if index == soft_reset_before:
                writes.append((stream.cycle - 2000, REG["CTRL"], 1 << 2))
                writes.append((stream.cycle - 1500, REG["CTRL"], CTRL_RING_SETUP))
                writes.append((stream.cycle - 1400, REG["RING_DOORBELL"], 8))
            writes.append((stream.cycle - 1000, REG["DC_CTRL"], k))
            writes.append((stream.cycle - 900, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT))
        samples = samples_for(cfg, seed=10 + index) + offset
        inputs.append(samples)
        stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    frames = run_with_writes(model, stream, writes)
    return frames, inputs


def check_dc(frames, inputs, shifts, resets=()):
    assert len(frames) == len(inputs)
    assert all(f.kept for f in frames)
    expected = []
    for start in sorted({0, *resets, len(inputs)})[:-1]:
        stop = min([r for r in resets if r > start] + [len(inputs)])
        expected += dc_reference(inputs[start:stop], shifts[start:stop])
    for f, y, k in zip(frames, expected, shifts):
        assert f.cfg.dc_shift == k
        assert np.array_equal(f.samples_re[:32], y[..., 0]), f"frame {f.seq}"
        assert np.array_equal(f.samples_im[:32], y[..., 1]), f"frame {f.seq}"


def test_dc_estimate_carries_over_same_shift():
    shifts = [4, 4, 4]
    frames, inputs = dc_frames(shifts)
    check_dc(frames, inputs, shifts)
    # the first beat of a carried frame already has the offset removed
    first_removed = inputs[2][0, 0, :, 0, 0] - frames[2].samples_re[0, 0, :, 0]
    assert np.all(first_removed > 500)
    assert np.array_equal(frames[0].samples_re[0, 0, :, 0], inputs[0][0, 0, :, 0, 0])


def test_dc_estimate_cleared_on_shift_change():
    shifts = [4, 5, 5, 0, 5, 5]
    frames, inputs = dc_frames(shifts)
    check_dc(frames, inputs, shifts)
    assert np.array_equal(frames[3].samples_re[:32], inputs[3][..., 0])


def test_dc_estimate_cleared_by_soft_reset():
    shifts = [4, 4, 4]
    frames, inputs = dc_frames(shifts, soft_reset_before=2)
    assert [f.seq for f in frames] == [0, 1, 0]
    check_dc(frames, inputs, shifts, resets=(2,))


@pytest.mark.parametrize("dropped_k", [6, 4])
def test_dc_shift_of_dropped_frame_start_counts(dropped_k):
    """A frame dropped at its start takes K too: a change there clears, the same K carries."""
    cfg = small_cfg(dc_shift=4)
    model = make_model(cfg, descriptors=1)
    stream = Stream()
    inputs = [samples_for(cfg, seed=20 + i) + 1500 for i in range(3)]
    writes = []
    stream.frame(inputs[0], cfg.n_tx, chirp_period(cfg.n_s))
    stream.idle(3000)
    # no descriptor: dropped at its start
    writes.append((stream.cycle - 1000, REG["DC_CTRL"], dropped_k))
    writes.append((stream.cycle - 900, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT))
    stream.frame(inputs[1], cfg.n_tx, chirp_period(cfg.n_s))
    stream.idle(3000)
    writes.append((stream.cycle - 1000, REG["DC_CTRL"], 4))
    writes.append((stream.cycle - 900, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT))
    writes.append((stream.cycle - 800, REG["RING_DOORBELL"], 2))
    stream.frame(inputs[2], cfg.n_tx, chirp_period(cfg.n_s))
    frames = run_with_writes(model, stream, writes)
    assert [f.drop for f in frames] == [0, ing.DROP_NO_DESCRIPTOR, 0]
    assert frames[1].cfg.dc_shift == dropped_k
    carried = dc_reference([inputs[0], inputs[2]], [4, 4])[1]
    cleared = dc_reference([inputs[2]], [4])[0]
    assert not np.array_equal(carried, cleared)
    want = carried if dropped_k == 4 else cleared
    assert np.array_equal(frames[2].samples_re[:32], want[..., 0])
    assert np.array_equal(frames[2].samples_im[:32], want[..., 1])


def test_saturation_weighting():
    # mitigation off, which would also flag the clipped samples as a burst
    cfg = small_cfg(sat_thresh=3, sat_weight=0x4000, itfm_ctrl=0x000B_6020)
    samples = samples_for(cfg)
    samples[4, 0, 2, :10, 0] = 32767
    model = make_model(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    f = run(model, stream)[0]
    assert f.sat_rx == 1 and f.quality == 1 << ing.Q_SATURATION
    x = samples[4, 0, 2, :, 0]
    assert np.array_equal(f.samples_re[4, 0, 2], np.clip((x * 0x4000 + (1 << 14)) >> 15, -32768, 32767))


def test_bad_config_and_no_descriptor():
    cfg = small_cfg(n_s=100)
    model = make_model(cfg, descriptors=1)
    samples = samples_for(small_cfg())
    stream = Stream()
    stream.frame(samples, 2, chirp_period(128))
    frames = run(model, stream)
    assert frames[0].drop == ing.DROP_BAD_CONFIG and not frames[0].acquiring
    # the rest of the radar frame is discarded, so one record only
    assert len(frames) == 1

    model = make_model(small_cfg(), descriptors=1)
    stream = Stream()
    for _ in range(3):
        stream.frame(samples, 2, chirp_period(128))
    frames = run(model, stream)
    assert [f.drop for f in frames] == [0, ing.DROP_NO_DESCRIPTOR, ing.DROP_NO_DESCRIPTOR]
    assert frames[1].desc_index is None


def test_staged_write_refused_while_commit_pending():
    model = TopModel(time_of)
    assert model.reg_write(0, REG["CTRL"], CTRL_COMMIT) == OKAY
    assert model.reg_write(1, REG["FRAME_SIZE"], 0x1020_0080) == SLVERR
    assert model.reg_read(REG["FRAME_SIZE"]) == 0x3100_0200
    assert model.reg_read(REG["IRQ_STATUS"]) == 1 << 5


def test_record_body_layout():
    _, frames, _, _ = one_frame(Defects(crc={(3, 0): 2}))
    rec = frames[0].expect_record(with_pass1=False)
    body = rec.body()
    assert len(body) == 64
    assert int.from_bytes(body[0:4], "little") == rec.seq
    assert int.from_bytes(body[36:40], "little") == (1 << 10)
    assert rec.word0() == 2


@pytest.mark.parametrize("n_s,n_l,n_tx", [(128, 32, 1), (200, 33, 3)])
def test_cube_and_pass1_run(n_s, n_l, n_tx):
    cfg = small_cfg(n_s=n_s, n_l=n_l, n_tx=n_tx)
    _, frames, _, _ = one_frame(cfg=cfg)
    f = frames[0]
    bursts = f.expect_cube(0x4000_0000)
    n_bursts = (cfg.n_r // 8) * (cfg.n_l_even // 2) * n_tx
    assert len(bursts) == n_bursts
    p1 = f.expect_pass1()
    assert p1.words.shape == (cfg.n_r, cfg.n_d)
    assert p1.det_count >= 1


def test_full_frame_pass2_record():
    cfg = small_cfg(n_s=128, n_l=32, n_tx=3, cfar_os_alpha=0x400, cfar_ca_alpha=0x400)
    model = make_model(cfg)
    model.reg_write(10, REG["CAN_SPEED_TS_LO"], time_of(10))
    model.reg_write(11, REG["CAN_SPEED"], 12 << 16)
    model.reg_write(12, REG["CAN_YAW_TS_LO"], time_of(12))
    model.reg_write(13, REG["CAN_YAW"], 0)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    frames = run(model, stream)
    model.expect_pass2()
    rec = frames[0].expect_record()
    assert not rec.unknown
    assert rec.ego_health & 1 and rec.ego_speed == pytest.approx(12 << 16, abs=8)
    out = frames[0]._expect["pass2"]
    assert out["grid"].shape == (256, 256)
    assert out["map"].image.shape == (cfg.n_r, 600)


def test_zero_zero_twice_is_one_frame():
    cfg = small_cfg()
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), Defects(duplicate={(0, 0)}))
    frames = run(model, stream)
    assert len(frames) == 1 and frames[0].kept
    assert frames[0].duplicate == 1 and frames[0].missing == 0


def test_out_of_range_index_counts_for_next_frame():
    cfg = small_cfg()
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.chirp(40, 0, samples[0, 0], period=chirp_period(cfg.n_s))
    stream.chirp(0, 3, samples[0, 0], period=chirp_period(cfg.n_s))
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s))
    frames = run(model, stream)
    assert len(frames) == 1 and frames[0].kept
    assert frames[0].duplicate == 2 and frames[0].missing == 0


def test_out_of_range_with_bad_staged_set_begins_a_frame():
    cfg = small_cfg(n_s=100)
    model = make_model(cfg)
    samples = samples_for(small_cfg())
    stream = Stream()
    stream.chirp(40, 0, samples[0, 0], period=chirp_period(128))
    frames = run(model, stream)
    assert len(frames) == 1 and frames[0].drop == ing.DROP_BAD_CONFIG


def test_repeat_of_last_index_until_another_index():
    cfg = small_cfg()
    model = make_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    period = chirp_period(cfg.n_s)
    stream.frame(samples, cfg.n_tx, period)
    for _ in range(3):
        stream.chirp(31, 1, samples[31, 1], period=period)
    stream.frame(samples, cfg.n_tx, period)
    frames = run(model, stream)
    assert [f.kept for f in frames] == [True, True]
    assert frames[0].duplicate == 0 and frames[1].duplicate == 3


def test_drop_at_start_has_zero_counts_and_discards_the_radar_frame():
    """A radar frame whose start is dropped costs one record, with no counts."""
    cfg = small_cfg()
    model = make_model(cfg, descriptors=0)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, chirp_period(cfg.n_s), Defects(duplicate={(3, 1)}, missing={(5, 0)}))
    frames = run(model, stream)
    assert len(frames) == 1 and frames[0].drop == ing.DROP_NO_DESCRIPTOR
    rec = frames[0].expect_record(with_pass1=False)
    assert rec.t_last == 0 and rec.duplicate == 0 and rec.missing == 0 and rec.start_kept == 1


def test_records_past_sixteen_are_counted():
    cfg = small_cfg()
    model = make_model(cfg, descriptors=0)
    samples = samples_for(cfg)
    stream = Stream()
    for _ in range(20):
        stream.chirp(0, 0, samples[0, 0], period=chirp_period(cfg.n_s))
        stream.chirp(31, 1, samples[31, 1], period=chirp_period(cfg.n_s))
    frames = run(model, stream)
    assert len(frames) == 20
    assert [f.counted for f in frames] == [False] * 16 + [True] * 4
    rec = frames[17].expect_record(with_pass1=False)
    assert rec.start_kept == 0 and rec.t_start == 0 and rec.reason == ing.DROP_NO_DESCRIPTOR
    # queued records take descriptors in order, the counted ones too
    model.reg_write(10**7, REG["RING_DOORBELL"], 16)
    assert [f.desc_index for f in frames[:16]] == list(range(16))
    assert [f.seq for f in model.queue] == [f.seq for f in frames[16:]]


def start_drops_behind_kept(record_cycle):
    """A kept frame, then 17 frames dropped with BAD_CONFIG that take descriptors at once."""
    cfg = small_cfg()
    model = TopModel(time_of, record_cycle=record_cycle)
    for addr, value in staged_writes(cfg):
        assert model.reg_write(0, addr, value) == OKAY
    model.reg_write(0, REG["RING_BASE_LO"], 0x10000)
    model.reg_write(0, REG["RING_SIZE"], 32)
    model.reg_write(0, REG["CTRL"], CTRL_RING_SETUP)
    for i in range(24):
        model.set_descriptor(i, Descriptor(True, 0x100000, 0x200000, 0x300000, 64))
    model.reg_write(0, REG["RING_DOORBELL"], 24)
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    samples = samples_for(cfg)
    period = chirp_period(cfg.n_s)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, period)
    kept_end = int(stream.arrays()[0][-1])
    for _ in range(17):
        stream.chirp(0, 0, samples[0, 0], period=period)
        stream.chirp(31, 1, samples[31, 1], period=period)
    frame_size = dict(staged_writes(small_cfg(n_s=100)))[REG["FRAME_SIZE"]]
    bad = [(kept_end + 10, REG["FRAME_SIZE"], frame_size), (kept_end + 10, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)]
    return run_with_writes(model, stream, bad)


def test_records_behind_a_kept_frame_count_toward_sixteen():
    """Records that hold descriptors but wait behind a kept frame's record fill the queue."""
    frames = start_drops_behind_kept(lambda seq: None)
    assert frames[0].kept
    assert all(f.desc_index is not None for f in frames[1:17])
    assert [f.drop for f in frames[1:17]] == [ing.DROP_BAD_CONFIG] * 16
    assert [f.counted for f in frames] == [False] * 17 + [True]
    assert frames[17].drop == ing.DROP_NO_DESCRIPTOR
    rec = frames[17].expect_record(with_pass1=False)
    assert rec.start_kept == 0 and rec.t_start == 0 and rec.reason == ing.DROP_NO_DESCRIPTOR


def test_written_records_leave_the_queue():
    """With every record written as soon as it can be, nothing is counted."""
    frames = start_drops_behind_kept(lambda seq: 0)
    assert not any(f.counted for f in frames)
    assert [f.drop for f in frames[1:]] == [ing.DROP_BAD_CONFIG] * 17


def missing_frames_behind_kept(record_written, counted_of=None):
    """A kept frame, then 25 radar frames of chirps (0, 0) and (1, 0) alone,
    each dropped with MISSING at its end if it acquires."""
    cfg = small_cfg()
    model = TopModel(time_of, record_written=record_written, counted_of=counted_of)
    for addr, value in staged_writes(cfg):
        assert model.reg_write(0, addr, value) == OKAY
    model.reg_write(0, REG["RING_BASE_LO"], 0x10000)
    model.reg_write(0, REG["RING_SIZE"], 32)
    model.reg_write(0, REG["CTRL"], CTRL_RING_SETUP)
    for i in range(32):
        model.set_descriptor(i, Descriptor(True, 0x100000, 0x200000, 0x300000, 64))
    model.reg_write(0, REG["RING_DOORBELL"], 32)
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    samples = samples_for(cfg)
    period = chirp_period(cfg.n_s)
    stream = Stream()
    stream.frame(samples, cfg.n_tx, period)
    for _ in range(25):
        stream.chirp(0, 0, samples[0, 0], period=period)
        stream.chirp(1, 0, samples[1, 0], period=period)
    return run(model, stream)


def outcome(frame):
    if frame.counted:
        return "counted"
    return {ing.DROP_NONE: "kept", ing.DROP_MISSING: "missing", ing.DROP_BUSY: "busy"}[frame.drop]


NEVER = 10**9
HELD = ["kept"] + ["missing"] * 3 + ["busy"] * 16


def start_cycles():
    return [f.start_cycle for f in missing_frames_behind_kept(lambda seq: NEVER)]


def test_frames_dropped_in_acquisition_hold_contexts():
    """Four contexts, held until the record's word 0 is answered (interface
    specification, sections 5.2 and 5.5). With no record written, the kept
    frame and frames 1 to 3 take the four contexts, frames 4 to 19 are BUSY
    and fill the record queue, and frames 20 to 25 are counted."""
    frames = missing_frames_behind_kept(lambda seq: NEVER)
    assert [outcome(f) for f in frames] == HELD + ["counted"] * 6
    assert [f.desc_index for f in frames] == list(range(26))


def test_counted_records_keep_counting_until_written():
    """Records 0 to 19 are written one cycle apart from one cycle after frame
    22 starts, so frames 23 to 25 find free contexts but are counted while the
    counted records 20 to 22 wait. With records 0 to 24 written from one cycle
    after frame 24 starts, frame 25 finds the queue empty and acquires."""
    starts = start_cycles()
    first = starts[22] + 1
    assert first + 19 + WRITE_SLACK < starts[23]
    frames = missing_frames_behind_kept(lambda seq: first + seq if seq <= 19 else NEVER)
    assert [outcome(f) for f in frames] == HELD + ["counted"] * 6
    assert all(f.counted for f in frames[20:])
    first = starts[24] + 1
    assert first + 24 + WRITE_SLACK < starts[25]
    frames = missing_frames_behind_kept(lambda seq: first + seq if seq <= 24 else None)
    assert [outcome(f) for f in frames] == HELD + ["counted"] * 5 + ["missing"]


def test_start_just_after_a_record_write_follows_the_record():
    """Frame 25 starts 10 cycles after the last write that would free it,
    inside the 64 cycles in which the block may see the record either way, so
    its own record decides."""
    starts = start_cycles()
    last = starts[25] - 10
    written = lambda seq: last - 24 + seq if seq <= 24 else None  # noqa: E731
    counted = missing_frames_behind_kept(written, counted_of=lambda seq: seq >= 20)
    assert [outcome(f) for f in counted] == HELD + ["counted"] * 6
    acquired = missing_frames_behind_kept(written, counted_of=lambda seq: 20 <= seq <= 24)
    assert [outcome(f) for f in acquired] == HELD + ["counted"] * 5 + ["missing"]


def test_ring_lockout():
    cfg = small_cfg()
    model = TopModel(time_of)
    for addr, value in staged_writes(cfg):
        assert model.reg_write(0, addr, value) == OKAY
    model.reg_write(0, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, 2, chirp_period(128))
    cycles, tusers, data = stream.arrays()
    for c, u, d in zip(cycles, tusers, data):
        model.beat(int(c), int(u), d)
    assert model.frames == []
    assert model.reg_read(REG["NO_RING_COUNT"]) == 2 * cfg.n_l
    assert not model.reg_read(REG["STATUS"]) & (1 << 11)

    # the ring set up, the next radar frame starts and takes the pending commit
    end = int(cycles[-1]) + 5000
    model.reg_write(end, REG["RING_SIZE"], 4)
    assert model.reg_write(end, REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE) == OKAY
    model.set_descriptor(0, Descriptor(True, 0x100000, 0x200000, 0x300000, 64))
    model.reg_write(end, REG["RING_DOORBELL"], 1)
    assert model.reg_read(REG["STATUS"]) & (1 << 11)
    stream = Stream(start_cycle=end + 100)
    stream.frame(samples, 2, chirp_period(128))
    frames = run(model, stream)
    assert len(frames) == 1 and frames[0].kept
    assert model.reg_read(REG["NO_RING_COUNT"]) == 2 * cfg.n_l


# =============================================================================
# Writes in the cycles after a chirp start
# =============================================================================
RING_STATUS_COUNT = 16
CHIRP_CYCLE = 1000


def write_after_chirp(model, cfg, loop, tx, offset, addr, value):
    """One chirp (loop, tx) from CHIRP_CYCLE and a write that takes effect
    `offset` cycles after its start. Returns the response."""
    stream = Stream(start_cycle=CHIRP_CYCLE)
    stream.chirp(loop, tx, samples_for(cfg)[0, 0], period=chirp_period(cfg.n_s))
    cycles, tusers, data = stream.arrays()
    resp = None
    for c, u, d in zip(cycles, tusers, data):
        if resp is None and c >= CHIRP_CYCLE + offset:
            resp = model.reg_write(CHIRP_CYCLE + offset, addr, value)
        model.beat(int(c), int(u), d)
    assert resp is not None
    model.finish(int(cycles[-1]) + 5000)
    return resp


def ring_setup_after_chirp(offset, enable=True, ring_ready=True, loop=40, tx=0):
    """A ring set up with four descriptors (not set up without `ring_ready`), a
    chirp start (loop, tx) that begins no frame, and RING_SETUP written with
    ENABLE `offset` cycles after it.
    Returns the response, then CTRL and RING_STATUS after the write."""
    cfg = small_cfg()
    model = make_model(cfg, descriptors=4) if ring_ready else TopModel(time_of)
    if not ring_ready:
        for addr, value in staged_writes(cfg):
            assert model.reg_write(0, addr, value) == OKAY
        model.reg_write(0, REG["RING_BASE_LO"], 0x10000)
        model.reg_write(0, REG["RING_SIZE"], 16)
    model.reg_write(0, REG["CTRL"], (CTRL_ENABLE if enable else 0) | CTRL_COMMIT)
    resp = write_after_chirp(model, cfg, loop, tx, offset, REG["CTRL"], CTRL_RING_SETUP | CTRL_ENABLE)
    assert model.frames == []
    return resp, model.reg_read(REG["CTRL"]), model.reg_read(REG["RING_STATUS"])


@pytest.mark.parametrize("loop,tx", [(40, 0), (0, 2)])
def test_ring_setup_refused_in_the_cycle_after_a_chirp_start(loop, tx):
    """A chirp start with an out-of-range index begins no frame, but RING_SETUP
    in the next cycle is refused and changes nothing (interface specification,
    sections 4.2 and 10). One cycle earlier or later it is accepted and empties
    the ring."""
    pending = CTRL_ENABLE | CTRL_COMMIT
    held = 4 << RING_STATUS_COUNT
    assert ring_setup_after_chirp(1, loop=loop, tx=tx) == (SLVERR, pending, held)
    assert ring_setup_after_chirp(0, loop=loop, tx=tx) == (OKAY, pending, 0)
    assert ring_setup_after_chirp(2, loop=loop, tx=tx) == (OKAY, pending, 0)


def test_ring_setup_after_a_chirp_start_that_cannot_start_a_frame():
    """With ENABLE or RING_READY at 0 the chirp start could not begin a frame,
    so RING_SETUP in the next cycle is accepted."""
    assert ring_setup_after_chirp(1, enable=False)[0] == OKAY
    assert ring_setup_after_chirp(1, ring_ready=False, loop=0)[0] == OKAY


@pytest.mark.parametrize("offset", [0, 1, 2, 3])
def test_staged_write_sees_the_frame_start_of_a_chirp_start(offset):
    """A staged write judged in the chirp start's cycle meets the pending
    COMMIT. One judged later, held or not (interface specification, section
    4.3), sees whether the chirp start's frame took the commit."""
    for loop, begun in ((0, 1), (40, 0)):
        cfg = small_cfg()
        model = make_model(cfg)
        resp = write_after_chirp(model, cfg, loop, 0, offset, REG["ALIAS_MARGIN"], 0x99)
        took = begun and offset > 0
        assert len(model.frames) == begun
        assert resp == (OKAY if took else SLVERR)
        assert model.reg_read(REG["ALIAS_MARGIN"]) == (0x99 if took else cfg.to_regs()["ALIAS_MARGIN"])


# =============================================================================
# Input overflow and the input rate
# =============================================================================
LEGAL_128 = 4 * 128 + 16


def overflow_model(cfg, memory_keeps_up=True):
    """A model whose observed records report INPUT_OVERFLOW for every frame."""
    model = make_model(cfg)
    model.oracle = lambda seq: ing.DROP_INPUT_OVERFLOW
    model.memory_keeps_up = memory_keeps_up
    return model


def feed(model, stream):
    cycles, tusers, data = stream.arrays()
    for c, u, d in zip(cycles, tusers, data):
        model.beat(int(c), int(u), d)
    return int(stream.cycle)


def run_cfg(**kw):
    return small_cfg(**{"n_tx": 1, "max_missing": 16, "chirp_gap": 30_000, **kw})


@pytest.mark.parametrize("first,length", [(2, 5), (7, 8), (11, 16)])
def test_missing_run_at_the_input_rate_keeps_the_frame(first, length):
    """Empty chirp slots at 4·N_r + 16 cycles a chirp break no rate rule, so an
    observed overflow is not taken and the frame is kept with its run counted."""
    cfg = run_cfg()
    model = overflow_model(cfg)
    stream = Stream()
    missing = {(l, 0) for l in range(first, first + length)}
    stream.frame(samples_for(cfg), 1, LEGAL_128, Defects(missing=missing))
    frames = run(model, stream)
    f = frames[0]
    assert not f.fast_input
    assert f.kept and f.missing == length and f.quality == 1 << ing.Q_MISSING
    rec = f.expect_record(with_pass1=False)
    assert rec.dropped == 0 and rec.missing == length


def test_missing_run_above_the_limit_drops_with_missing():
    cfg = run_cfg()
    model = overflow_model(cfg)
    stream = Stream()
    stream.frame(samples_for(cfg), 1, LEGAL_128, Defects(missing={(l, 0) for l in range(3, 20)}))
    f = run(model, stream)[0]
    assert f.drop == ing.DROP_MISSING and f.missing == 17


def test_run_at_a_frame_boundary_keeps_both_frames():
    """A frame ended by its gap, and 50 cycles later a frame that begins at
    loop 16, both at the input rate."""
    cfg = run_cfg(max_missing=1023, chirp_gap=2000)
    model = overflow_model(cfg)
    samples = samples_for(cfg)
    stream = Stream()
    stream.frame(samples, 1, LEGAL_128, Defects(lose_last=20))
    stream.idle(2050 - LEGAL_128)
    stream.frame(samples, 1, LEGAL_128, Defects(lose_first=16))
    frames = run(model, stream)
    assert [f.kept for f in frames] == [True, True]
    assert [f.missing for f in frames] == [20, 16]
    assert frames[0].end_kind == "gap" and frames[1].end_kind == "last"
    assert frames[1].start_cycle - frames[0].end_cycle == 50


def test_stream_above_the_rate_may_overflow():
    cfg = run_cfg()
    model = overflow_model(cfg)
    stream = Stream()
    stream.frame(samples_for(cfg), 1, LEGAL_128 - 1)
    f = run(model, stream)[0]
    assert f.fast_input and f.drop == ing.DROP_INPUT_OVERFLOW


def test_recovery_gap_after_a_fast_stream():
    """A fast frame marks the next one until a gap of 16·512 cycles."""
    cfg = run_cfg()
    samples = samples_for(cfg)
    for gap, second_fast in ((ing.RATE_RECOVERY - 1, True), (ing.RATE_RECOVERY, False)):
        model = overflow_model(cfg)
        stream = Stream()
        stream.frame(samples, 1, LEGAL_128 - 8)
        stream.idle(gap - (LEGAL_128 - 8))
        stream.frame(samples, 1, LEGAL_128)
        frames = run(model, stream)
        assert frames[0].fast_input and frames[1].fast_input == second_fast
        assert frames[1].kept != second_fast


def test_memory_back_pressure_overflow_taken_by_default():
    cfg = run_cfg()
    model = overflow_model(cfg, memory_keeps_up=False)
    stream = Stream()
    stream.frame(samples_for(cfg), 1, LEGAL_128)
    f = run(model, stream)[0]
    assert not f.fast_input and f.drop == ing.DROP_INPUT_OVERFLOW


@pytest.mark.parametrize("spacing,fast", [(4 * 512 + 16, True), (9 * 512 - 1, True), (9 * 512, False)])
def test_falling_n_r_needs_the_longer_gap(spacing, fast):
    """After a 512-sample frame that ends at its last position, a 128-sample
    frame must begin 9·N_r after the last chirp start (section 6.1)."""
    big = run_cfg(n_s=512)
    small = run_cfg()
    model = overflow_model(big)
    stream = Stream()
    stream.frame(samples_for(big), 1, 4 * 512 + 16)
    last_start = stream.cycles[-512]
    end = feed(model, stream)
    for addr, value in staged_writes(small):
        model.reg_write(end, addr, value)
    model.reg_write(end, REG["CTRL"], CTRL_ENABLE | CTRL_COMMIT)
    second = Stream(start_cycle=last_start + spacing)
    second.frame(samples_for(small), 1, LEGAL_128)
    feed(model, second)
    model.finish(second.cycle + 5000)
    first, later = model.frames
    assert first.kept and not first.fast_input
    assert later.cfg.n_r == 128 and later.fast_input == fast
    assert later.kept != fast
