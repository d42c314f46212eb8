# =============================================================================
# test_itfm_target.py : noise-floor rise after mitigation, 20 dB bursts
# =============================================================================

# The measurement runs the section 7.2a model (itfm_model.mitigate_frame) and
# the bit-accurate range FFT (dv.model.fft.fft_fixed). test_itfm_mitig holds
# the same model bit-exact to the RTL on this scene (test_scene).

import math

import numpy as np
import pytest

from dv.model.fft import fft_fixed
from dv.model.fixed import SatCounter
from dv.scene.impair import interference_every_chirp
from dv.scene.scene import field_scene, road_scene
from dv.scene.scene import quantize as quantize_scene
from dv.units.itfm.itfm_model import (NUM_CODES, NUM_RX, OFF_CTRL, ON_CTRL, RESET_CTRL,
                                      TOK_CHIRP_END, TOK_DATA, TOK_FRAME_END, ItfmCtrl, ItfmModel,
                                      bin_middle, chirp_codes, chirp_flags, flag_threshold,
                                      level_code, magnitude, median_code, mitigate_frame,
                                      next_levels, quartile_code, sample_weights)
from dv.units.itfm.itfm_scene import long_burst_frame, quantize, scene_frame, target_bins

N_S = 512
CHIRPS = 64
GUARD_BINS = 16
SCALE = 0x07F
LIMIT_DB = 3.0


def hann_q15(n=N_S):
    return np.array([round(32767 * (0.5 - 0.5 * math.cos(2 * math.pi * (i + 0.5) / n)))
                     for i in range(n)], dtype=np.int64)


def noise_floor_db(re, im, check_sat=True):
    """Median bin power away from the targets, over every chirp and RX."""
    counter = SatCounter()
    out_re, out_im = fft_fixed(re, im, hann_q15(), N_S, SCALE, counter)
    assert counter.count == 0 or not check_sat, "range FFT saturated"
    power = out_re.astype(float) ** 2 + out_im.astype(float) ** 2
    bins = np.arange(N_S)
    keep = np.ones(N_S, dtype=bool)
    for b in target_bins():
        offset = np.abs((bins - b + N_S / 2) % N_S - N_S / 2)
        keep &= offset > GUARD_BINS
    return 10 * math.log10(np.median(power[..., keep]))


def measure(seed, lengths):
    rng = np.random.default_rng(seed)
    clean, interfered, _ = scene_frame(rng, CHIRPS, N_S, burst_db=20.0, lengths=lengths)
    clean_re, clean_im = quantize(clean)
    hit_re, hit_im = quantize(interfered)
    floor_clean = noise_floor_db(clean_re, clean_im)
    floor_hit = noise_floor_db(hit_re, hit_im, check_sat=False)
    out_re, out_im, count = mitigate_frame(hit_re, hit_im, ON_CTRL)
    floor_out = noise_floor_db(out_re, out_im)
    return floor_clean, floor_hit, floor_out, count


# =============================================================================
# Target
# =============================================================================
@pytest.mark.parametrize("seed, lengths", [(11, (16, 96)), (12, (8, 32)), (13, (96, 240))])
def test_noise_floor_rise(seed, lengths):
    """One burst per chirp at 20 dB over the scene: floor rises at most 3 dB."""
    floor_clean, floor_hit, floor_out, count = measure(seed, lengths)
    rise_hit = floor_hit - floor_clean
    rise_out = floor_out - floor_clean
    print(f"bursts {lengths[0]}-{lengths[1]} samples: unmitigated rise {rise_hit:.2f} dB, "
          f"mitigated rise {rise_out:.2f} dB, {count} bursts counted")
    # the scene must stress the floor, or the check proves nothing
    assert rise_hit > 10.0
    assert count >= CHIRPS * 4 - 4
    assert rise_out <= LIMIT_DB


def road_chirps(scene, n_s, n_l, n_tx):
    """Road-scene ADC chirps as (chirps, RX, N_s) parts and the complex samples."""
    samples = scene.chirps(n_s, n_l, n_tx)
    adc = quantize_scene(samples)
    re = adc[..., 0].reshape(n_l * n_tx, 4, n_s)
    im = adc[..., 1].reshape(n_l * n_tx, 4, n_s)
    return re, im, samples


