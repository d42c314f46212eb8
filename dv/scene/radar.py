# =============================================================================
# radar.py : waveform constants and array geometry
# =============================================================================

import math
from dataclasses import dataclass

C = 299_792_458.0


@dataclass
class Radar:
    fc: float = 77e9
    fs: float = 40e6
    loop_time: float = 60e-6
    slope: float = 30e12          # Hz/s
    adc_full_scale: float = 32767.0

    @property
    def wavelength(self):
        return C / self.fc

    def chirp_time(self, loop, tx, n_tx):
        """Start of chirp (l, t) relative to the frame, TDM over n_tx slots."""
        return (loop * n_tx + tx) * self.loop_time / n_tx

    def range_bin(self, distance, n_r):
        """Range FFT bin (float) of a target at `distance` metres."""
        beat = 2.0 * distance * self.slope / C
        return beat * n_r / self.fs

    def range_of_bin(self, r, n_r):
        return r * self.fs / n_r * C / (2.0 * self.slope)

    def doppler_bin(self, radial_velocity, n_d):
        """Signed Doppler bin (float, unwrapped) of a radial velocity."""
        return 2.0 * radial_velocity / self.wavelength * self.loop_time * n_d

    def bin_velocity(self, n_d):
        return self.wavelength / (2.0 * self.loop_time * n_d)

    @property
    def max_velocity(self):
        return self.wavelength / (4.0 * self.loop_time)

    @staticmethod
    def channel_phase(v, sine):
        """Phase of virtual channel v (4t + rx) for a target at sin(theta)."""
        return math.pi * v * sine
