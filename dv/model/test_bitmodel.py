# ============================================================================
# test_bitmodel.py : self-tests of the bit-true datapath model
# ============================================================================

import os
from dataclasses import replace

import numpy as np
import pytest

import mbf_bitmodel as bm
import mbf_exact
import mbf_float_bf
import mbf_geom
import mbf_scene

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")
FS = 64e6


# ----------------------------------------------------------------------------
# Constants against the specification tables
# ----------------------------------------------------------------------------

def test_rho_table():
    table = {1: 32768, 2: 32768, 3: 25891, 4: 32768, 5: 26844, 6: 25891, 7: 27950, 8: 32768,
             9: 20457, 10: 26844, 11: 18335, 12: 25891, 13: 18797, 14: 27950, 15: 21210,
             16: 32768}
    assert {r: bm.rho(r) for r in table} == table


def test_cordic_angles():
    expected = [round(np.arctan(2.0 ** -i) / (2 * np.pi) * 2 ** 29) for i in range(14)]
    assert list(bm.CORDIC_ANGLES) == expected
    gain = np.prod([np.sqrt(1 + 4.0 ** -i) for i in range(14)])
    assert gain == pytest.approx(bm.CORDIC_GAIN, abs=1e-8)


# ----------------------------------------------------------------------------
# Conditioning
# ----------------------------------------------------------------------------

def test_high_pass_properties():
    rng = np.random.default_rng(3)
    constant = np.tile(rng.integers(-8192, 8192, (64, 1)), (1, 6000))
    values, _, state = bm.condition(constant, np.zeros(constant.shape, bool), hp_shift=8)
    assert np.all(values[:, -1] == 0)
    assert np.all((state - constant[:, 0] * 65536 >= 0) & (state - constant[:, 0] * 65536 < 256))

    stream = rng.choice([-8192, 8191], (64, 4000))
    for shift in (0, 1, 5, 15):
        values, _, _ = bm.condition(stream, np.zeros(stream.shape, bool), hp_shift=shift)
        assert values.min() >= -16383 and values.max() <= 16383
    values, _, _ = bm.condition(stream, np.zeros(stream.shape, bool), hp_shift=0)
    assert np.array_equal(values[:, 1:], np.diff(stream, axis=1))

    flags = rng.random(stream.shape) < 0.1
    dead = np.zeros(64, bool)
    dead[[3, 40]] = True
    lane_map = np.roll(np.arange(64), 5)
    values, out_flags, _ = bm.condition(stream, flags, 4, bypass=True, dead=dead, lane_map=lane_map)
    live = ~dead
    assert np.array_equal(values[live], stream[lane_map][live])
    assert np.array_equal(out_flags[live], flags[lane_map][live])
    assert not values[dead].any() and not out_flags[dead].any()


# ----------------------------------------------------------------------------
# Delay engine against the exact delay
# ----------------------------------------------------------------------------

CASES_DELAY = [
    # kind, elements, pitch, radius, speed, position, steer, start depth, length, transmit
    ("linear", 192, 0.3e-3, 0.0, 1540.0, 0.0, -45.0, 0.002, 6000, "focused"),
    ("linear", 192, 0.2e-3, 0.0, 1650.0, 5e-3, 0.0, 0.002, 6000, "plane"),
    ("convex", 192, 0.5e-3, 0.06, 1400.0, 45.0, 0.0, 0.002, 6000, "focused"),
    ("convex", 192, 0.5e-3, 0.06, 1400.0, -30.0, 0.0, 0.002, 6000, "diverging"),
    ("phased", 64, 0.3e-3, 0.0, 1650.0, 0.0, 45.0, 0.002, 4000, "focused"),
    ("phased", 64, 0.3e-3, 0.0, 1540.0, 0.0, -45.0, 0.002, 4000, "diverging"),
    ("phased", 64, 0.3e-3, 0.0, 1400.0, 0.0, 30.0, 0.040, 23700, "focused"),
]


