# ============================================================================
# mbf_scene.py : scene loading, expansion and reference run
# ============================================================================

import argparse
import json
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

from scipy import signal as sps

import mbf_bitmodel
import mbf_echo
import mbf_float_bf
from mbf_exact import Transmit, delay_for_beam
from mbf_geom import (MAX_DEPTH, MIN_DEPTH, TABLE_LSB, Probe, aperture_elements, beam_on_probe,
                      default_aperture_start, to_table)

# ----------------------------------------------------------------------------
# Limits
# ----------------------------------------------------------------------------

CHANNELS       = 64
MAX_BEAMS      = 4
MAX_COMPOUND   = 16
SPEED_RANGE    = (1400.0, 1650.0)
FREQ_RANGE     = (1e6, 15e6)


@dataclass
class Firing:
    group: int                       # output line group
    member: int                      # compounding member within the group
    transmit: Transmit               # metres
    aperture_start: int
    beams: list = field(default_factory=list)

    @property
    def elements(self):
        return np.sort(aperture_elements(self.aperture_start, CHANNELS))


@dataclass
class Scene:
    name: str
    probe: Probe
    pulse: mbf_echo.Pulse
    sound_speed: float
    sample_rate: float
    record: int
    seed: int
    adc: dict
    alive: np.ndarray
    firings: list
    source: dict

    def scatterers(self, cysts=True):
        return scatterers(self.source, self.probe, cysts)

    def cysts(self):
        return [tuple(c) for c in self.source.get("speckle", {}).get("cysts", [])]

    def point_targets(self):
        return scatterers(self.source, self.probe, speckle=False)


# ----------------------------------------------------------------------------
# Expansion
# ----------------------------------------------------------------------------

def _series(spec, count, scale=1.0):
    if spec is None:
        return np.zeros(count)
    if isinstance(spec, (int, float)):
        return np.full(count, spec * scale)
    return (spec["start"] + spec.get("step", 0.0) * np.arange(count)) * scale


def _positions(probe, spec, count):
    if probe.kind == "convex":
        return _series(spec.get("origin_angle_deg"), count, np.pi / 180)
    return _series(spec.get("origin_x"), count)


def scatterers(source, probe, cysts=True, speckle=True):
    """Point and speckle scatterers of a scene, columns (x, z, amplitude)."""
    parts = []
    if "points" in source:
        parts.append(mbf_echo.points(source["points"]))
    for row in source.get("points_on_lines", []):
        depths = np.asarray(row["depths"])
        position = _positions(probe, row, 1)[0]
        steer = np.radians(row.get("steer_deg", 0.0))
        line = beam_on_probe(probe, position, steer, start_depth=MIN_DEPTH, length=1)
        parts.append(mbf_echo.points(line.origin + depths[:, None] * line.direction,
                                     row.get("amplitude", 1.0)))
    if speckle and "speckle" in source:
        spec = source["speckle"]
        parts.append(mbf_echo.speckle(spec["x"], spec["z"], spec["density"],
                                      spec.get("cysts", []) if cysts else [],
                                      source.get("seed", 0)))
    return np.vstack(parts) if parts else np.zeros((0, 3))


def _transmit(spec, centre):
    model = spec["model"]
    if model == "focused":
        return Transmit("focused", angle=centre.theta, origin=tuple(centre.origin),
                        focus=spec["focus"], offset=spec.get("offset"))
    if model == "plane":
        return Transmit("plane", angle=np.radians(spec.get("angle_deg", 0.0)),
                        offset=spec.get("offset"))
    return Transmit("diverging", source=tuple(spec["source"]),
                    origin=tuple(spec.get("origin", (0.0, 0.0))), offset=spec.get("offset"))


