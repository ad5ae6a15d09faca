# ============================================================================
# mbf_bitmodel.py : bit-true model of the fixed-point datapath
# ============================================================================

import math
from dataclasses import astuple, dataclass, field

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
ZONE_NEVER     = 8191
G_NEVER        = (1 << 26) - 1
OVERRANGE_MAX  = 65535
WORD_BYTES     = 16
PACKER_LATENCY = 50           # front sample to its word leaving the DMA's packer, compounding built
DMA_DROP_MAX   = 16           # slot end drop to the line status after that word, assumed
REPORT_DELAY   = {"delay": 1, "overrun": 4, "window": 4, "adc": 4}
NCO_SEGMENTS   = 8
FIR_TAPS       = 32
GAIN_ENTRIES   = 64
CORDIC_GAIN    = 1.6467602581
CORDIC_ANGLES  = (67108864, 39616676, 20932363, 10625595, 5333416, 2669308, 1334980,
                  667531, 333770, 166886, 83443, 41722, 20861, 10430)

DROP_NONE      = "none"
DROP_SEQUENCE  = "sequence"
DROP_BUSY      = "busy"
DROP_CONFIG    = "config"
DROP_OVERRUN   = "overrun"
DROP_WINDOW    = "window"
DROP_DELAY     = "delay"
DROP_ADC       = "adc"
DROP_OVERFLOW  = "overflow"
DROP_AXI       = "axi"
DROP_COMPOUND  = "compound"

CAUSE_CODES    = {DROP_NONE: 0, DROP_SEQUENCE: 1, DROP_BUSY: 2, DROP_CONFIG: 3, DROP_OVERRUN: 4,
                  DROP_WINDOW: 5, DROP_DELAY: 6, DROP_ADC: 7, DROP_OVERFLOW: 8, DROP_AXI: 9,
                  DROP_COMPOUND: 10}
TX_MODELS      = ("focused", "plane", "diverging", "reserved")
DELAY_BLOCK    = 2048         # samples of the delay engine worked at once
CATCH_UP_CHECK = 16           # samples between checks of a lagging pointer
DELAY_CACHE_LINES   = 8       # delay engine results kept for repeated lines
DELAY_CACHE_SAMPLES = 8192    # longest line whose result is kept

_delay_cache = {}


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
    tap: bool = False
    tap_channels: tuple = (0, 1, 2, 3)
    valid: bool = True
    tx_desc: int = 0
    comp_members_minus_one: int = 0
    comp_member: int = 0
    comp_weight: int = 0             # Q1.7
    accept_cos: int = 0              # Q0.12


@dataclass
class Tables:
    geometry: np.ndarray             # (elements, 2) codes, 1/64 um
    dead: np.ndarray                 # (elements,) bool
    sigma: int                       # sample units per 1/64 um, 2^-36
    window: np.ndarray               # 128 entries, 12 bits
    fir: np.ndarray                  # 32 coefficients, Q2.16, c[0] newest
    gain: np.ndarray                 # 64 entries, Q4.12
    nco: list = field(default_factory=list)   # profiles of (start, freq, slope)
    gain_shift: int = 0
    normals: np.ndarray = None       # (elements, 2) sin and cos, Q1.14


def channel_elements(aperture_start):
    channel = np.arange(CHANNELS)
    return aperture_start + np.mod(channel - aperture_start, CHANNELS)


# ----------------------------------------------------------------------------
# Channel conditioning
# ----------------------------------------------------------------------------

def condition(codes, overrange, hp_shift, bypass=False, dead=None, lane_map=None, mean=None,
              keep_mean=True):
    """High-pass filter, lane map and dead-channel mask over a sample stream.

    Codes and overrange are (lanes, samples). Mean is the running state M of
    every channel, zero after reset. Returns values, flags and the new mean.
    In bypass the mean does not reach the values, and without keep_mean it
    is not run at all and comes back as None.
    """
    codes = np.asarray(codes, dtype=np.int64)
    overrange = np.asarray(overrange, dtype=bool)
    lane_map = np.arange(CHANNELS) if lane_map is None else np.asarray(lane_map)
    dead = np.zeros(CHANNELS, dtype=bool) if dead is None else np.asarray(dead, dtype=bool)
    x = codes[lane_map]
    flags = overrange[lane_map].copy()
    state = np.zeros(CHANNELS, dtype=np.int64) if mean is None else np.array(mean, dtype=np.int64)

    if bypass:
        values = x.copy()
        state = _track_mean(x, hp_shift, state)[1] if keep_mean else None
    else:
        ahead, state = _track_mean(x, hp_shift, state)
        values = (x * (1 << 16) - ahead.T + (1 << 15)) >> 16
    values[dead] = 0
    flags[dead] = False
    return values, flags, state


def _track_mean(x, hp_shift, state):
    """Mean ahead of every sample (samples, lanes) and the mean after the last."""
    step = x.T * (1 << (16 - hp_shift))
    ahead = np.empty(step.shape, dtype=np.int64)
    decay = np.empty_like(state)
    for i in range(step.shape[0]):
        ahead[i] = state
        np.right_shift(state, hp_shift, out=decay)
        state -= decay
        state += step[i]
    return ahead, state


# ----------------------------------------------------------------------------
# Focusing delay engine
# ----------------------------------------------------------------------------

def _beam_constants(entry, sigma, has_wave_tx=True):
    r0 = entry.start_sample * entry.depth_step
    model = entry.tx_model if has_wave_tx else "focused"
    ax, az = entry.tx_direction
    result = []
    for b, beam in enumerate(entry.beams):
        # A beam above beams_minus_one follows beam 0 and never moves a window base
        if b > entry.beams_minus_one:
            beam = entry.beams[0]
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

    key = _delay_key(entry, tables, has_wave_tx)
    if key in _delay_cache:
        ptr, frac = _delay_cache[key]
        return ptr.copy(), frac.copy()
    ptr, frac = _delay_arrays(entry, tables, has_wave_tx, count)
    if key is not None and count <= DELAY_CACHE_SAMPLES:
        _delay_cache[key] = (ptr.copy(), frac.copy())
        while len(_delay_cache) > DELAY_CACHE_LINES:
            del _delay_cache[next(iter(_delay_cache))]
    return ptr, frac


def _delay_key(entry, tables, has_wave_tx):
    """Everything the delay engine reads of a line and its tables, or None.

    The entry goes in by its repr so that an int and a float of one value
    never share a result.
    """
    geometry = np.asarray(tables.geometry)
    try:
        key = (repr(astuple(entry)), repr(tables.sigma), bool(has_wave_tx), geometry.dtype.str,
               geometry.shape, geometry.tobytes())
        hash(key)
    except TypeError:
        return None
    return key


def _delay_arrays(entry, tables, has_wave_tx, count):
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
    t0 = np.array([c["t0"] for c in constants], dtype=np.int64)
    tstep = np.array([c["tstep"] for c in constants], dtype=np.int64)

    # Fraction and delay sum, a block of samples at a time
    t32 = np.empty((count, CHANNELS, BEAMS), dtype=np.int64)
    for low in range(0, count, DELAY_BLOCK):
        high = min(low + DELAY_BLOCK, count)
        state = _recurrence_closed(residual, first, distance, second, low, high)
        if state is None:
            return _delay_loop(model, residual, first, distance, second, t0, tstep, count)
        block_residual, block_distance = state
        quotient = ((block_residual >> 18) << 10) // ((2 * block_distance + 1) << 6)
        root = (block_distance << 12) + (quotient << 2)
        t = t0 + np.arange(low, high, dtype=np.int64)[:, None] * tstep
        total = root[:, :CHANNELS] + (t >> 20)[:, None, :] + 64
        if model == "diverging":
            total += root[:, CHANNELS:]
        t32[low:high] = total >> 7

    ptr = _track_pointer(np.clip(t32 >> 5, 0, PTR_MAX))
    return ptr, t32 - 32 * ptr


def _isqrt_array(value):
    """Floor square root of non-negative int64 values below 2^52."""
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)
    root -= root * root > value
    root += (root + 1) * (root + 1) <= value
    return root