def _delay_case(kind, elements, pitch, radius, speed, position, steer, depth, length, model):
    probe = mbf_geom.Probe(kind, elements, pitch, radius)
    if kind == "convex":
        position = np.radians(position)
        start = mbf_geom.default_aperture_start(probe, probe.index_of_angle(position))
    else:
        start = mbf_geom.default_aperture_start(probe, probe.index_of_x(position))
    scale = FS / speed
    n0 = int(round(depth * scale * 2))
    beam = mbf_geom.beam_on_probe(probe, position, np.radians(steer), start_depth=n0 / 2 / scale,
                                  length=length)
    transmit = {
        "focused": mbf_exact.Transmit("focused"),
        "plane": mbf_exact.Transmit("plane", angle=np.radians(12.0)),
        "diverging": mbf_exact.Transmit("diverging", source=(0.004, -0.012)),
    }[model]
    firing = mbf_scene.Firing(0, 0, transmit, start, [beam])
    scene = mbf_scene.Scene("delay", probe, None, speed, FS, 0, 0, {}, np.ones(elements, bool),
                            [firing], {})
    entry = mbf_scene.bit_entry(scene, firing)
    tables = _tables(probe, speed)
    return probe, beam, transmit, entry, tables, scale


def _tables(probe, speed):
    sigma = int(round(mbf_geom.TABLE_LSB * FS / speed * 2.0 ** 36))
    return bm.Tables(geometry=probe.table(), dead=np.zeros(probe.elements, bool), sigma=sigma,
                     window=np.full(128, 4095), fir=np.eye(1, 32, dtype=np.int64)[0] * 65536,
                     gain=np.full(64, 4096), nco=[[(0, 0, 0)]] * 4)


@pytest.mark.parametrize("case", CASES_DELAY, ids=lambda c: f"{c[0]}-{c[9]}-{c[6]:g}-{c[7]:g}")
def test_delay_within_one_32nd(case):
    probe, beam, transmit, entry, tables, scale = _delay_case(*case)
    ptr, frac = bm.delay_engine(entry, tables)
    applied = ptr[:, :, 0] + frac[:, :, 0] / 32.0

    # Exact delay of the programmed offset, in double precision
    offset = entry.tx_offset / 256.0 / scale
    exact_tx = mbf_exact.Transmit(transmit.model, angle=transmit.angle, source=transmit.source,
                                  offset=offset)
    elements = probe.positions()[mbf_geom.aperture_elements(entry.aperture_start)]
    exact = mbf_exact.delay_for_beam(elements, beam, FS / scale, FS, exact_tx).T
    assert np.max(np.abs(applied - exact)) <= 1 / 32

    step = np.diff(ptr, axis=0)
    assert step.min() >= 0 and step.max() <= 1


def test_tap_pointer():
    case = CASES_DELAY[0][:8] + (300, "focused")
    _, _, _, entry, tables, _ = _delay_case(*case)
    entry.tap = True
    ptr, frac = bm.delay_engine(entry, tables)
    assert np.array_equal(ptr[:, 5, 2], entry.start_sample + np.arange(300))
    assert not frac.any()


def _stream(samples=6000, seed=4):
    rng = np.random.default_rng(seed)
    values = rng.integers(-16384, 16384, (64, samples))
    flags = rng.random((64, samples)) < 0.05
    return values, flags


def test_tap_line_samples():
    case = CASES_DELAY[0][:8] + (300, "focused")
    _, _, _, entry, tables, _ = _delay_case(*case)
    entry.tap, entry.tap_channels = True, (7, 0, 63, 7)
    values, flags = _stream()
    result = bm.line(values, flags, 1000, entry, tables)
    where = 1000 + entry.start_sample + np.arange(300)
    channels = list(entry.tap_channels)
    expected = (values[channels][:, where] & 0x7FFF) | (flags[channels][:, where] << 15)
    assert np.array_equal(result.tap, expected.T)
    assert result.overrange == flags[np.unique(channels)][:, where].sum()


def test_unused_beam_follows_beam_0():
    case = CASES_DELAY[2][:8] + (400, "focused")
    _, beam, _, entry, tables, _ = _delay_case(*case)
    values, flags = _stream()
    assert bm.line(values, flags, 0, entry, tables).cause == bm.DROP_NONE

    # An unused beam focused on the face takes beam 0's origin and direction,
    # so it leaves the window base of the used beam's channels alone.
    ox, oz = mbf_geom.to_table(beam.origin - beam.start_depth * beam.direction)
    entry.beams[3] = bm.BeamEntry(int(ox), int(oz), entry.beams[0].ux, entry.beams[0].uz)
    result = bm.line(values, flags, 0, entry, tables)
    assert result.cause == bm.DROP_NONE
    assert not result.iq[:, 1:].any()
    ptr, _ = bm.delay_engine(entry, tables)
    assert (ptr[:, :, 3] == ptr[:, :, 0]).all()


