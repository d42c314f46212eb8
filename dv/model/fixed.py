# =============================================================================
# fixed.py : fixed-point helpers shared by the model stages
# =============================================================================

import math

import numpy as np


class SatCounter:
    """Counts the saturations that change a value."""

    def __init__(self):
        self.count = 0

    def add(self, n):
        self.count += int(n)


def sat(x, width, counter=None):
    """Clamp to the width-bit two's complement range."""
    x = np.asarray(x, dtype=np.int64)
    lo = -(1 << (width - 1))
    hi = (1 << (width - 1)) - 1
    y = np.clip(x, lo, hi)
    if counter is not None:
        counter.add(np.count_nonzero(y != x))
    return y


def rnd(x, k):
    """rnd_k(x) = (x + 2^(k-1)) >>> k."""
    x = np.asarray(x, dtype=np.int64)
    if k == 0:
        return x
    return (x + (1 << (k - 1))) >> k


def round_half_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


def clamp16(value):
    return max(-32768, min(32767, value))


def twiddle(e, length):
    """(C, S) of W_length^e in Q1.15, clamped, rounded half away from zero."""
    angle = 2.0 * math.pi * e / length
    c = clamp16(round_half_away(32768.0 * math.cos(angle)))
    s = clamp16(round_half_away(-32768.0 * math.sin(angle)))
    return c, s


def twiddle_table(exponents, length):
    """Vectorised twiddle() over an integer array of exponents."""
    exponents = np.asarray(exponents, dtype=np.int64)
    cs = np.zeros(exponents.shape, dtype=np.int64)
    ss = np.zeros(exponents.shape, dtype=np.int64)
    for e in np.unique(exponents):
        c, s = twiddle(int(e), length)
        cs[exponents == e] = c
        ss[exponents == e] = s
    return cs, ss


def bitrev(value, bits):
    result = 0
    for i in range(bits):
        if value & (1 << i):
            result |= 1 << (bits - 1 - i)
    return result


def bitrev_perm(bits):
    return np.array([bitrev(p, bits) for p in range(1 << bits)], dtype=np.int64)


def next_pow2(n):
    return 1 << (int(n) - 1).bit_length()


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


# =============================================================================
# log2 in unsigned Q8.8
# =============================================================================
LOG_LUT = np.array([math.floor(256.0 * math.log2(1.0 + m / 256.0) + 0.5) for m in range(256)],
                   dtype=np.int64)


def log2q(x):
    """log2q of non-negative integers (scalar or array), unsigned Q8.8."""
    if np.ndim(x) == 0:
        return _log2q_scalar(int(x))
    return log2q_array(x)


def _log2q_scalar(x):
    if x < 0:
        raise ValueError("log2q of a negative value")
    if x == 0:
        return 0
    e = x.bit_length() - 1
    if e >= 8:
        m = (x >> (e - 8)) & 0xFF
    else:
        m = (x << (8 - e)) & 0xFF
    return 256 * e + int(LOG_LUT[m])


def log2q_array(x):
    """Vectorised log2q for int64 arrays below 2^62."""
    x = np.asarray(x, dtype=np.int64)
    out = np.zeros(x.shape, dtype=np.int64)
    nz = x > 0
    v = x[nz]
    e = np.floor(np.log2(v.astype(np.float64))).astype(np.int64)
    # float log2 can be off by one next to powers of two
    e = np.where((np.int64(1) << e) > v, e - 1, e)
    e = np.where((np.int64(1) << (e + 1)) <= v, e + 1, e)
    m = np.where(e >= 8, (v >> np.maximum(e - 8, 0)) & 0xFF, (v << np.maximum(8 - e, 0)) & 0xFF)
    out[nz] = 256 * e + LOG_LUT[m]
    return out
