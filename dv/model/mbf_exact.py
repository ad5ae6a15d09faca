# ============================================================================
# mbf_exact.py : exact element-to-focus delay in double precision
# ============================================================================
#
# Every length here is in sample-distance units (c / fs), so a delay comes out
# in samples. The receive path follows "Efficient digital beamforming for
# medical ultrasound imaging", section 2.3.1, equation 2.2, with the transmit
# term generalized to focused, plane-wave and diverging-wave models.

from dataclasses import dataclass, replace

import numpy as np

TX_MODELS = ("focused", "plane", "diverging")


@dataclass
class Transmit:
    model: str = "focused"
    angle: float = 0.0                   # plane-wave or focused direction, radians
    source: tuple = (0.0, 0.0)           # diverging virtual source (x, z)
    origin: tuple = (0.0, 0.0)           # focused beam or diverging reference
    focus: float = None                  # focused depth along the direction
    offset: float = None                 # added to t_tx, None picks the default

    def __post_init__(self):
        if self.model not in TX_MODELS:
            raise ValueError(f"unknown transmit model {self.model}")

    def scaled(self, factor):
        """Copy with every length multiplied, for example metres to samples."""
        return replace(self,
                       source=tuple(np.multiply(self.source, factor)),
                       origin=tuple(np.multiply(self.origin, factor)),
                       focus=None if self.focus is None else self.focus * factor,
                       offset=None if self.offset is None else self.offset * factor)

    def default_offset(self):
        if self.offset is not None:
            return self.offset
        if self.model == "diverging":
            return -float(np.hypot(*np.subtract(self.source, self.origin)))
        return 0.0


def direction(theta):
    return np.array([np.sin(theta), np.cos(theta)])


def focal_points(origin, theta, r0, k):
    """P = O + (r0 + k/2) u for output samples k, shape (K, 2)."""
    k = np.asarray(k, dtype=np.float64)
    return np.asarray(origin, dtype=np.float64) + (r0 + k / 2.0)[:, None] * direction(theta)


def transmit_time(points, transmit, along_beam=None):
    """Transmit reference time at each point.

    The focused model needs the distance along the beam (r0 + k/2), which the
    caller passes as along_beam.
    """
    points = np.atleast_2d(points)
    offset = transmit.default_offset()
    if transmit.model == "focused":
        return np.asarray(along_beam, dtype=np.float64) + offset
    if transmit.model == "plane":
        return points @ direction(transmit.angle) + offset
    return np.hypot(*(points - np.asarray(transmit.source)).T) + offset


def receive_distance(elements, points):
    """|P - E_n| for every element and point, shape (N, K)."""
    elements = np.atleast_2d(elements)
    dx = points[None, :, 0] - elements[:, None, 0]
    dz = points[None, :, 1] - elements[:, None, 1]
    return np.hypot(dx, dz)


def delay(elements, origin, theta, r0, k, transmit=None):
    """Exact delay T = t_tx(P) + |P - E_n| in samples, shape (N, K)."""
    transmit = transmit or Transmit()
    k = np.atleast_1d(np.asarray(k, dtype=np.float64))
    points = focal_points(origin, theta, r0, k)
    t_tx = transmit_time(points, transmit, along_beam=r0 + k / 2.0)
    return t_tx[None, :] + receive_distance(elements, points)


def delay_for_beam(elements_m, beam, sound_speed, sample_rate, transmit_m=None, k=None):
    """Same delay from metre-valued geometry, beam and transmit."""
    scale = sample_rate / sound_speed
    k = np.arange(beam.length) if k is None else k
    transmit = (transmit_m or Transmit()).scaled(scale)
    return delay(np.asarray(elements_m) * scale, beam.origin * scale, beam.theta,
                 beam.start_depth * scale, k, transmit)