# ----------------------------------------------------------------------------
# Aperture
# ----------------------------------------------------------------------------

def test_aperture_against_real_arithmetic():
    case = ("convex", 192, 0.5e-3, 0.06, 1400.0, 40.0, 0.0, 0.002, 3000, "focused")
    probe, beam, _, entry, tables, scale = _delay_case(*case)
    entry.f_number = 24
    tables.window = np.arange(128) * 32 + 31
    tables.dead[entry.aperture_start + 5] = True
    weights = bm.zone_weights(entry, tables)

    ids = mbf_geom.aperture_elements(entry.aperture_start)
    positions = tables.geometry[ids] * tables.sigma / 2.0 ** 36
    origin = np.array([entry.beams[0].ox, entry.beams[0].oz]) * tables.sigma / 2.0 ** 36
    u = np.array([entry.beams[0].ux, entry.beams[0].uz]) / 2.0 ** 23
    relative = positions - origin
    lateral = np.abs(relative[:, 0] * u[1] - relative[:, 1] * u[0])
    step = entry.depth_step / 2.0 ** 14
    number = entry.f_number / 16

    for z in range(weights.shape[0]):
        depth = max((entry.start_sample + 16 * z) * step, 16.0)
        x128 = 128 * 2 * number * lateral / depth
        previous = max((entry.start_sample + 16 * (z - 1)) * step, 16.0)
        relative_error = 2.0 ** -13 + ((16 * step / previous) ** 2 if z >= 3 else 0.0)
        spread = (0.05 + np.abs(relative).sum(axis=1) * 4 / 2 ** 18) * 256 * number / depth
        tolerance = 1.0 + x128 * relative_error + spread
        weight = weights[z, :, 0]
        alive = ~tables.dead[ids]
        assert np.all(weight[~alive] == 0)
        assert np.all(x128[(weight != 0)] < 128 + tolerance[weight != 0])
        assert np.all(x128[(weight == 0) & alive] > 128 - tolerance[(weight == 0) & alive])
        index = (weight[weight != 0] - 31) // 32
        assert np.all(np.abs(index + 0.5 - x128[weight != 0]) <= tolerance[weight != 0] + 0.5)
    assert not weights[:, :, 1:].any()


ACCEPT_CASES = [
    # kind, elements, pitch, radius, speed, position, steer, start depth, length
    ("convex", 192, 0.5e-3, 0.06, 1400.0, 45.0, 0.0, 0.002, 12000),
    ("convex", 192, 0.5e-3, 0.06, 1540.0, -20.0, 30.0, 0.002, 6000),
    ("phased", 64, 0.3e-3, 0.0, 1540.0, 0.0, 45.0, 0.002, 8000),
    ("phased", 64, 0.3e-3, 0.0, 1650.0, 0.0, -30.0, 0.010, 4000),
]


