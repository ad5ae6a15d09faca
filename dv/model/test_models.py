# ============================================================================
# test_models.py : self-tests of the geometry, delay, echo and reference
# ============================================================================

import glob
import os

import numpy as np
import pytest
from scipy.signal import hilbert

import mbf_echo
import mbf_exact
import mbf_float_bf
import mbf_geom
import mbf_scene

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases")
FS = 64e6
C = 1540.0


def linear_probe(elements=64, pitch=0.2e-3):
    return mbf_geom.Probe("linear", elements, pitch)


# ----------------------------------------------------------------------------
# Geometry
# ----------------------------------------------------------------------------

def test_linear_geometry():
    probe = linear_probe(65, 0.3e-3)
    x, z = probe.positions().T
    assert np.allclose(np.diff(x), 0.3e-3, rtol=0, atol=1e-15)
    assert np.allclose(x, -x[::-1], rtol=0, atol=1e-15)
    assert x[32] == 0.0 and np.all(z == 0.0)
    assert np.all(probe.normals() == [0.0, 1.0])


def test_convex_geometry():
    probe = mbf_geom.Probe("convex", 192, 0.5e-3, 0.060)
    positions = probe.positions()
    centre = np.array([0.0, -0.060])
    radius = np.hypot(*(positions - centre).T)
    assert np.allclose(radius, 0.060, rtol=0, atol=1e-12)
    assert np.allclose(probe.normals(), (positions - centre) / 0.060, rtol=0, atol=1e-12)
    chord = np.hypot(*np.diff(positions, axis=0).T)
    assert np.allclose(chord, 2 * 0.060 * np.sin(0.5e-3 / (2 * 0.060)), rtol=1e-12)
    edge = np.degrees(np.arctan2(*positions[-1] - centre))
    assert edge > 45.0


def test_table_quantization():
    probe = mbf_geom.Probe("convex", 192, 0.5e-3, 0.060)
    codes = probe.table()
    assert codes.dtype == np.int64
    assert np.all(np.abs(codes) < 1 << 23)
    error = probe.table_positions() - probe.positions()
    assert np.max(np.abs(error)) <= mbf_geom.TABLE_LSB / 2 + 1e-18
    with pytest.raises(ValueError):
        mbf_geom.to_table([0.132])
    assert mbf_geom.to_table([0.131])[0] == round(0.131 / mbf_geom.TABLE_LSB)


def test_beam_limits():
    with pytest.raises(ValueError):
        mbf_geom.Beam((0.0, 0.0), np.radians(45.5), 0.01, 100)
    with pytest.raises(ValueError):
        mbf_geom.Probe("linear", 193, 0.2e-3)
    beam = mbf_geom.Beam((0.0, 0.0), np.radians(45.0), 0.01, 100)
    assert np.allclose(beam.direction, [np.sqrt(0.5), np.sqrt(0.5)])


def test_aperture_mux():
    for start in (0, 5, 63, 64, 100, 128):
        elements = mbf_geom.aperture_elements(start)
        assert sorted(elements) == list(range(start, start + 64))
        assert np.all(elements % 64 == np.arange(64))

    ids = np.arange(100, 164)
    codes = np.repeat(ids[:, None], 3, axis=1).astype(np.int16)
    echo = mbf_echo.Echo(ids, codes, np.zeros(codes.shape, dtype=bool), 1.0)
    channels, _ = echo.channels(100)
    assert np.array_equal(channels[:, 0], mbf_geom.aperture_elements(100))


# ----------------------------------------------------------------------------
# Exact delay
# ----------------------------------------------------------------------------

TRANSMITS = [
    mbf_exact.Transmit("focused"),
    mbf_exact.Transmit("plane", angle=0.0),
    mbf_exact.Transmit("diverging", source=(0.0, -400.0)),
]


@pytest.mark.parametrize("transmit", TRANSMITS, ids=lambda t: t.model)
@pytest.mark.parametrize("kind", ["linear", "convex"])
def test_delay_symmetric(kind, transmit):
    probe = mbf_geom.Probe(kind, 64, 0.3e-3, 0.04)
    elements = probe.positions() * FS / C
    k = np.arange(0, 8000, 7)
    delay = mbf_exact.delay(elements, (0.0, 0.0), 0.0, 83.0, k, transmit)
    assert np.max(np.abs(delay - delay[::-1])) < 1e-9


