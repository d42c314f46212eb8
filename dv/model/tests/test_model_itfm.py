# =============================================================================
# test_model_itfm.py : interference mitigation of the model
# =============================================================================

import math

import numpy as np
import pytest

from dv.model import ingest as ing
from dv.model import itfm
from dv.model.cube import rfft_frame
from dv.model.tests.test_model_frames import make_model, run, small_cfg
from dv.scene.impair import interference_burst, interference_every_chirp
from dv.scene.objects import point
from dv.scene.scene import Scene, quantize
from dv.scene.stream import Stream, chirp_period

ON = 0x000B_6021           # reset value, mitigation on
OFF = 0x000B_6020


def noise_chirp(rng, n, rms=100.0):
    return np.round(rng.normal(size=(n, 4, 2)) * rms).astype(np.int64)


def test_reset_value_and_fields():
    assert itfm.fields(0x000B_6021) == (1, 2, 0x60, 11)
    assert small_cfg().itfm_ctrl == 0x000B_6021


def test_taper_table():
    for d in range(1, 9):
        assert itfm.TAPER[d] == int(math.floor(32768 * math.sin(math.pi * d / 18) ** 2 + 0.5))


def test_magnitude():
    assert itfm.magnitude(-32768, -32768) == 49152
    assert itfm.magnitude(3, -10) == 11
    assert itfm.magnitude(0, 0) == 0


def test_level_code_and_median():
    # code 4e + f: 2 -> 4, 3 -> 6, 4 -> 8, 7 -> 11, 49152 -> 62
    assert list(itfm.level_code([0, 1, 2, 3, 4, 7, 49152])) == [0, 0, 4, 6, 8, 11, 62]
    assert itfm.median_code([4, 4, 8, 11]) == 4
    assert itfm.median_code([4, 8, 8, 11, 11]) == 8
    assert itfm.median_code([]) == 0
    assert itfm.threshold(8, 0x60) == 0x60 * 9 * 4


def test_noise_median_and_no_false_alarm():
    rng = np.random.default_rng(7)
    mit = itfm.Mitigation(ON)
    for _ in range(40):
        chirp = noise_chirp(rng, 512, rms=400.0)
        flags, whole = mit.chirp(list(chirp), 512)
        assert not flags.any() and not whole.any()
        # the median's bin holds the median magnitude
        a = itfm.magnitudes(chirp[:, 0, :])
        assert mit.medians[0] == itfm.level_code(int(np.sort(a)[255]))


def test_burst_zeroed_tapered_and_counted():
    rng = np.random.default_rng(3)
    mit = itfm.Mitigation(ON)
    chirp = noise_chirp(rng, 128)
    chirp[60:70, 1, :] = 20000
    flags, whole = mit.chirp(list(chirp), 128)
    assert not whole.any()
    assert np.array_equal(np.flatnonzero(flags[:, 1]), np.arange(60, 70))
    assert not flags[:, [0, 2, 3]].any()
    y, runs = mit.apply(chirp[:, 1, :], flags[:, 1], False)
    assert runs == 1
    # D = 2: samples 58 to 71 zero, then the taper rises over eight samples each side
    assert not y[58:72].any()
    for d in range(1, 9):
        for i in (57 - d + 1, 71 + d):
            want = (chirp[i, 1, :] * itfm.TAPER[d] + (1 << 14)) >> 15
            assert np.array_equal(y[i], want), (i, d)
    assert np.array_equal(y[:49], chirp[:49, 1, :])
    assert np.array_equal(y[80:], chirp[80:, 1, :])


def test_separate_bursts_and_dilation():
    mit = itfm.Mitigation(0x000B_6031)     # D = 3
    flags = np.zeros(128, dtype=bool)
    flags[[10, 16, 40, 100]] = True
    y = np.full((128, 2), 1000, dtype=np.int64)
    out, runs = mit.apply(y, flags, False)
    # 10 and 16 are 6 apart, so their zeroed runs (7 to 13, 13 to 19) merge
    assert runs == 3
    assert not out[7:20].any() and out[6].all() and out[20].all()


