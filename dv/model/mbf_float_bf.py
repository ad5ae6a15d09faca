# ============================================================================
# mbf_float_bf.py : float64 delay-and-sum accuracy reference
# ============================================================================

from dataclasses import dataclass

import numpy as np
from scipy import signal as sps
from scipy.special import i0

from mbf_exact import Transmit, delay

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

INTERP_HALF    = 16           # sinc taps each side of the sample
INTERP_BETA    = 16.0         # Kaiser shape of the interpolator
INTERP_PHASES  = 4096         # kernel table steps per sample
LPF_BETA       = 8.0
LPF_SPAN       = 8.0          # LPF length in periods of its cutoff
CHUNK_VALUES   = 1 << 22

WINDOWS = {
    "rect":    lambda u: np.ones_like(u),
    "hann":    lambda u: 0.5 * (1.0 + np.cos(np.pi * u)),
    "hamming": lambda u: 0.54 + 0.46 * np.cos(np.pi * u),
}


# ----------------------------------------------------------------------------
# Band-limited interpolation
# ----------------------------------------------------------------------------

def _kernel(distance):
    inside = np.abs(distance) < INTERP_HALF
    ratio = np.where(inside, distance / INTERP_HALF, 0.0)
    taper = i0(INTERP_BETA * np.sqrt(1.0 - ratio ** 2)) / i0(INTERP_BETA)
    return np.where(inside, np.sinc(distance) * taper, 0.0)


_OFFSETS = np.arange(-INTERP_HALF + 1, INTERP_HALF + 1)
_TABLE = _kernel(np.arange(INTERP_PHASES + 1)[:, None] / INTERP_PHASES - _OFFSETS)