# The road scenes of the top-level frame cases, which reach the ADC rails, and
# more seeds at 128 x 32 x 3 and a lower level
ROAD = [("road", 21, 8.0, 0.0, 128, 1, 2000.0), ("road", 22, 12.0, 0.05, 200, 2, 2000.0),
        ("road", 23, 20.0, -0.1, 128, 3, 2000.0), ("field", 24, 10.0, 0.0, 128, 2, 2000.0)] + \
       [("road", seed, 15.0, 0.0, 128, 3, 200.0) for seed in range(1, 7)]


@pytest.mark.parametrize("kind, seed, speed, yaw_rate, n_s, n_tx, amplitude", ROAD)
def test_road_scene_loses_no_chirp(kind, seed, speed, yaw_rate, n_s, n_tx, amplitude):
    """The beat signal of a road scene raises no flag at the reset settings."""
    make = road_scene if kind == "road" else field_scene
    scene = make(seed=seed, speed=speed, yaw_rate=yaw_rate)
    scene.amplitude = amplitude
    re, im, _ = road_chirps(scene, n_s, 32, n_tx)
    out_re, out_im, count = mitigate_frame(re, im, RESET_CTRL)
    peak = magnitude(re, im).max()
    print(f"{kind} seed {seed}: {count} bursts, largest magnitude {peak}")
    assert peak > 50 * scene.noise_rms, "the scene has no target over the noise"
    assert count == 0, f"{count} bursts flagged in a clean road scene"
    assert np.array_equal(out_re, re) and np.array_equal(out_im, im)


@pytest.mark.parametrize("seed", [31, 32])
def test_road_scene_burst_floor(seed):
    """A road scene with one burst per chirp 20 dB over the scene: floor rises at most 3 dB."""
    n_s, n_l = 128, 32
    # a level that leaves the ADC 20 dB of headroom over the scene
    scene = road_scene(seed=seed, speed=10.0)
    scene.amplitude = 150.0
    scene.noise_rms = 30.0
    clean = scene.chirps(n_s, n_l, 1)
    amplitude = 10 * math.sqrt(np.mean(np.abs(clean) ** 2))
    dirty = interference_every_chirp(clean.copy(), amplitude, length=24, seed=seed)

    def floor(samples, mitigate):
        adc = quantize_scene(samples)
        re = adc[..., 0].reshape(n_l, 4, n_s)
        im = adc[..., 1].reshape(n_l, 4, n_s)
        count = 0
        if mitigate:
            re, im, count = mitigate_frame(re, im, RESET_CTRL)
        window = hann_q15(n_s)
        out_re, out_im = fft_fixed(re, im, window, n_s, 0x07, SatCounter())
        power = out_re.astype(float) ** 2 + out_im.astype(float) ** 2
        return 10 * math.log10(np.median(power)), count

    floor_clean, _ = floor(clean, False)
    floor_hit, _ = floor(dirty, False)
    floor_out, count = floor(dirty, True)
    print(f"road seed {seed}: unmitigated rise {floor_hit - floor_clean:.2f} dB, mitigated rise "
          f"{floor_out - floor_clean:.2f} dB, {count} bursts")
    assert np.abs(dirty).max() < 32767, "the bursts clip"
    assert floor_hit - floor_clean > 10.0
    assert count >= n_l * 4
    assert floor_out - floor_clean <= LIMIT_DB


@pytest.mark.parametrize("start", [0, 1, 2, 30, 60, 89])
def test_first_samples_of_frame(start):
    """A 20 dB burst in the first 90 samples of a frame's first chirp is caught."""
    rng = np.random.default_rng(start)
    clean, _, _ = scene_frame(rng, 1, N_S)
    scene_rms = math.sqrt(np.mean(np.abs(clean) ** 2))
    n = np.arange(16)
    hit = clean.copy()
    hit[0, :, start:start + 16] += 10 * scene_rms * np.exp(1j * 0.3 * n * n)
    re, im = quantize(hit)
    out_re, out_im, count = mitigate_frame(re, im, RESET_CTRL)
    assert count >= 4, f"burst at sample {start}: {count} bursts counted"
    inner = np.arange(start + 2, start + 14)
    assert not out_re[0][:, inner].any() and not out_im[0][:, inner].any()


# =============================================================================
# Long bursts on all RX
# =============================================================================
LONG_CHIRPS = 32
# a burst 10 times the median magnitude of the noise, 18.4 dB over its power
MEDIAN_10X_DB = 20 * math.log10(10 * math.sqrt(math.log(2)))