@pytest.mark.parametrize("case", ACCEPT_CASES, ids=lambda c: f"{c[0]}-{c[5]:g}-{c[6]:g}")
@pytest.mark.parametrize("degrees", [30.0, 60.0, 89.0])
def test_acceptance_against_real_arithmetic(case, degrees):
    probe, _, _, entry, tables, _ = _delay_case(*case, "focused")
    entry.accept_cos = int(round(np.cos(np.radians(degrees)) * 4096))
    entry.beams[1] = replace(entry.beams[0], ux=entry.beams[0].ux // 2)
    entry.beams_minus_one, entry.f_number = 1, 8
    tables.normals = np.rint(probe.normals() * 2 ** 14).astype(np.int64)
    first, last = bm.accepted_zones(entry, tables)
    plain = bm.zone_weights(entry, tables)
    cut = bm.zone_weights(entry, tables, accept=True)
    assert np.all((cut == plain) | (cut == 0))

    ids = mbf_geom.aperture_elements(entry.aperture_start)
    scale = tables.sigma / 2.0 ** 36
    elements = tables.geometry[ids] * scale
    normals = tables.normals[ids] / 2.0 ** 14
    step = entry.depth_step / 2.0 ** 14
    limit = np.arccos(entry.accept_cos / 4096)
    disagree = 0
    for b in range(2):
        beam = entry.beams[b]
        origin = np.array([beam.ox, beam.oz]) * scale
        u = np.array([beam.ux, beam.uz]) / 2.0 ** 23
        for z in range(plain.shape[0]):
            focus = origin + (entry.start_sample + 16 * z) * step * u
            relative = focus - elements
            distance = np.hypot(*relative.T)
            cosine = np.sum(relative * normals, axis=1) / distance
            angle = np.arccos(np.clip(cosine, -1.0, 1.0))
            margin = 2.0 ** -10 + (1 / 16 + z / 2 ** 14) / distance
            decided = (first[:, b] <= z) & (z <= last[:, b])
            wrong = decided != (angle <= limit)
            assert np.all(np.abs(angle - limit)[wrong] <= margin[wrong])
            disagree += wrong.sum()
            assert np.array_equal(cut[z, :, b], np.where(decided, plain[z, :, b], 0))
    assert disagree <= 64
    assert np.any(cut[:, :, :2] != plain[:, :, :2]) or degrees > 45.0


# ----------------------------------------------------------------------------
# NCO and rotation
# ----------------------------------------------------------------------------

def test_nco_profile():
    profile = [(100, 2000000, -3000), (180, 1900000, 5000), (300, 2100000, 0),
               (250, 1, 1), (400, 5, 5), (0, 0, 0), (0, 0, 0), (0, 0, 0)]
    start, count = 50, 400
    omega, theta = bm.nco(profile, start, count)

    # Incremental form: value at the first sample, then slope or reload
    used = profile[:3]
    phase = 0
    for k in range(count):
        d = start + k
        j = max([i for i, s in enumerate(used) if s[0] <= d], default=0)
        if k == 0 or d == used[j][0]:
            accumulator = (used[j][1] * 65536 + used[j][2] * (d - used[j][0])) % (1 << 40)
        else:
            accumulator = (accumulator + used[j][2]) % (1 << 40)
        assert omega[k] == accumulator >> 16
        assert theta[k] == phase
        phase = (phase + (accumulator >> 16)) % (1 << 24)


def test_rotation_error_bound():
    rng = np.random.default_rng(9)
    count = 200000
    a = rng.integers(0, 4096, count)
    x = rng.integers(-16384, 16384, count)
    f = rng.integers(-32, 64, count)
    omega = rng.integers(0, 1 << 24, count)
    theta = rng.integers(0, 1 << 24, count)
    i_part, q_part = bm.rotate(x, a, f, omega, theta)
    phi = 2 * np.pi * (omega * f / 32.0 - theta) / 2.0 ** 24
    ideal = bm.CORDIC_GAIN * a * x * np.exp(1j * phi) / 256
    bound = 1.6 + 1.25e-4 * bm.CORDIC_GAIN * np.abs(a * x) / 256
    assert np.all(np.abs(i_part - ideal.real) <= bound)
    assert np.all(np.abs(q_part - ideal.imag) <= bound)
    assert max(np.abs(i_part).max(), np.abs(q_part).max()) < 1 << 19


# ----------------------------------------------------------------------------
# Filter, compounding and packing
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("rate", range(1, 17))
def test_filter_unity_gain(rate):
    fir = np.zeros(32, np.int64)
    fir[0] = 65536
    length = 40 * rate + 3
    x = np.full(length, 1000003)
    z, saturated = bm.beam_filter(x, rate, fir, np.full(64, 4096), 0)
    assert len(z) == -(-length // rate) and not saturated
    assert np.all(np.abs(z[4:] - 1000003 / 1024) < 1.0)

    impulse = np.zeros(length, np.int64)
    impulse[-1] = (1 << 25) - 1
    z, _ = bm.beam_filter(impulse, rate, fir, np.full(64, 65535), 0)
    assert z[-1] != 0 and not z[:-1].any()


def test_filter_gain_table_and_saturation():
    fir = np.zeros(32, np.int64)
    fir[0] = 65536
    gain = 4096 + 64 * np.arange(64)
    x = np.full(400, 1 << 20)
    z, saturated = bm.beam_filter(x, 1, fir, gain, 2)
    j = np.arange(400)
    expected_gain = np.where(j >= 252, gain[63], 4096 + 16 * j)
    assert np.all(np.abs(z[4:] - (x[4:] // 4) * expected_gain[4:] / 2 ** 20) <= 1)
    assert not saturated
    _, saturated = bm.beam_filter(np.full(40, (1 << 25) - 1), 1, fir, np.full(64, 65535), 0)
    assert saturated


def test_compound():
    rng = np.random.default_rng(2)
    line = rng.integers(-32768, 32768, (100, 4, 2))
    out, saturated = bm.compound([line] * 4, [32] * 4)
    assert np.array_equal(out, line) and not saturated
    out, saturated = bm.compound([np.full(8, 32767)] * 3, [128] * 3)
    assert saturated and np.all(out == 32767)


def test_packing():
    iq = np.arange(5 * 4 * 2).reshape(5, 4, 2) - 20
    lanes = bm.beam_lanes(iq, 3)
    words = bm.pack(lanes)
    assert len(words) == -(-5 * 3 // 4)
    assert words[0] & 0xFFFFFFFF == ((-19 & 0xFFFF) << 16) | (-20 & 0xFFFF)
    assert (words[0] >> 96) & 0xFFFFFFFF == lanes[3]
    assert words[-1] >> 96 == 0
    tap = [[1, 2, 3, 0x8004]]
    assert bm.pack(bm.tap_lanes(tap)) == [(0x80040003 << 32) | 0x00020001]


# ----------------------------------------------------------------------------
# Image quality against the float reference
# ----------------------------------------------------------------------------

def _window_scene(scene, target, half=2e-3):
    """Scene whose lines cover only a band of depth around a target."""
    step = scene.sound_speed / (2 * scene.sample_rate)
    for firing in scene.firings:
        line = firing.beams[0]
        depth = float(np.asarray(target - line.origin) @ line.direction) - half
        firing.beams = [replace(beam, start_depth=depth, length=int(2 * half / step) // 4 * 4)
                        for beam in firing.beams]
    return scene


@pytest.mark.parametrize("name", ["linear_7m5_points", "linear_12m_points",
                                  "convex_2m5_c1400_45deg", "phased_2m5_45deg_near"])
def test_point_widths_match_float(name):
    scene = mbf_scene.load(os.path.join(CASES, name + ".json"))
    echo_list = mbf_scene.echoes(scene)
    target = scene.point_targets()[1, :2]
    scene = _window_scene(scene, target)
    offsets = {(f.group, slot): mbf_float_bf.offset_from(b.origin, b.direction, target)
               for f in scene.firings for slot, b in enumerate(f.beams)}
    keys = {key for key, offset in offsets.items() if abs(offset) < 1.5e-3}
    floats = mbf_scene.reference(scene, echo_list, keys=keys)
    bits = mbf_scene.bit_reference(scene, echo_list, keys=keys)
    for metric in (mbf_float_bf.lateral_width, axial_near):
        expected = metric(floats, target)
        assert metric(bits, target) == pytest.approx(expected, rel=0.10), metric.__name__


def axial_near(lines, target):
    nearest = min(lines, key=lambda line: abs(mbf_float_bf.lateral_offset(line, target)))
    return mbf_float_bf.axial_width(nearest, near=mbf_float_bf.along_line(nearest, target))


def test_cyst_cnr_matches_float():
    scene = mbf_scene.load(os.path.join(CASES, "linear_7m5_cyst.json"))
    echo_list = mbf_scene.echoes(scene)
    centre, radius = scene.cysts()[0][:2], scene.cysts()[0][2]
    values = []
    for lines in (mbf_scene.reference(scene, echo_list), mbf_scene.bit_reference(scene, echo_list)):
        inside, background = mbf_float_bf.cyst_masks(lines, centre, radius)
        envelope = np.array([np.abs(line.iq) for line in lines])
        values.append(mbf_float_bf.cnr(envelope, inside, background))
    assert values[0] > 1.0
    assert values[1] == pytest.approx(values[0], rel=0.05)
