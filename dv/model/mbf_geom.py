# ============================================================================
# mbf_geom.py : probe geometries and beam definitions
# ============================================================================

from dataclasses import dataclass

import numpy as np

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

MAX_ELEMENTS   = 192
TABLE_LSB      = 1e-6 / 64     # metres per geometry table unit
TABLE_BITS     = 24
MAX_STEER      = np.radians(45.0)
MIN_DEPTH      = 2e-3
MAX_DEPTH      = 300e-3
PROBE_KINDS    = ("linear", "convex", "phased")


# ----------------------------------------------------------------------------
# Fixed-point helpers
# ----------------------------------------------------------------------------

def quantize(values, lsb, bits):
    """Round to a signed integer grid, raising if the word overflows."""
    codes = np.rint(np.asarray(values, dtype=np.float64) / lsb).astype(np.int64)
    limit = 1 << (bits - 1)
    if np.any(codes < -limit) or np.any(codes >= limit):
        raise ValueError(f"value outside {bits}-bit signed range")
    return codes


def to_table(metres):
    return quantize(metres, TABLE_LSB, TABLE_BITS)


def from_table(codes):
    return np.asarray(codes, dtype=np.float64) * TABLE_LSB


# ----------------------------------------------------------------------------
# Probe
# ----------------------------------------------------------------------------

@dataclass
class Probe:
    kind: str
    elements: int
    pitch: float
    radius: float = 0.0

    def __post_init__(self):
        if self.kind not in PROBE_KINDS:
            raise ValueError(f"unknown probe kind {self.kind}")
        if not 1 <= self.elements <= MAX_ELEMENTS:
            raise ValueError("element count out of range")
        if self.kind == "convex" and self.radius <= 0.0:
            raise ValueError("convex probe needs a radius")

    # Element index measured from the array centre, in elements
    def _offset(self, index):
        return np.asarray(index, dtype=np.float64) - (self.elements - 1) / 2

    def surface(self, index):
        """Point and normal on the array face at a (fractional) element index."""
        offset = self._offset(index)
        if self.kind == "convex":
            angle = offset * self.pitch / self.radius
            point = np.stack([self.radius * np.sin(angle),
                              self.radius * (np.cos(angle) - 1.0)], axis=-1)
            normal = np.stack([np.sin(angle), np.cos(angle)], axis=-1)
        else:
            point = np.stack([offset * self.pitch, np.zeros_like(offset)], axis=-1)
            normal = np.stack([np.zeros_like(offset), np.ones_like(offset)], axis=-1)
        return point, normal

    def arc_point(self, angle):
        """Point and normal on a convex face at an arc angle (radians)."""
        angle = np.asarray(angle, dtype=np.float64)
        normal = np.stack([np.sin(angle), np.cos(angle)], axis=-1)
        point = np.stack([self.radius * np.sin(angle),
                          self.radius * (np.cos(angle) - 1.0)], axis=-1)
        return point, normal

    def index_of_angle(self, angle):
        return angle * self.radius / self.pitch + (self.elements - 1) / 2

    def index_of_x(self, x):
        return x / self.pitch + (self.elements - 1) / 2

    def positions(self):
        return self.surface(np.arange(self.elements))[0]

    def normals(self):
        return self.surface(np.arange(self.elements))[1]

    def table(self):
        """Element positions as geometry-table codes, shape (elements, 2)."""
        return to_table(self.positions())

    def table_positions(self):
        """Positions as the block sees them after table quantization."""
        return from_table(self.table())


# ----------------------------------------------------------------------------
# Beam
# ----------------------------------------------------------------------------

@dataclass
class Beam:
    origin: np.ndarray           # (x, z) metres
    theta: float                 # radians from +z towards +x
    start_depth: float           # metres along the beam
    length: int                  # output samples
    decimation: int = 1
    f_number: float = 2.0
    window: str = "rect"
    acceptance: float = np.radians(90.0)
    nco_frequency: float = 5e6

    def __post_init__(self):
        self.origin = np.asarray(self.origin, dtype=np.float64)
        if abs(self.theta) > MAX_STEER + 1e-12:
            raise ValueError("steering beyond 45 degrees")
        if not 1 <= self.decimation <= 16:
            raise ValueError("decimation out of range")

    @property
    def direction(self):
        return np.array([np.sin(self.theta), np.cos(self.theta)])

    def depths(self, sound_speed, sample_rate, samples=None):
        """Depth of each output sample along the beam, metres."""
        k = np.arange(self.length) if samples is None else np.asarray(samples)
        return self.start_depth + k * sound_speed / (2.0 * sample_rate)

    def points(self, sound_speed, sample_rate, samples=None):
        depth = self.depths(sound_speed, sample_rate, samples)
        return self.origin + depth[:, None] * self.direction


def beam_on_probe(probe, position, steer=0.0, **settings):
    """Beam from the array face, steered relative to the local normal.

    Position is the lateral origin in metres for linear and phased probes and
    the arc angle in radians for a convex probe.
    """
    if probe.kind == "convex":
        origin, _ = probe.arc_point(position)
        theta = position + steer
    else:
        origin = np.array([position, 0.0])
        theta = steer
    return Beam(origin=origin, theta=theta, **settings)


def aperture_elements(start, channels=64):
    """Element wired to each channel for an aperture start."""
    channel = np.arange(channels)
    return start + np.mod(channel - start, channels)


def default_aperture_start(probe, centre_index, channels=64):
    start = int(np.rint(centre_index - (channels - 1) / 2))
    return int(np.clip(start, 0, max(probe.elements - channels, 0)))