def interpolate(rows, times):
    """Each row of rows evaluated at fractional sample times, shape of times.

    Kaiser-windowed sinc over 32 samples, flat within 1e-6 up to 0.34 fs
    (22 MHz). The kernel comes from a table linearly interpolated between
    phases, which adds under 1e-8. Samples outside the record read as zero.
    """
    rows = np.atleast_2d(np.asarray(rows, dtype=np.float64))
    times = np.atleast_2d(times)
    count = rows.shape[0]
    padded = np.pad(rows, ((0, 0), (INTERP_HALF, INTERP_HALF + 1)))
    result = np.empty(times.shape)
    step = max(1, CHUNK_VALUES // (count * len(_OFFSETS)))

    for first in range(0, times.shape[1], step):
        part = times[:, first:first + step]
        base = np.floor(part)
        phase = (part - base) * INTERP_PHASES
        lower = np.minimum(phase.astype(np.int64), INTERP_PHASES - 1)
        share = (phase - lower)[..., None]
        weight = _TABLE[lower] * (1.0 - share) + _TABLE[lower + 1] * share
        index = base.astype(np.int64)[..., None] + _OFFSETS + INTERP_HALF
        index = np.clip(index, 0, padded.shape[1] - 1)
        values = np.take_along_axis(padded, index.reshape(count, -1), axis=1).reshape(index.shape)
        result[:, first:first + step] = np.einsum("nkt,nkt->nk", values, weight)
    return result


# ----------------------------------------------------------------------------
# Apodization
# ----------------------------------------------------------------------------

def apodization(positions, normals, beam, depth, focus, alive=None):
    """Weight of each element at each focal point, shape (elements, points).

    Dynamic aperture from the f-number on the lateral distance to the beam
    line, window on the normalized position, acceptance-angle cutoff and the
    dead-element mask.
    """
    relative = positions - beam.origin
    u = beam.direction
    lateral = np.abs(relative[:, 0] * u[1] - relative[:, 1] * u[0])
    half = depth / (2.0 * beam.f_number)
    position = lateral[:, None] / half[None, :]
    weight = np.where(position <= 1.0, WINDOWS[beam.window](np.minimum(position, 1.0)), 0.0)

    # Acceptance angle
    dx = focus[None, :, 0] - positions[:, 0, None]
    dz = focus[None, :, 1] - positions[:, 1, None]
    cosine = (dx * normals[:, 0, None] + dz * normals[:, 1, None]) / np.hypot(dx, dz)
    weight = np.where(cosine >= np.cos(beam.acceptance) - 1e-12, weight, 0.0)

    if alive is not None:
        weight = weight * np.asarray(alive, dtype=np.float64)[:, None]
    return weight


# ----------------------------------------------------------------------------
# Beamformer
# ----------------------------------------------------------------------------

@dataclass
class Line:
    iq: np.ndarray              # complex, one value per decimated sample
    samples: np.ndarray         # output sample index k of each value
    depth: np.ndarray           # metres along the beam
    points: np.ndarray          # (x, z) metres
    rf: np.ndarray              # beam sum before demodulation, every k


def lowpass(cutoff, sample_rate):
    taps = 2 * int(np.ceil(LPF_SPAN * sample_rate / (2.0 * cutoff))) + 1
    return sps.firwin(taps, cutoff, fs=sample_rate, window=("kaiser", LPF_BETA))


def nco_phase(frequency, length, sample_rate, phase0=0.0):
    """Phase at each output sample; frequency is a scalar or one value per sample."""
    frequency = np.broadcast_to(np.asarray(frequency, dtype=np.float64), (length,))
    step = 2 * np.pi * frequency / sample_rate
    return phase0 + np.concatenate([[0.0], np.cumsum(step[:-1])])


def beamform(rf, positions, normals, beam, transmit, sound_speed, sample_rate,
             alive=None, cutoff=None, phase0=0.0, frequency=None):
    """One IQ line by exact-delay delay-and-sum.

    Sample j of the result is output sample j * R of the line, with the
    low-pass filter centred (zero phase). The NCO frequency defaults to the
    beam's own.
    """
    positions = np.atleast_2d(positions)
    normals = np.atleast_2d(normals)
    scale = sample_rate / sound_speed
    k = np.arange(beam.length)
    depth = beam.depths(sound_speed, sample_rate)
    focus = beam.points(sound_speed, sample_rate)

    # Delay, weight and sum
    times = delay(positions * scale, beam.origin * scale, beam.theta,
                  beam.start_depth * scale, k, (transmit or Transmit()).scaled(scale))
    weight = apodization(positions, normals, beam, depth, focus, alive)
    total = np.sum(weight * interpolate(rf, times), axis=0)

    # Demodulation, filter and decimation
    frequency = beam.nco_frequency if frequency is None else frequency
    base = total * np.exp(-1j * nco_phase(frequency, beam.length, sample_rate, phase0))
    if cutoff is None:
        cutoff = min(np.max(frequency), 0.4 * sample_rate / beam.decimation)
    filtered = np.convolve(base, lowpass(cutoff, sample_rate), mode="same")
    keep = slice(None, None, beam.decimation)
    return Line(filtered[keep], k[keep], depth[keep], focus[keep], total)


# ----------------------------------------------------------------------------
# Image metrics
# ----------------------------------------------------------------------------

def width_6db(profile, coordinate=None):
    """Full width at half amplitude around the peak, linearly interpolated."""
    profile = np.abs(np.asarray(profile, dtype=np.float64))
    coordinate = np.arange(len(profile)) if coordinate is None else np.asarray(coordinate)
    peak = int(np.argmax(profile))
    half = profile[peak] / 2.0
    below = np.nonzero(profile < half)[0]
    left = below[below < peak]
    right = below[below > peak]
    if len(left) == 0 or len(right) == 0:
        raise ValueError("profile does not fall 6 dB on both sides")

    def crossing(outer, inner):
        share = (half - profile[outer]) / (profile[inner] - profile[outer])
        return coordinate[outer] + share * (coordinate[inner] - coordinate[outer])

    return crossing(right[0], right[0] - 1) - crossing(left[-1], left[-1] + 1)


def axial_width(line, near=None, window=2e-3):
    """-6 dB axial width (m) of the brightest point within window of depth near."""
    envelope = np.abs(line.iq)
    if near is not None:
        envelope = np.where(np.abs(line.depth - near) < window, envelope, 0.0)
    return width_6db(envelope, line.depth)


def offset_from(origin, direction, target):
    """Signed distance of a point from a line, positive on the +x side."""
    relative = np.asarray(target) - origin
    return relative[0] * direction[1] - relative[1] * direction[0]


def lateral_offset(line, target):
    direction = line.points[-1] - line.points[0]
    return offset_from(line.points[0], direction / np.hypot(*direction), target)


def along_line(line, target):
    """Depth on the line level with a point."""
    direction = line.points[-1] - line.points[0]
    direction = direction / np.hypot(*direction)
    return (np.asarray(target) - line.points[0]) @ direction + line.depth[0]


def lateral_profile(lines, target, window=1e-3):
    """Peak envelope of each line within window of the target's depth on it."""
    profile = []
    for line in lines:
        near = np.abs(line.depth - along_line(line, target)) < window
        profile.append(np.max(np.abs(line.iq[near])) if np.any(near) else 0.0)
    return np.array(profile)


def lateral_width(lines, target, window=1e-3):
    """-6 dB lateral width (m) of a point across a set of lines."""
    profile = lateral_profile(lines, target, window)
    offset = -np.array([lateral_offset(line, target) for line in lines])
    order = np.argsort(offset)
    return width_6db(profile[order], offset[order])


def line_direction(line):
    direction = line.points[-1] - line.points[0]
    return direction / np.hypot(*direction)


def sector_apex(lines, parallel=1e-9):
    """Common point of a sector's lines, or None when the lines are parallel.

    The apex is the least-squares intersection of the lines: the shared origin
    of a phased sector, the centre of curvature of a convex scan.
    """
    directions = np.array([line_direction(line) for line in lines])
    angles = np.arctan2(directions[:, 0], directions[:, 1])
    if np.ptp(angles) < parallel:
        return None
    normals = np.column_stack([directions[:, 1], -directions[:, 0]])
    offsets = np.array([normal @ line.points[0] for normal, line in zip(normals, lines)])
    apex, *_ = np.linalg.lstsq(normals, offsets, rcond=None)
    return apex


def lateral_width_arc(lines, target, window=1e-3):
    """-6 dB lateral width (m) of a point across a sector, along the arc.

    Each line is placed at its angle from the apex minus the target's angle,
    and its peak is taken within window of the target's range from the apex.
    The angular width times that range is the width along the arc.
    """
    apex = sector_apex(lines)
    relative = np.asarray(target) - apex
    reach = np.hypot(*relative)
    bearing = np.arctan2(relative[0], relative[1])
    angle = []
    profile = []
    for line in lines:
        direction = line_direction(line)
        angle.append(np.arctan2(direction[0], direction[1]) - bearing)
        depth = reach - (line.points[0] - apex) @ direction + line.depth[0]
        near = np.abs(line.depth - depth) < window
        profile.append(np.max(np.abs(line.iq[near])) if np.any(near) else 0.0)
    angle = np.array(angle)
    order = np.argsort(angle)
    return width_6db(np.array(profile)[order], angle[order]) * reach


def cnr(values, inside, background):
    """Contrast-to-noise ratio |mu1 - mu2| / sqrt(var1 + var2) of two masks.

    This is equation 3.25 of "Efficient digital beamforming for medical
    ultrasound imaging", section 3.2.3, applied to envelope amplitude.
    """
    first = values[inside]
    second = values[background]
    return abs(first.mean() - second.mean()) / np.sqrt(first.var() + second.var())


def cyst_masks(lines, centre, radius, inner=0.75, gap=1.25):
    """Pixel masks inside a cyst and beside it at the same depth."""
    x = np.array([line.points[:, 0] for line in lines])
    z = np.array([line.points[:, 1] for line in lines])
    distance = np.hypot(x - centre[0], z - centre[1])
    inside = distance < inner * radius
    band = np.abs(z - centre[1]) < inner * radius
    background = band & (np.abs(x - centre[0]) > gap * radius)
    return inside, background
