# ============================================================================
# mbf_echo.py : element echo synthesis and ADC model
# ============================================================================

from dataclasses import dataclass

import numpy as np

from mbf_exact import transmit_time
from mbf_geom import aperture_elements

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

ADC_BITS       = 14
ADC_MAX        = (1 << (ADC_BITS - 1)) - 1
ADC_MIN        = -(1 << (ADC_BITS - 1))
PULSE_SIGMAS   = 4.5          # envelope is cut this many sigma each side
CHUNK_VALUES   = 1 << 22      # working-set limit per scatterer chunk


# ----------------------------------------------------------------------------
# Pulse
# ----------------------------------------------------------------------------

@dataclass
class Pulse:
    frequency: float
    bandwidth: float = 0.6    # -6 dB fractional bandwidth of the echo

    @property
    def sigma(self):
        """Envelope standard deviation in seconds."""
        sigma_f = self.bandwidth * self.frequency / (2.0 * np.sqrt(2.0 * np.log(2.0)))
        return 1.0 / (2.0 * np.pi * sigma_f)

    @property
    def width_6db(self):
        """-6 dB duration of the envelope in seconds."""
        return 2.0 * np.sqrt(2.0 * np.log(2.0)) * self.sigma

    def __call__(self, tau, phase=0.0):
        carrier = np.cos(2 * np.pi * self.frequency * tau + phase)
        return np.exp(-0.5 * (tau / self.sigma) ** 2) * carrier


# ----------------------------------------------------------------------------
# Phantoms
# ----------------------------------------------------------------------------

def points(coordinates, amplitude=1.0):
    """Scatterer array (x, z, amplitude) from (x, z) or (x, z, amplitude) rows."""
    coordinates = np.atleast_2d(np.asarray(coordinates, dtype=np.float64))
    if coordinates.shape[1] > 2:
        amplitude = coordinates[:, 2]
    amplitudes = np.broadcast_to(amplitude, (len(coordinates),))
    return np.column_stack([coordinates[:, :2], amplitudes])


def speckle(x_range, z_range, density, cysts=(), seed=0):
    """Uniform random scatterers with Gaussian amplitudes.

    Density is per square millimetre. Each cyst is (x, z, radius, amplitude)
    and scales the scatterers inside it, so amplitude 0 is anechoic. The draws
    do not depend on the cysts, which keeps a no-cyst control identical
    outside them.
    """
    rng = np.random.default_rng(seed)
    area = (x_range[1] - x_range[0]) * (z_range[1] - z_range[0]) * 1e6
    count = int(round(density * area))
    x = rng.uniform(*x_range, count)
    z = rng.uniform(*z_range, count)
    amplitude = rng.standard_normal(count)
    for cyst in cysts:
        cx, cz, radius = cyst[:3]
        scale = cyst[3] if len(cyst) > 3 else 0.0
        inside = np.hypot(x - cx, z - cz) < radius
        amplitude[inside] *= scale
    keep = amplitude != 0.0
    return np.column_stack([x[keep], z[keep], amplitude[keep]])


# ----------------------------------------------------------------------------
# Transmit field
# ----------------------------------------------------------------------------

def transmit_field(scatterers, transmit, pulse, sound_speed, tx_positions=None, tx_f_number=2.0):
    """Arrival time (s) and complex amplitude of the transmit wave at each point.

    Plane and diverging waves are ideal. A focused transmit sums the aperture
    elements within the transmit f-number, each delayed to meet at the focus,
    in the narrowband approximation: mean arrival plus the phasor sum at the
    centre frequency.
    """
    where = np.atleast_2d(scatterers)[:, :2]
    if transmit.model != "focused":
        arrival = transmit_time(where, transmit) / sound_speed
        return arrival, np.ones(len(where), dtype=np.complex128)

    direction = np.array([np.sin(transmit.angle), np.cos(transmit.angle)])
    origin = np.asarray(transmit.origin, dtype=np.float64)
    focus_point = origin + transmit.focus * direction
    offset = transmit.default_offset()

    # Transmit aperture
    tx_positions = np.atleast_2d(tx_positions)
    relative = tx_positions - origin
    lateral = np.abs(relative[:, 0] * direction[1] - relative[:, 1] * direction[0])
    active = lateral <= transmit.focus / (2.0 * tx_f_number)
    if not np.any(active):
        active[np.argmin(lateral)] = True
    elements = tx_positions[active]

    # Per-element arrival and narrowband sum
    fire = transmit.focus - np.hypot(*(focus_point - elements).T)
    path = np.hypot(where[:, None, 0] - elements[None, :, 0],
                    where[:, None, 1] - elements[None, :, 1])
    arrival = (fire[None, :] + path + offset) / sound_speed
    mean = arrival.mean(axis=1)
    omega = 2 * np.pi * pulse.frequency
    phasor = np.exp(-1j * omega * (arrival - mean[:, None])).mean(axis=1)
    return mean, phasor