@pytest.mark.parametrize("theta", np.radians([-45.0, -20.0, 0.0, 33.0, 45.0]))
def test_origin_element_round_trip(theta):
    probe = linear_probe(65)
    elements = probe.positions() * FS / C
    r0 = 83.125
    k = np.arange(0, 12000, 5)
    u = mbf_exact.direction(theta)
    round_trip = 2 * r0 + k
    models = [
        mbf_exact.Transmit("focused"),
        mbf_exact.Transmit("plane", angle=theta),
        mbf_exact.Transmit("diverging", source=tuple(-250.0 * u)),
    ]
    for transmit in models:
        delay = mbf_exact.delay(elements[32], (0.0, 0.0), theta, r0, k, transmit)
        assert np.max(np.abs(delay[0] - round_trip)) < 1e-9, transmit.model


def test_matches_thesis_equation():
    probe = linear_probe(64, 0.3e-3)
    x = probe.positions()[:, 0] * FS / C
    k = np.arange(0, 4000, 3)
    for theta in np.radians([-45.0, -10.0, 0.0, 27.0, 45.0]):
        radial = 90.0 + k / 2
        expected = radial + np.sqrt((radial * np.cos(theta)) ** 2
                                    + (radial * np.sin(theta) - x[:, None]) ** 2)
        delay = mbf_exact.delay(probe.positions() * FS / C, (0.0, 0.0), theta, 90.0, k)
        assert np.max(np.abs(delay - expected)) < 1e-9


def test_focused_delay_step():
    # The pointer may advance at most one sample per output sample.
    for kind in ("linear", "convex"):
        probe = mbf_geom.Probe(kind, 192, 0.3e-3, 0.06)
        elements = probe.positions() * FS / C
        for theta in np.radians([-45.0, 0.0, 45.0]):
            delay = mbf_exact.delay(elements, elements[150], theta, 83.0, np.arange(6000))
            step = np.diff(delay, axis=1)
            assert step.min() >= -1e-12 and step.max() <= 1.0 + 1e-12


def test_diverging_tends_to_plane():
    probe = linear_probe(64, 0.3e-3)
    elements = probe.positions() * FS / C
    alpha = np.radians(12.0)
    far = tuple(-1e10 * mbf_exact.direction(alpha))
    k = np.arange(0, 6000, 11)
    plane = mbf_exact.delay(elements, (0.0, 0.0), 0.2, 100.0, k,
                            mbf_exact.Transmit("plane", angle=alpha))
    diverging = mbf_exact.delay(elements, (0.0, 0.0), 0.2, 100.0, k,
                                mbf_exact.Transmit("diverging", source=far))
    assert np.max(np.abs(plane - diverging)) < 1e-2


def test_table_quantization_delay_error():
    # Positions in 1/64 um keep the delay within 1/256 sample out to 300 mm.
    probe = mbf_geom.Probe("convex", 192, 0.5e-3, 0.06)
    beam = mbf_geom.beam_on_probe(probe, np.radians(45.0), start_depth=0.002, length=26500)
    exact = mbf_exact.delay_for_beam(probe.positions(), beam, 1400.0, FS)
    table = mbf_exact.delay_for_beam(probe.table_positions(), beam, 1400.0, FS)
    assert np.max(np.abs(table - exact)) < 1 / 256


def test_metre_and_sample_units_agree():
    probe = mbf_geom.Probe("convex", 192, 0.5e-3, 0.06)
    beam = mbf_geom.beam_on_probe(probe, np.radians(45.0), start_depth=0.004, length=500)
    transmit = mbf_exact.Transmit("diverging", source=(0.001, -0.01))
    metres = mbf_exact.delay_for_beam(probe.positions(), beam, 1400.0, FS, transmit)
    scale = FS / 1400.0
    direct = mbf_exact.delay(probe.positions() * scale, beam.origin * scale, beam.theta,
                             0.004 * scale, np.arange(500), transmit.scaled(scale))
    assert np.array_equal(metres, direct)
    assert transmit.scaled(scale).default_offset() == pytest.approx(
        -np.hypot(0.001, 0.01) * scale, rel=1e-12)