@pytest.mark.parametrize("fraction, burst_db, seed",
                         [(0.40, MEDIAN_10X_DB, 70), (0.45, MEDIAN_10X_DB, 71),
                          (0.40, 20.0, 72), (0.45, 20.0, 73)])
def test_long_burst_floor(fraction, burst_db, seed):
    """A burst over up to 45 % of every chirp on all RX is flagged from reset on."""
    rng = np.random.default_rng(seed)
    clean, interfered, _ = long_burst_frame(rng, LONG_CHIRPS, fraction, burst_db=burst_db)
    clean_re, clean_im = quantize(clean)
    hit_re, hit_im = quantize(interfered)
    out_re, out_im, count = mitigate_frame(hit_re, hit_im, RESET_CTRL)
    floor_clean = noise_floor_db(clean_re, clean_im)
    rise_hit = noise_floor_db(hit_re, hit_im, check_sat=False) - floor_clean
    rise_out = noise_floor_db(out_re, out_im) - floor_clean
    print(f"{fraction:.0%} bursts at {burst_db:.1f} dB: unmitigated rise {rise_hit:.2f} dB, mitigated rise "
          f"{rise_out:.2f} dB, {count} bursts counted")
    assert rise_hit > 10.0
    assert count >= LONG_CHIRPS * NUM_RX
    assert rise_out <= LIMIT_DB


@pytest.mark.parametrize("fraction, burst_db, seed",
                         [(0.55, 20.0, 74), (0.60, 20.0, 75), (0.65, 20.0, 76),
                          (0.60, MEDIAN_10X_DB, 77)])
def test_long_burst_from_first_chirp(fraction, burst_db, seed):
    """A burst over more than half of every chirp from a frame's first chirp is zeroed whole.

    The frame follows a clean frame. The running level outlives FRAME_END and the
    histogram restarts at every CHIRP_END, so the two frames are mitigated as one
    run of chirps.
    """
    rng = np.random.default_rng(seed)
    quiet, _, _ = long_burst_frame(rng, 8, 0.0)
    clean, interfered, _ = long_burst_frame(rng, LONG_CHIRPS, fraction, burst_db=burst_db)
    quiet_re, quiet_im = quantize(quiet)
    hit_re, hit_im = quantize(interfered)
    clean_re, clean_im = quantize(clean)
    out_re, out_im, count = mitigate_frame(np.concatenate([quiet_re, hit_re]),
                                           np.concatenate([quiet_im, hit_im]), RESET_CTRL)
    rise_hit = (noise_floor_db(hit_re, hit_im, check_sat=False) -
                noise_floor_db(clean_re, clean_im))
    print(f"{fraction:.0%} bursts after a clean frame: unmitigated rise {rise_hit:.2f} dB, "
          f"{count} bursts counted")
    assert rise_hit > 10.0
    assert np.array_equal(out_re[:8], quiet_re) and np.array_equal(out_im[:8], quiet_im)
    assert not out_re[8:].any() and not out_im[8:].any(), "a burst chirp passed"
    assert count == LONG_CHIRPS * NUM_RX


@pytest.mark.parametrize("burst_db, seed", [(20.0, 78)])
def test_long_burst_after_reset(burst_db, seed):
    """60 % bursts from the first chirp after reset: every chirp after the first is zeroed."""
    rng = np.random.default_rng(seed)
    _, interfered, _ = long_burst_frame(rng, LONG_CHIRPS, 0.6, burst_db=burst_db)
    hit_re, hit_im = quantize(interfered)
    out_re, out_im, count = mitigate_frame(hit_re, hit_im, RESET_CTRL)
    assert not out_re[1:].any() and not out_im[1:].any(), "a burst chirp passed"
    assert count >= (LONG_CHIRPS - 1) * NUM_RX


@pytest.mark.parametrize("offset", [200, 2000])
def test_dc_offset_rx_kept(offset):
    """An RX with a DC offset far above the noise of the others is neither flagged nor zeroed."""
    rng = np.random.default_rng(80)
    re = np.round(rng.normal(0, 21.0, (64, NUM_RX, N_S))).astype(np.int64)
    im = np.round(rng.normal(0, 21.0, (64, NUM_RX, N_S))).astype(np.int64)
    re[:, 2] += offset
    im[:, 2] += offset
    out_re, out_im, count = mitigate_frame(re, im, RESET_CTRL)
    assert count == 0
    assert np.array_equal(out_re, re) and np.array_equal(out_im, im)


