# ============================================================================
# mbf_bitmodel.py : bit-true model of the fixed-point datapath
# ============================================================================
#
# Inputs are decoded line-entry and table fields on the grids of the
# fixed-point datapath specification. Table encodings are not modelled here.

import math
from dataclasses import dataclass, field

import numpy as np

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------

CHANNELS       = 64
BEAMS          = 4
PTR_MAX        = 65535
FRAC_MIN       = -32
FRAC_MAX       = 63
WINDOW_DEPTH   = 16
ZONE           = 16
G_NEVER        = (1 << 26) - 1
OVERRANGE_MAX  = 65535
NCO_SEGMENTS   = 8
FIR_TAPS       = 32
GAIN_ENTRIES   = 64
CORDIC_GAIN    = 1.6467602581
CORDIC_ANGLES  = (67108864, 39616676, 20932363, 10625595, 5333416, 2669308, 1334980,
                  667531, 333770, 166886, 83443, 41722, 20861, 10430)

DROP_NONE      = "none"
DROP_OVERRUN   = "overrun"
DROP_WINDOW    = "window"
DROP_DELAY     = "delay"


def rnd(value, shift):
    """Round half up by an arithmetic shift."""
    return (value + (1 << (shift - 1))) >> shift


def signed(value, bits):
    value = value & ((1 << bits) - 1)
    return value - ((value >> (bits - 1)) & 1) * (1 << bits)


# ----------------------------------------------------------------------------
# Line entry and tables
# ----------------------------------------------------------------------------

@dataclass
class BeamEntry:
    ox: int                          # origin, 1/64 um
    oz: int
    ux: int                          # sin theta, 2^-23
    uz: int                          # cos theta, 2^-23
    nco_profile: int = 0


@dataclass
class LineEntry:
    beams: list                      # four BeamEntry, unused ones included
    beams_minus_one: int
    start_sample: int                # n0
    depth_step: int                  # ds, 2^-14 sample
    length: int
    decimation: int                  # R
    f_number: int                    # F * 16
    aperture_start: int
    tx_model: str = "focused"
    tx_offset: int = 0               # 2^-8 sample
    tx_direction: tuple = (0, 1 << 23)
    tx_source: tuple = (0, 0)        # 1/64 um
    gain_shift: int = 0
    tap: bool = False
    tap_channels: tuple = (0, 1, 2, 3)


@dataclass
class Tables:
    geometry: np.ndarray             # (elements, 2) codes, 1/64 um
    dead: np.ndarray                 # (elements,) bool
    sigma: int                       # sample units per 1/64 um, 2^-36
    window: np.ndarray               # 128 entries, 12 bits
    fir: np.ndarray                  # 32 coefficients, Q2.16, c[0] newest
    gain: np.ndarray                 # 64 entries, Q4.12
    nco: list = field(default_factory=list)   # profiles of (start, freq, slope)


def channel_elements(aperture_start):
    channel = np.arange(CHANNELS)
    return aperture_start + np.mod(channel - aperture_start, CHANNELS)


# ----------------------------------------------------------------------------
# Channel conditioning
# ----------------------------------------------------------------------------

def condition(codes, overrange, hp_shift, bypass=False, dead=None, lane_map=None, mean=None):
    """High-pass filter, lane map and dead-channel mask over a sample stream.

    Codes and overrange are (lanes, samples). Mean is the running state M of
    every channel, zero after reset. Returns values, flags and the new mean.
    """
    codes = np.asarray(codes, dtype=np.int64)
    overrange = np.asarray(overrange, dtype=bool)
    lane_map = np.arange(CHANNELS) if lane_map is None else np.asarray(lane_map)
    dead = np.zeros(CHANNELS, dtype=bool) if dead is None else np.asarray(dead, dtype=bool)
    x = codes[lane_map]
    flags = overrange[lane_map].copy()
    state = np.zeros(CHANNELS, dtype=np.int64) if mean is None else np.array(mean, dtype=np.int64)
    values = np.empty_like(x)

    for i in range(x.shape[1]):
        sample = x[:, i]
        values[:, i] = (sample * (1 << 16) - state + (1 << 15)) >> 16
        state = state - (state >> hp_shift) + sample * (1 << (16 - hp_shift))

    if bypass:
        values = x.copy()
    values[dead] = 0
    flags[dead] = False
    return values, flags, state