# ----------------------------------------------------------------------------
# Echo synthesis
# ----------------------------------------------------------------------------

def test_pulse_spectrum():
    for frequency in (2.5e6, 7.5e6, 12e6):
        pulse = mbf_echo.Pulse(frequency, 0.6)
        t = (np.arange(1 << 16) - (1 << 15)) / FS
        spectrum = np.abs(np.fft.rfft(pulse(t)))
        f = np.fft.rfftfreq(len(t), 1 / FS)
        assert f[np.argmax(spectrum)] == pytest.approx(frequency, rel=0.01)
        band = f[spectrum >= spectrum.max() / 2]
        assert (band.max() - band.min()) / frequency == pytest.approx(0.6, rel=0.02)


def _envelope_peak(rows):
    envelope = np.log(np.abs(hilbert(rows, axis=1)) + 1e-30)
    peak = np.argmax(envelope, axis=1)
    rows_index = np.arange(len(rows))
    left, mid, right = (envelope[rows_index, peak + d] for d in (-1, 0, 1))
    return peak + 0.5 * (left - right) / (left - 2 * mid + right)


@pytest.mark.parametrize("model", mbf_exact.TX_MODELS)
def test_echo_arrives_at_exact_delay(model):
    probe = mbf_geom.Probe("convex", 64, 0.4e-3, 0.05)
    beam = mbf_geom.beam_on_probe(probe, np.radians(6.0), start_depth=0.004, length=2000)
    k0 = 1234
    target = beam.points(C, FS, [k0])
    transmit = {
        "focused": mbf_exact.Transmit("focused", angle=beam.theta, origin=tuple(beam.origin),
                                      focus=float(beam.depths(C, FS, [k0])[0])),
        "plane": mbf_exact.Transmit("plane", angle=np.radians(-8.0)),
        "diverging": mbf_exact.Transmit("diverging", source=(0.003, -0.012)),
    }[model]
    pulse = mbf_echo.Pulse(5e6, 0.6)
    analog = mbf_echo.echo_analog(probe.positions(), probe.normals(), mbf_echo.points(target),
                                  transmit, pulse, C, FS, 2048, directivity=False)
    expected = mbf_exact.delay_for_beam(probe.positions(), beam, C, FS, transmit, k=[k0])[:, 0]
    assert np.max(np.abs(_envelope_peak(analog) - expected)) < 0.05


def test_adc_clipping():
    analog = np.linspace(-3.0, 3.0, 20001)[None, :]
    codes, overrange, gain = mbf_echo.digitize(analog, gain=4000.0)
    scaled = np.rint(analog * gain)
    assert codes.dtype == np.int16 and gain == 4000.0
    assert codes.min() == mbf_echo.ADC_MIN and codes.max() == mbf_echo.ADC_MAX
    assert np.array_equal(overrange, (scaled > 8191) | (scaled < -8192))
    assert np.array_equal(codes[~overrange], scaled[~overrange])
    codes, overrange, gain = mbf_echo.digitize(analog, peak_fraction=0.5)
    assert not overrange.any() and np.max(np.abs(codes)) == round(0.5 * 8191)


def test_echo_deterministic():
    probe = linear_probe(16)
    speckle = mbf_echo.speckle((-2e-3, 2e-3), (5e-3, 8e-3), 20, seed=7)
    same = mbf_echo.speckle((-2e-3, 2e-3), (5e-3, 8e-3), 20, seed=7)
    other = mbf_echo.speckle((-2e-3, 2e-3), (5e-3, 8e-3), 20, seed=8)
    assert np.array_equal(speckle, same) and not np.array_equal(speckle[:10], other[:10])
    args = (np.arange(16), speckle, mbf_exact.Transmit("plane"), mbf_echo.Pulse(7.5e6), C, FS, 1200)
    first = mbf_echo.synthesize(probe, *args, noise=2.0, seed=3)
    second = mbf_echo.synthesize(probe, *args, noise=2.0, seed=3)
    third = mbf_echo.synthesize(probe, *args, noise=2.0, seed=4)
    assert np.array_equal(first.codes, second.codes)
    assert not np.array_equal(first.codes, third.codes)


