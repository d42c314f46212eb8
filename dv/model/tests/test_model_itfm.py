# =============================================================================
# test_model_itfm.py : interference mitigation of the model
# =============================================================================

import math

import numpy as np
import pytest
from scipy.special import ndtr
from scipy.stats import binom

from dv.model import ingest as ing
from dv.model import itfm
from dv.model.cube import rfft_frame
from dv.model.tests.test_model_frames import make_model, run, small_cfg
from dv.scene.impair import interference_burst, interference_every_chirp
from dv.scene.objects import point
from dv.scene.scene import Scene, quantize
from dv.scene.stream import Stream, chirp_period

ON = 0x000B_7021           # reset value, mitigation on
OFF = 0x000B_7020


def noise_chirp(rng, n, rms=100.0):
    return np.round(rng.normal(size=(n, 4, 2)) * rms).astype(np.int64)


def test_reset_value_and_fields():
    assert itfm.fields(0x000B_7021) == (1, 2, 0x70, 11)
    assert small_cfg().itfm_ctrl == 0x000B_7021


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
    assert itfm.quartile_code([4, 4, 8, 11]) == 4
    assert itfm.quartile_code([4, 8, 8, 11, 11]) == 8
    assert itfm.quartile_code([4, 8, 8, 11, 11, 12, 13, 14]) == 8
    assert itfm.quartile_code([]) == 0
    assert itfm.bin_middle(8) == 9 * 4 and itfm.bin_middle(11) == 15 * 4
    # the quartile threshold is 1.5 times the median one at equal codes
    assert itfm.threshold(8, 8, 0x60) == 2 * 0x60 * 9 * 4
    assert itfm.threshold(12, 8, 0x60) == 3 * 0x60 * 9 * 4
    assert itfm.threshold(9, 8, 0x60) == 2 * 0x60 * 11 * 4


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


def test_whole_chirp_rule_by_rise_over_level():
    rng = np.random.default_rng(5)
    mit = itfm.Mitigation(ON)
    chirp = noise_chirp(rng, 128)
    chirp[:, 2, 0] = 25000
    # no running level is set after a reset, and a louder RX alone zeroes nothing
    flags, whole = mit.chirp(list(chirp), 128)
    assert not whole.any() and mit.medians[2] > min(mit.medians) + 11
    mit.update(whole)

    mit.levels[:] = [4 * m - 44 for m in mit.medians]
    flags, whole = mit.chirp(list(chirp), 128)
    assert not whole.any()
    mit.levels[2] -= 1
    flags, whole = mit.chirp(list(chirp), 128)
    assert list(whole) == [False, False, True, False]
    out, runs = mit.apply(chirp[:, 2, :], flags[:, 2], True)
    assert runs == 1 and not out.any()

    # a burst over the first half of a chirp on RX 1 stays below the rise
    mit = itfm.Mitigation(ON)
    mit.update(mit.chirp(list(noise_chirp(rng, 128)), 128)[1])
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