# =============================================================================
# Noise-only false alarms
# =============================================================================
FULL_CHIRPS = 768
NOISE_FRAMES = 150
FALSE_ALARM_LIMIT = 0.01


def noise_frame_flagged(rng, sigma, ctrl):
    """Whether a full-size frame of Gaussian noise gets a non-zero burst count.

    The count is not zero exactly when some sample is flagged or some RX is
    zeroed whole, so the taper itself is not run.
    """
    re = np.round(rng.normal(0, sigma, (FULL_CHIRPS, NUM_RX, N_S))).astype(np.int64)
    im = np.round(rng.normal(0, sigma, (FULL_CHIRPS, NUM_RX, N_S))).astype(np.int64)
    mags = magnitude(re, im)
    codes = level_code(mags)
    levels = [None] * NUM_RX
    for c in range(FULL_CHIRPS):
        medians, quartiles = chirp_codes(codes[c])
        flags, whole = chirp_flags(mags[c], medians, quartiles, ctrl, levels)
        if flags.any() or any(whole):
            return True
        levels = next_levels(levels, quartiles, whole, ctrl.whole)
    return False


# 3.6 LSB and 206 LSB RMS put the noise quartile near the top of a level bin,
# where the threshold stands lowest over the noise.
@pytest.mark.parametrize("sigma, seed", [(3.6, 41), (206.0, 42)])
def test_noise_frames_false_alarm(sigma, seed):
    """Fewer than 1 % of noise-only full-size frames are flagged at the reset settings."""
    rng = np.random.default_rng(seed)
    flagged = sum(noise_frame_flagged(rng, sigma, RESET_CTRL) for _ in range(NOISE_FRAMES))
    print(f"noise {sigma} LSB RMS: {flagged} of {NOISE_FRAMES} full-size frames flagged")
    assert flagged / NOISE_FRAMES < FALSE_ALARM_LIMIT


# =============================================================================
# Whole-chirp bursts
# =============================================================================
@pytest.mark.parametrize("rx_hit", [(0, 1, 2, 3), (2,)])
def test_whole_chirp_burst(rx_hit):
    """A 20 dB burst over a whole chirp is zeroed, on all four RX or on one."""
    rng = np.random.default_rng(51)
    clean, _, _ = scene_frame(rng, 8, N_S)
    scene_rms = math.sqrt(np.mean(np.abs(clean) ** 2))
    n = np.arange(N_S)
    hit = clean.copy()
    for rx in rx_hit:
        hit[5, rx] += 10 * scene_rms * np.exp(1j * (0.3 * n * n / N_S + rx))
    re, im = quantize(hit)
    out_re, out_im, count = mitigate_frame(re, im, RESET_CTRL)
    for rx in range(NUM_RX):
        zeroed = not out_re[5, rx].any() and not out_im[5, rx].any()
        assert zeroed == (rx in rx_hit), f"RX {rx} of the burst chirp"
    others = [c for c in range(8) if c != 5]
    assert np.array_equal(out_re[others], re[others])
    assert count == len(rx_hit)


# =============================================================================
# Model self-checks against the specification text
# =============================================================================
def test_reset_word():
    assert RESET_CTRL == ItfmCtrl(enable=1, dilate=2, factor=0x70, whole=11)
    assert RESET_CTRL.word() == 0x000B_7021


def test_taper_table():
    from dv.units.itfm.itfm_model import TAPER
    assert TAPER == tuple(round(32768 * math.sin(math.pi * d / 18) ** 2) for d in range(1, 9))


def test_magnitude():
    assert magnitude(-32768, -32768) == 49152
    assert magnitude(3, -7) == 8
    assert magnitude(0, 0) == 0


def test_level_code_bins():
    """Each code covers (4 + f) 2^e / 4 up to (5 + f) 2^e / 4."""
    a = np.arange(49153)
    code = level_code(a)
    assert code.min() == 0 and code.max() <= 63
    for value in (2, 3, 4, 5, 7, 8, 1000, 32768, 49152):
        e = value.bit_length() - 1
        f = (value - (1 << e)) * 4 // (1 << e)
        assert code[value] == 4 * e + f, value
        assert (4 + f) * (1 << e) <= 4 * value < (5 + f) * (1 << e)
    assert code[0] == 0 and code[1] == 0
    assert np.all(np.diff(code) >= 0)