# ----------------------------------------------------------------------------
# Focusing delay engine
# ----------------------------------------------------------------------------

def _beam_constants(entry, sigma, has_wave_tx=True):
    r0 = entry.start_sample * entry.depth_step
    model = entry.tx_model if has_wave_tx else "focused"
    ax, az = entry.tx_direction
    result = []
    for beam in entry.beams:
        su = (rnd(entry.depth_step * beam.ux, 7), rnd(entry.depth_step * beam.uz, 7))
        v = (rnd(2 * beam.ox * sigma + r0 * beam.ux, 21),
             rnd(2 * beam.oz * sigma + r0 * beam.uz, 21))
        cq = rnd(su[0] ** 2 + su[1] ** 2, 36)
        if model == "focused":
            t0 = r0 * (1 << 18) + entry.tx_offset * (1 << 24)
            tstep = entry.depth_step * (1 << 18)
        elif model == "plane":
            t0 = rnd(v[0] * ax + v[1] * az, 7) + entry.tx_offset * (1 << 24)
            tstep = rnd(su[0] * ax + su[1] * az, 21)
        else:
            t0 = entry.tx_offset * (1 << 24)
            tstep = 0
        result.append(dict(su=su, v=v, cq=cq, t0=t0, tstep=tstep))
    return model, result


def _setup_slot(x, z, sigma, beam):
    p_x, p_z = rnd(x * sigma, 20), rnd(z * sigma, 20)
    d_x, d_z = beam["v"][0] - p_x, beam["v"][1] - p_z
    q0 = min(rnd(d_x * d_x + d_z * d_z, 8), (1 << 56) - 1)
    dq0 = 2 * rnd(d_x * beam["su"][0] + d_z * beam["su"][1], 22) + beam["cq"]
    d0 = math.isqrt(q0 >> 24)
    return q0 - (d0 * d0 << 24), dq0, d0


def delay_engine(entry, tables, has_wave_tx=True):
    """Pointer, fraction and under flag of every pair at every output sample.

    Returns ptr and frac (the unclamped f = T32 - 32 ptr), each (K, 64, 4).
    """
    count = max(entry.length, 1)
    if entry.tap:
        ptr = (entry.start_sample + np.arange(count)) % (1 << 16)
        ptr = np.broadcast_to(ptr[:, None, None], (count, CHANNELS, BEAMS)).copy()
        return ptr, np.zeros_like(ptr)

    model, constants = _beam_constants(entry, tables.sigma, has_wave_tx)
    elements = channel_elements(entry.aperture_start)
    slots = [tuple(tables.geometry[e]) for e in elements] + [tuple(entry.tx_source)]

    # Setup of 64 channels and the transmit source
    residual = np.zeros((CHANNELS + 1, BEAMS), dtype=np.int64)
    first = np.zeros_like(residual)
    distance = np.zeros_like(residual)
    for row, (x, z) in enumerate(slots):
        for b, beam in enumerate(constants):
            state = _setup_slot(x, z, tables.sigma, beam)
            residual[row, b], first[row, b], distance[row, b] = state
    second = np.array([2 * c["cq"] for c in constants], dtype=np.int64)
    t = np.array([c["t0"] for c in constants], dtype=np.int64)
    tstep = np.array([c["tstep"] for c in constants], dtype=np.int64)

    ptr = np.empty((count, CHANNELS, BEAMS), dtype=np.int64)
    frac = np.empty_like(ptr)
    pointer = None
    one = np.int64(1 << 24)

    for k in range(count):
        # Fraction and delay sum
        quotient = ((residual >> 18) << 10) // ((2 * distance + 1) << 6)
        root = (distance << 12) + (quotient << 2)
        total = root[:CHANNELS] + (t >> 20) + 64
        if model == "diverging":
            total = total + root[CHANNELS]
        t32 = total >> 7
        candidate = np.clip(t32 >> 5, 0, PTR_MAX)

        # Pointer never moves back and steps at most one
        if pointer is None:
            pointer = candidate
        else:
            pointer = pointer + ((candidate > pointer) & (pointer < PTR_MAX))
        ptr[k] = pointer
        frac[k] = t32 - 32 * pointer

        # Square-root-free recurrence
        total_q = residual + first
        up = total_q - (2 * distance + 1) * one >= 0
        down = (total_q < 0) & ~up
        residual = np.where(up, total_q - (2 * distance + 1) * one,
                            np.where(down, total_q + (2 * distance - 1) * one, total_q))
        distance = distance + up - down
        first = first + second
        t = t + tstep

    return ptr, frac


