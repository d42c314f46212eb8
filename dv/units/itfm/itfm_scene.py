# =============================================================================
# itfm_scene.py : point-target chirps with interfering bursts
# =============================================================================

import numpy as np

NOISE_SIGMA = 256.0
TARGETS = ((37.3, 4.0), (101.7, 2.0), (230.2, 1.0), (400.6, 0.5))
EDGE = 4


def quantize(x):
    re = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return re, im


def scene_frame(rng, n_chirps, n_s=512, burst_db=20.0, lengths=(16, 96), edge=EDGE,
                n_rx=4):
    """Clean and interfered chirps as (chirps, RX, N_s) complex arrays.

    Targets are tones at fractional bins with per-sample power given relative
    to the noise. Each chirp gets one burst, another radar's chirp sweeping
    across the band, on every RX at the same place, with raised-cosine edges
    of `edge` samples from the IF filter. The burst peak power is burst_db
    above the scene power (targets plus noise).
    """
    t = np.arange(n_s)
    noise_power = 2 * NOISE_SIGMA ** 2
    clean = (rng.normal(0, NOISE_SIGMA, (n_chirps, n_rx, n_s)) +
             1j * rng.normal(0, NOISE_SIGMA, (n_chirps, n_rx, n_s)))
    for bin_, power in TARGETS:
        phase = rng.uniform(0, 2 * np.pi, (n_chirps, n_rx, 1))
        clean = clean + np.sqrt(power * noise_power) * np.exp(
            1j * (2 * np.pi * bin_ * t / n_s + phase))
    scene_power = noise_power * (1 + sum(p for _, p in TARGETS))
    amplitude = np.sqrt(scene_power * 10 ** (burst_db / 10))

    interfered = clean.copy()
    bursts = []
    for c in range(n_chirps):
        length = int(rng.integers(*lengths))
        start = int(rng.integers(0, n_s - length))
        envelope = np.ones(length)
        ramp = np.sin(np.pi / 2 * np.arange(1, edge + 1) / (edge + 1)) ** 2
        envelope[:edge] = ramp
        envelope[-edge:] = ramp[::-1]
        n = np.arange(length) - length / 2
        sweep = np.pi * n * n / length
        for rx in range(n_rx):
            interfered[c, rx, start:start + length] += amplitude * envelope * np.exp(
                1j * (sweep + rng.uniform(0, 2 * np.pi)))
        bursts.append((start, length))
    return clean, interfered, bursts


def long_burst_frame(rng, n_chirps, fraction, n_s=512, burst_db=20.0, edge=EDGE, n_rx=4):
    """Noise chirps, clean and with one burst over `fraction` of every chirp.

    The scene is complex Gaussian noise, so its magnitude is Rayleigh. Each
    chirp gets one sweep burst_db over the scene power, on every RX at the
    same place, with raised-cosine edges of `edge` samples. Returns (clean,
    interfered, [(start, length)]).
    """
    clean = (rng.normal(0, NOISE_SIGMA, (n_chirps, n_rx, n_s)) +
             1j * rng.normal(0, NOISE_SIGMA, (n_chirps, n_rx, n_s)))
    amplitude = np.sqrt(2 * NOISE_SIGMA ** 2 * 10 ** (burst_db / 10))
    length = int(round(fraction * n_s))
    interfered = clean.copy()
    bursts = []
    if length == 0:
        return clean, interfered, bursts
    ramp = np.sin(np.pi / 2 * np.arange(1, edge + 1) / (edge + 1)) ** 2
    envelope = np.ones(length)
    envelope[:edge] = ramp
    envelope[-edge:] = ramp[::-1]
    n = np.arange(length) - length / 2
    for c in range(n_chirps):
        start = int(rng.integers(0, n_s - length + 1))
        for rx in range(n_rx):
            interfered[c, rx, start:start + length] += amplitude * envelope * np.exp(
                1j * (np.pi * n * n / length + rng.uniform(0, 2 * np.pi)))
        bursts.append((start, length))
    return clean, interfered, bursts


def target_bins():
    return [b for b, _ in TARGETS]


def pack_beats(re, im):
    """(RX, N_s) parts of one chirp to 128-bit beat words."""
    words = []
    for index in range(re.shape[-1]):
        word = 0
        for rx in range(re.shape[0]):
            lane = ((int(im[rx, index]) & 0xFFFF) << 16) | (int(re[rx, index]) & 0xFFFF)
            word |= lane << (32 * rx)
        words.append(word)
    return words
