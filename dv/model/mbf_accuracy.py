#!/usr/bin/env python3
# ============================================================================
# mbf_accuracy.py : lines and exact delays of the applied-delay test
# ============================================================================
#
# The exact delays come from the true geometry in double precision (element
# positions, beam origins and angles, sound speed), never from the table codes
# that the block is given.

import argparse
import json
import os
import sys

import numpy as np

import mbf_bitmodel as bm
from mbf_exact import Transmit, receive_distance, transmit_time
from mbf_geom import TABLE_LSB, Probe, beam_on_probe, to_table

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

CASE_FILE      = "front.txt"
MINIMAL_FILE   = "front_min.txt"
ENTRY_STRIDE   = 4            # line-table entries per line, one per NCO profile
DIR_FRAC       = 23
NORMAL_FRAC    = 14
SIGMA_FRAC     = 36
OFFSET_FRAC    = 8
STEP_FRAC      = 14
HALF_STEP      = 0x2000
DECIMATION     = 2
F_NUMBER       = 32
COMP_WEIGHT    = 128
BEAMS          = bm.BEAMS
CHANNELS       = bm.CHANNELS
WINDOW_SPREAD  = 13           # pointer spread of one channel's beams, below the 15 of the window
FRAC_RANGE     = (-31, 62)    # applied fraction, one step inside the clamp
SPAN_LIMIT     = 8000         # samples one ramp of the testbench covers
SPAN_EDGE      = (2, 3)       # samples kept below and above the needed ones
TABLE_ELEMENTS = 192


# ----------------------------------------------------------------------------
# Lines
# ----------------------------------------------------------------------------

def probe_of(spec):
    return Probe(spec["kind"], spec["elements"], spec["pitch"], spec.get("radius", 0.0))


def beams_of(probe, line):
    """Four beams fanned by spread_deg around the line, true geometry in metres."""
    beams = []
    for b in range(BEAMS):
        fan = line["spread_deg"] * (b - (BEAMS - 1) / 2)
        if probe.kind == "convex":
            position = np.radians(line["position"] + fan)
            steer = np.radians(line["steer_deg"])
        else:
            position = line["position"]
            steer = np.radians(line["steer_deg"] + fan)
        beams.append(beam_on_probe(probe, position, steer, start_depth=line["depth"],
                                   length=line["length"]))
    return beams


def transmit_of(line, scale):
    """Transmit in sample units and its offset code on the 2^-8 grid."""
    spec = line.get("transmit", {"model": "focused"})
    model = spec["model"]
    if model == "plane":
        code = int(np.rint(spec["offset"] * scale * 2 ** OFFSET_FRAC))
        angle = np.radians(spec["angle_deg"])
        return Transmit("plane", angle=angle, offset=code / 2 ** OFFSET_FRAC), code
    if model == "diverging":
        source = np.asarray(spec["source"], dtype=np.float64)
        code = int(np.rint(-np.hypot(*source) * scale * 2 ** OFFSET_FRAC))
        return Transmit("diverging", source=tuple(source * scale),
                        offset=code / 2 ** OFFSET_FRAC), code
    return Transmit("focused", offset=0.0), 0


def depth_step(transmit, beams):
    """Half a sample, or the step at which the fastest beam of a plane wave gains one."""
    if transmit.model != "plane":
        return HALF_STEP
    step = min(1.0 / (1.0 + np.cos(transmit.angle - beam.theta)) for beam in beams)
    return int(step * 2 ** STEP_FRAC)


def exact_delays(probe, beams, transmit, scale, start, step, length):
    """T = t_tx(P) + |P - E| in samples, shape (length, elements, beams)."""
    k = np.arange(length, dtype=np.float64)
    along = (start + k) * step / 2 ** STEP_FRAC
    delays = np.zeros((length, probe.elements, BEAMS))
    for b, beam in enumerate(beams):
        points = beam.origin * scale + along[:, None] * beam.direction
        t_tx = transmit_time(points, transmit, along_beam=along)
        delays[:, :, b] = t_tx[:, None] + receive_distance(probe.positions() * scale, points).T
    return delays


def channel_delays(delays, aperture_start):
    """Delays of the element on each channel."""
    return delays[:, bm.channel_elements(aperture_start), :]


