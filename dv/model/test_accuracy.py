# ============================================================================
# test_accuracy.py : self-tests of the applied-delay case generator
# ============================================================================

import json
import os

import numpy as np
import pytest

import mbf_accuracy as acc
import mbf_bitmodel as bm
import mbf_exact

CASE = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "accuracy", "front.json")


def load_case(length=None):
    with open(CASE) as handle:
        case = json.load(handle)
    if length:
        for group in case["groups"]:
            for line in group["lines"]:
                line["length"] = min(line["length"], length)
    return case


def rows(path, tag):
    with open(path) as handle:
        return [line.split() for line in handle if line.startswith(tag + " ")]


def test_case_files(tmp_path):
    count, samples = acc.generate(load_case(length=32), str(tmp_path))
    full = rows(tmp_path / acc.CASE_FILE, "L")
    minimal = rows(tmp_path / acc.MINIMAL_FILE, "L")
    assert count == len(full) == 17 and samples == 17 * 32
    assert {row[2] for row in full} == {"linear", "convex", "phased", "plane", "diverging"}
    assert {row[2] for row in minimal} == {"linear", "convex", "phased"}
    assert len(rows(tmp_path / acc.CASE_FILE, "W")) == 3 * len(full)
    for row in full:
        exact = np.loadtxt(tmp_path / f"exact_{int(row[1]):03d}.txt")
        assert exact.shape == (32, 256)
        assert int(row[5]) <= exact.min() and exact.max() <= int(row[6])


def test_entries_differ_in_profile_only(tmp_path):
    acc.generate(load_case(length=16), str(tmp_path))
    entries = {int(row[1]): [int(w, 16) for w in row[2:]]
               for row in rows(tmp_path / acc.CASE_FILE, "W")}
    for line in range(17):
        decoded = [bm.decode_line_entry(entries[acc.ENTRY_STRIDE * line + p]) for p in range(3)]
        for p, entry in enumerate(decoded):
            assert [beam.nco_profile for beam in entry.beams] == [p] * 4
            entry.beams = [(b.ox, b.oz, b.ux, b.uz) for b in entry.beams]
            entry.tx_desc = 0
        assert decoded[0] == decoded[1] == decoded[2]


def test_exact_delay_of_focused_line():
    """The generator's delay equals the scene reference at a step of 1/2."""
    spec = {"kind": "linear", "elements": 192, "pitch": 0.3e-3}
    probe = acc.probe_of(spec)
    line = {"position": 2e-3, "steer_deg": 30.0, "spread_deg": 0.5, "depth": 4e-3, "length": 64}
    scale = 64e6 / 1500.0
    beams = acc.beams_of(probe, line)
    transmit, _ = acc.transmit_of(line, scale)
    start = 300
    delays = acc.exact_delays(probe, beams, transmit, scale, start, acc.HALF_STEP, 64)
    for b, beam in enumerate(beams):
        reference = mbf_exact.delay(probe.positions() * scale, beam.origin * scale, beam.theta,
                                    start / 2, np.arange(64))
        assert np.allclose(delays[:, :, b], reference.T, rtol=0, atol=1e-9)


def test_wide_fan_is_refused(tmp_path):
    case = load_case(length=64)
    case["groups"][0]["lines"][0]["spread_deg"] = 20.0
    with pytest.raises(ValueError, match="apart in one channel"):
        acc.generate(case, str(tmp_path))
