# =============================================================================
# scenario.py : configurations, scenes and streams for top-level tests
# =============================================================================

import json
from pathlib import Path

import numpy as np

from dv.model.config import Config
from dv.scene.impair import clip_chirp, interference_burst
from dv.scene.objects import point
from dv.scene.scene import Ego, Scene, field_scene, quantize, road_scene
from dv.scene.stream import Defects, Stream, chirp_period

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases"

CUBE_BASE0 = 0x00_0100_0000
CUBE_BASE1 = 0x01_0200_0000
CMAP_BASE = 0x00_0300_0000
BASES = (CUBE_BASE0, CUBE_BASE1)


def load_cases(name):
    return json.loads((CASES / name).read_text())["cases"]


def case_by_name(name, file):
    return next(c for c in load_cases(file) if c["name"] == name)


def hann(n, length):
    i = np.arange(length)
    w = 0.5 - 0.5 * np.cos(2 * np.pi * (i + 0.5) / n)
    w[n:] = 0
    return [int(v) for v in np.round(w * 32767)]


def make_config(case):
    n_s, n_l, n_tx = case["n_s"], case["n_l"], case["n_tx"]
    cfg = Config(n_s=n_s, n_l=n_l, n_tx=n_tx,
                 rfft_scale=case.get("rfft_scale", 0x1FF), dfft_scale=case.get("dfft_scale", 0xFF),
                 cube_base0=CUBE_BASE0, cube_base1=CUBE_BASE1, cmap_base=CMAP_BASE,
                 chirp_gap=case.get("chirp_gap", 4 * chirp_period(n_s)),
                 max_missing=case.get("max_missing", 16), dc_shift=case.get("dc_shift", 0),
                 sat_thresh=case.get("sat_thresh", 16), sat_weight=case.get("sat_weight", 0),
                 cfar_os_alpha=case.get("cfar_os_alpha", 0x300), cfar_ca_alpha=case.get("cfar_ca_alpha", 0x300),
                 mount_x=case.get("mount_x", 950), mount_y=case.get("mount_y", 230),
                 mount_yaw=case.get("mount_yaw", 8192))
    cfg.itfm_ctrl = case.get("itfm_ctrl", 0x0008_6020)
    cfg.range_window = hann(n_s, 512)
    n_d = cfg.n_d
    cfg.doppler_window = hann(n_l, 256) if case.get("doppler_hann", True) else [32767] * 256
    del n_d
    rng = np.random.default_rng(case.get("seed", 0) + 1000)
    cal = []
    for _ in range(12):
        phase = rng.uniform(-0.05, 0.05)
        gain = rng.uniform(0.97, 1.03)
        cal.append((int(round(16384 * gain * np.cos(phase))), int(round(16384 * gain * np.sin(phase)))))
    cfg.calibration = cal
    return cfg


def make_scene(case):
    if case.get("field"):
        scene = field_scene(seed=case["seed"], speed=case.get("speed", 10.0), yaw_rate=case.get("yaw_rate", 0.0))
    elif case.get("road", True):
        scene = road_scene(seed=case["seed"], speed=case.get("speed", 10.0), yaw_rate=case.get("yaw_rate", 0.0))
    else:
        scene = Scene(ego=Ego(case.get("speed", 10.0), 0.0), seed=case["seed"])
        scene.add(point(12.0, 3.0))
    scene.amplitude = case.get("amplitude", 2000.0)
    return scene


def make_samples(case, cfg):
    scene = make_scene(case)
    samples = scene.chirps(cfg.n_s, cfg.n_l, cfg.n_tx)
    for l, t, rx in case.get("clip", []):
        clip_chirp(samples, l, t, rx)
    for l, t, rx, start, length in case.get("interference", []):
        interference_burst(samples, l, t, rx, start, length, 20000.0)
    return quantize(samples), scene


def make_defects(case):
    def pos(items):
        return {(a, b) for a, b, *rest in items}

    return Defects(
        missing=pos(case.get("missing", [])),
        duplicate=pos(case.get("duplicate", [])),
        backward={(a, b): (c, d) for a, b, c, d in case.get("backward", [])},
        short={(a, b): n for a, b, n in case.get("short", [])},
        long={(a, b): n for a, b, n in case.get("long", [])},
        crc={(a, b): n for a, b, n in case.get("crc", [])},
        lose_first=case.get("lose_first", 0),
        lose_last=case.get("lose_last", 0),
        repeat_last=case.get("repeat_last", False),
    )


def make_stream(case, cfg, samples, frames=None, gap=None):
    """The case's frames back to back; only the first carries the defects."""
    frames = case.get("frames", 1) if frames is None else frames
    stream = Stream(start_cycle=0, seed=case["seed"])
    period = case.get("period", chirp_period(cfg.n_s))
    for k in range(frames):
        defects = make_defects(case) if k == 0 else None
        this_period = period if k == 0 else case.get("second_period", period)
        stream.frame(samples, cfg.n_tx, this_period, defects)
        stream.idle(gap if gap is not None else 8 * this_period)
    return stream