def test_cyst_is_anechoic():
    cyst = (0.0, 6.5e-3, 1e-3)
    with_cyst = mbf_echo.speckle((-2e-3, 2e-3), (5e-3, 8e-3), 40, [cyst], seed=5)
    control = mbf_echo.speckle((-2e-3, 2e-3), (5e-3, 8e-3), 40, seed=5)
    inside = np.hypot(control[:, 0] - cyst[0], control[:, 1] - cyst[1]) < cyst[2]
    assert inside.sum() > 50
    assert np.array_equal(with_cyst, control[~inside])


# ----------------------------------------------------------------------------
# Float reference
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("frequency", [1e6, 2.5e6, 7.5e6, 12e6, 15e6])
def test_interpolation_reproduces_sinusoid(frequency):
    t = np.arange(4096)
    phase = 0.7
    rows = np.sin(2 * np.pi * frequency / FS * t + phase)[None, :]
    times = np.random.default_rng(11).uniform(40.0, 4050.0, (1, 20000))
    value = mbf_float_bf.interpolate(rows, times)
    assert np.max(np.abs(value - np.sin(2 * np.pi * frequency / FS * times + phase))) < 1e-6


def test_nco_phase_profile():
    frequency = np.concatenate([np.full(100, 7.5e6), 7.5e6 - 1e3 * np.arange(200)])
    phase = mbf_float_bf.nco_phase(frequency, 300, FS, phase0=0.25)
    assert phase[0] == 0.25
    assert np.allclose(np.diff(phase), 2 * np.pi * frequency[:-1] / FS, rtol=0, atol=1e-12)
    flat = mbf_float_bf.nco_phase(7.5e6, 300, FS)
    assert np.allclose(flat, 2 * np.pi * 7.5e6 / FS * np.arange(300), rtol=0, atol=1e-9)


def test_apodization_rules():
    probe = linear_probe(64, 0.2e-3)
    beam = mbf_geom.Beam((0.0, 0.0), 0.0, 0.01, 1, f_number=2.0, window="hann",
                         acceptance=np.radians(10.0))
    alive = np.ones(64, dtype=bool)
    alive[30] = False
    depth = np.array([0.004, 0.01])
    focus = beam.origin + depth[:, None] * beam.direction
    weight = mbf_float_bf.apodization(probe.positions(), probe.normals(), beam, depth, focus, alive)
    lateral = np.abs(probe.positions()[:, 0])
    assert weight[30].max() == 0.0
    assert np.all(weight[lateral > 0.004 / 4, 0] == 0.0)
    assert np.all(weight[lateral > np.tan(np.radians(10.0)) * 0.01, 1] == 0.0)
    inside = (lateral <= np.tan(np.radians(10.0)) * 0.004) & alive
    assert inside.sum() >= 6
    expected = 0.5 * (1 + np.cos(np.pi * lateral[inside] / 0.001))
    assert np.allclose(weight[inside, 0], expected)


@pytest.fixture(scope="module")
def point_lines():
    probe = linear_probe(64, 0.2e-3)
    target = np.array([0.0, 0.02])
    pulse = mbf_echo.Pulse(7.5e6, 0.6)
    transmit = mbf_exact.Transmit("plane")
    analog = mbf_echo.echo_analog(probe.positions(), probe.normals(), mbf_echo.points(target),
                                  transmit, pulse, C, FS, 2048)
    rf, _, _ = mbf_echo.digitize(analog)
    lines = []
    for x in np.arange(-1.2e-3, 1.2e-3 + 1e-9, 0.02e-3):
        beam = mbf_geom.Beam((x, 0.0), 0.0, 0.0185, 256, decimation=2, f_number=3.0,
                             nco_frequency=7.5e6)
        lines.append(mbf_float_bf.beamform(rf.astype(float), probe.positions(), probe.normals(),
                                           beam, transmit, C, FS))
    return probe, target, pulse, lines


