# =============================================================================
# impair.py : interference, clipping and other radars' chirps
# =============================================================================

import numpy as np


def interference_burst(samples, loop, tx, rx, start, length, amplitude, rng=None):
    """Another radar's chirp crossing the IF band: a short FM sweep, in place."""
    rng = rng or np.random.default_rng(0)
    n_s = samples.shape[-1]
    stop = min(n_s, start + length)
    n = np.arange(stop - start) - (stop - start) / 2
    sweep = amplitude * np.exp(1j * (np.pi * 0.02 * n * n + rng.uniform(0, 2 * np.pi)))
    rxs = range(samples.shape[2]) if rx is None else [rx]
    for r in rxs:
        samples[loop, tx, r, start:stop] += sweep
    return samples


def interference_every_chirp(samples, amplitude, length=24, seed=0):
    """One burst per chirp at a random position, on all RX."""
    rng = np.random.default_rng(seed)
    n_l, n_tx, _, n_s = samples.shape
    for l in range(n_l):
        for t in range(n_tx):
            start = int(rng.integers(0, n_s - length))
            interference_burst(samples, l, t, None, start, length, amplitude, rng)
    return samples


def clip_chirp(samples, loop, tx, rx, gain=40.0):
    """Drive one RX of one chirp into the ADC rails."""
    samples[loop, tx, rx] *= gain
    return samples


def dc_offset(samples, rx, offset):
    """A constant offset of `offset` LSB on I and Q of one RX, in place."""
    samples[:, :, rx] += offset * (1 + 1j)
    return samples