def test_running_level_moves_a_quarter_and_skips_zeroed_rx():
    rng = np.random.default_rng(11)
    mit = itfm.Mitigation(ON)
    chirp = noise_chirp(rng, 128, rms=400.0)
    flags, whole = mit.chirp(list(chirp), 128)
    assert mit.levels == [None] * 4 and not whole.any()
    mit.update(whole)
    first = list(mit.quartiles)
    assert mit.levels == [4 * q for q in first]
    assert all(q < m for q, m in zip(mit.quartiles, mit.medians))

    # a quieter chirp pulls each level a quarter of the way down, rounded toward minus infinity
    chirp = noise_chirp(rng, 128, rms=100.0)
    flags, whole = mit.chirp(list(chirp), 128)
    mit.update(whole)
    assert mit.levels == [4 * a + ((4 * b - 4 * a) >> 2) for a, b in zip(first, mit.quartiles)]

    # an RX zeroed whole rises by one quarter code toward its quartile
    kept = list(mit.levels)
    chirp = noise_chirp(rng, 128, rms=100.0)
    chirp[:, 2, :] = 20000
    flags, whole = mit.chirp(list(chirp), 128)
    assert list(whole) == [False, False, True, False]
    mit.update(whole)
    assert mit.levels[2] == kept[2] + 1

    # and stays when it is already at its quartile, here under a burst over 60 % of the chirp
    chirp = noise_chirp(rng, 128, rms=100.0)
    chirp[:80, 2, :] = 20000
    flags, whole = mit.chirp(list(chirp), 128)
    assert mit.medians[2] > mit.quartiles[2] + 11
    mit.levels[2] = 4 * mit.quartiles[2]
    flags, whole = mit.chirp(list(chirp), 128)
    assert list(whole) == [False, False, True, False]
    mit.update(whole)
    assert mit.levels[2] == 4 * mit.quartiles[2]


def test_running_level_kept_with_mitigation_off():
    rng = np.random.default_rng(12)
    mit = itfm.Mitigation(OFF)
    for _ in range(3):
        chirp = noise_chirp(rng, 128, rms=300.0)
        flags, whole = mit.chirp(list(chirp), 128)
        assert not flags.any() and not whole.any()
        mit.update(whole)
    assert all(level is not None for level in mit.levels)


def test_whole_chirp_burst_on_all_rx_found_after_the_first_chirp():
    """A burst over a whole chirp on all four RX rises above the running level."""
    rng = np.random.default_rng(13)
    for start in (0, 5):
        mit = itfm.Mitigation(ON)
        found = []
        for n in range(8):
            chirp = noise_chirp(rng, 256, rms=float(rng.uniform(80, 160)))
            if n == start:
                chirp[:, :, 0] += 25000
            flags, whole = mit.chirp(list(chirp), 256)
            found.append(bool(whole.all()))
            assert not whole.any() or whole.all()
            mit.update(whole)
        # no running level is set before the frame's first counted chirp
        assert found == [n == start and start > 0 for n in range(8)]


def test_whole_chirp_burst_through_the_frame_model():
    """Bursts over chirp 9 on all RX and over chirp 14 on RX 1: zeroed and counted."""
    cfg = small_cfg(n_tx=1, itfm_ctrl=ON)
    scene = Scene(seed=4, noise_rms=20.0, amplitude=2000.0)
    scene.add(point(12.0, 3.0))
    samples = scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
    interference_burst(samples, 9, 0, None, 0, 128, 20000.0)
    interference_burst(samples, 14, 0, 1, 0, 128, 20000.0)
    model = make_model(cfg)
    stream = Stream()
    stream.frame(quantize(samples), cfg.n_tx, chirp_period(cfg.n_s))
    frame = run(model, stream)[0]
    assert not frame.samples_re[9, 0].any() and not frame.samples_im[9, 0].any()
    assert not frame.samples_re[14, 0, 1].any()
    assert frame.samples_re[14, 0, [0, 2, 3]].any()
    assert frame.itfm_bursts == 5
    assert frame.quality & (1 << ing.Q_INTERFERENCE)