def test_point_lateral_width(point_lines):
    # Receive-only focusing with a rectangular aperture D gives 1.206 lambda z / D.
    probe, target, pulse, lines = point_lines
    active = np.sum(np.abs(probe.positions()[:, 0]) <= target[1] / (2 * 3.0))
    theory = 1.206 * C / pulse.frequency * target[1] / (active * probe.pitch)
    width = mbf_float_bf.lateral_width(lines, target)
    assert width == pytest.approx(theory, rel=0.05)


def test_point_axial_width_and_depth(point_lines):
    _, target, pulse, lines = point_lines
    centre = lines[len(lines) // 2]
    width = mbf_float_bf.axial_width(centre)
    assert width == pytest.approx(pulse.width_6db * C / 2, rel=0.05)
    peak = int(np.argmax(np.abs(centre.iq)))
    assert abs(centre.depth[peak] - target[1]) <= centre.depth[1] - centre.depth[0]


def test_point_demodulated_to_baseband(point_lines):
    _, _, _, lines = point_lines
    centre = lines[len(lines) // 2]
    envelope = np.abs(centre.iq)
    main = envelope >= envelope.max() / 2
    phase = np.unwrap(np.angle(centre.iq[main]))
    assert np.ptp(phase) < 0.2


def test_cyst_contrast():
    probe = linear_probe(64, 0.2e-3)
    cyst = (0.0, 0.015, 1.5e-3)
    region = ((-4e-3, 4e-3), (11e-3, 19e-3))
    pulse = mbf_echo.Pulse(7.5e6, 0.6)
    transmit = mbf_exact.Transmit("plane")
    result = []
    for cysts in ([cyst], []):
        scatterers = mbf_echo.speckle(*region, 60, cysts, seed=21)
        analog = mbf_echo.echo_analog(probe.positions(), probe.normals(), scatterers, transmit,
                                      pulse, C, FS, 1800)
        rf, _, _ = mbf_echo.digitize(analog, gain=1000.0, noise=2.0, seed=1)
        lines = [mbf_float_bf.beamform(rf.astype(float), probe.positions(), probe.normals(),
                                       mbf_geom.Beam((x, 0.0), 0.0, 0.012, 600, decimation=2,
                                                     f_number=2.0, window="hann",
                                                     nco_frequency=7.5e6),
                                       transmit, C, FS)
                 for x in np.arange(-3e-3, 3e-3, 0.125e-3)]
        inside, background = mbf_float_bf.cyst_masks(lines, cyst[:2], cyst[2])
        envelope = np.array([np.abs(line.iq) for line in lines])
        result.append(mbf_float_bf.cnr(envelope, inside, background))
    with_cyst, control = result
    assert with_cyst > 1.0
    assert with_cyst > control + 0.8


def test_width_helper():
    x = np.linspace(-5, 5, 1001)
    assert mbf_float_bf.width_6db(np.exp(-x ** 2 / 2), x) == pytest.approx(2.3548, rel=1e-3)
    with pytest.raises(ValueError):
        mbf_float_bf.width_6db(np.ones(10))


# ----------------------------------------------------------------------------
# Scenes
# ----------------------------------------------------------------------------

SCENES = sorted(glob.glob(os.path.join(CASES, "*.json")))


@pytest.mark.parametrize("path", SCENES, ids=os.path.basename)
def test_scene_valid(path):
    scene = mbf_scene.load(path)
    assert scene.firings
    for firing in scene.firings:
        assert 1 <= len(firing.beams) <= 4
        assert len(set(firing.elements)) == 64 and firing.elements.max() < scene.probe.elements
        for beam in firing.beams:
            assert abs(beam.theta) <= np.radians(45.0) + 1e-12
    half_pulse = mbf_echo.PULSE_SIGMAS * scene.pulse.sigma * scene.sample_rate
    assert scene.record >= mbf_scene.record_needed(scene) + half_pulse
    targets = scene.scatterers()
    assert len(targets) > 0


def _find(predicate):
    return [s for s in map(mbf_scene.load, SCENES) if predicate(s)]


def test_required_scenes_present():
    def points(scene):
        return "speckle" not in scene.source and len(scene.point_targets()) > 0

    def thetas(scene):
        return [np.degrees(b.theta) for f in scene.firings for b in f.beams]

    assert _find(lambda s: s.probe.kind == "linear" and s.pulse.frequency == 7.5e6 and points(s))
    assert _find(lambda s: s.probe.kind == "linear" and s.pulse.frequency == 12e6 and points(s))
    assert _find(lambda s: s.probe.kind == "convex" and s.probe.radius == 0.06
                 and s.pulse.frequency == 2.5e6 and s.sound_speed == 1400.0
                 and np.isclose(max(thetas(s)), 45.0))

    def near_phased(scene):
        half = scene.probe.elements * scene.probe.pitch / 2
        depth = [b.start_depth for f in scene.firings for b in f.beams]
        near = [np.hypot(x, z) for x, z, _ in scene.point_targets()]
        return (scene.probe.kind == "phased" and scene.pulse.frequency == 2.5e6
                and np.isclose(max(np.abs(thetas(scene))), 45.0)
                and min(depth) < half and min(near) < half)

    assert _find(near_phased)
    assert _find(lambda s: s.pulse.frequency == 7.5e6 and s.cysts())


@pytest.mark.parametrize("path", [p for p in SCENES if "cyst" not in p], ids=os.path.basename)
def test_scene_points_imaged_in_place(path):
    scene = mbf_scene.load(path)
    echo_list = mbf_scene.echoes(scene)
    beams = {(f.group, slot): beam for f in scene.firings for slot, beam in enumerate(f.beams)}
    for x, z, _ in scene.point_targets():
        target = np.array([x, z])
        key = min(beams, key=lambda k: abs(mbf_float_bf.offset_from(
            beams[k].origin, beams[k].direction, target)))
        line, = mbf_scene.reference(scene, echo_list, keys={key})
        distance = np.hypot(*(line.points - target).T)
        envelope = np.where(distance < 2e-3, np.abs(line.iq), 0.0)
        wavelength = scene.sound_speed / scene.pulse.frequency
        assert abs(line.depth[np.argmax(envelope)] - line.depth[np.argmin(distance)]) < wavelength


def test_overrange_scene():
    scenes = _find(lambda s: s.adc.get("peak_fraction", 0.5) > 1.0 and not s.alive.all())
    assert scenes
    for scene in scenes:
        for firing, echo in zip(scene.firings, mbf_scene.echoes(scene)):
            assert echo.overrange.any() and not echo.overrange.all()
            rails = np.isin(echo.codes, [mbf_echo.ADC_MIN, mbf_echo.ADC_MAX])
            assert np.all(rails[echo.overrange])
            edge = [firing.aperture_start, firing.aperture_start + 63]
            assert not scene.alive[edge].any()


# ----------------------------------------------------------------------------
# Lateral width across a sector
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("kind", ["phased", "convex"])
def test_lateral_width_along_arc(kind):
    probe = mbf_geom.Probe(kind, 64, 0.3e-3, radius=0.060 if kind == "convex" else 0.0)
    apex = np.array([0.0, -0.060]) if kind == "convex" else np.zeros(2)
    sigma = np.radians(0.5)
    target_angle = np.radians(10.0)
    target = apex + 0.1 * np.array([np.sin(target_angle), np.cos(target_angle)])
    lines = []
    for angle in np.radians(np.arange(6.0, 14.0, 0.1)):
        position, steer = (angle, 0.0) if kind == "convex" else (0.0, angle)
        beam = mbf_geom.beam_on_probe(probe, position, steer, start_depth=0.075 + apex[1],
                                      length=4096)
        line = mbf_float_bf.Line(None, np.arange(beam.length), beam.depths(C, FS),
                                 beam.points(C, FS), None)
        distance = np.hypot(*(line.points - apex).T)
        ring = np.exp(-0.5 * ((distance - 0.1) / 0.3e-3) ** 2)
        line.iq = ring * np.exp(-0.5 * ((angle - target_angle) / sigma) ** 2) + 0j
        lines.append(line)
    assert np.allclose(mbf_float_bf.sector_apex(lines), apex, atol=1e-9)
    expected = 2.0 * np.sqrt(2.0 * np.log(2.0)) * sigma * 0.1
    assert mbf_float_bf.lateral_width_arc(lines, target) == pytest.approx(expected, rel=0.01)
