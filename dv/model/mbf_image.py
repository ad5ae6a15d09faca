#!/usr/bin/env python3
# ============================================================================
# mbf_image.py : image quality of dumped lines against the float reference
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

import mbf_bitmodel as bm
import mbf_float_bf
import mbf_scene
from mbf_gen import EXPECT_FILE, MANIFEST_FILE

# ----------------------------------------------------------------------------
# Limits
# ----------------------------------------------------------------------------

WIDTH_LIMIT    = 0.10
CNR_LIMIT      = 0.05


def dumped_lines(scene, manifest, path):
    """Line objects in scan order from a line file, keyed by (group, slot)."""
    records = bm.read_lines(path)
    expected = manifest["descriptors"]
    if len(records) != len(expected):
        raise ValueError(f"{path} holds {len(records)} lines, the run has {len(expected)}")
    lines = {}
    for record, wanted in zip(records, expected):
        if record["state"] != 2 or wanted["state"] != 2:
            raise ValueError(f"line {record['n']} is not complete (state {record['state']}, "
                             f"model {wanted['state']})")
        firing = next(f for f in scene.firings if f.group == wanted["group"])
        if record["words"] != len(firing.beams):
            raise ValueError(f"line {record['n']} has {record['words']} lanes per sample, "
                             f"the scene fires {len(firing.beams)} beams")
        iq = bm.lanes_to_iq(record["lanes"], record["words"])
        for slot, beam in enumerate(firing.beams):
            lines[(wanted["group"], slot)] = mbf_scene.bit_line(scene, beam, iq[:, slot])
    return [lines[key] for key in sorted(lines)]


def covered(lines, target):
    """True when the lines lie on both sides of a point."""
    offsets = [mbf_float_bf.lateral_offset(line, target) for line in lines]
    return min(offsets) < 0.0 < max(offsets)


def figures(scene, lines):
    """Named figures: axial and lateral width of each covered point, CNR of each cyst.

    Across parallel lines the lateral width is measured at right angles to
    them (lateral). Across a sector, phased or convex, it is the angular width
    seen from the apex times the target's range from it, the width along the
    arc (lateral_arc). Both beamformers go through this one function.
    """
    result = {}
    sector = mbf_float_bf.sector_apex(lines) is not None
    lateral_name = "lateral_arc" if sector else "lateral"
    lateral = mbf_float_bf.lateral_width_arc if sector else mbf_float_bf.lateral_width
    for number, (x, z, _) in enumerate(scene.point_targets()):
        target = np.array([x, z])
        if not covered(lines, target):
            continue
        nearest = min(lines, key=lambda line: abs(mbf_float_bf.lateral_offset(line, target)))
        for name, measure in (
                ("axial", lambda: mbf_float_bf.axial_width(
                    nearest, near=mbf_float_bf.along_line(nearest, target))),
                (lateral_name, lambda: lateral(lines, target))):
            try:
                result[f"{name}_{number}"] = measure()
            except ValueError:
                result[f"{name}_{number}"] = None
    for number, cyst in enumerate(scene.cysts()):
        inside, background = mbf_float_bf.cyst_masks(lines, cyst[:2], cyst[2])
        if not inside.any() or not background.any():
            result[f"cnr_{number}"] = None
            continue
        envelope = np.array([np.abs(line.iq) for line in lines])
        result[f"cnr_{number}"] = mbf_float_bf.cnr(envelope, inside, background)
    return result


def compare(build_dir, lines_path):
    """One result per figure: (scene, figure, dumped, float, error, limit, verdict)."""
    with open(os.path.join(build_dir, MANIFEST_FILE)) as handle:
        manifest = json.load(handle)
    scene = mbf_scene.select(mbf_scene.load(manifest["scene"]), manifest["groups"])
    reference = figures(scene, mbf_scene.reference(scene))
    measured = figures(scene, dumped_lines(scene, manifest, lines_path))

    results = []
    for name, expected in reference.items():
        if expected is None:
            results.append((scene.name, name, measured.get(name), None, None, None, "SKIP"))
            continue
        value = measured.get(name)
        limit = CNR_LIMIT if name.startswith("cnr") else WIDTH_LIMIT
        if value is None:
            results.append((scene.name, name, None, expected, None, limit, "FAIL"))
            continue
        error = abs(value - expected) / abs(expected)
        results.append((scene.name, name, value, expected, error, limit,
                        "PASS" if error <= limit else "FAIL"))
    return results


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare dumped lines with the float reference.")
    parser.add_argument("build", help="folder written by mbf_gen.py")
    parser.add_argument("lines", nargs="?", help="line file dumped by the testbench")
    parser.add_argument("--model", action="store_true",
                        help="measure the expected file of the bit-true model instead")
    args = parser.parse_args(argv)
    if not args.lines and not args.model:
        parser.error("give a line file or --model")

    path = os.path.join(args.build, EXPECT_FILE) if args.model else args.lines
    results = compare(args.build, path)
    for scene, name, value, expected, error, limit, verdict in results:
        print(f"IMAGE scene={scene} figure={name} value={_number(value)} "
              f"float={_number(expected)} error={_number(error)} limit={_number(limit)} {verdict}")

    # A figure that the float reference cannot measure on these lines is skipped
    checked = [r for r in results if r[-1] != "SKIP"]
    if not checked:
        print(f"IMAGE scene={manifest_scene(args.build)} figure=none value=none float=none "
              f"error=none limit=none FAIL")
        return 1
    return 0 if all(r[-1] == "PASS" for r in checked) else 1


def manifest_scene(build_dir):
    with open(os.path.join(build_dir, MANIFEST_FILE)) as handle:
        return os.path.splitext(os.path.basename(json.load(handle)["scene"]))[0]


def _number(value):
    return "none" if value is None else f"{value:.6g}"


if __name__ == "__main__":
    sys.exit(main())