def check_line(name, delays):
    """Refuse a line that the front cannot follow without a clamp or a window error."""
    t32 = np.rint(delays * 32).astype(np.int64)
    pointer = np.zeros_like(t32)
    pointer[0] = np.maximum(t32[0] // 32, 0)
    for k in range(1, len(t32)):
        pointer[k] = pointer[k - 1] + (t32[k] // 32 > pointer[k - 1])
    fraction = t32 - 32 * pointer
    if fraction.min() < FRAC_RANGE[0] or fraction.max() > FRAC_RANGE[1]:
        raise ValueError(f"line {name}: fraction {fraction.min()} to {fraction.max()} "
                         "leaves the applied range")
    spread = (pointer.max(axis=2) - pointer.min(axis=2)).max()
    if spread > WINDOW_SPREAD:
        raise ValueError(f"line {name}: beams {spread} samples apart in one channel")
    low = int(np.floor(delays.min())) - SPAN_EDGE[0]
    high = int(np.ceil(delays.max())) + SPAN_EDGE[1]
    if low < 0 or high - low > SPAN_LIMIT:
        raise ValueError(f"line {name}: needed samples {low} to {high}")
    return low, high


def entry_of(line, beams, transmit, offset_code, start, step, source, profile, index):
    beam_entries = [bm.BeamEntry(*to_table(beam.origin),
                                 int(np.rint(np.sin(beam.theta) * 2 ** DIR_FRAC)),
                                 int(np.rint(np.cos(beam.theta) * 2 ** DIR_FRAC)), profile)
                    for beam in beams]
    angle = transmit.angle if transmit.model == "plane" else 0.0
    return bm.LineEntry(
        beams=beam_entries, beams_minus_one=BEAMS - 1, start_sample=start, depth_step=step,
        length=line["length"], decimation=DECIMATION, f_number=F_NUMBER,
        aperture_start=line["aperture_start"], tx_model=transmit.model, tx_offset=offset_code,
        tx_direction=(int(np.rint(np.sin(angle) * 2 ** DIR_FRAC)),
                      int(np.rint(np.cos(angle) * 2 ** DIR_FRAC))),
        tx_source=tuple(int(v) for v in to_table(source)), tx_desc=index & 0xFF,
        comp_weight=COMP_WEIGHT)


# ----------------------------------------------------------------------------
# Case files
# ----------------------------------------------------------------------------

def bank_rows(bank, spec, sample_rate):
    probe = probe_of(spec)
    scale = sample_rate / spec["sound_speed"]
    sigma = int(np.rint(scale * TABLE_LSB * 2 ** SIGMA_FRAC))
    rows = [f"S {bank} {sigma}"]
    codes = probe.table()
    normals = np.rint(probe.normals() * 2 ** NORMAL_FRAC).astype(np.int64)
    for e in range(TABLE_ELEMENTS):
        if e < probe.elements:
            x, z = codes[e]
            sin_q, cos_q = normals[e]
        else:
            x, z, sin_q, cos_q = 0, 0, 0, 1 << NORMAL_FRAC
        rows.append(f"E {bank} {e} {x} {z} {sin_q} {cos_q}")
    return rows


def generate(case, out):
    """Case files of both builds and the exact delays of every line.

    The build without wave transmits takes the focused lines only, from
    ``MINIMAL_FILE``, and shares the exact delays with the default build.
    """
    sample_rate = float(case["sample_rate"])
    words = [int(round(f / sample_rate * 2 ** 24)) for f in case["frequencies"]]
    if any(abs(w / 2 ** 24 * sample_rate - f) > 1e-6 for w, f in zip(words, case["frequencies"])):
        raise ValueError("a frequency has no exact NCO word")
    head = [f"F {len(words)} " + " ".join(str(w) for w in words), f"A {case['amplitude']}"]
    rows = {CASE_FILE: list(head), MINIMAL_FILE: list(head)}
    os.makedirs(out, exist_ok=True)
    count = 0
    samples = 0
    for group in case["groups"]:
        tables = ["G"]
        for bank, spec in enumerate(group["banks"]):
            tables += bank_rows(bank, spec, sample_rate)
        for name in rows:
            rows[name] += tables
        for line in group["lines"]:
            spec = group["banks"][line["bank"]]
            probe = probe_of(spec)
            scale = sample_rate / spec["sound_speed"]
            beams = beams_of(probe, line)
            transmit, offset_code = transmit_of(line, scale)
            step = depth_step(transmit, beams)
            start = int(np.rint(line["depth"] * scale / (step / 2 ** STEP_FRAC)))
            source = np.asarray(line.get("transmit", {}).get("source", (0.0, 0.0)))
            delays = channel_delays(exact_delays(probe, beams, transmit, scale, start, step,
                                                 line["length"]), line["aperture_start"])
            low, high = check_line(f"{line['name']}_{count}", delays)
            line_rows = [f"L {count} {line['name']} {line['bank']} {line['length']} {low} {high}"]
            for profile in range(len(words)):
                index = ENTRY_STRIDE * count + profile
                entry = entry_of(line, beams, transmit, offset_code, start, step, source,
                                 profile, index)
                line_rows.append(f"W {index} " + " ".join(f"{w:016x}" for w in
                                                          bm.encode_line_entry(entry)))
            rows[CASE_FILE] += line_rows
            if transmit.model == "focused":
                rows[MINIMAL_FILE] += line_rows
            np.savetxt(os.path.join(out, f"exact_{count:03d}.txt"),
                       delays.reshape(line["length"], CHANNELS * BEAMS), fmt="%.6f")
            count += 1
            samples += line["length"]
        for name in rows:
            rows[name].append("R")
    for name, text in rows.items():
        with open(os.path.join(out, name), "w") as handle:
            handle.write("\n".join(text + ["Z"]) + "\n")
    return count, samples


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    try:
        count, samples = generate(case, args.out)
    except ValueError as error:
        sys.exit(f"mbf_accuracy: {error}")
    print(f"mbf_accuracy: {count} lines, {samples} output samples in {args.out}")


if __name__ == "__main__":
    main()