def test_median_code_is_middle_sample():
    rng = np.random.default_rng(3)
    for n in (1, 2, 7, 128, 512):
        mags = rng.integers(0, 40000, n)
        codes = level_code(mags)
        want = int(np.sort(codes)[(n + 1) // 2 - 1])
        assert median_code(np.bincount(codes, minlength=NUM_CODES)) == want
        want = int(np.sort(codes)[(n + 3) // 4 - 1])
        assert quartile_code(np.bincount(codes, minlength=NUM_CODES)) == want
    assert median_code(np.zeros(NUM_CODES, dtype=np.int64)) == 0
    assert quartile_code(np.zeros(NUM_CODES, dtype=np.int64)) == 0


def test_threshold_over_bin_middle():
    """256 times the lesser of F times the median's bin middle and 1.5 F times the quartile's."""
    middles = [(4.5 + (code & 3)) * 2 ** (code >> 2) / 4 for code in range(64)]
    for median in range(64):
        assert bin_middle(median) == 8 * middles[median]
        for quartile in range(median + 1):
            want = 256 * min(6.0 * middles[median], 1.5 * 6.0 * middles[quartile])
            assert flag_threshold(median, quartile, 0x60) == want


def test_weights_around_flag():
    flags = np.zeros(40, dtype=bool)
    flags[20] = True
    code = sample_weights(flags, 2)
    assert list(code[18:23]) == [0, -1, -2, -1, 0]
    assert code[17] == 1 and code[23] == 1 and code[10] == 8 and code[30] == 8
    assert code[9] == 9


def test_noise_no_false_alarm_and_burst_flagged():
    rng = np.random.default_rng(5)
    noise = rng.normal(0, 300, (200, 4, 512)) + 1j * rng.normal(0, 300, (200, 4, 512))
    re, im = quantize(noise)
    _, _, count = mitigate_frame(re, im, ON_CTRL)
    assert count == 0
    mags = magnitude(re[0], im[0])
    medians, quartiles = chirp_codes(level_code(mags))
    mags[2, 100:110] = 30000
    flags, whole = chirp_flags(mags, medians, quartiles, ON_CTRL)
    assert np.array_equal(np.flatnonzero(flags[2]), np.arange(100, 110))
    assert not flags[[0, 1, 3]].any() and not any(whole)


def test_whole_chirp_by_rise_over_level():
    mags = np.full((4, 128), 300)
    code = int(level_code(300))
    codes = [code] * 4
    # no running level after a reset: a louder RX alone is not zeroed
    medians = [code, code + 20, code, code]
    _, whole = chirp_flags(mags, medians, codes, ON_CTRL)
    assert whole == [False] * 4
    for rise, zeroed in ((11, False), (12, True)):
        levels = [4 * code] * 4
        levels[3] -= 1
        medians = [code, code + rise, code, code]
        _, whole = chirp_flags(mags, medians, codes, ON_CTRL, levels)
        assert whole == [False, zeroed, False, False], rise
    _, whole = chirp_flags(mags, medians, codes, OFF_CTRL, levels)
    assert whole == [False] * 4


def test_next_levels():
    levels = [None, 40, 40, 40]
    quartiles = [10, 13, 8, 20]
    # set at 4 Q, a quarter of the way toward 4 Q rounded toward minus infinity
    assert next_levels(levels, quartiles, [False] * 4, 11) == [40, 43, 38, 50]
    assert next_levels([None, 41, 41, 41], [10, 10, 11, 9], [False] * 4, 11) == [40, 40, 41, 39]
    # a zeroed RX rises by one while G under 4 Q and holds otherwise
    assert next_levels([None, 40, 40, 40], [10, 11, 10, 9], [False, True, True, True], 11) == \
        [40, 40, 40, 40]
    assert next_levels([None, 40, 40, 40], [10, 13, 12, 9], [False, True, True, True], 11) == \
        [40, 41, 40, 40]
    assert next_levels([None, 40, 40, 40], [10, 13, 12, 9], [False, True, True, True], 0) == \
        [40, 41, 41, 40]


def token_items(frames, n_s):
    """ingest -> itfm items of frames given as (chirps, RX, N_s) int parts, tag 0, one TX."""
    items = []
    for re, im in frames:
        for c in range(len(re)):
            for index in range(n_s):
                word = 0
                for rx in range(NUM_RX):
                    lane = (int(im[c, rx, index]) & 0xFFFF) << 16 | (int(re[c, rx, index]) & 0xFFFF)
                    word |= lane << (32 * rx)
                items.append({"kind": TOK_DATA, "tag": 0, "loop": c, "tx": 0, "index": index,
                              "data": word})
            items.append({"kind": TOK_CHIRP_END, "tag": 0, "loop": c, "tx": 0, "index": 0,
                          "zero": 0, "rx_sat": 0})
        items.append({"kind": TOK_FRAME_END, "tag": 0, "loop": 0, "tx": 0, "index": 0})
    return items


def noise_parts(rng, chirps, n_s, sigma):
    shape = (chirps, NUM_RX, n_s)
    return (np.round(rng.normal(0, sigma, shape)).astype(np.int64),
            np.round(rng.normal(0, sigma, shape)).astype(np.int64))


def test_burst_from_first_chirp_zeroed_after_a_quiet_frame():
    """A burst over 62 % of every chirp from a frame's first chirp is zeroed against the frame before.

    The token model carries the running levels over FRAME_END and agrees with
    the frame model given the levels of the frame before.
    """
    rng = np.random.default_rng(61)
    n_s, chirps = 128, 8
    quiet = noise_parts(rng, chirps, n_s, 100.0)
    loud_re, loud_im = noise_parts(rng, chirps, n_s, 100.0)
    loud_re[..., :80] += 14000
    levels = [None] * NUM_RX
    quiet_out = mitigate_frame(*quiet, RESET_CTRL, levels=levels)
    assert quiet_out[2] == 0
    out_re, out_im, count = mitigate_frame(loud_re, loud_im, RESET_CTRL, levels=levels)
    assert count == chirps * NUM_RX
    assert not out_re.any() and not out_im.any()

    # The same frame right after a reset: its first chirp sets the level from a
    # quartile under the burst, so only that chirp keeps the samples past the burst.
    out_re, _, count = mitigate_frame(loud_re, loud_im, RESET_CTRL)
    assert out_re[0, :, 90:].any(axis=-1).all()
    assert not out_re[1:].any()

    model = ItfmModel({0: n_s}, {0: 1}, {0: 32767}, {0: RESET_CTRL})
    out = model.run(token_items([quiet, (loud_re, loud_im)], n_s))
    ends = [token for token in out if token[0] == TOK_FRAME_END]
    assert [token[7] for token in ends] == [0, chirps * NUM_RX]
    data = [token[7] for token in out if token[0] == TOK_DATA]
    assert not any(data[chirps * NUM_RX * n_s:])
    assert model.levels == levels

    # a reset clears the levels, so the loud frame alone is not zeroed whole
    model.reset()
    assert model.levels == [None] * NUM_RX
    out = model.run(token_items([(loud_re, loud_im)], n_s))
    assert [token[7] for token in out if token[0] == TOK_FRAME_END] == [count]


def test_burst_over_45_percent_of_every_chirp():
    """A 20 dB burst over 45 % of every chirp on all RX is flagged, and no RX is zeroed whole."""
    rng = np.random.default_rng(62)
    n_s, chirps, length, sigma = 512, 32, 230, 100.0
    re, im = noise_parts(rng, chirps, n_s, sigma)
    n = np.arange(length)
    starts = rng.integers(0, n_s - length, chirps)
    for c, start in enumerate(starts):
        sweep = 10 * sigma * math.sqrt(2) * np.exp(1j * (0.02 * np.pi * (n - length / 2) ** 2
                                                         + rng.uniform(0, 2 * np.pi)))
        re[c, :, start:start + length] += np.round(sweep.real).astype(np.int64)
        im[c, :, start:start + length] += np.round(sweep.imag).astype(np.int64)
    out_re, out_im, count = mitigate_frame(re, im, RESET_CTRL)
    assert count >= chirps * NUM_RX
    zeroed = 0
    for c, start in enumerate(starts):
        burst = slice(start, start + length)
        for rx in range(NUM_RX):
            assert out_re[c, rx].any(), (c, rx)
            hit = (out_re[c, rx, burst] == 0) & (out_im[c, rx, burst] == 0)
            assert hit.any(), (c, rx)
            zeroed += int(hit.sum())
    share = zeroed / (chirps * NUM_RX * length)
    print(f"burst samples zeroed: {share:.3f}")
    assert share > 0.9