def _recurrence_closed(residual, first, distance, second, low, high):
    """Residual and distance of samples low to high - 1 in closed form.

    Residual plus distance squared (2^24) is the running sum of first, so the
    distance is the floor root of that sum while it never steps by more than
    one a sample. Returns None wherever that fails or the sum could overflow,
    and the step-by-step recurrence is run instead.
    """
    one = 1 << 24
    k = np.arange(max(low - 1, 0), high, dtype=np.int64)[:, None, None]
    start = residual + distance * distance * one
    reach = float(high) * (np.abs(first.astype(np.float64)) + high * float(np.abs(second).max()))
    if (np.abs(start.astype(np.float64)) + reach).max() >= 2.0 ** 61:
        return None
    total = start + k * first + (k * (k - 1) // 2) * second
    if total.min() < 0:
        return None
    root = _isqrt_array(total >> 24)
    if low == 0 and not np.array_equal(root[0], distance):
        return None
    if len(root) > 1 and np.abs(np.diff(root, axis=0)).max() > 1:
        return None
    skip = 1 if low > 0 else 0
    return (total - root * root * one)[skip:], root[skip:]


def _delay_loop(model, residual, first, distance, second, t, tstep, count):
    """Step-by-step form of the delay engine, for a root that steps by more than one."""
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


def _track_pointer(candidate):
    """Pointer of every sample, never back and at most one step a sample.

    While the pointer equals the running maximum of the candidate and that
    maximum steps by one at most, the two stay equal. From a larger step on,
    the pointer is stepped sample by sample until every pair has caught up.
    """
    running = np.maximum.accumulate(candidate, axis=0)
    if len(running) < 2:
        return running
    jumps = np.flatnonzero((np.diff(running, axis=0) > 1).any(axis=(1, 2))) + 1
    if len(jumps) == 0:
        return running
    pointer = running.copy()
    k = 0
    for jump in jumps:
        if jump < k:
            continue
        k = jump
        while k < len(pointer):
            ahead = pointer[k - 1]
            pointer[k] = ahead + ((candidate[k] > ahead) & (ahead < PTR_MAX))
            k += 1
            if k % CATCH_UP_CHECK == 0 and np.array_equal(pointer[k - 1], running[k - 1]):
                break
    return pointer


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


def _ray_bounds(a, c):
    """First and last zone that one side of the acceptance cone admits."""
    quotient = np.minimum((np.abs(c) << 10) // np.maximum(np.abs(a), 1), ZONE_NEVER)
    saturated = np.abs(c) >= 8 * np.abs(a)
    ceiling = np.minimum(-((-(np.abs(c) << 10)) // np.maximum(np.abs(a), 1)), ZONE_NEVER)
    first = np.select([(a > 0) & (c < 0), (a < 0) & (c < 0), (a == 0) & (c < 0)],
                      [np.where(saturated, ZONE_NEVER, ceiling), ZONE_NEVER, ZONE_NEVER], 0)
    last = np.select([(a < 0) & (c >= 0), (a < 0) & (c < 0), (a == 0) & (c < 0)],
                     [np.where(saturated, ZONE_NEVER, quotient), 0, 0], ZONE_NEVER)
    return first, last


def accepted_zones(entry, tables):
    """Z_first and Z_last of every pair, shape (64, 4) each."""
    elements = channel_elements(entry.aperture_start)
    sigma = tables.sigma
    c = entry.accept_cos
    s = math.isqrt((1 << 24) - c * c)
    r0 = entry.start_sample * entry.depth_step
    position = np.array([[rnd(int(v) * sigma, 24) for v in tables.geometry[e]] for e in elements],
                        dtype=np.int64)
    nx = np.asarray(tables.normals, dtype=np.int64)[elements, 0]
    nz = np.asarray(tables.normals, dtype=np.int64)[elements, 1]
    rays = [((nx * c + nz * s) >> 14, (nz * c - nx * s) >> 14),
            ((nz * s - nx * c) >> 14, (-(nz * c + nx * s)) >> 14)]

    first = np.zeros((CHANNELS, BEAMS), dtype=np.int64)
    last = np.zeros_like(first)
    for b, beam in enumerate(entry.beams):
        origin = (rnd(2 * beam.ox * sigma, 25), rnd(2 * beam.oz * sigma, 25))
        dx = (position[:, 0] - origin[0]) >> 6
        dz = (position[:, 1] - origin[1]) >> 6
        hx, hz = (r0 * beam.ux) >> 31, (r0 * beam.uz) >> 31
        wx, wz = (entry.depth_step * beam.ux) >> 17, (entry.depth_step * beam.uz) >> 17
        vx, vz = hx - dx, hz - dz
        bounds = []
        for gx, gz in rays:
            a = (gx * wz - gz * wx) >> 12
            cc = (gx * vz - gz * vx) >> 12
            bounds.append(_ray_bounds(a, cc))
        first[:, b] = np.maximum(bounds[0][0], bounds[1][0])
        last[:, b] = np.minimum(bounds[0][1], bounds[1][1])
    return first, last


def zone_weights(entry, tables, accept=False):
    """Window weight of every pair per zone, shape (zones + 1, 64, 4).

    With accept the acceptance-angle cutoff of accept_cos applies.
    """
    count = max(entry.length, 1)
    zones = (count + ZONE - 1) // ZONE + 1
    gate = lateral_gate(entry, tables)
    weights = np.zeros((zones, CHANNELS, BEAMS), dtype=np.int64)
    if entry.tap:
        return weights
    if accept:
        first, last = accepted_zones(entry, tables)
    for z, y in enumerate(_reciprocals(entry, zones)):
        shift = 28 - y.bit_length()
        mantissa = ((y << shift) >> 12) & 0xFFFF
        scaled = (gate << 3) >> shift
        product = (scaled & 0xFFFF) * mantissa
        inside = (scaled < 1 << 16) & (product < 1 << 31)
        if accept:
            inside &= (first <= z) & (z <= last)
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

def _cordic(x, y, z):
    """Fourteen CORDIC stages in place, the direction taken from the sign of z.

    The sign word (0 or -1) negates a step by (step ^ sign) - sign, which
    keeps every stage to in-place integer operations.
    """
    x, y, z = x.copy(), y.copy(), z.copy()
    top = 8 * x.itemsize - 1
    sign = np.empty_like(z)
    x_step = np.empty_like(x)
    y_step = np.empty_like(y)
    for i, angle in enumerate(CORDIC_ANGLES):
        np.right_shift(z, top, out=sign)
        np.right_shift(x, i, out=x_step)
        np.right_shift(y, i, out=y_step)
        np.bitwise_xor(y_step, sign, out=y_step)
        np.subtract(y_step, sign, out=y_step)
        np.bitwise_xor(x_step, sign, out=x_step)
        np.subtract(x_step, sign, out=x_step)
        x -= y_step
        y += x_step
        np.bitwise_xor(sign, angle, out=x_step)
        np.subtract(x_step, sign, out=x_step)
        z -= x_step
    return x, y, z


def rotate(sample, weight, frac, omega, theta):
    """CORDIC product of every pair; omega and theta broadcast per beam."""
    s = weight * sample
    w = s >> 3
    shape = np.broadcast_shapes(np.shape(w), np.shape(frac), np.shape(omega), np.shape(theta))
    x_out = np.zeros(shape, dtype=np.int64)
    y_out = np.zeros(shape, dtype=np.int64)

    # A pair of zero input stays zero through every stage, so only the rest is rotated
    used = np.broadcast_to(w != 0, shape)
    if not used.any():
        return x_out, y_out
    w = np.broadcast_to(w, shape)[used]
    frac = np.broadcast_to(frac, shape)[used]
    omega = np.broadcast_to(omega, shape)[used]
    theta = np.broadcast_to(theta, shape)[used]

    # Modulo 2^29 taken as a mask, which equals the floor modulo on int64
    m = (omega * frac) & ((1 << 29) - 1)
    phi = (m - theta * 32) & ((1 << 29) - 1)
    quadrant = ((phi >> 27) + ((phi >> 26) & 1)) & 3
    z = signed(phi, 27)
    x = np.where(quadrant == 0, w, np.where(quadrant == 2, -w, 0))
    y = np.where(quadrant == 1, w, np.where(quadrant == 3, -w, 0))

    # Narrow words where the inputs leave the gain and the angle sum room in 32 bits
    if np.abs(w).max() < 1 << 27:
        x, y, z = x.astype(np.int32), y.astype(np.int32), z.astype(np.int32)
    x, y, z = _cordic(x, y, z)

    x_out[used] = (x.astype(np.int64) + 16) >> 5
    y_out[used] = (y.astype(np.int64) + 16) >> 5
    return x_out, y_out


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
    report: int = None               # beat after which the cause reaches the line status
    lost: bool = False               # a needed pair inside its window read a lost sample


def needed_pairs(entry, tables, has_wave_tx=True, accept=False):
    """Pointer, fraction, weight and needed flag of every pair and sample."""
    count = max(entry.length, 1)
    ptr, frac = delay_engine(entry, tables, has_wave_tx)
    weights = zone_weights(entry, tables, accept)
    zone = np.arange(count) // ZONE
    weight = weights[zone]
    active = (weight != 0) | (weights[zone + 1] != 0)
    if entry.tap:
        active = np.zeros_like(active)
        active[:, list(entry.tap_channels), 0] = True
    return ptr, frac, weight, active


def line_cause(overrun, window, delay, adc=False):
    """Cause of a line, the beat that raises it and the beat it is reported after.

    overrun, window and delay flag the beats that raise each cause, and adc
    says that an ADC valid gap fell inside the line. The delay engine reports
    DELAY right after its first beat and the delay buffer reports its own
    cause after the line's last beat, so DELAY wins wherever it lies. The
    buffer takes its first beat with a cause, OVERRUN ahead of WINDOW, and
    raises ADC at the last beat only.
    """
    count = len(delay)
    beats = np.nonzero(delay)[0]
    if len(beats):
        return DROP_DELAY, int(beats[0]), int(beats[0])
    beats = np.nonzero(overrun | window)[0]
    if len(beats):
        beat = int(beats[0])
        return (DROP_OVERRUN if overrun[beat] else DROP_WINDOW), beat, count - 1
    if adc:
        return DROP_ADC, count - 1, count - 1
    return DROP_NONE, count, count


def line(values, flags, line_ts, entry, tables, has_wave_tx=True, accept=False, late=None,
         pairs=None, adc=False):
    """Expected beam-filter output of one line from the conditioned ring data.

    Values and flags are (64, samples) with absolute sample index on axis 1.
    A sample outside the stream counts as lost, and so does a needed sample
    that late marks (samples, 64, 4) as overwritten before the front took it.
    adc says that an ADC valid gap fell inside the line. A fraction outside
    the applied range on either side raises DELAY.
    """
    count = max(entry.length, 1)
    ptr, frac, weight, active = pairs or needed_pairs(entry, tables, has_wave_tx, accept)

    # Window selection
    base = ptr.min(axis=2, keepdims=True)
    index = ptr - base
    clamped = index > WINDOW_DEPTH - 1
    where = line_ts + base + np.minimum(index, WINDOW_DEPTH - 1)
    lost = (where < 0) | (where >= values.shape[1])
    if late is not None:
        lost = lost | late
    where = np.clip(where, 0, values.shape[1] - 1)
    channel = np.arange(CHANNELS)[None, :, None]
    sample = np.where(lost, 0, values[channel, where])
    overrange = flags[channel, where] & ~lost

    # Checks on needed pairs, tap lines have no delay check. A clamped pair
    # raises WINDOW alone, so the lost and overrange flags of the sample at
    # base + 15 are never taken from it.
    reported = active & ~clamped
    outside = (frac < FRAC_MIN) | (frac > FRAC_MAX)
    if entry.tap:
        outside = np.zeros_like(outside)
    cause, cause_sample, report = line_cause((reported & lost).any(axis=(1, 2)),
                                             (active & clamped).any(axis=(1, 2)),
                                             (active & outside).any(axis=(1, 2)), adc)
    overrange_count = min(int(np.sum(reported & overrange)), OVERRANGE_MAX)
    any_lost = bool((reported & lost).any())

    if entry.tap:
        tap = sample[:, list(entry.tap_channels), 0]
        raw = (tap & 0x7FFF) | (overrange[:, list(entry.tap_channels), 0].astype(np.int64) << 15)
        return LineResult(None, cause, cause_sample, overrange_count, False, ptr, frac, weight, raw,
                          report, any_lost)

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
                                               tables.gain, tables.gain_shift)
            saturated |= clip
    return LineResult(iq, cause, cause_sample, overrange_count, saturated, ptr, frac, weight,
                      report=report, lost=any_lost)


# ----------------------------------------------------------------------------
# Echo files
# ----------------------------------------------------------------------------

HEX_DIGITS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)


def write_lane_words(path, codes, overrange):
    """One text line of four-digit hex words per sample, lanes in order."""
    words = (np.asarray(codes, dtype=np.int64) & 0x3FFF) | (np.asarray(overrange, np.int64) << 14)
    rows = words.T
    if rows.ndim != 2 or rows.shape[1] == 0 or rows.min(initial=0) < 0 \
            or rows.max(initial=0) > 0xFFFF:
        with open(path, "w") as handle:
            for row in rows:
                handle.write(" ".join(f"{w:04x}" for w in row) + "\n")
        return

    # Digits and separators of the whole file as one byte image
    text = np.empty(rows.shape + (5,), dtype=np.uint8)
    for digit in range(4):
        text[:, :, digit] = HEX_DIGITS[(rows >> (12 - 4 * digit)) & 0xF]
    text[:, :, 4] = ord(" ")
    text[:, -1, 4] = ord("\n")
    with open(path, "wb") as handle:
        handle.write(text.tobytes())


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


def slot_cause(cause, report, entry, lanes, stride, grouped=False):
    """Cause written for a line once the DMA has checked its slot end.

    lanes is the number of lanes per output sample (the beam count, or 2 on
    a tap line) and report the beat after which the line's upstream cause is
    reported (LineResult.report). A line whose words pass the end of its
    slot is dropped by the DMA with OVERFLOW. An upstream cause reported no
    later than the front takes the last sample of the first word that does
    not fit wins, since that word leaves the packer exactly PACKER_LATENCY
    cycles after the sample (46 without compounding) and the DMA drops the
    line no sooner. The DMA's drop wins when the report comes so much later
    that the word has left the packer DMA_DROP_MAX cycles before it even
    without front holds. The interface specification gives the DMA's drop
    no upper bound, so that figure is the model's own, and a report between
    the two stops the model with Undecided. The descriptor of a group place shows COMPOUND
    for any cause.
    """
    count = max(entry.length, 1)
    outputs = -(-count // entry.decimation)
    fitting = stride // WORD_BYTES
    final = cause
    if -(-outputs * lanes // 4) > fitting:
        output = min((4 * fitting + 3) // lanes, outputs - 1)
        beat = min(output * entry.decimation + entry.decimation - 1, count - 1)
        lead = report - beat + REPORT_DELAY.get(cause, 0)
        if cause == DROP_NONE or lead > PACKER_LATENCY + DMA_DROP_MAX:
            final = DROP_OVERFLOW
        elif beat < report and not grouped:
            raise Undecided(f"line of index {entry.tx_desc}: {cause} at beat {report} "
                            f"against the slot end at beat {beat}")
    if grouped and final != DROP_NONE:
        return DROP_COMPOUND
    return final


# ----------------------------------------------------------------------------
# Address map
# ----------------------------------------------------------------------------

REG_CTRL       = 0x008
REG_SWAP       = 0x020
REG_FRAME_LEN  = 0x028
REG_WALK_POS   = 0x02C
REG_COND       = 0x030
REG_RING_BASE  = 0x040
REG_SLOT_STRIDE = 0x044
REG_SLOT_COUNT = 0x048
REG_DESC_BASE  = 0x04C
REG_DEAD_LO    = 0x060
REG_DEAD_HI    = 0x064
REG_LANE_MAP   = 0x100

TABLE_LINE     = 0
TABLE_GEOM     = 1
TABLE_APOD     = 2
TABLE_FILT     = 3

LINE_ENTRIES   = 256
LINE_WORDS     = 16
MAX_ELEMENTS   = 192
APOD_ENTRIES   = 128
NCO_PROFILES   = 4


def line_base(bank):
    return 0x10000 + 0x8000 * bank


def geom_base(bank):
    return 0x20000 + 0x1000 * bank


def apod_base(bank):
    return 0x22000 + 0x200 * bank


def filt_base(bank):
    return 0x24000 + 0x800 * bank


def table_of(address):
    """Table number and bank of a table address, or None for a register."""
    for table, base, size in ((TABLE_LINE, line_base, 0x8000), (TABLE_GEOM, geom_base, 0x1000),
                              (TABLE_APOD, apod_base, 0x200), (TABLE_FILT, filt_base, 0x800)):
        for bank in (0, 1):
            if base(bank) <= address < base(bank) + size:
                return table, bank
    return None


# ----------------------------------------------------------------------------
# Line-table entry encoding
# ----------------------------------------------------------------------------

# (word, lsb, width, signed) of every field
LINE_FIELDS = {
    "valid":                  (0, 0, 1, False),
    "tx_desc":                (0, 1, 8, False),
    "tx_model":               (0, 9, 2, False),
    "beams_minus_one":        (0, 11, 2, False),
    "decim_minus_one":        (0, 13, 4, False),
    "out_mode":               (0, 17, 1, False),
    "comp_members_minus_one": (0, 18, 4, False),
    "comp_member":            (0, 22, 4, False),
    "comp_weight":            (0, 26, 8, False),
    "length":                 (0, 34, 16, False),
    "depth_step":             (0, 50, 14, False),
    "start_sample":           (1, 0, 16, False),
    "aperture_start":         (1, 16, 8, False),
    "f_number":               (1, 24, 8, False),
    "accept_cos":             (1, 32, 12, False),
    "tx_offset":              (2, 32, 24, True),
    "tx_sin":                 (3, 0, 25, True),
    "tx_cos":                 (3, 32, 25, True),
    "tx_source_x":            (4, 0, 24, True),
    "tx_source_z":            (4, 32, 24, True),
}
for _t in range(4):
    LINE_FIELDS[f"tap_channel{_t}"] = (2, 8 * _t, 6, False)
for _b in range(BEAMS):
    LINE_FIELDS[f"beam{_b}_ox"] = (5 + 2 * _b, 0, 24, True)
    LINE_FIELDS[f"beam{_b}_nco_profile"] = (5 + 2 * _b, 24, 2, False)
    LINE_FIELDS[f"beam{_b}_oz"] = (5 + 2 * _b, 32, 24, True)
    LINE_FIELDS[f"beam{_b}_ux"] = (6 + 2 * _b, 0, 25, True)
    LINE_FIELDS[f"beam{_b}_uz"] = (6 + 2 * _b, 32, 25, True)


def entry_fields(entry):
    fields = dict(valid=int(entry.valid), tx_desc=entry.tx_desc,
                  tx_model=TX_MODELS.index(entry.tx_model),
                  beams_minus_one=entry.beams_minus_one, decim_minus_one=entry.decimation - 1,
                  out_mode=int(entry.tap), comp_members_minus_one=entry.comp_members_minus_one,
                  comp_member=entry.comp_member, comp_weight=entry.comp_weight,
                  length=entry.length, depth_step=entry.depth_step,
                  start_sample=entry.start_sample, aperture_start=entry.aperture_start,
                  f_number=entry.f_number, accept_cos=entry.accept_cos, tx_offset=entry.tx_offset,
                  tx_sin=entry.tx_direction[0], tx_cos=entry.tx_direction[1],
                  tx_source_x=entry.tx_source[0], tx_source_z=entry.tx_source[1])
    for t, channel in enumerate(entry.tap_channels):
        fields[f"tap_channel{t}"] = channel
    for b, beam in enumerate(entry.beams):
        fields.update({f"beam{b}_ox": beam.ox, f"beam{b}_oz": beam.oz, f"beam{b}_ux": beam.ux,
                       f"beam{b}_uz": beam.uz, f"beam{b}_nco_profile": beam.nco_profile})
    return fields


def encode_line_entry(entry):
    """Sixteen 64-bit words of an entry; a value that does not fit raises."""
    words = [0] * LINE_WORDS
    for name, value in entry_fields(entry).items():
        word, lsb, width, is_signed = LINE_FIELDS[name]
        value = int(value)
        low, high = (-(1 << (width - 1)), 1 << (width - 1)) if is_signed else (0, 1 << width)
        if not low <= value < high:
            raise ValueError(f"line-table field {name} = {value} does not fit {width} bits")
        words[word] |= (value & ((1 << width) - 1)) << lsb
    return words


def line_field(words, name):
    word, lsb, width, is_signed = LINE_FIELDS[name]
    value = (int(words[word]) >> lsb) & ((1 << width) - 1)
    return signed(value, width) if is_signed else value


def decode_line_entry(words):
    """LineEntry from sixteen 64-bit words, as decode_line_entry of the package."""
    f = {name: line_field(words, name) for name in LINE_FIELDS}
    beams = [BeamEntry(f[f"beam{b}_ox"], f[f"beam{b}_oz"], f[f"beam{b}_ux"], f[f"beam{b}_uz"],
                       f[f"beam{b}_nco_profile"]) for b in range(BEAMS)]
    return LineEntry(
        beams=beams, beams_minus_one=f["beams_minus_one"], start_sample=f["start_sample"],
        depth_step=f["depth_step"], length=f["length"], decimation=f["decim_minus_one"] + 1,
        f_number=f["f_number"], aperture_start=f["aperture_start"],
        tx_model=TX_MODELS[f["tx_model"]], tx_offset=f["tx_offset"],
        tx_direction=(f["tx_sin"], f["tx_cos"]), tx_source=(f["tx_source_x"], f["tx_source_z"]),
        tap=bool(f["out_mode"]), tap_channels=tuple(f[f"tap_channel{t}"] for t in range(4)),
        valid=bool(f["valid"]), tx_desc=f["tx_desc"],
        comp_members_minus_one=f["comp_members_minus_one"], comp_member=f["comp_member"],
        comp_weight=f["comp_weight"], accept_cos=f["accept_cos"])


def line_writes(entry, bank, index):
    """APB writes of one entry, low half of each word first."""
    address = line_base(bank) + 128 * index
    writes = []
    for w, word in enumerate(encode_line_entry(entry)):
        writes.append((address + 8 * w, word & 0xFFFFFFFF))
        writes.append((address + 8 * w + 4, word >> 32))
    return writes


# ----------------------------------------------------------------------------
# Geometry, window and filter encoding
# ----------------------------------------------------------------------------

def _field(value, width, is_signed=False):
    value = int(value)
    low, high = (-(1 << (width - 1)), 1 << (width - 1)) if is_signed else (0, 1 << width)
    if not low <= value < high:
        raise ValueError(f"table value {value} does not fit {width} bits")
    return value & ((1 << width) - 1)


def table_writes(tables, bank):
    """APB writes of the geometry, window and filter banks of a table set."""
    writes = [(geom_base(bank), _field(tables.sigma, 32))]
    normals = tables.normals
    if normals is None:
        normals = np.tile([0, 1 << 14], (len(tables.geometry), 1))
    for e, (x, z) in enumerate(tables.geometry):
        record = geom_base(bank) + 0x10 + 16 * e
        sin_q, cos_q = normals[e]
        writes += [(record, _field(x, 24, True)), (record + 4, _field(z, 24, True)),
                   (record + 8, (_field(cos_q, 16, True) << 16) | _field(sin_q, 16, True)),
                   (record + 12, int(bool(tables.dead[e])))]

    writes += [(apod_base(bank) + 4 * i, _field(v, 12)) for i, v in enumerate(tables.window)]

    base = filt_base(bank)
    writes += [(base + 4 * k, _field(c, 18, True)) for k, c in enumerate(tables.fir)]
    writes += [(base + 0x80 + 4 * i, _field(g, 16)) for i, g in enumerate(tables.gain)]
    writes.append((base + 0x180, _field(tables.gain_shift, 5)))
    for p, profile in enumerate(tables.nco):
        for s in range(NCO_SEGMENTS):
            start, freq, slope = profile[s] if s < len(profile) else (0, 0, 0)
            segment = base + 0x200 + 0x80 * p + 0x10 * s
            writes += [(segment, _field(start, 16)), (segment + 4, _field(freq, 24)),
                       (segment + 8, _field(slope, 24, True))]
    return writes


def decode_tables(memory, geom_bank, apod_bank, filt_bank):
    """Tables as the block reads them from a memory image of 32-bit words.

    Words never written read as zero here, where the block holds whatever the
    RAM powered up with.
    """
    def read(address, width, is_signed=False):
        value = memory.get(address, 0) & ((1 << width) - 1)
        return signed(value, width) if is_signed else value

    base = geom_base(geom_bank)
    records = [base + 0x10 + 16 * e for e in range(MAX_ELEMENTS)]
    geometry = np.array([[read(r, 24, True), read(r + 4, 24, True)] for r in records], np.int64)
    normals = np.array([[read(r + 8, 16, True), signed(read(r + 8, 32) >> 16, 16)]
                        for r in records], np.int64)
    dead = np.array([bool(read(r + 12, 1)) for r in records])
    window = np.array([read(apod_base(apod_bank) + 4 * i, 12) for i in range(APOD_ENTRIES)],
                      np.int64)
    base = filt_base(filt_bank)
    fir = np.array([read(base + 4 * k, 18, True) for k in range(FIR_TAPS)], np.int64)
    gain = np.array([read(base + 0x80 + 4 * i, 16) for i in range(GAIN_ENTRIES)], np.int64)
    nco_table = []
    for p in range(NCO_PROFILES):
        segments = []
        for s in range(NCO_SEGMENTS):
            segment = base + 0x200 + 0x80 * p + 0x10 * s
            segments.append((read(segment, 16), read(segment + 4, 24), read(segment + 8, 24, True)))
        nco_table.append(segments)
    return Tables(geometry=geometry, dead=dead, sigma=read(geom_base(geom_bank), 32),
                  window=window, fir=fir, gain=gain, nco=nco_table,
                  gain_shift=read(base + 0x180, 5), normals=normals)


def decode_entry(memory, bank, index):
    address = line_base(bank) + 128 * index
    words = [memory.get(address + 8 * w, 0) | (memory.get(address + 8 * w + 4, 0) << 32)
             for w in range(LINE_WORDS)]
    return decode_line_entry(words)


# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------

@dataclass
class Registers:
    hp_shift: int = 0
    hp_bypass: bool = True
    dead_channels: np.ndarray = field(default_factory=lambda: np.zeros(CHANNELS, dtype=bool))
    lane_map: np.ndarray = field(default_factory=lambda: np.arange(CHANNELS))
    frame_length: int = 1
    walk_pos: int = 0
    ring_base: int = 0
    slot_stride: int = 0
    slot_count: int = 1
    desc_base: int = 0


def register_writes(registers):
    dead = sum(1 << c for c in range(CHANNELS) if registers.dead_channels[c])
    writes = [(REG_COND, (int(registers.hp_bypass) << 8) | (registers.hp_shift & 0xF)),
              (REG_DEAD_LO, dead & 0xFFFFFFFF), (REG_DEAD_HI, dead >> 32)]
    for w in range(CHANNELS // 4):
        value = sum(int(registers.lane_map[4 * w + j]) << (8 * j) for j in range(4))
        writes.append((REG_LANE_MAP + 4 * w, value))
    writes += [(REG_FRAME_LEN, registers.frame_length), (REG_WALK_POS, registers.walk_pos),
               (REG_RING_BASE, registers.ring_base & ~0xFF),
               (REG_SLOT_STRIDE, registers.slot_stride & ~0xFF),
               (REG_SLOT_COUNT, registers.slot_count), (REG_DESC_BASE, registers.desc_base & ~0xF)]
    return writes


# ----------------------------------------------------------------------------
# Programmed state
# ----------------------------------------------------------------------------

@dataclass
class Block:
    """Registers, table memory and active banks after a series of APB writes."""
    memory: dict = field(default_factory=dict)
    registers: Registers = field(default_factory=Registers)
    active: list = field(default_factory=lambda: [0] * 4)
    enable: bool = False
    refused: list = field(default_factory=list)

    def write(self, address, data):
        """One APB write with every strobe set. A refused write is recorded."""
        data &= 0xFFFFFFFF
        place = table_of(address)
        if place is not None:
            table, bank = place
            if bank == self.active[table]:
                self.refused.append((address, data))
                return
            self.memory[address] = data
            return

        regs = self.registers
        locked = (REG_FRAME_LEN, REG_WALK_POS, REG_RING_BASE, REG_SLOT_STRIDE, REG_SLOT_COUNT,
                  REG_DESC_BASE, REG_DEAD_LO, REG_DEAD_HI)
        if self.enable and (address in locked or REG_LANE_MAP <= address < REG_LANE_MAP + 64):
            self.refused.append((address, data))
            return
        if address == REG_CTRL:
            self.enable = bool(data & 1)
        elif address == REG_SWAP:
            requested = (data | (data >> 4)) & 0xF
            if not self.enable:
                for t in range(4):
                    if requested >> t & 1:
                        self.active[t] ^= 1
            else:
                raise ValueError("swap while enabled is not modelled")
        elif address == REG_COND:
            regs.hp_shift, regs.hp_bypass = data & 0xF, bool(data >> 8 & 1)
        elif address in (REG_DEAD_LO, REG_DEAD_HI):
            first = 0 if address == REG_DEAD_LO else 32
            regs.dead_channels[first:first + 32] = [(data >> c) & 1 for c in range(32)]
        elif REG_LANE_MAP <= address < REG_LANE_MAP + 64:
            w = (address - REG_LANE_MAP) // 4
            regs.lane_map[4 * w:4 * w + 4] = [(data >> (8 * j)) & 0x3F for j in range(4)]
        elif address == REG_FRAME_LEN:
            if 1 <= (data & 0x1FF) <= LINE_ENTRIES:
                regs.frame_length = data & 0x1FF
            else:
                self.refused.append((address, data))
        elif address == REG_WALK_POS:
            regs.walk_pos = data & 0xFF
        elif address == REG_RING_BASE:
            regs.ring_base = data & ~0xFF
        elif address == REG_SLOT_STRIDE:
            regs.slot_stride = data & ~0xFF
        elif address == REG_SLOT_COUNT:
            if data & 0xFFFF:
                regs.slot_count = data & 0xFFFF
            else:
                self.refused.append((address, data))
        elif address == REG_DESC_BASE:
            regs.desc_base = data & ~0xF

    def entry(self, index):
        return decode_entry(self.memory, self.active[TABLE_LINE], index)

    def tables(self):
        return decode_tables(self.memory, self.active[TABLE_GEOM], self.active[TABLE_APOD],
                             self.active[TABLE_FILT])


def read_back(block, address):
    """APB read data of a table word as the register file returns it."""
    place = table_of(address)
    if place is None:
        raise ValueError(f"0x{address:05x} is not a table address")
    table, bank = place
    value = block.memory.get(address, 0) & 0xFFFFFFFF

    def extend(width):
        return signed(value, width) & 0xFFFFFFFF

    if table == TABLE_LINE:
        return value
    if table == TABLE_GEOM:
        offset = address - geom_base(bank)
        if offset == 0:
            return value
        part = (offset - 0x10) % 16
        return {0x0: extend(24), 0x4: extend(24), 0x8: value, 0xC: value & 1}[part]
    if table == TABLE_APOD:
        return value & 0xFFF
    offset = address - filt_base(bank)
    if offset < 0x80:
        return extend(18)
    if offset < 0x180:
        return value & 0xFFFF
    if offset == 0x180:
        return value & 0x1F
    part = (offset - 0x200) % 0x10
    return {0x0: value & 0xFFFF, 0x4: value & 0xFFFFFF, 0x8: extend(24)}[part]


def program(writes):
    block = Block()
    for address, data in writes:
        block.write(address, data)
    return block


# ----------------------------------------------------------------------------
# Scan sequencer
# ----------------------------------------------------------------------------

@dataclass
class Build:
    has_compound: bool = True
    has_tap: bool = True
    has_wave_tx: bool = True
    accept_cutoff: bool = True


def config_fails(entry, build):
    """True when word 0 of an entry fails a configuration check."""
    beam_line = not entry.tap
    checks = [not entry.valid, entry.tx_model == "reserved",
              entry.tx_model != "focused" and not build.has_wave_tx,
              entry.tap and not build.has_tap,
              entry.comp_members_minus_one != 0 and not build.has_compound,
              entry.length == 0,
              beam_line and entry.beams_minus_one >= 2 and entry.decimation == 1,
              beam_line and entry.comp_members_minus_one != 0
              and entry.length > 4096 * entry.decimation,
              beam_line and entry.depth_step < 0x2000]
    return any(checks)


def aperture_fails(entry):
    """True when the aperture of an entry passes the last element.

    The sequencer reads word 0 only, so such an entry is decided as a line and
    dropped with CONFIG at its setup.
    """
    return entry.aperture_start > MAX_ELEMENTS - CHANNELS


class Walker:
    """Scan walk of section 6.2, one decided trigger at a time."""

    def __init__(self, block, build):
        self.block = block
        self.build = build
        self.frame = block.registers.frame_length
        self.position = block.registers.walk_pos
        self.restarted = False

    def following(self, i):
        return 0 if i + 1 >= self.frame else i + 1

    def decide(self, descriptor):
        """(index, cause) of a decided trigger, cause none for a line."""
        zero = self.block.entry(0)
        current = self.block.entry(self.position)
        self.restarted = False
        if self.position != 0 and descriptor == zero.tx_desc and \
                current.tx_desc != zero.tx_desc:
            self.restarted = True
            self.position = self.following(0)
            return 0, DROP_CONFIG if config_fails(zero, self.build) else DROP_NONE
        if descriptor != current.tx_desc:
            cause = DROP_SEQUENCE
        elif self.position != 0 and current.tx_desc == zero.tx_desc:
            cause = DROP_CONFIG
        elif config_fails(current, self.build):
            cause = DROP_CONFIG
        else:
            cause = DROP_NONE
        index = self.position
        self.position = self.following(self.position)
        return index, cause


def walk(block, triggers, build):
    """Outcome of every trigger: (timestamp, index, cause), cause none for a line."""
    walker = Walker(block, build)
    return [(timestamp, *walker.decide(descriptor)) for timestamp, descriptor in triggers]


# ----------------------------------------------------------------------------
# Whole block
# ----------------------------------------------------------------------------

FIRING_QUEUE   = 4
SETUP_TIME     = 126          # leaving the queue to setup done
SWITCH_MAX     = 16           # cycles a line switch may lose
MIN_INTERVAL   = 1 + SETUP_TIME + SWITCH_MAX + 1    # shortest firing interval of a short line
COND_LATENCY   = 4            # ADC pins to the delay buffer's input
SETUP_MIN      = 120          # below the setup time with every read granted at once
SETUP_MAX      = 128          # setup budget of the delay engine, margin of the firing plans
LOAD_MAX       = 31           # ADC pins of the newest needed sample to its beat, at most
INTAKE         = 20
SPACED_MIN     = 2            # triggers this far apart never find the intake full
SETUP_READS    = 16           # consecutive line-table reads of a setup, no decision then
GEOMETRY_READS = 64           # consecutive geometry reads of a setup
SETUP_RESUME   = 4            # cycles from a setup's last read to the next decision, at most
RESTART_WAIT   = 2            # cycles a restart may add to the next decision
SETUP_READ_LAG = SETUP_TIME - SETUP_READS - GEOMETRY_READS   # first setup read, at the latest
LAG_KEPT       = 2040         # a needed sample this old or younger is never lost
LAG_LOST       = 2088         # older at a line's first sample is always lost, counted at the buffer
REJECTS_MAX    = 65535
LINE_TAGS      = 16
RELEASE_SPAN   = 1500         # last descriptor of a tag after its last front beat, bus running

FLAG_EARLY     = 1
FLAG_OVERRANGE = 2
FLAG_COMP_SAT  = 4
FLAG_FILT_SAT  = 8


class Undecided(ValueError):
    """The stimulus leaves an outcome to timing that the model cannot bound."""


def min_interval(length):
    """Firing interval after a line of this length at which no line drops."""
    return max(length + SWITCH_MAX, MIN_INTERVAL)


@dataclass
class Descriptor:
    index: int
    timestamp: int
    state: int                       # 2 complete, 3 dropped
    cause: str
    members: int = 1
    lanes_per_sample: int = 0
    lanes: list = field(default_factory=list)
    overrange: int = 0
    beams: int = 1
    tap: bool = False
    flags: int = 0
    rejects: int = 0                 # BUSY descriptor: triggers in the run
    count_fixed: bool = False        # dropped line whose overrange count the model fixes
    triggers: list = field(default_factory=list)     # triggers that this descriptor records

    @property
    def samples(self):
        return len(self.lanes) // self.lanes_per_sample if self.lanes_per_sample else 0


@dataclass
class Firing:
    """One trigger as the sequencer decides it, with its timing bounds."""
    timestamp: int
    index: int
    entry: LineEntry
    cause: str                       # walk outcome, none for a line
    busy: bool = False
    pairs: tuple = None
    decide: tuple = (0, 0)
    leave: tuple = (0, 0)
    start: tuple = (0, 0)            # start or token beat at the front
    end: tuple = (0, 0)              # last beat at the front
    late: np.ndarray = None
    run: dict = None                 # BUSY run counted in this firing's context
    item: bool = False               # run item of the sequencer's own run
    own: bool = False                # BUSY reject counted in a run of the sequencer
    undecided: bool = False          # found the intake full
    release: tuple = (0, 0)          # tag release with the last descriptor
    adc: bool = False
    early: bool = False
    in_gap: bool = False             # taken in a cycle with ADC valid low
    setup_config: bool = False       # line dropped with CONFIG at setup


def _bounds_of_line(firing, leave, previous_end):
    """Earliest and latest front time of every sample of a line."""
    ptr, _, _, active = firing.pairs
    count = ptr.shape[0]
    needed = np.where(active, ptr, -1).max(axis=(1, 2))
    nearest = np.where(active, ptr, 1 << 30).min(axis=(1, 2))
    # A sample cannot be taken before its data, nor faster than one per cycle.
    # The switch loses at most SWITCH_MAX cycles after the later of the setup
    # and the previous line's last beat, so the first beat follows one cycle
    # after that. A clamped pair does not hold the front, so only pairs inside
    # their windows bound the earliest time.
    holding = active & (ptr - ptr.min(axis=2, keepdims=True) <= WINDOW_DEPTH - 1)
    held = np.where(holding, ptr, -1).max(axis=(1, 2))
    steps = np.arange(count)
    data = firing.timestamp + np.maximum.accumulate(needed - steps) + steps
    data_lo = firing.timestamp + np.maximum.accumulate(held - steps) + steps
    first_lo = max(leave[0] + SETUP_MIN, previous_end[0] + 1)
    first_hi = max(leave[1] + SETUP_TIME, previous_end[1]) + SWITCH_MAX + 1
    time_lo = np.maximum(first_lo + steps, data_lo + 1)
    time_hi = np.maximum(first_hi + steps, data + LOAD_MAX)
    return time_lo, time_hi, nearest, needed


def _after_stalls(time, stalls):
    """First cycle from time on in which the bus is not stalled."""
    for start, end in sorted(stalls):
        if start <= time < end:
            time = end
    return time


def _release_bounds(item, stalls):
    """Earliest and latest release of a line's or token's tag.

    The tag is freed with its last descriptor, which follows its last beat at
    the front and cannot be written while the bus is stalled.
    """
    low = _after_stalls(item.end[0] + 1, stalls)
    high = item.end[1] + RELEASE_SPAN
    for start, end in sorted(stalls):
        if start < high and end > item.end[1]:
            high += end - max(start, item.end[1])
    return low, high


def _late_pairs(firing, time_lo, time_hi):
    """Pairs whose sample is surely overwritten at the line's first sample."""
    ptr, _, _, active = firing.pairs
    lag_lo = time_lo[:, None, None] - firing.timestamp - ptr
    lag_hi = time_hi[:, None, None] - firing.timestamp - ptr
    late = np.zeros_like(active)
    # A clamped pair never reports a lost sample, so it decides nothing here
    active = active & (ptr - ptr.min(axis=2, keepdims=True) <= WINDOW_DEPTH - 1)
    # The buffer counts its lag from its input, which is COND_LATENCY cycles
    # behind the ADC pins that the model's time follows. At the pins the kept
    # bound is LAG_KEPT + COND_LATENCY only while every cycle is valid, so
    # LAG_KEPT itself is used, which also holds across an ADC gap.
    late[0] = active[0] & (lag_lo[0] > LAG_LOST + COND_LATENCY)
    open_pairs = active & ~late & (lag_hi > LAG_KEPT)
    if not (active & late)[0].any() and open_pairs.any():
        raise Undecided(f"line at {firing.timestamp}: ring overrun or not, "
                        f"lag {int(lag_lo[active].min())} to {int(lag_hi[active].max())}")
    return late


def _count(run, number):
    if run["count"] < REJECTS_MAX:
        run["count"] += 1
        run["triggers"].append(number)


class _Sequencer:
    """Firing queue, tags, setup reads and BUSY runs while triggers are decided."""

    def __init__(self, stalls):
        self.stalls = stalls
        self.sequence = []           # triggers and run items in firing order
        self.queued = []
        self.holders = []
        self.setups = []             # earliest and latest first read of each line setup
        self.previous_start = (-(1 << 40), -(1 << 40))
        self.previous_end = (-(1 << 40), -(1 << 40))
        self.newest = None
        self.own = None              # the sequencer's own run, not yet queued

    def stopped(self, low, high):
        """Decision window (low, high) moved past the setup reads it meets.

        A setup reads in SETUP_READS cycles from a first read in [first,
        last], so every cycle from last to first + SETUP_READS - 1 surely has
        a read and the decision cannot be earlier than first + SETUP_READS.
        A decision in the cycle before the first read may be held as well.
        """
        for first, last in self.setups:
            if last <= low < first + SETUP_READS:
                low = first + SETUP_READS
            if first - 1 <= high and last + SETUP_READS >= low:
                high = max(high, last + SETUP_READS - 1 + SETUP_RESUME)
        return low, high

    def queue(self, item):
        """A line, token or run item enters the firing queue at item.decide."""
        item.leave = (max(item.decide[0], self.previous_start[0] + 1),
                      max(item.decide[1], self.previous_start[1]) + 1)
        if item.cause != DROP_NONE:
            item.start = (max(item.leave[0], self.previous_end[0] + 1),
                          max(item.leave[1], self.previous_end[1] + SWITCH_MAX + 1))
            item.end = item.start
        elif item.setup_config:
            # A line dropped at setup passes the front as a token, no later
            # than a line would start there
            item.start = (max(item.leave[0], self.previous_end[0] + 1),
                          max(item.leave[1] + SETUP_TIME, self.previous_end[1]) + SWITCH_MAX + 1)
            item.end = item.start
            self.setups.append((item.leave[0], item.leave[1] + SETUP_READ_LAG))
        else:
            time_lo, time_hi, _, _ = _bounds_of_line(item, item.leave, self.previous_end)
            item.start = (int(time_lo[0]), int(time_hi[0]))
            item.end = (int(time_lo[-1]), int(time_hi[-1]))
            item.late = _late_pairs(item, time_lo, time_hi)
            self.setups.append((item.leave[0], item.leave[1] + SETUP_READ_LAG))
        item.release = _release_bounds(item, self.stalls)
        self.previous_start, self.previous_end = item.start, item.end
        self.queued = [q for q in self.queued if q.leave[1] > item.decide[0]] + [item]
        self.holders = [q for q in self.holders if q.release[1] > item.decide[0]] + [item]
        self.newest = item

    def queue_own_run(self, window):
        """Queues the sequencer's run as a run item once a tag is free.

        The item goes ahead of a decision in window when a tag is surely free
        before it, and the run stays when no tag is free by then. Either may
        hold within the bounds, and then the model refuses to guess. Returns
        whether the item was queued.
        """
        if self.own is None:
            return False
        free = (min(q.release[0] for q in self.holders), min(q.release[1] for q in self.holders))
        if window is not None and free[1] >= window[0]:
            if free[0] <= window[1]:
                raise Undecided(f"decision in {window}: BUSY run item queued ahead of it or not")
            return False
        run, self.own = self.own, None
        item = Firing(run["timestamp"], run["index"], None, DROP_BUSY, run=run, item=True)
        item.decide = free
        self.queue(item)
        self.sequence.append(item)
        return True

    def reject(self, firing, number):
        """Counts a BUSY reject in the run that holds it."""
        newest = self.newest
        if self.own is None and newest is not None and newest.leave[0] > firing.decide[1]:
            if newest.run is None:
                newest.run = dict(count=0, timestamp=firing.timestamp, index=firing.index,
                                  triggers=[])
            firing.own = newest.item
            _count(newest.run, number)
        elif self.own is not None or newest is None or newest.leave[1] <= firing.decide[0]:
            if self.own is None:
                self.own = dict(count=0, timestamp=firing.timestamp, index=firing.index,
                                triggers=[])
            firing.own = True
            _count(self.own, number)
        else:
            raise Undecided(f"trigger at {firing.timestamp}: BUSY run owner unclear")


def timing(triggers, walker, prepare, stalls=()):
    """Decisions, queue, tags, BUSY runs and front-time bounds of triggers.

    Triggers are (timestamp, tx_desc) in arrival order. The 20-entry intake
    is decided one trigger per cycle, except while a line setup reads the
    line table (SETUP_READS cycles from up to SETUP_READ_LAG cycles after the
    line leaves the firing queue) and in the cycle in which a run item is
    queued. A trigger that finds the intake full is not decided: it takes no
    walk step and is counted as BUSY right after the trigger ahead of it,
    with the walk position after that one.

    Lines leave the four-entry firing queue for the delay engine's shadow
    line in the cycle after the line ahead of them has taken its start beat,
    are set up in SETUP_MIN to SETUP_TIME cycles and lose at most SWITCH_MAX
    cycles at the switch after the later of their setup and the previous
    line's last beat. A line or token holds one of 16 tags from its decision
    to its last descriptor, which the bus cannot write inside a stall (start,
    end). A trigger that finds the queue full or no free tag is BUSY. It is
    counted in the newest item while that one is in the queue, and otherwise
    in the sequencer's own run, which becomes a run item as soon as a tag is
    free.

    prepare(firing) fills in the entry of a decided trigger. Returns every
    trigger as a Firing, and the triggers and run items in firing order. An
    outcome that the bounds leave open raises Undecided.
    """
    state = _Sequencer(stalls)
    firings = []
    intake = []                      # decision windows of the triggers that were decided
    ahead = None
    for number, (timestamp, descriptor) in enumerate(triggers):
        firing = Firing(timestamp, walker.position, None, DROP_NONE)
        firings.append(firing)

        # Intake, which never overflows while triggers are SPACED_MIN apart
        recent = intake[-INTAKE:]
        times = [t for t, _ in triggers[max(0, number - INTAKE):number + 1]]
        spaced = all(b - a >= SPACED_MIN for a, b in zip(times, times[1:]))
        if spaced:
            recent = []
        if len(recent) == INTAKE and all(d[0] > timestamp for d in recent):
            firing.busy = firing.undecided = True
            firing.decide = ahead.decide
            state.sequence.append(firing)
            if ahead.busy:
                state.reject(firing, number)
            else:
                if ahead.run is None:
                    ahead.run = dict(count=0, timestamp=timestamp, index=firing.index,
                                     triggers=[])
                _count(ahead.run, number)
            continue
        if len(recent) == INTAKE and all(d[1] >= timestamp for d in recent):
            raise Undecided(f"trigger at {timestamp}: intake full or not")

        # Decision: one per cycle, later after a restart whose word is not
        # kept, setup reads or a run item
        low = max(timestamp + 1, ahead.decide[0] + 1 if ahead else 0)
        high = max(timestamp + 1, ahead.decide[1] + 1 if ahead else 0)
        firing.index, firing.cause = walker.decide(descriptor)
        if walker.restarted:
            high += RESTART_WAIT
        if state.queue_own_run(state.stopped(low, high)):
            high += 1
        firing.decide = state.stopped(low, high)
        intake.append(firing.decide)
        ahead = firing
        prepare(firing)
        state.sequence.append(firing)

        queued = state.queued
        surely = sum(1 for q in queued if q.leave[0] > firing.decide[1])
        maybe = sum(1 for q in queued if q.leave[1] > firing.decide[0])
        held = sum(1 for q in state.holders if q.release[0] > firing.decide[1])
        held_maybe = sum(1 for q in state.holders if q.release[1] > firing.decide[0])
        if surely >= FIRING_QUEUE or held >= LINE_TAGS:
            firing.busy = True
        elif maybe >= FIRING_QUEUE:
            raise Undecided(f"trigger at {timestamp}: firing queue full or not")
        elif held_maybe >= LINE_TAGS:
            raise Undecided(f"trigger at {timestamp}: a free line tag or not")
        if firing.busy:
            state.reject(firing, number)
        else:
            state.queue(firing)
    state.queue_own_run(None)
    return firings, state.sequence


def _early_flags(firings):
    last = None
    for firing in firings:
        if firing.busy or firing.cause != DROP_NONE:
            continue
        if last is not None and (firing.timestamp - last[0]) % (1 << 32) < min_interval(last[1]):
            firing.early = True
        last = (firing.timestamp, firing.entry.length)


def _adc_causes(firings, gaps):
    """Marks the lines that an ADC valid gap before sample g falls inside.

    A trigger taken inside a gap carries the first sample after it as its
    timestamp, and its own cycle counts as a cycle of the gap.
    """
    for firing in firings:
        if firing.busy or firing.cause != DROP_NONE or firing.setup_config:
            continue
        if firing.in_gap:
            firing.adc = True
            continue
        for sample, _ in gaps:
            if not firing.timestamp < sample:
                continue
            if sample <= firing.end[0]:
                firing.adc = True
            elif sample <= firing.end[1]:
                raise Undecided(f"gap at {sample}: inside the line at {firing.timestamp} or not")


def _place(entry):
    """Size of the group whose member place an entry stands for, 1 outside."""
    return entry.comp_members_minus_one + 1 if not entry.tap else 1


def _busy_descriptor(run):
    return Descriptor(run["index"], run["timestamp"], 3, DROP_BUSY, rejects=run["count"],
                      triggers=list(run["triggers"]))


def run(block, codes, overrange, triggers, build=None, gaps=(), info=None, stalls=()):
    """Descriptors that a programmed block writes for an ADC stream.

    Codes and overrange are (64 lanes, samples), ADC sample index on axis 1.
    Triggers are (sample index, tx_desc) in time order and gaps (sample index,
    cycles) are ADC valid gaps before that sample. A trigger (sample index,
    tx_desc, True) is taken inside the gap before that sample, and the model
    takes it as if in the cycle of that sample. The stream must reach past
    the last sample that any line needs, because a sample outside it counts as
    overwritten in the ring.

    A compounding group gives one descriptor at its last member place, with
    the member count. Any member place taken by a drop, a token or a BUSY
    reject makes it a COMPOUND drop. A BUSY run follows the descriptor that
    covers the line or token it was counted in, so a run counted in a member
    follows its group's descriptor. A run of the sequencer is a run item in
    firing order, which breaks off an open group. Stalls are (start, end)
    sample windows in which the bus takes no write. Every descriptor lists in
    triggers the numbers of the triggers it records.
    """
    build = build or Build()
    regs = block.registers
    values, flags, _ = condition(codes, overrange, regs.hp_shift, regs.hp_bypass,
                                 regs.dead_channels, regs.lane_map, keep_mean=False)
    tables = block.tables()

    def prepare(firing):
        firing.entry = block.entry(firing.index)
        if firing.cause == DROP_NONE and aperture_fails(firing.entry):
            firing.setup_config = True
        elif firing.cause == DROP_NONE:
            firing.pairs = needed_pairs(firing.entry, tables, build.has_wave_tx,
                                        build.accept_cutoff)

    in_gap = [len(t) > 2 and bool(t[2]) for t in triggers]
    triggers = [(t[0], t[1]) for t in triggers]
    firings, sequence = timing(triggers, Walker(block, build), prepare, stalls)
    for firing, inside in zip(firings, in_gap):
        firing.in_gap = inside
    numbers = {id(f): n for n, f in enumerate(firings)}
    _early_flags(firings)
    _adc_causes(firings, gaps)
    if info is not None:
        info["early"] = any(f.early for f in firings)
        info["busy"] = sum(f.busy for f in firings)

    descriptors = []
    group = None
    stride = regs.slot_stride

    def close_group(complete=False, iq=None, last=None, saturated=False):
        nonlocal group
        if complete:
            entry = last.entry
            beams = entry.beams_minus_one + 1
            complete = slot_cause(DROP_NONE, 0, entry, beams, stride, True) == DROP_NONE
        if complete:
            descriptors.append(Descriptor(
                group["index"], group["timestamp"], 2, DROP_NONE, members=group["member"] + 1,
                lanes_per_sample=beams, lanes=beam_lanes(iq, beams), beams=beams,
                overrange=group["overrange"],
                flags=group["flags"] | (FLAG_COMP_SAT if saturated else 0)
                | (FLAG_OVERRANGE if group["overrange"] else 0)))
        elif not group["queued"]:
            raise Undecided("every member place of a group is a BUSY reject, for which the "
                            "interface specification gives no descriptor")
        else:
            descriptors.append(Descriptor(group["index"], group["timestamp"], 3, DROP_COMPOUND,
                                          members=group["member"] + 1, beams=group["beams"]))
        descriptors[-1].triggers = list(group["items"])
        descriptors.extend(_busy_descriptor(r) for r in group["runs"])
        group = None

    for firing in sequence:
        if firing.item:
            if group is not None:
                close_group()
            descriptors.append(_busy_descriptor(firing.run))
            continue
        if firing.undecided and group is not None:
            raise Undecided(f"trigger at {firing.timestamp}: undecided inside a compounding "
                            "group, whose place counting the model leaves out")
        if firing.own or firing.undecided:
            continue
        number = numbers[id(firing)]
        entry = firing.entry
        result = None
        if not firing.busy and firing.cause == DROP_NONE and not firing.setup_config:
            result = line(values, flags, firing.timestamp, entry, tables, build.has_wave_tx,
                          build.accept_cutoff, firing.late, firing.pairs, firing.adc)
        size = _place(entry)
        continues = (group is not None and size > 1 and size == group["size"]
                     and entry.length == group["length"]
                     and entry.decimation == group["decimation"]
                     and entry.comp_member == group["member"] + 1)
        if group is not None and not continues:
            close_group()

        if size > 1:
            if group is None:
                group = dict(size=size, length=entry.length, decimation=entry.decimation,
                             member=entry.comp_member, dropped=entry.comp_member != 0,
                             index=firing.index, timestamp=firing.timestamp, runs=[], iq=[],
                             weights=[], overrange=0, flags=0, saturated=False,
                             beams=entry.beams_minus_one + 1, queued=0, items=[])
            group["member"] = entry.comp_member
            group["dropped"] |= result is None or result.cause != DROP_NONE
            if not firing.busy:
                group.update(index=firing.index, timestamp=firing.timestamp,
                             beams=entry.beams_minus_one + 1, queued=group["queued"] + 1)
                group["items"].append(number)
            if firing.run is not None:
                group["runs"].append(firing.run)
            if result is not None and result.cause == DROP_NONE:
                group["iq"].append(result.iq)
                group["weights"].append(entry.comp_weight)
                group["overrange"] = min(group["overrange"] + result.overrange, OVERRANGE_MAX)
                group["flags"] |= (FLAG_EARLY if firing.early else 0) | \
                    (FLAG_FILT_SAT if result.saturated else 0)
            if group["member"] == size - 1:
                if group["dropped"]:
                    close_group()
                else:
                    iq, saturated = compound(group["iq"], group["weights"])
                    close_group(True, iq, firing, saturated)
            continue

        if firing.busy:
            continue
        beams = entry.beams_minus_one + 1
        cause = None
        if result is not None:
            cause = slot_cause(result.cause, result.report, entry, 2 if entry.tap else beams,
                               stride)
        if firing.setup_config:
            descriptors.append(Descriptor(firing.index, firing.timestamp, 3, DROP_CONFIG,
                                          flags=FLAG_EARLY if firing.early else 0))
        elif result is None:
            descriptors.append(Descriptor(firing.index, firing.timestamp, 3, firing.cause))
        elif cause != DROP_NONE:
            # The delay buffer sends its cause with the count, so a WINDOW or
            # ADC drop carries the count. An OVERRUN line is left open,
            # because the overrange flag of a lost sample is not specified.
            fixed = cause == result.cause and cause in (DROP_WINDOW, DROP_ADC) \
                and not result.lost
            count = result.overrange if fixed else 0
            descriptors.append(Descriptor(firing.index, firing.timestamp, 3, cause,
                                          beams=beams, tap=entry.tap, overrange=count,
                                          flags=FLAG_OVERRANGE if count else 0,
                                          count_fixed=fixed))
        else:
            line_flags = (FLAG_EARLY if firing.early else 0) | \
                (FLAG_OVERRANGE if result.overrange else 0) | \
                (FLAG_FILT_SAT if result.saturated else 0)
            if entry.tap:
                descriptors.append(Descriptor(firing.index, firing.timestamp, 2, DROP_NONE,
                                              lanes_per_sample=2, lanes=tap_lanes(result.tap),
                                              overrange=result.overrange, beams=beams, tap=True,
                                              flags=line_flags))
            else:
                descriptors.append(Descriptor(firing.index, firing.timestamp, 2, DROP_NONE,
                                              lanes_per_sample=beams,
                                              lanes=beam_lanes(result.iq, beams),
                                              overrange=result.overrange, beams=beams,
                                              flags=line_flags))
        descriptors[-1].triggers = [number]
        if firing.run is not None:
            descriptors.append(_busy_descriptor(firing.run))
    if group is not None:
        raise Undecided("the stimulus ends inside a compounding group")
    return descriptors


def record_problems(descriptors, count):
    """Breaches of the rule that every trigger is in exactly one descriptor.

    A line or token records its own trigger, a group the lines and tokens it
    took and a BUSY descriptor its run. Lines, tokens and groups are written
    in the order of the last trigger they record.
    """
    problems = []
    recorded = sorted(t for d in descriptors for t in d.triggers)
    if recorded != list(range(count)):
        missing = sorted(set(range(count)) - set(recorded))
        twice = sorted({t for t in recorded if recorded.count(t) > 1})
        problems.append(f"{count} triggers: missing {missing[:8]}, twice {twice[:8]}")
    last = -1
    for n, d in enumerate(descriptors):
        if not d.triggers:
            problems.append(f"descriptor {n} records no trigger")
            continue
        if d.cause == DROP_BUSY:
            if d.rejects != min(len(d.triggers), REJECTS_MAX):
                problems.append(f"descriptor {n}: run of {d.rejects} for {len(d.triggers)} triggers")
            continue
        if max(d.triggers) <= last:
            problems.append(f"descriptor {n} out of firing order")
        last = max(d.triggers)
    return problems


EVENT_BITS     = {DROP_NONE: 0, DROP_SEQUENCE: 1, DROP_BUSY: 2, DROP_CONFIG: 3, DROP_OVERRUN: 4,
                  DROP_WINDOW: 5, DROP_DELAY: 6, DROP_ADC: 7, DROP_OVERFLOW: 8, DROP_AXI: 9,
                  DROP_COMPOUND: 10}
EVENT_EARLY    = 12
EVENT_LOST     = 13


def expected_events(descriptors, early):
    """EVENTS bits that the descriptors and early triggers set, and the bits fixed."""
    events = 0
    for d in descriptors:
        events |= 1 << EVENT_BITS[d.cause]
    if early:
        events |= 1 << EVENT_EARLY
    fixed = (1 << 14) - 1
    return events, fixed


def write_descriptors(descriptors, path, first_trigger=0):
    """Expected descriptor fields, one row per descriptor.

    Row: D n state cause index timestamp samples count members beams mode
    flags checks. The timestamp counts from the first trigger. count is the
    overrange count, or the run length of a BUSY descriptor. checks is a
    mask of the fields the model fixes: 1 samples, 2 count, 4 members, 8 beams
    and mode, 16 flags. Index, timestamp, state and cause are always fixed.
    """
    with open(path, "w") as handle:
        for n, d in enumerate(descriptors):
            complete = d.state == 2
            busy = d.cause == DROP_BUSY
            token = d.state == 3 and d.cause in (DROP_SEQUENCE, DROP_CONFIG)
            count = d.rejects if busy else d.overrange
            checks = (1 | 2 | 4 | 8 | 16) if complete else 0
            if busy or token:
                checks = 1 | 2 | 4 | 8
            elif d.cause == DROP_COMPOUND:
                checks = 4
            elif d.count_fixed:
                checks = 2
            samples = d.samples if complete else 0
            beams = 1 if busy or token else d.beams
            handle.write(f"D {n} {d.state} {CAUSE_CODES[d.cause]} {d.index} "
                         f"{d.timestamp - first_trigger} {samples} {count} {d.members} {beams} "
                         f"{int(d.tap)} {d.flags} {checks}\n")


def write_expected(descriptors, path):
    """Expected line file: a header row per descriptor, a row per sample."""
    with open(path, "w") as handle:
        for n, d in enumerate(descriptors):
            complete = d.state == 2
            samples = d.samples if complete else 0
            handle.write(f"L {n} {d.state} {CAUSE_CODES[d.cause]} {samples} "
                         f"{max(d.lanes_per_sample, 1)}\n")
            for s in range(samples):
                row = d.lanes[s * d.lanes_per_sample:(s + 1) * d.lanes_per_sample]
                handle.write(" ".join(f"{lane:08x}" for lane in row) + "\n")


def read_lines(path):
    """Line file as written by write_expected or by the testbench dump."""
    lines = []
    with open(path) as handle:
        tokens = handle.read().split()
    position = 0
    while position < len(tokens):
        if tokens[position] != "L":
            raise ValueError(f"{path}: expected a header at token {position}")
        n, state, cause, samples, words = (int(t) for t in tokens[position + 1:position + 6])
        position += 6
        lanes = [int(t, 16) for t in tokens[position:position + samples * words]]
        if len(lanes) != samples * words:
            raise ValueError(f"{path}: line {n} is cut short")
        position += samples * words
        lines.append(dict(n=n, state=state, cause=cause, samples=samples, words=words,
                          lanes=lanes))
    return lines


def lanes_to_iq(lanes, beams):
    """(samples, beams, 2) signed I and Q from beam lanes."""
    raw = np.asarray(lanes, dtype=np.int64).reshape(-1, beams)
    return np.stack([signed(raw & 0xFFFF, 16), signed(raw >> 16, 16)], axis=-1)
