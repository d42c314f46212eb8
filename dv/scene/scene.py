# =============================================================================
# scene.py : targets, ego motion and mount pose to ADC samples
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from .radar import Radar


@dataclass
class Mount:
    x: float = 3.7        # vehicle frame, metres
    y: float = 0.9
    yaw: float = np.radians(45.0)


@dataclass
class Ego:
    speed: float = 10.0   # along vehicle x, m/s
    yaw_rate: float = 0.0 # rad/s, counter-clockwise


@dataclass
class Scene:
    radar: Radar = field(default_factory=Radar)
    mount: Mount = field(default_factory=Mount)
    ego: Ego = field(default_factory=Ego)
    scatterers: list = field(default_factory=list)
    amplitude: float = 2000.0      # peak sample amplitude of a unit target at ref_range
    ref_range: float = 10.0
    noise_rms: float = 4.0         # per part, LSB
    seed: int = 1

    def add(self, objects):
        self.scatterers.extend(objects)
        return self

    # geometry
    def sensor_velocity(self):
        """Sensor velocity over ground, in the sensor frame (vx, vy)."""
        v = self.ego.speed
        w = self.ego.yaw_rate
        vx = v - w * self.mount.y
        vy = w * self.mount.x
        c, s = np.cos(-self.mount.yaw), np.sin(-self.mount.yaw)
        return c * vx - s * vy, s * vx + c * vy

    def to_sensor(self, x, y):
        dx, dy = x - self.mount.x, y - self.mount.y
        c, s = np.cos(-self.mount.yaw), np.sin(-self.mount.yaw)
        return c * dx - s * dy, s * dx + c * dy

    def targets(self):
        """Per scatterer: range, sin(azimuth), radial velocity, amplitude."""
        out = []
        svx, svy = self.sensor_velocity()
        c, s = np.cos(-self.mount.yaw), np.sin(-self.mount.yaw)
        for sc in self.scatterers:
            px, py = self.to_sensor(sc.x, sc.y)
            rng = float(np.hypot(px, py))
            if rng < 0.5:
                continue
            ux, uy = px / rng, py / rng
            tvx = c * sc.vx - s * sc.vy
            tvy = s * sc.vx + c * sc.vy
            v_r = (tvx - svx) * ux + (tvy - svy) * uy
            amp = sc.rcs * self.amplitude * min(4.0, (self.ref_range / rng) ** 2)
            out.append((rng, uy, v_r, amp))
        return out

    # ADC samples
    def chirps(self, n_s, n_l, n_tx, rx_count=4):
        """Complex float samples [loop, tx, rx, n] of one frame."""
        rng = np.random.default_rng(self.seed)
        radar = self.radar
        n_r = 1 << (n_s - 1).bit_length()
        n = np.arange(n_s)
        loops = np.arange(n_l)
        out = np.zeros((n_l, n_tx, rx_count, n_s), dtype=np.complex128)
        for distance, sine, v_r, amp in self.targets():
            f_beat = radar.range_bin(distance, n_r) / n_r        # cycles per sample
            f_dop = 2.0 * v_r / radar.wavelength                 # Hz, positive receding
            phase0 = rng.uniform(0, 2 * np.pi)
            fast = np.exp(2j * np.pi * f_beat * n)
            for t in range(n_tx):
                times = (loops * n_tx + t) * radar.loop_time / n_tx
                slow = np.exp(2j * np.pi * f_dop * times)
                for rx in range(rx_count):
                    v = 4 * t + rx
                    ch = np.exp(1j * (np.pi * v * sine + phase0))
                    out[:, t, rx, :] += amp * ch * slow[:, None] * fast[None, :]
        noise = rng.normal(size=out.shape + (2,)) * self.noise_rms
        out += noise[..., 0] + 1j * noise[..., 1]
        return out

    # motion
    def vehicle_pose(self, time):
        """Vehicle reference point (x, y) and heading after `time` seconds of
        constant speed and yaw rate, in the vehicle frame at time 0."""
        v, w = self.ego.speed, self.ego.yaw_rate
        heading = w * time
        if abs(w) < 1e-9:
            return v * time, 0.0, heading
        return v / w * np.sin(heading), v / w * (1.0 - np.cos(heading)), heading

    def moved(self, time, seed=None):
        """The scene seen `time` seconds later, every scatterer moved on at its own
        velocity and placed in the vehicle frame of that time."""
        x0, y0, heading = self.vehicle_pose(time)
        c, s = np.cos(-heading), np.sin(-heading)
        later = replace(self, scatterers=[], seed=self.seed if seed is None else seed)
        for sc in self.scatterers:
            dx, dy = sc.x + sc.vx * time - x0, sc.y + sc.vy * time - y0
            later.scatterers.append(replace(sc, x=c * dx - s * dy, y=s * dx + c * dy,
                                            vx=c * sc.vx - s * sc.vy, vy=s * sc.vx + c * sc.vy))
        return later

    def can(self, time_ns):
        """CAN speed and yaw rate in Q16.16 with their timestamp."""
        speed = int(round(self.ego.speed * 65536)) & 0xFFFF_FFFF
        yaw = int(round(self.ego.yaw_rate * 65536)) & 0xFFFF_FFFF
        return {"speed": speed, "yaw": yaw, "ts": int(time_ns)}


