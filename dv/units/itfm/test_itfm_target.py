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
from dv.units.itfm.itfm_model import (ON_CTRL, RESET_CTRL, ItfmCtrl, Tracker, magnitude,
                                      mitigate_frame, sample_weights)
from dv.units.itfm.itfm_scene import quantize, scene_frame, target_bins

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


# =============================================================================
# Model self-checks against the specification text
# =============================================================================
def test_reset_word():
    assert RESET_CTRL == ItfmCtrl(enable=0, dilate=2, factor=0x60, whole=8)
    assert RESET_CTRL.word() == 0x0008_6020
    assert ON_CTRL.word() == 0x0008_6021


def test_taper_table():
    from dv.units.itfm.itfm_model import TAPER
    assert TAPER == tuple(round(32768 * math.sin(math.pi * d / 18) ** 2) for d in range(1, 9))


def test_magnitude():
    assert magnitude(-32768, -32768) == 49152
    assert magnitude(3, -7) == 8
    assert magnitude(0, 0) == 0


def test_weights_around_flag():
    flags = np.zeros(40, dtype=bool)
    flags[20] = True
    code = sample_weights(flags, 2)
    assert list(code[18:23]) == [0, -1, -2, -1, 0]
    assert code[17] == 1 and code[23] == 1 and code[10] == 8 and code[30] == 8
    assert code[9] == 9


def test_tracker_converges_and_ignores_burst():
    rng = np.random.default_rng(5)
    tracker = Tracker()
    noise = rng.normal(0, 300, 3000) + 1j * rng.normal(0, 300, 3000)
    re, im = quantize(noise)
    a = magnitude(re, im)
    history = []
    for value in a:
        tracker.sample(int(value), ON_CTRL)
        history.append(tracker.median / 16)
    # the estimate jitters by about 2 dB around the median
    assert abs(np.mean(history[200:]) / np.median(a) - 1) < 0.1
    settled = tracker.median
    flags = [tracker.sample(30000, ON_CTRL) for _ in range(200)]
    assert all(flags)
    assert tracker.median == settled