def test_unit_model_agrees_with_project_model():
    """The itfm unit's frame model and the project model give the same samples and count."""
    from dv.units.itfm.itfm_model import ItfmCtrl, mitigate_frame
    rng = np.random.default_rng(14)
    # running levels carried from trial to trial, as from frame to frame
    unit_levels = [None] * 4
    model_levels = [None] * 4
    for trial in range(4):
        word = int(rng.choice([ON, 0x000B_6021, 0x0006_5031]))
        chirps = noise_chirp(rng, 16 * 128, rms=200.0).reshape(16, 128, 4, 2)
        for c in rng.choice(16, size=4, replace=False):
            rx = None if rng.random() < 0.5 else int(rng.integers(0, 4))
            length = int(rng.choice([20, 60, 80, 128]))
            chirps[c, :length, slice(None) if rx is None else rx, 0] += 20000
        re = np.moveaxis(chirps[..., 0], 1, 2)
        im = np.moveaxis(chirps[..., 1], 1, 2)
        want_re, want_im, want_count = mitigate_frame(re, im, ItfmCtrl.from_word(word),
                                                      levels=unit_levels)
        mit = itfm.Mitigation(word, model_levels)
        count = 0
        for c in range(16):
            flags, whole = mit.chirp(list(chirps[c]), 128)
            mit.update(whole)
            for rx in range(4):
                y, runs = mit.apply(chirps[c, :, rx, :], flags[:, rx], whole[rx])
                count += runs
                assert np.array_equal(y[:, 0], want_re[c, rx]) and np.array_equal(y[:, 1], want_im[c, rx])
        assert count == want_count
        assert model_levels == unit_levels


def test_burst_over_45_percent_of_every_chirp_flagged():
    """A 20 dB burst over 45 % of every chirp on all RX stands over the quartile threshold."""
    rng = np.random.default_rng(15)
    mit = itfm.Mitigation(ON)
    n_s, length, rms = 256, 115, 100.0
    n = np.arange(length)
    shares = []
    for c in range(24):
        chirp = noise_chirp(rng, n_s, rms=rms)
        start = int(rng.integers(0, n_s - length))
        sweep = 10 * rms * math.sqrt(2) * np.exp(1j * (0.02 * np.pi * (n - length / 2) ** 2
                                                         + rng.uniform(0, 2 * np.pi)))
        for rx in range(4):
            chirp[start:start + length, rx, 0] += np.round(sweep.real).astype(np.int64)
            chirp[start:start + length, rx, 1] += np.round(sweep.imag).astype(np.int64)
        flags, whole = mit.chirp(list(chirp), n_s)
        assert not whole.any(), c
        assert not flags[:start].any() and not flags[start + length:].any(), c
        share = flags[start:start + length].mean(axis=0)
        assert np.all(share > 0), (c, share)
        shares.append(share)
        mit.update(whole)
    # A quartile code at the top of the noise quartile's bin puts the threshold
    # within the burst's magnitudes, so not every burst sample is flagged.
    print(f"burst samples flagged: {np.mean(shares):.3f}, least per RX {np.min(shares):.3f}")
    assert np.mean(shares) > 0.9


def two_frame_levels(burst_length):
    """Noise frame, then a frame with a burst over the first samples of every chirp on all RX."""
    rng = np.random.default_rng(16)
    levels = [None] * 4
    frames = []
    for frame in range(2):
        mit = itfm.Mitigation(ON, levels)
        wholes = []
        for c in range(16):
            chirp = noise_chirp(rng, 128, rms=100.0)
            if frame:
                chirp[:burst_length, :, 0] += 14000
            flags, whole = mit.chirp(list(chirp), 128)
            mit.update(whole)
            wholes.append(list(whole))
        frames.append(wholes)
    return frames, levels


def test_burst_from_first_chirp_zeroed_against_the_frame_before():
    """A burst over 62 % of every chirp from a frame's first chirp is zeroed whole.

    The running level is set by the noise of the frame before and rises by a
    quarter code per zeroed chirp only, so every chirp of the frame is zeroed.
    """
    frames, levels = two_frame_levels(80)
    assert not any(any(whole) for whole in frames[0])
    assert all(all(whole) for whole in frames[1])

    # after a reset the first chirp sets the level, and the burst is not found
    rng = np.random.default_rng(16)
    mit = itfm.Mitigation(ON)
    chirp = noise_chirp(rng, 128, rms=100.0)
    chirp[:80, :, 0] += 14000
    flags, whole = mit.chirp(list(chirp), 128)
    assert not whole.any()


