# =============================================================================
# fft.py : bit-accurate radix-2^2 DIF FFT (range and Doppler)
# =============================================================================

import numpy as np

from .fixed import SatCounter, bitrev_perm, rnd, sat, twiddle_table

DATA_W = 18
OUT_W = 16
BETA = (0, 2, 1, 3)


def window_input(x_re, x_im, window, n_fft, counter=None):
    """a_0 = sat_18(rnd_13(x * w)) for the given samples, zero above them."""
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    n_valid = x_re.shape[-1]
    w = np.asarray(window, dtype=np.int64)[:n_valid]
    shape = x_re.shape[:-1] + (n_fft,)
    a_re = np.zeros(shape, dtype=np.int64)
    a_im = np.zeros(shape, dtype=np.int64)
    a_re[..., :n_valid] = sat(rnd(x_re * w, 13), DATA_W, counter)
    a_im[..., :n_valid] = sat(rnd(x_im * w, 13), DATA_W, counter)
    return a_re, a_im


def _stage_twiddles(block, n_fft):
    """Exponents of the twiddle after a stage pair whose first block is `block`."""
    quarter = block // 4
    offsets = np.arange(n_fft) % block
    q = offsets // quarter
    k = offsets % quarter
    beta = np.array(BETA, dtype=np.int64)[q]
    return k * beta


def _twiddle(a, re, im, exps, length, exact, counter):
    """Multiply every element by W_length^e; e = 0 passes unchanged."""
    sel = exps != 0
    if not np.any(sel):
        return a, re, im
    if exact:
        a[..., sel] = a[..., sel] * np.exp(-2j * np.pi * exps[sel] / length)
        return a, re, im
    c, s_ = twiddle_table(exps[sel], length)
    xr = re[..., sel]
    xi = im[..., sel]
    re[..., sel] = sat(rnd(xr * c - xi * s_, 15), DATA_W, counter)
    im[..., sel] = sat(rnd(xr * s_ + xi * c, 15), DATA_W, counter)
    return a, re, im


def butterflies(a_re, a_im, scale_bits, counter=None, exact=False):
    """Run the n butterfly stages in place order; returns bit-reversed output.

    exact=True drops scaling, rounding and saturation and uses float twiddles,
    which must equal numpy.fft.fft.
    """
    n_fft = a_re.shape[-1]
    stages = n_fft.bit_length() - 1
    if exact:
        a = np.asarray(a_re, dtype=np.complex128) + 1j * np.asarray(a_im, dtype=np.complex128)
        re = im = None
    else:
        re = np.array(a_re, dtype=np.int64)
        im = np.array(a_im, dtype=np.int64)
        a = None
    lead = a_re.shape[:-1]
    # a lone radix-2 stage leads when the stage count is odd
    lone = stages % 2

    for s in range(stages):
        block = n_fft >> s
        half = block // 2

        # butterfly
        if exact:
            v = a.reshape(lead + (n_fft // block, block))
            u0 = v[..., :half].copy()
            u1 = v[..., half:].copy()
            v[..., :half] = u0 + u1
            v[..., half:] = u0 - u1
            a = v.reshape(lead + (n_fft,))
        else:
            parts = []
            for part in (re, im):
                v = part.reshape(lead + (n_fft // block, block))
                u0 = v[..., :half].copy()
                u1 = v[..., half:].copy()
                out = np.concatenate([u0 + u1, u0 - u1], axis=-1)
                if (scale_bits >> s) & 1:
                    out = (out + 1) >> 1
                out = sat(out, DATA_W, counter)
                parts.append(out.reshape(lead + (n_fft,)))
            re, im = parts

        # rotation after the stage: lone, trivial, pair twiddle or none
        offsets = np.arange(n_fft) % block
        if lone and s == 0:
            exps = np.where(offsets >= half, offsets - half, 0)
            a, re, im = _twiddle(a, re, im, exps, block, exact, counter)
        elif (s - lone) % 2 == 0:
            sel = offsets >= 3 * block // 4
            if exact:
                a[..., sel] = a[..., sel] * (-1j)
            else:
                new_re = im[..., sel]
                new_im = sat(-re[..., sel], DATA_W, counter)
                re[..., sel] = new_re
                im[..., sel] = new_im
        else:
            pair_block = block * 2
            a, re, im = _twiddle(a, re, im, _stage_twiddles(pair_block, n_fft), pair_block, exact, counter)

    if exact:
        return a
    return re, im


def fft_fixed(x_re, x_im, window, n_fft, scale_bits, counter=None):
    """Window, transform and round one or many sequences (last axis).

    Returns (re, im) in natural bin order as cube/Doppler samples, 16 bits.
    """
    if counter is None:
        counter = SatCounter()
    a_re, a_im = window_input(x_re, x_im, window, n_fft, counter)
    re, im = butterflies(a_re, a_im, scale_bits, counter)
    stages = n_fft.bit_length() - 1
    perm = bitrev_perm(stages)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    out_re[..., perm] = sat(rnd(re, 2), OUT_W, counter)
    out_im[..., perm] = sat(rnd(im, 2), OUT_W, counter)
    return out_re, out_im


def fft_exact(a_re, a_im):
    """Structure check: the stage sequence without any rounding, natural order."""
    n_fft = np.shape(a_re)[-1]
    a = butterflies(np.asarray(a_re), np.asarray(a_im), 0, exact=True)
    perm = bitrev_perm(n_fft.bit_length() - 1)
    out = np.empty_like(a)
    out[..., perm] = a
    return out