# ----------------------------------------------------------------------------
# Element signals
# ----------------------------------------------------------------------------

def echo_analog(positions, normals, scatterers, transmit, pulse, sound_speed,
                sample_rate, samples, tx_positions=None, tx_f_number=2.0, directivity=True):
    """Float echo of every scatterer at every element, shape (elements, samples).

    Sample i is taken at time i / fs after the transmit time zero.
    """
    positions = np.atleast_2d(positions)
    normals = np.atleast_2d(normals)
    scatterers = np.atleast_2d(scatterers)
    if tx_positions is None:
        tx_positions = positions
    arrival, phasor = transmit_field(scatterers, transmit, pulse, sound_speed,
                                     tx_positions, tx_f_number)
    weight = scatterers[:, 2] * phasor

    count = len(positions)
    half = int(np.ceil(PULSE_SIGMAS * pulse.sigma * sample_rate)) + 1
    taps = np.arange(-half, half + 1)
    signal = np.zeros(count * samples)
    step = max(1, CHUNK_VALUES // (count * len(taps)))

    for first in range(0, len(scatterers), step):
        chunk = slice(first, first + step)
        dx = scatterers[chunk, 0][None, :] - positions[:, 0, None]
        dz = scatterers[chunk, 1][None, :] - positions[:, 1, None]
        distance = np.hypot(dx, dz)
        time = arrival[chunk][None, :] + distance / sound_speed
        amplitude = np.broadcast_to(weight[chunk][None, :], time.shape)
        if directivity:
            cosine = (dx * normals[:, 0, None] + dz * normals[:, 1, None]) / distance
            amplitude = amplitude * np.clip(cosine, 0.0, None)

        # Pulse samples around each arrival
        index = np.rint(time * sample_rate).astype(np.int64)[..., None] + taps
        tau = index / sample_rate - time[..., None]
        wave = np.abs(amplitude)[..., None] * pulse(tau, np.angle(amplitude)[..., None])
        valid = (index >= 0) & (index < samples)
        row = np.arange(count)[:, None, None] * samples
        flat = (row + index)[valid]
        signal += np.bincount(flat, weights=wave[valid], minlength=signal.size)

    return signal.reshape(count, samples)


# ----------------------------------------------------------------------------
# ADC
# ----------------------------------------------------------------------------

def digitize(analog, gain=None, peak_fraction=0.5, noise=0.0, seed=0):
    """14-bit two's complement codes with clipping and the overrange flag.

    Without a gain the largest echo lands at peak_fraction of full scale.
    Noise is the rms of added white noise in LSB.
    """
    if gain is None:
        peak = np.max(np.abs(analog))
        gain = peak_fraction * ADC_MAX / peak if peak > 0 else 1.0
    scaled = analog * gain
    if noise > 0.0:
        scaled = scaled + noise * np.random.default_rng(seed).standard_normal(analog.shape)
    code = np.rint(scaled)
    overrange = (code > ADC_MAX) | (code < ADC_MIN)
    code = np.clip(code, ADC_MIN, ADC_MAX).astype(np.int16)
    return code, overrange, gain


@dataclass
class Echo:
    elements: np.ndarray         # probe element index of each row
    codes: np.ndarray            # int16, (rows, samples)
    overrange: np.ndarray        # bool, (rows, samples)
    gain: float                  # ADC codes per analog unit

    def channels(self, aperture_start, channel_count=64):
        """Rows reordered into receive channels for an aperture start."""
        wanted = aperture_elements(aperture_start, channel_count)
        lookup = {int(e): row for row, e in enumerate(self.elements)}
        rows = [lookup[int(e)] for e in wanted]
        return self.codes[rows], self.overrange[rows]


def synthesize(probe, element_ids, scatterers, transmit, pulse, sound_speed, sample_rate,
               samples, tx_ids=None, tx_f_number=2.0, gain=None, peak_fraction=0.5,
               noise=0.0, seed=0):
    """ADC data of the listed probe elements for one firing."""
    element_ids = np.asarray(element_ids)
    positions = probe.positions()
    normals = probe.normals()
    tx_positions = positions[element_ids if tx_ids is None else np.asarray(tx_ids)]
    analog = echo_analog(positions[element_ids], normals[element_ids], scatterers, transmit,
                         pulse, sound_speed, sample_rate, samples, tx_positions, tx_f_number)
    codes, overrange, gain = digitize(analog, gain, peak_fraction, noise, seed)
    return Echo(element_ids, codes, overrange, gain)