def test_levels_carried_across_frames_and_cleared_by_soft_reset():
    """Ingest keeps the running levels over FRAME_END, and a soft reset clears them."""
    from dv.model.config import REG
    from dv.model.top import CTRL_SOFT_RESET
    cfg = small_cfg(n_tx=1, itfm_ctrl=ON)
    rng = np.random.default_rng(17)
    shape = (cfg.n_l, cfg.n_tx, 4, cfg.n_s)
    quiet = rng.normal(0, 60.0, shape) + 1j * rng.normal(0, 60.0, shape)
    loud = rng.normal(0, 60.0, shape) + 1j * rng.normal(0, 60.0, shape)
    loud[..., :80] += 14000
    model = make_model(cfg)
    stream = Stream()
    stream.frame(quantize(quiet), cfg.n_tx, chirp_period(cfg.n_s))
    stream.frame(quantize(loud), cfg.n_tx, chirp_period(cfg.n_s))
    frames = run(model, stream)
    assert [f.kept for f in frames] == [True, True]
    assert frames[0].itfm_bursts == 0
    assert frames[1].itfm_bursts == cfg.n_l * 4
    assert not frames[1].samples_re.any() and not frames[1].samples_im.any()
    assert all(level is not None for level in model.ingest.itfm_levels)

    model.reg_write(0, REG["CTRL"], CTRL_SOFT_RESET)
    assert model.ingest.itfm_levels == [None] * 4


def expected_noise_flags(sigma, factor, n_s=512, chirp_rx=3072):
    """Flags expected in a full-size frame (768 chirps, four RX) of Gaussian noise.

    I and Q are rounded normal samples of RMS sigma. The quartile and median
    codes of a chirp follow from the binomial count of samples at or below
    each code, and each sample is judged against the threshold of either.
    Returns the expected flags against each threshold alone: their larger
    one bounds the expectation from below and their sum from above.
    """
    span = int(12 * sigma + 12)
    k = np.arange(-span, span + 1)
    p = ndtr((k + 0.5) / sigma) - ndtr((k - 0.5) / sigma)
    part = np.bincount(np.abs(k), weights=p)
    i = np.arange(len(part))
    mag = np.maximum(i[:, None], i[None, :]) + (np.minimum(i[:, None], i[None, :]) >> 1)
    pmf = np.bincount(mag.ravel(), weights=(part[:, None] * part[None, :]).ravel())
    per_code = np.bincount(itfm.level_code(np.arange(len(pmf))), weights=pmf, minlength=64)
    cumulative = np.clip(np.cumsum(per_code), 0.0, 1.0)
    tail = np.concatenate([np.cumsum(pmf[::-1])[::-1], [0.0]])
    expected = []
    for share, scale in ((2, 2), (4, 3)):
        at_or_below = binom.sf(n_s // share - 1, n_s, cumulative)
        rank = np.diff(np.concatenate([[0.0], at_or_below]))
        flags = 0.0
        for code in np.flatnonzero(rank > 0):
            first = min(scale * factor * itfm.bin_middle(int(code)) // 256 + 1, len(pmf))
            flags += rank[code] * tail[first]
        expected.append(chirp_rx * n_s * flags)
    return tuple(expected)


def test_reset_factor_false_alarms_below_one_percent_of_frames():
    """Noise of 3 LSB RMS or more flags a sample in under 1 % of full-size frames.

    The expected flag count of a frame bounds the share of frames with a flag.
    Codes repeat every octave, so 3 to 192 LSB covers larger noise as well.
    """
    factor = itfm.fields(ON)[2]
    sigmas = np.concatenate([np.arange(3.0, 12.0, 0.25), np.geomspace(12.0, 192.0, 40)])
    worst = max(sum(expected_noise_flags(s, factor)) for s in sigmas)
    assert worst < 0.01, worst
    # below about 3 LSB the quartile falls into the wide codes and noise is flagged
    assert max(expected_noise_flags(2.0, factor)) > 0.01
