# =============================================================================
# cube.py : range FFT of a frame and the cube buffer layout
# =============================================================================

import numpy as np

from .fft import fft_fixed
from .fixed import SatCounter

SAT_MAX = 65535


def rfft_frame(cfg, samples_re, samples_im, counter=None):
    """Range FFT of every chirp; inputs [loop, tx, rx, n_s] -> bins [loop, tx, rx, n_r]."""
    if counter is None:
        counter = SatCounter()
    window = np.array(cfg.range_window, dtype=np.int64)
    re, im = fft_fixed(samples_re, samples_im, window, cfg.n_r, cfg.rfft_scale, counter)
    return re, im, min(SAT_MAX, counter.count)


def cube_addr(cfg, base, r, l, t):
    """Byte address of the cube beat of (range bin r, loop l, TX t)."""
    g = cfg.groups
    burst = ((((r // 8) * g + (l // 16)) * cfg.n_tx + t) * 8 + ((l // 2) % 8))
    return base + burst * 256 + (8 * (l % 2) + (r % 8)) * 16


def pack_beat(re4, im4):
    """Four RX complex samples to a 16-byte little-endian beat."""
    words = (np.asarray(re4, dtype=np.int64) & 0xFFFF) | ((np.asarray(im4, dtype=np.int64) & 0xFFFF) << 16)
    return b"".join(int(w).to_bytes(4, "little") for w in words)


def pair_written(cfg, received):
    """[pair, tx] flags: the pair holds at least one received chirp."""
    rec = np.asarray(received, dtype=bool)
    return rec[0::2] | rec[1::2]


def cube_writes(cfg, base, bins_re, bins_im, received):
    """Expected cube bursts: {burst address: 256 bytes}."""
    written = pair_written(cfg, received)
    n_pairs = cfg.n_l_even // 2
    words = (bins_re & 0xFFFF) | ((bins_im & 0xFFFF) << 16)       # [loop, tx, rx, bin]
    words = words.astype(np.uint32)
    bursts = {}
    for pair in range(n_pairs):
        for t in range(cfg.n_tx):
            if not written[pair, t]:
                continue
            for col in range(cfg.n_r // 8):
                addr = cube_addr(cfg, base, col * 8, 2 * pair, t)
                block = np.empty((2, 8, 4), dtype=np.uint32)     # [loop parity, bin, rx]
                for parity in range(2):
                    block[parity] = words[2 * pair + parity, t, :, col * 8:col * 8 + 8].T
                bursts[addr] = block.astype("<u4").tobytes()
    return bursts


def cube_image(cfg, base, bursts, fill):
    """Whole buffer as bytes: `fill` (bytes of the buffer span) overlaid by bursts."""
    image = bytearray(fill)
    for addr, data in bursts.items():
        offset = addr - base
        image[offset:offset + len(data)] = data
    return bytes(image)


def cube_read(cfg, bins_re, bins_im, received):
    """Pass-1 input [range bin, loop (N_d), channel v] as read from the cube."""
    written = pair_written(cfg, received)
    n_ch = cfg.n_ch
    out_re = np.zeros((cfg.n_r, cfg.n_d, n_ch), dtype=np.int64)
    out_im = np.zeros((cfg.n_r, cfg.n_d, n_ch), dtype=np.int64)
    for l in range(cfg.n_l):
        for t in range(cfg.n_tx):
            if not written[l // 2, t]:
                continue
            for rx in range(4):
                out_re[:, l, 4 * t + rx] = bins_re[l, t, rx]
                out_im[:, l, 4 * t + rx] = bins_im[l, t, rx]
    return out_re, out_im


def cube_read_order(cfg):
    """Section 8.1 sample order: list of (column, loop, offset j, channel) per lane."""
    order = []
    for col in range(cfg.n_r // 8):
        for l in range(cfg.n_d):
            for j in range(4):
                for v in range(cfg.n_ch):
                    order.append((col, l, j, v))
    return order