# ----------------------------------------------------------------------------
# Aperture and apodization engine
# ----------------------------------------------------------------------------

def _reciprocals(entry, zones):
    result = []
    for z in range(zones):
        depth = max((entry.start_sample + ZONE * z) * entry.depth_step, 1 << 18)
        if z < 3:
            y = (1 << 45) // depth
        else:
            error = (((1 << 46) - depth * result[-1]) % (1 << 61)) >> 15
            y = ((result[-1] * (error & 0xFFFFFFFF)) >> 30) & ((1 << 28) - 1)
        result.append(y)
    return result


def lateral_gate(entry, tables):
    """G of every channel-beam pair, shape (64, 4)."""
    elements = channel_elements(entry.aperture_start)
    sigma = tables.sigma
    position = np.array([[rnd(int(c) * sigma, 24) for c in tables.geometry[e]] for e in elements],
                        dtype=np.int64)
    gate = np.empty((CHANNELS, BEAMS), dtype=np.int64)
    for b, beam in enumerate(entry.beams):
        origin = (rnd(2 * beam.ox * sigma, 25), rnd(2 * beam.oz * sigma, 25))
        dx = (position[:, 0] - origin[0]) >> 6
        dz = (position[:, 1] - origin[1]) >> 6
        cross = dx * (beam.uz >> 5) - dz * (beam.ux >> 5)
        lateral = np.minimum(np.abs(cross) >> 18, (1 << 22) - 1)
        g = lateral * entry.f_number
        never = (g >= 1 << 26) | tables.dead[elements] | (b > entry.beams_minus_one) | entry.tap
        gate[:, b] = np.where(never, G_NEVER, g)
    return gate


def zone_weights(entry, tables):
    """Window weight of every pair per zone, shape (zones + 1, 64, 4)."""
    count = max(entry.length, 1)
    zones = (count + ZONE - 1) // ZONE + 1
    gate = lateral_gate(entry, tables)
    weights = np.zeros((zones, CHANNELS, BEAMS), dtype=np.int64)
    if entry.tap:
        return weights
    for z, y in enumerate(_reciprocals(entry, zones)):
        shift = 28 - y.bit_length()
        mantissa = ((y << shift) >> 12) & 0xFFFF
        scaled = (gate << 3) >> shift
        product = (scaled & 0xFFFF) * mantissa
        inside = (scaled < 1 << 16) & (product < 1 << 31)
        index = (product >> 24) & 127
        weights[z] = np.where(inside, np.asarray(tables.window)[index], 0)
    return weights


# ----------------------------------------------------------------------------
# NCO
# ----------------------------------------------------------------------------

def nco(profile, start_sample, count):
    """Frequency word and phase (2^-24 turn) of each output sample."""
    used = [profile[0]]
    for segment in profile[1:NCO_SEGMENTS]:
        if segment[0] <= used[-1][0]:
            break
        used.append(segment)
    starts = np.array([s[0] for s in used])
    depth = start_sample + np.arange(count)
    index = np.clip(np.searchsorted(starts, depth, side="right") - 1, 0, None)
    start = starts[index]
    freq = np.array([s[1] for s in used], dtype=np.int64)[index]
    slope = np.array([s[2] for s in used], dtype=np.int64)[index]
    accumulator = np.mod(freq * (1 << 16) + slope * signed(depth - start, 17), 1 << 40)
    omega = accumulator >> 16
    theta = np.mod(np.concatenate([[0], np.cumsum(omega[:-1])]), 1 << 24)
    return omega, theta