def expand(source):
    """Scene object with its firings from a parsed JSON scene."""
    probe = Probe(**source["probe"])
    sound_speed = float(source["sound_speed"])
    sample_rate = float(source.get("sample_rate", 64e6))
    pulse = mbf_echo.Pulse(**source["pulse"])
    scan = source["scan"]
    count = scan["lines"]
    per_firing = scan.get("beams_per_firing", 1)
    transmits = source["transmits"]

    if not SPEED_RANGE[0] <= sound_speed <= SPEED_RANGE[1]:
        raise ValueError("sound speed out of range")
    if not FREQ_RANGE[0] <= pulse.frequency <= FREQ_RANGE[1]:
        raise ValueError("centre frequency out of range")
    if not 1 <= per_firing <= MAX_BEAMS or count % per_firing:
        raise ValueError("beams per firing must divide the line count, at most four")
    if not 1 <= len(transmits) <= MAX_COMPOUND:
        raise ValueError("compounding group size out of range")

    settings = dict(start_depth=scan["start_depth"], length=scan["length"],
                    decimation=scan.get("decimation", 1), f_number=scan.get("f_number", 2.0),
                    window=scan.get("window", "rect"),
                    acceptance=np.radians(scan.get("acceptance_deg", 90.0)),
                    nco_frequency=scan.get("nco_frequency", pulse.frequency))
    positions = _positions(probe, scan, count)
    steers = _series(scan.get("steer_deg"), count, np.pi / 180)
    lines = [beam_on_probe(probe, p, s, **settings) for p, s in zip(positions, steers)]

    firings = []
    for group in range(count // per_firing):
        chosen = slice(group * per_firing, (group + 1) * per_firing)
        centre = beam_on_probe(probe, positions[chosen].mean(), steers[chosen].mean(), **settings)
        if "aperture_start" in scan:
            start = scan["aperture_start"]
        elif probe.kind == "convex":
            start = default_aperture_start(probe, probe.index_of_angle(positions[chosen].mean()))
        else:
            start = default_aperture_start(probe, probe.index_of_x(positions[chosen].mean()))
        for member, spec in enumerate(transmits):
            firings.append(Firing(group, member, _transmit(spec, centre), start,
                                  lines[chosen]))

    end_depth = settings["start_depth"] + settings["length"] * sound_speed / (2 * sample_rate)
    if settings["start_depth"] < MIN_DEPTH or end_depth > MAX_DEPTH:
        raise ValueError("line depth outside 2 to 300 mm")
    for firing in firings:
        if not 0 <= firing.aperture_start <= probe.elements - CHANNELS:
            raise ValueError("aperture start out of range")

    alive = np.ones(probe.elements, dtype=bool)
    alive[source.get("dead_elements", [])] = False
    return Scene(source["name"], probe, pulse, sound_speed, sample_rate, source["record"],
                 source.get("seed", 0), source.get("adc", {}), alive, firings, source)


def load(path):
    with open(path) as handle:
        return expand(json.load(handle))


# ----------------------------------------------------------------------------
# Echo data and reference image
# ----------------------------------------------------------------------------

def _echo_key(firing):
    # Plane and diverging data do not depend on the aperture, so all the
    # elements that such a transmit needs are made in one pass.
    focused = firing.transmit.model == "focused"
    return repr(firing.transmit), firing.aperture_start if focused else None


def echoes(scene, cysts=True):
    """One Echo per firing, all digitized with one common gain."""
    targets = scene.scatterers(cysts)
    positions = scene.probe.positions()
    normals = scene.probe.normals()

    needed = {}
    for firing in scene.firings:
        needed.setdefault(_echo_key(firing), (firing, set()))[1].update(firing.elements.tolist())
    made = {}
    for key, (firing, ids) in needed.items():
        ids = np.array(sorted(ids))
        spec = scene.source["transmits"][firing.member]
        made[key] = ids, mbf_echo.echo_analog(
            positions[ids], normals[ids], targets, firing.transmit, scene.pulse,
            scene.sound_speed, scene.sample_rate, scene.record,
            tx_f_number=spec.get("f_number", 2.0))

    analog = []
    for firing in scene.firings:
        ids, data = made[_echo_key(firing)]
        analog.append(data[np.searchsorted(ids, firing.elements)])

    gain = scene.adc.get("gain")
    if gain is None:
        peak = max(np.max(np.abs(a)) for a in analog)
        gain = scene.adc.get("peak_fraction", 0.5) * mbf_echo.ADC_MAX / peak
    result = []
    for index, (firing, data) in enumerate(zip(scene.firings, analog)):
        codes, overrange, _ = mbf_echo.digitize(data, gain, noise=scene.adc.get("noise", 0.0),
                                                seed=scene.seed + index)
        result.append(mbf_echo.Echo(firing.elements, codes, overrange, gain))
    return result


def reference(scene, echo_list=None, cysts=True, keys=None):
    """Float reference lines in scan order, each the mean over its group.

    Keys, when given, is a set of (group, beam slot) pairs to form.
    """
    echo_list = echo_list or echoes(scene, cysts)
    lines = {}
    for firing, echo in zip(scene.firings, echo_list):
        ids = firing.elements
        positions = scene.probe.positions()[ids]
        normals = scene.probe.normals()[ids]
        members = sum(1 for f in scene.firings if f.group == firing.group)
        for slot, beam in enumerate(firing.beams):
            key = (firing.group, slot)
            if keys is not None and key not in keys:
                continue
            line = mbf_float_bf.beamform(echo.codes.astype(np.float64), positions, normals, beam,
                                         firing.transmit, scene.sound_speed, scene.sample_rate,
                                         alive=scene.alive[ids])
            if key in lines:
                lines[key].iq = lines[key].iq + line.iq / members
            else:
                line.iq = line.iq / members
                lines[key] = line
    return [lines[key] for key in sorted(lines)]


def record_needed(scene):
    """Latest sample that any aperture element needs on any beam."""
    last = 0.0
    for firing in scene.firings:
        positions = scene.probe.positions()[firing.elements]
        for beam in firing.beams:
            times = delay_for_beam(positions, beam, scene.sound_speed, scene.sample_rate,
                                   firing.transmit)
            last = max(last, float(np.max(times)))
    return last


# ----------------------------------------------------------------------------
# Bit-true model inputs
# ----------------------------------------------------------------------------

DEPTH_STEP     = 0x2000       # half a sample-distance unit per output sample
DIR_ONE        = 1 << 23
NORMAL_ONE     = 1 << 14
ACCEPT_ONE     = 1 << 12


def direction_code(angle):
    return int(round(np.sin(angle) * DIR_ONE)), int(round(np.cos(angle) * DIR_ONE))


def bit_tables(scene):
    """Geometry, window, filter and NCO tables for a scene's lines."""
    beam = scene.firings[0].beams[0]
    sigma = int(round(TABLE_LSB * scene.sample_rate / scene.sound_speed * 2.0 ** 36))
    position = (np.arange(128) + 0.5) / 128
    window = np.rint(4095 * mbf_float_bf.WINDOWS[beam.window](position)).astype(np.int64)
    # Passband to fc / 2 with the CIC droop inverted, stopband from 1.5 fc.
    # Of the shapes tried this kept the axial widths of every point scene
    # closest to the float reference (worst 4.8%).
    rate = beam.decimation
    output_rate = scene.sample_rate / rate
    stop = min(1.5 * beam.nco_frequency, output_rate / 2)
    cutoff = min(0.5 * beam.nco_frequency, 0.9 * stop)
    grid = np.linspace(0.0, output_rate / 2, 257)
    ratio = np.maximum(np.sin(np.pi * grid / scene.sample_rate), 1e-12)
    droop = np.abs(np.sin(np.pi * grid * rate / scene.sample_rate) / (rate * ratio)) ** 4
    droop[0] = 1.0
    shape = np.clip((stop - grid) / (stop - cutoff), 0.0, 1.0)
    fir = sps.firwin2(mbf_bitmodel.FIR_TAPS, grid, shape / droop, fs=output_rate)
    fir = np.rint(fir / fir.sum() * 65536)
    frequency = int(round(beam.nco_frequency / scene.sample_rate * 2 ** 24))
    profile = [(0, frequency, 0)] + [(0, 0, 0)] * (mbf_bitmodel.NCO_SEGMENTS - 1)
    normals = np.rint(scene.probe.normals() * NORMAL_ONE).astype(np.int64)
    return mbf_bitmodel.Tables(geometry=scene.probe.table(), dead=~scene.alive, sigma=sigma,
                               window=window, fir=fir.astype(np.int64),
                               gain=np.full(mbf_bitmodel.GAIN_ENTRIES, 4096), nco=[profile] * 4,
                               normals=normals)


def bit_entry(scene, firing):
    """Decoded line entry of a firing, unused beams copied from the last one."""
    scale = scene.sample_rate / scene.sound_speed
    beams = []
    for beam in firing.beams + [firing.beams[-1]] * (mbf_bitmodel.BEAMS - len(firing.beams)):
        ox, oz = to_table(beam.origin)
        beams.append(mbf_bitmodel.BeamEntry(int(ox), int(oz), *direction_code(beam.theta)))
    first = firing.beams[0]
    transmit = firing.transmit
    entry = mbf_bitmodel.LineEntry(
        beams=beams, beams_minus_one=len(firing.beams) - 1,
        start_sample=int(round(first.start_depth * scale * 2.0)), depth_step=DEPTH_STEP,
        length=first.length, decimation=first.decimation,
        f_number=int(round(first.f_number * 16)), aperture_start=firing.aperture_start,
        tx_model=transmit.model,
        tx_offset=int(round(transmit.scaled(scale).default_offset() * 256)),
        accept_cos=min(int(round(max(np.cos(first.acceptance), 0.0) * ACCEPT_ONE)),
                       ACCEPT_ONE - 1))
    members = sum(1 for f in scene.firings if f.group == firing.group)
    if members > 1:
        entry.comp_members_minus_one = members - 1
        entry.comp_member = firing.member
        entry.comp_weight = int(round(128 / members))
    if transmit.model == "plane":
        entry.tx_direction = direction_code(transmit.angle)
    if transmit.model == "diverging":
        entry.tx_source = tuple(int(v) for v in to_table(transmit.source))
    return entry


def bit_reference(scene, echo_list=None, keys=None, tables=None):
    """Bit-true model lines of a scene, as Line objects in scan order.

    Each value is placed at the depth of its input sample less the CIC and
    FIR group delay, so that widths and positions compare with the float
    reference. Conditioning runs in bypass, and a group is compounded with
    weights of 128 / M.
    """
    echo_list = echo_list or echoes(scene)
    tables = tables or bit_tables(scene)
    members = {}
    for firing, echo in zip(scene.firings, echo_list):
        wanted = [slot for slot in range(len(firing.beams))
                  if keys is None or (firing.group, slot) in keys]
        if not wanted:
            continue
        codes, flags = echo.channels(firing.aperture_start)
        result = mbf_bitmodel.line(codes, flags, 0, bit_entry(scene, firing), tables)
        for slot in wanted:
            members.setdefault((firing.group, slot), []).append(result.iq[:, slot])

    lines = []
    for group, slot in sorted(members):
        firing = next(f for f in scene.firings if f.group == group)
        iq = members[(group, slot)]
        if len(iq) > 1:
            weight = int(round(128 / len(iq)))
            iq, _ = mbf_bitmodel.compound(iq, [weight] * len(iq))
        else:
            iq = iq[0]
        lines.append(bit_line(scene, firing.beams[slot], iq))
    return lines


def bit_line(scene, beam, iq):
    """Line object of one beam's block output, (samples, 2) I and Q."""
    iq = np.asarray(iq)
    rate = beam.decimation
    lag = 2 * (rate - 1) + (mbf_bitmodel.FIR_TAPS - 1) / 2 * rate
    sample = (beam.length - 1) % rate + rate * np.arange(len(iq)) - lag
    return mbf_float_bf.Line(
        (iq[:, 0] + 1j * iq[:, 1]).astype(np.complex128), sample,
        beam.depths(scene.sound_speed, scene.sample_rate, sample),
        beam.points(scene.sound_speed, scene.sample_rate, sample), None)


def select(scene, groups):
    """Copy of a scene with only the firings of the listed groups."""
    groups = set(groups)
    known = {f.group for f in scene.firings}
    if not groups or not groups <= known:
        raise ValueError(f"groups must be taken from 0 to {max(known)}")
    return replace(scene, firings=[f for f in scene.firings if f.group in groups])


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

def metrics(scene, lines, control=None):
    """Widths of every measurable point and CNR of every cyst."""
    report = {"points": [], "cysts": []}
    for x, z, _ in scene.point_targets():
        target = np.array([x, z])
        offsets = np.array([mbf_float_bf.lateral_offset(line, target) for line in lines])
        nearest = lines[int(np.argmin(np.abs(offsets)))]
        depth = mbf_float_bf.along_line(nearest, target)
        entry = {"x": x, "z": z}
        try:
            entry["axial"] = mbf_float_bf.axial_width(nearest, near=depth)
        except ValueError:
            pass
        try:
            entry["lateral"] = mbf_float_bf.lateral_width(lines, target)
        except ValueError:
            pass
        report["points"].append(entry)
    for cyst in scene.cysts():
        inside, background = mbf_float_bf.cyst_masks(lines, cyst[:2], cyst[2])
        envelope = np.array([np.abs(line.iq) for line in lines])
        entry = {"x": cyst[0], "z": cyst[1], "cnr": mbf_float_bf.cnr(envelope, inside, background)}
        if control is not None:
            other = np.array([np.abs(line.iq) for line in control])
            entry["control"] = mbf_float_bf.cnr(other, inside, background)
        report["cysts"].append(entry)
    return report


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the float reference on a scene.")
    parser.add_argument("scene")
    parser.add_argument("--bit", action="store_true", help="also run the bit-true model")
    parser.add_argument("--out", help="folder for the echo and IQ arrays")
    args = parser.parse_args(argv)

    scene = load(args.scene)
    echo_list = echoes(scene)
    lines = reference(scene, echo_list)
    control = reference(scene, cysts=False) if scene.cysts() else None
    report = {"scene": scene.name, "record_needed": record_needed(scene),
              "float": metrics(scene, lines, control)}
    if args.bit:
        bit_lines = bit_reference(scene, echo_list)
        report["bit"] = metrics(scene, bit_lines)
    print(json.dumps(report, indent=1))

    if args.out:
        os.makedirs(args.out, exist_ok=True)
        arrays = dict(codes=np.array([e.codes for e in echo_list]),
                      overrange=np.array([e.overrange for e in echo_list]),
                      elements=np.array([e.elements for e in echo_list]),
                      iq=np.array([line.iq for line in lines]),
                      points=np.array([line.points for line in lines]))
        if args.bit:
            arrays["bit_iq"] = np.array([line.iq for line in bit_lines])
        np.savez_compressed(os.path.join(args.out, scene.name + ".npz"), **arrays)
    return 0


if __name__ == "__main__":
    sys.exit(main())