def quantize(samples):
    """Complex float to int16 I/Q with clipping: int array [..., 2]."""
    re = np.clip(np.round(samples.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(samples.imag), -32768, 32767).astype(np.int64)
    return np.stack([re, im], axis=-1)


def road_scene(seed=1, speed=10.0, yaw_rate=0.0, movers=True):
    """Guardrail, parked cars, points and (optionally) moving vehicles."""
    from .objects import guardrail, parked_car, point, vehicle
    rng = np.random.default_rng(seed)
    scene = Scene(ego=Ego(speed, yaw_rate), seed=seed)
    scene.add(guardrail(y=-4.0, x0=0.0, x1=60.0, spacing=2.5))
    scene.add(guardrail(y=8.0, x0=5.0, x1=50.0, spacing=3.0))
    for i in range(4):
        scene.add(parked_car(10.0 + 7.0 * i, 5.5, rng=rng))
    for _ in range(6):
        scene.add(point(float(rng.uniform(5, 40)), float(rng.uniform(-10, 20)), rcs=float(rng.uniform(0.3, 1.5))))
    if movers:
        scene.add(vehicle(25.0, 12.0, vx=-8.0, vy=0.0, rng=rng))
        scene.add(vehicle(15.0, 20.0, vx=0.0, vy=-5.0, rng=rng))
    return scene


def field_scene(seed=1, speed=10.0, yaw_rate=0.0, points=48, movers=2, half_angle=55.0, ranges=(8.0, 150.0)):
    """Stationary points spread over the field of view, for ego fits, and a few movers."""
    from .objects import point
    rng = np.random.default_rng(seed)
    scene = Scene(ego=Ego(speed, yaw_rate), seed=seed)
    c, s = np.cos(scene.mount.yaw), np.sin(scene.mount.yaw)

    def to_vehicle(rho, theta):
        px, py = rho * np.cos(theta), rho * np.sin(theta)
        return scene.mount.x + c * px - s * py, scene.mount.y + s * px + c * py

    for _ in range(points):
        x, y = to_vehicle(rng.uniform(*ranges), np.radians(rng.uniform(-half_angle, half_angle)))
        scene.add(point(float(x), float(y), rcs=float(rng.uniform(0.5, 1.5))))
    for _ in range(movers):
        x, y = to_vehicle(rng.uniform(*ranges), np.radians(rng.uniform(-half_angle, half_angle)))
        scene.add(point(float(x), float(y), rcs=1.0, vx=float(rng.uniform(-12, 12)), vy=float(rng.uniform(-3, 3))))
    return scene


def point_scene(seed=1, mount=None, speed=10.0, yaw_rate=0.0, rows=(), n_r=128, amplitude=1.0,
                noise_rms=4.0, broadside=45.0, fov=70.0):
    """Isolated stationary points, one at the centre of each range bin in `rows`.

    The vehicle speed is set so that the sensor moves at `speed` over ground. Each
    point lies within `broadside` degrees of broadside to the sensor velocity and
    within `fov` degrees of boresight, with ADC amplitude `amplitude`. Returns the
    scene and the (range bin, azimuth in degrees) of every point.
    """
    from .objects import point
    rng = np.random.default_rng(seed)
    mount = mount or Mount()
    vehicle = yaw_rate * mount.y + np.sqrt(speed ** 2 - (yaw_rate * mount.x) ** 2)
    scene = Scene(mount=mount, ego=Ego(float(vehicle), yaw_rate), noise_rms=noise_rms, seed=seed)
    vx, vy = scene.sensor_velocity()
    heading = np.degrees(np.arctan2(vy, vx))
    c, s = np.cos(mount.yaw), np.sin(mount.yaw)
    truth = []
    for r in rows:
        while True:
            side = 90.0 if rng.random() < 0.5 else -90.0
            theta = (heading + side + rng.uniform(-broadside, broadside) + 180.0) % 360.0 - 180.0
            if abs(theta) <= fov:
                break
        rho = scene.radar.range_of_bin(r, n_r)
        px, py = rho * np.cos(np.radians(theta)), rho * np.sin(np.radians(theta))
        gain = scene.amplitude * min(4.0, (scene.ref_range / rho) ** 2)
        scene.add(point(float(mount.x + c * px - s * py), float(mount.y + s * px + c * py),
                        rcs=amplitude / gain))
        truth.append((int(r), float(theta)))
    return scene, truth