# ----------------------------------------------------------------------------
# Phase rotation
# ----------------------------------------------------------------------------

def rotate(sample, weight, frac, omega, theta):
    """CORDIC product of every pair; omega and theta broadcast per beam."""
    s = weight * sample
    m = np.mod(omega * frac, 1 << 29)
    phi = np.mod(m - theta * 32, 1 << 29)
    w = s >> 3
    quadrant = ((phi >> 27) + ((phi >> 26) & 1)) & 3
    z = signed(phi, 27)
    x = np.select([quadrant == 0, quadrant == 2], [w, -w], 0)
    y = np.select([quadrant == 1, quadrant == 3], [w, -w], 0)
    for i, angle in enumerate(CORDIC_ANGLES):
        d = np.where(z >= 0, 1, -1)
        x, y = x - d * (y >> i), y + d * (x >> i)
        z = z - d * angle
    return (x + 16) >> 5, (y + 16) >> 5


# ----------------------------------------------------------------------------
# Beam filter
# ----------------------------------------------------------------------------

def rho(decimation):
    shift = (decimation ** 4).bit_length() - 1
    return ((1 << 15) * (1 << shift) * 2 + decimation ** 4) // (2 * decimation ** 4)


def beam_filter(x, decimation, fir, gain, gain_shift):
    """CIC, FIR and depth gain of one component; returns output and saturation."""
    x = np.asarray(x, dtype=np.int64)
    length = len(x)
    outputs = -(-length // decimation)
    first = (length - 1) % decimation
    taps = np.ones(decimation, dtype=np.int64)
    kernel = np.convolve(np.convolve(taps, taps), np.convolve(taps, taps))
    y = np.convolve(x, kernel)[first + decimation * np.arange(outputs)]
    shift = (decimation ** 4).bit_length() - 1
    v = (y + (1 << (shift + 1))) >> (shift + 2)
    a = np.convolve(v, np.asarray(fir, dtype=np.int64))[:outputs]
    f = (a + (1 << 15)) >> 16

    # Depth gain
    gain = np.asarray(gain, dtype=np.int64)
    j = np.arange(outputs)
    index = j >> gain_shift
    part = ((j - (index << gain_shift)) << 16) >> gain_shift
    low = gain[np.minimum(index, GAIN_ENTRIES - 1)]
    high = gain[np.minimum(index + 1, GAIN_ENTRIES - 1)]
    step = ((high - low) * part + (1 << 15)) >> 16
    g = np.where(index >= GAIN_ENTRIES - 1, gain[-1], low + step)
    effective = (g * rho(decimation) + (1 << 14)) >> 15

    z = (f * effective + (1 << 19)) >> 20
    clipped = np.clip(z, -32768, 32767)
    return clipped, bool(np.any(clipped != z))


# ----------------------------------------------------------------------------
# Line
# ----------------------------------------------------------------------------

@dataclass
class LineResult:
    iq: np.ndarray                   # (outputs, 4, 2) int, I then Q
    cause: str
    cause_sample: int
    overrange: int
    saturated: bool
    ptr: np.ndarray
    frac: np.ndarray
    weight: np.ndarray
    tap: np.ndarray = None           # (length, 4) raw 16-bit tap samples


def line(values, flags, line_ts, entry, tables, has_wave_tx=True):
    """Expected beam-filter output of one line from the conditioned ring data.

    Values and flags are (64, samples) with absolute sample index on axis 1.
    A sample outside the stream counts as lost, which stands in for a ring
    overrun. DELAY is checked after the delay buffer's own causes, because its
    place among them is not given yet.
    """
    count = max(entry.length, 1)
    ptr, frac = delay_engine(entry, tables, has_wave_tx)
    weights = zone_weights(entry, tables)
    zone = np.arange(count) // ZONE
    weight = weights[zone]
    active = (weight != 0) | (weights[zone + 1] != 0)

    # Window selection
    base = ptr.min(axis=2, keepdims=True)
    index = ptr - base
    where = line_ts + base + np.minimum(index, WINDOW_DEPTH - 1)
    lost = (where < 0) | (where >= values.shape[1])
    where = np.clip(where, 0, values.shape[1] - 1)
    channel = np.arange(CHANNELS)[None, :, None]
    sample = np.where(lost, 0, values[channel, where])
    overrange = flags[channel, where] & ~lost

    # Needed pairs and checks
    if entry.tap:
        active = np.zeros_like(active)
        active[:, list(entry.tap_channels), 0] = True
    checks = [(DROP_OVERRUN, active & lost), (DROP_WINDOW, active & (index > WINDOW_DEPTH - 1)),
              (DROP_DELAY, active & (frac < FRAC_MIN))]
    cause, cause_sample = DROP_NONE, count
    for name, hit in checks:
        beats = np.nonzero(hit.any(axis=(1, 2)))[0]
        if len(beats) and beats[0] < cause_sample:
            cause, cause_sample = name, int(beats[0])
    overrange_count = min(int(np.sum(active & overrange)), OVERRANGE_MAX)

    if entry.tap:
        tap = sample[:, list(entry.tap_channels), 0]
        raw = (tap & 0x7FFF) | (overrange[:, list(entry.tap_channels), 0].astype(np.int64) << 15)
        return LineResult(None, cause, cause_sample, overrange_count, False, ptr, frac, weight, raw)

    # Rotation and sum
    omega = np.empty((count, BEAMS), dtype=np.int64)
    theta = np.empty_like(omega)
    for b, beam in enumerate(entry.beams):
        omega[:, b], theta[:, b] = nco(tables.nco[beam.nco_profile], entry.start_sample, count)
    held = np.clip(frac, FRAC_MIN, FRAC_MAX)
    i_part, q_part = rotate(sample, weight, held, omega[:, None, :], theta[:, None, :])
    beam_sum = np.stack([i_part.sum(axis=1), q_part.sum(axis=1)], axis=-1)

    # Filter, unused beams give zero
    outputs = -(-count // entry.decimation)
    iq = np.zeros((outputs, BEAMS, 2), dtype=np.int64)
    saturated = False
    for b in range(BEAMS):
        if b > entry.beams_minus_one or (entry.decimation == 1 and b >= 2):
            continue
        for part in range(2):
            iq[:, b, part], clip = beam_filter(beam_sum[:, b, part], entry.decimation, tables.fir,
                                               tables.gain, entry.gain_shift)
            saturated |= clip
    return LineResult(iq, cause, cause_sample, overrange_count, saturated, ptr, frac, weight)


# ----------------------------------------------------------------------------
# Compounding and packing
# ----------------------------------------------------------------------------

def compound(members, weights):
    """Weighted group sum of member IQ lines; returns output and saturation."""
    limit = 1 << 23
    saturated = False
    total = None
    for position, (iq, weight) in enumerate(zip(members, weights)):
        p = np.asarray(iq, dtype=np.int64) * weight
        if total is None:
            total = p
            continue
        summed = total + p
        total = np.clip(summed, -limit, limit - 1)
        saturated |= bool(np.any(total != summed))
    out = (total + 64) >> 7
    clipped = np.clip(out, -32768, 32767)
    return clipped, saturated or bool(np.any(clipped != out))


def pack(lanes):
    """32-bit lanes of a line into 128-bit words, lane 0 in bits 31:0."""
    lanes = [int(v) & 0xFFFFFFFF for v in lanes]
    words = []
    for first in range(0, len(lanes), 4):
        word = 0
        for j, lane in enumerate(lanes[first:first + 4]):
            word |= lane << (32 * j)
        words.append(word)
    return words


def beam_lanes(iq, beams):
    """Lanes {q, i} of every sample and used beam, in slot order."""
    lanes = []
    for sample in np.asarray(iq):
        for b in range(beams):
            lanes.append(((int(sample[b, 1]) & 0xFFFF) << 16) | (int(sample[b, 0]) & 0xFFFF))
    return lanes


def tap_lanes(tap):
    lanes = []
    for sample in np.asarray(tap):
        lanes.append((int(sample[1]) << 16) | int(sample[0]))
        lanes.append((int(sample[3]) << 16) | int(sample[2]))
    return lanes