def test_whole_chirp_rule_by_median_gap():
    rng = np.random.default_rng(5)
    mit = itfm.Mitigation(ON)
    chirp = noise_chirp(rng, 128)
    chirp[:, 2, 0] = 25000
    flags, whole = mit.chirp(list(chirp), 128)
    assert list(whole) == [False, False, True, False]
    assert mit.medians[2] > min(mit.medians) + 11
    out, runs = mit.apply(chirp[:, 2, :], flags[:, 2], True)
    assert runs == 1 and not out.any()

    # a burst over the first half of a chirp on RX 1 leaves its median alone
    chirp = noise_chirp(rng, 128)
    chirp[:60, 1, :] = 20000
    flags, whole = mit.chirp(list(chirp), 128)
    assert not whole.any() and flags[:60, 1].all() and not flags[60:, 1].any()


def test_disabled_passes_samples():
    rng = np.random.default_rng(5)
    mit = itfm.Mitigation(OFF)
    chirp = noise_chirp(rng, 128)
    chirp[40:50] = 30000
    flags, whole = mit.chirp(list(chirp), 128)
    assert not flags.any() and not whole.any()


def burst_frame(itfm_ctrl):
    cfg = small_cfg(n_tx=1, itfm_ctrl=itfm_ctrl)
    scene = Scene(seed=4, noise_rms=20.0, amplitude=2000.0)
    scene.add(point(12.0, 3.0))
    samples = scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
    interference_burst(samples, 5, 0, 1, 40, 16, 20000.0)
    interference_burst(samples, 9, 0, 3, 0, 128, 20000.0)
    model = make_model(cfg)
    stream = Stream()
    stream.frame(quantize(samples), cfg.n_tx, chirp_period(cfg.n_s))
    return run(model, stream)[0]


def test_frame_count_and_quality_bit():
    frame = burst_frame(ON)
    assert frame.kept
    assert frame.itfm_bursts >= 2
    assert frame.quality & (1 << ing.Q_INTERFERENCE)
    assert not frame.samples_re[9, 0, 3].any()
    rec = frame.expect_record(with_pass1=False)
    assert rec.itfm_bursts == frame.itfm_bursts
    assert int.from_bytes(rec.body()[48:52], "little") == frame.itfm_bursts

    off = burst_frame(OFF)
    assert off.itfm_bursts == 0 and not off.quality & (1 << ing.Q_INTERFERENCE)
    assert off.samples_re[9, 0, 3].any()


@pytest.mark.parametrize("seed", [1, 2])
def test_noise_floor_after_mitigation(seed):
    """Requirement: one 20 dB burst per chirp raises the floor at most 3 dB."""
    cfg = small_cfg(n_tx=1, n_l=32, itfm_ctrl=ON)
    cfg.range_window = [int(round(32767 * (0.5 - 0.5 * math.cos(2 * math.pi * (i + 0.5) / 128))))
                        for i in range(128)] + [0] * 384
    scene = Scene(seed=seed, noise_rms=30.0, amplitude=600.0)
    scene.add(point(12.0, 3.0))
    clean = scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
    peak = np.max(np.abs(clean))
    dirty = interference_every_chirp(clean.copy(), 10 * peak, length=24, seed=seed)

    def floor(samples):
        model = make_model(cfg)
        stream = Stream()
        stream.frame(quantize(samples), cfg.n_tx, chirp_period(cfg.n_s))
        frame = run(model, stream)[0]
        re, im, _ = rfft_frame(cfg, frame.samples_re, frame.samples_im)
        power = (re.astype(float) ** 2 + im.astype(float) ** 2)[:cfg.n_l]
        return np.median(power), frame

    p_clean, _ = floor(clean)
    p_dirty, frame = floor(dirty)
    assert frame.itfm_bursts >= cfg.n_l * 4
    assert 10 * np.log10(p_dirty / p_clean) <= 3.0
