# =============================================================================
# objects.py : scatterer sets for typical road scenes
# =============================================================================

from dataclasses import dataclass

import numpy as np


@dataclass
class Scatterer:
    x: float              # world frame, metres
    y: float
    vx: float = 0.0       # world velocity, m/s
    vy: float = 0.0
    rcs: float = 1.0      # linear amplitude weight


def point(x, y, rcs=1.0, vx=0.0, vy=0.0):
    return [Scatterer(x, y, vx, vy, rcs)]


def guardrail(y, x0, x1, spacing=1.0, rcs=0.3):
    xs = np.arange(x0, x1, spacing)
    return [Scatterer(float(x), y, 0.0, 0.0, rcs) for x in xs]


def parked_car(x, y, heading=0.0, length=4.5, width=1.8, rcs=0.8, rng=None):
    rng = rng or np.random.default_rng(0)
    c, s = np.cos(heading), np.sin(heading)
    out = []
    for u, w in [(-length / 2, -width / 2), (length / 2, -width / 2), (-length / 2, width / 2),
                 (length / 2, width / 2), (0.0, -width / 2), (0.0, width / 2)]:
        out.append(Scatterer(x + c * u - s * w, y + s * u + c * w, 0.0, 0.0, rcs * rng.uniform(0.5, 1.0)))
    return out


def vehicle(x, y, vx, vy, length=4.5, width=1.8, rcs=1.0, rng=None):
    rng = rng or np.random.default_rng(1)
    heading = np.arctan2(vy, vx) if (vx or vy) else 0.0
    out = parked_car(x, y, heading, length, width, rcs, rng)
    for sc in out:
        sc.vx = vx
        sc.vy = vy
    return out
