# ============================================================================
# test_gen.py : table encodings, block model and stimulus generator
# ============================================================================

import json
import os
import re
import subprocess

import numpy as np
import pytest

import mbf_bitmodel as bm
import mbf_gen
import mbf_image
import mbf_scene

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
HEADER = os.path.join(ROOT, "sw", "mbf_regs.h")


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

def random_entry(rng):
    def value(width, is_signed=False):
        if is_signed:
            return int(rng.integers(-(1 << (width - 1)), 1 << (width - 1)))
        return int(rng.integers(0, 1 << width))

    beams = [bm.BeamEntry(value(24, True), value(24, True), value(25, True), value(25, True),
                          value(2)) for _ in range(bm.BEAMS)]
    return bm.LineEntry(
        beams=beams, beams_minus_one=value(2), start_sample=value(16), depth_step=value(14),
        length=value(16), decimation=value(4) + 1, f_number=value(8), aperture_start=value(8),
        tx_model=bm.TX_MODELS[value(2)], tx_offset=value(24, True),
        tx_direction=(value(25, True), value(25, True)),
        tx_source=(value(24, True), value(24, True)), tap=bool(value(1)),
        tap_channels=tuple(value(6) for _ in range(4)), valid=bool(value(1)), tx_desc=value(8),
        comp_members_minus_one=value(4), comp_member=value(4), comp_weight=value(8),
        accept_cos=value(12))


def random_tables(rng, elements=192):
    profiles = [[(int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 24)),
                  int(rng.integers(-(1 << 23), 1 << 23))) for _ in range(8)] for _ in range(4)]
    return bm.Tables(
        geometry=rng.integers(-(1 << 23), 1 << 23, (elements, 2)),
        dead=rng.random(elements) < 0.2, sigma=int(rng.integers(0, 1 << 32)),
        window=rng.integers(0, 4096, 128), fir=rng.integers(-(1 << 17), 1 << 17, 32),
        gain=rng.integers(0, 1 << 16, 64), nco=profiles, gain_shift=int(rng.integers(0, 32)),
        normals=rng.integers(-(1 << 15), 1 << 15, (elements, 2)))


def header_macros():
    """Object-like and function-like #define lines of the register header."""
    macros = {}
    with open(HEADER) as handle:
        for row in handle:
            match = re.match(r"#define\s+(MBF_\w+)(\([^)]*\))?\s+(.+)", row)
            if match:
                macros[match.group(1)] = (match.group(2), match.group(3).strip())
    return macros


def tiny_scene(tmp_path, transmits=None, lines=8, beams=4):
    source = {
        "name": "tiny", "sound_speed": 1540.0, "sample_rate": 64e6,
        "probe": {"kind": "linear", "elements": 192, "pitch": 0.2e-3},
        "pulse": {"frequency": 5e6, "bandwidth": 0.6}, "record": 1024, "seed": 7,
        "adc": {"peak_fraction": 0.5, "noise": 1.0},
        "dead_elements": [90],
        "points": [[0.0, 0.0065]],
        "transmits": transmits or [{"model": "focused", "focus": 0.006, "f_number": 2.0}],
        "scan": {"lines": lines, "beams_per_firing": beams,
                 "origin_x": {"start": -0.6e-3, "step": 0.15e-3}, "steer_deg": 0.0,
                 "start_depth": 0.005, "length": 480, "decimation": 2, "f_number": 2.0,
                 "window": "hann", "acceptance_deg": 60.0},
    }
    path = tmp_path / "tiny.json"
    path.write_text(json.dumps(source))
    return str(path)


# ----------------------------------------------------------------------------
# Encodings
# ----------------------------------------------------------------------------

def test_line_fields_match_register_header():
    macros = header_macros()
    names = {"valid": "VALID", "tx_desc": "TX_DESC", "tx_model": "TX_MODEL",
             "beams_minus_one": "BEAMS_MINUS_ONE", "decim_minus_one": "DECIM_MINUS_ONE",
             "out_mode": "OUT_MODE", "comp_members_minus_one": "COMP_MEMBERS_M1",
             "comp_member": "COMP_MEMBER", "comp_weight": "COMP_WEIGHT", "length": "LENGTH",
             "depth_step": "DEPTH_STEP", "start_sample": "START_SAMPLE",
             "aperture_start": "APERTURE_START", "f_number": "F_NUMBER",
             "accept_cos": "ACCEPT_COS", "tx_offset": "TX_OFFSET", "tx_sin": "TX_DIR_SIN",
             "tx_cos": "TX_DIR_COS", "tx_source_x": "TX_SOURCE_X", "tx_source_z": "TX_SOURCE_Z"}
    checked = 0
    for field, macro in names.items():
        word, lsb, width = (int(v) for v in macros["MBF_LE_" + macro][1].split(","))
        assert bm.LINE_FIELDS[field][:3] == (word, lsb, width), field
        checked += 1
    for b in range(bm.BEAMS):
        for field, macro in (("ox", "ORIGIN_X"), ("oz", "ORIGIN_Z"), ("ux", "DIR_SIN"),
                             ("uz", "DIR_COS"), ("nco_profile", "NCO_PROFILE")):
            text = macros["MBF_LE_BEAM_" + macro][1].replace("(b)", str(b))
            word, lsb, width = (eval(v, {}) for v in text.split(","))
            assert bm.LINE_FIELDS[f"beam{b}_{field}"][:3] == (word, lsb, width)
            checked += 1
    for t in range(4):
        text = macros["MBF_LE_TAP_CHANNEL"][1].replace("(t)", str(t))
        assert bm.LINE_FIELDS[f"tap_channel{t}"][:3] == tuple(eval(v, {}) for v in text.split(","))
        checked += 1
    assert checked == len(bm.LINE_FIELDS)


def test_line_entry_round_trip():
    rng = np.random.default_rng(11)
    for _ in range(200):
        entry = random_entry(rng)
        words = bm.encode_line_entry(entry)
        assert all(0 <= w < 1 << 64 for w in words)
        assert not any(words[13:])
        assert bm.decode_line_entry(words) == entry


def test_line_entry_refuses_wide_values():
    entry = random_entry(np.random.default_rng(1))
    entry.tx_offset = 1 << 23
    with pytest.raises(ValueError):
        bm.encode_line_entry(entry)


def test_table_addresses_match_register_header(tmp_path):
    # The header's own macros, compiled, give the addresses to compare with.
    program = tmp_path / "addresses.c"
    program.write_text(
        '#include <stdio.h>\n#include "mbf_regs.h"\n'
        "int main(void) {\n"
        "  for (unsigned b = 0; b < 2; b++) {\n"
        '    printf("%u %u %u %u %u %u %u\\n", MBF_LINE_WORD_LO(b, 7, 3), MBF_LINE_WORD_HI(b, 7, 3),\n'
        "           MBF_GEOM_SCALE(b), MBF_GEOM_X(b, 5), MBF_GEOM_Z(b, 5), MBF_GEOM_NORMAL(b, 5),\n"
        "           MBF_GEOM_DEAD(b, 5));\n"
        '    printf("%u %u %u %u %u %u %u\\n", MBF_APOD_WEIGHT(b, 9), MBF_FILT_FIR(b, 3),\n'
        "           MBF_FILT_GAIN(b, 4), MBF_FILT_GAIN_SHIFT(b), MBF_FILT_NCO_START(b, 2, 5),\n"
        "           MBF_FILT_NCO_FREQ(b, 2, 5), MBF_FILT_NCO_SLOPE(b, 2, 5));\n"
        "  }\n"
        '  printf("%u %u %u %u %u\\n", MBF_REG_COND, MBF_REG_LANE_MAP(3), MBF_REG_DEAD_HI,\n'
        "         MBF_REG_SWAP, MBF_REG_SLOT_STRIDE);\n"
        "  return 0;\n}\n")
    binary = tmp_path / "addresses"
    subprocess.run(["gcc", "-I", os.path.dirname(HEADER), "-o", str(binary), str(program)],
                   check=True)
    rows = [[int(v) for v in row.split()] for row in
            subprocess.run([str(binary)], check=True, capture_output=True,
                           text=True).stdout.splitlines()]

    # Addresses that the model writes for the same places
    rng = np.random.default_rng(5)
    tables = random_tables(rng)
    for b in range(2):
        line = dict(bm.line_writes(random_entry(rng), b, 7))
        writes = [a for a, _ in bm.table_writes(tables, b)]
        geometry = [a for a in writes if bm.geom_base(b) <= a < bm.geom_base(b) + 0x1000]
        apod = [a for a in writes if bm.apod_base(b) <= a < bm.apod_base(b) + 0x200]
        filt = [a for a in writes if bm.filt_base(b) <= a < bm.filt_base(b) + 0x800]
        record = geometry[1 + 4 * 5:1 + 4 * 6]
        assert sorted(line)[6:8] == rows[2 * b][:2]
        assert [geometry[0]] + record == rows[2 * b][2:]
        nco = filt[32 + 64 + 1 + 3 * (8 * 2 + 5):][:3]
        assert [apod[9], filt[3], filt[32 + 4], filt[32 + 64]] + nco == rows[2 * b + 1]
    assert [bm.REG_COND, bm.REG_LANE_MAP + 12, bm.REG_DEAD_HI, bm.REG_SWAP,
            bm.REG_SLOT_STRIDE] == rows[4]


def test_tables_round_trip():
    rng = np.random.default_rng(8)
    tables = random_tables(rng)
    block = bm.program(bm.table_writes(tables, 1) + [(bm.REG_SWAP, 0xE)])
    assert not block.refused
    decoded = block.tables()
    for name in ("geometry", "dead", "window", "fir", "gain", "normals"):
        assert np.array_equal(getattr(decoded, name), getattr(tables, name)), name
    assert decoded.sigma == tables.sigma and decoded.gain_shift == tables.gain_shift
    assert decoded.nco == tables.nco


def test_active_bank_writes_refused():
    rng = np.random.default_rng(2)
    entry = random_entry(rng)
    block = bm.program(bm.line_writes(entry, 0, 3) + bm.line_writes(entry, 1, 3)
                       + [(bm.REG_SWAP, 0x1)])
    assert len(block.refused) == 32
    assert block.active == [1, 0, 0, 0] and block.entry(3) == entry
    block.write(bm.REG_CTRL, 1)
    block.write(bm.REG_FRAME_LEN, 5)
    assert block.refused[-1] == (bm.REG_FRAME_LEN, 5) and block.registers.frame_length == 1


def test_register_round_trip():
    registers = bm.Registers(hp_shift=6, hp_bypass=False,
                             dead_channels=np.arange(64) % 7 == 3,
                             lane_map=np.roll(np.arange(64), 9), frame_length=200, walk_pos=4,
                             ring_base=0x12345600, slot_stride=0x3000, slot_count=12,
                             desc_base=0x40)
    block = bm.program(bm.register_writes(registers))
    assert not block.refused
    decoded = block.registers
    for name in ("hp_shift", "hp_bypass", "frame_length", "walk_pos", "ring_base",
                 "slot_stride", "slot_count", "desc_base"):
        assert getattr(decoded, name) == getattr(registers, name), name
    assert np.array_equal(decoded.dead_channels, registers.dead_channels)
    assert np.array_equal(decoded.lane_map, registers.lane_map)


# ----------------------------------------------------------------------------
# Sequencer walk
# ----------------------------------------------------------------------------

def test_walk_rules():
    rng = np.random.default_rng(4)
    writes = [(bm.REG_FRAME_LEN, 4)]
    descriptors = [10, 11, 12, 10]
    for index, descriptor in enumerate(descriptors):
        entry = random_entry(rng)
        entry.valid, entry.tx_model, entry.tap, entry.length = True, "focused", False, 100
        entry.depth_step, entry.comp_members_minus_one = 0x2000, 0
        entry.beams_minus_one, entry.decimation = 0, 2
        entry.tx_desc = descriptor
        entry.valid = index != 2
        writes += bm.line_writes(entry, 1, index)
    block = bm.program(writes + [(bm.REG_SWAP, 1)])

    # Entry 2 invalid, entry 3 repeats entry 0, a missed trigger restarts
    triggers = [(0, 10), (1, 11), (2, 12), (3, 10), (4, 10), (5, 12), (6, 10)]
    outcomes = [(index, cause) for _, index, cause in bm.walk(block, triggers, bm.Build())]
    assert outcomes == [(0, bm.DROP_NONE), (1, bm.DROP_NONE), (2, bm.DROP_CONFIG),
                        (3, bm.DROP_CONFIG), (0, bm.DROP_NONE), (1, bm.DROP_SEQUENCE),
                        (0, bm.DROP_NONE)]


def test_config_checks_follow_build():
    entry = random_entry(np.random.default_rng(6))
    entry.valid, entry.tx_model, entry.tap, entry.length = True, "plane", False, 100
    entry.depth_step, entry.comp_members_minus_one = 0x2000, 0
    entry.beams_minus_one, entry.decimation = 3, 2
    assert not bm.config_fails(entry, bm.Build())
    assert bm.config_fails(entry, bm.Build(has_wave_tx=False))
    entry.decimation = 1
    assert bm.config_fails(entry, bm.Build())
    entry.decimation, entry.depth_step = 2, 0x1FFF
    assert bm.config_fails(entry, bm.Build())


# ----------------------------------------------------------------------------
# Generator
# ----------------------------------------------------------------------------

def read_stimulus(folder):
    writes = []
    with open(os.path.join(folder, mbf_gen.PROGRAM_FILE)) as handle:
        for row in handle:
            kind, address, data = row.split()
            assert kind == "W"
            writes.append((int(address, 16), int(data, 16)))
    triggers = []
    with open(os.path.join(folder, mbf_gen.TRIGGER_FILE)) as handle:
        for row in handle:
            kind, time, descriptor, name = row.split()
            assert kind == "T"
            words = np.loadtxt(os.path.join(folder, name), dtype=str, ndmin=2)
            assert words.shape[1] == 64 and all(len(w) == 4 for w in words.ravel())
            triggers.append((int(time), int(descriptor), np.vectorize(lambda w: int(w, 16))(words)))
    return writes, triggers


def test_generator_self_consistent(tmp_path):
    path = tiny_scene(tmp_path)
    out = str(tmp_path / "run")
    scene, descriptors, manifest = mbf_gen.generate(path, out)
    writes, triggers = read_stimulus(out)

    # Program and triggers as the testbench plays them
    block = bm.program(writes)
    assert not block.refused and block.enable and block.active == [1, 1, 1, 1]
    assert [t[1] for t in triggers] == list(range(len(scene.firings)))
    assert all(b[0] - a[0] >= scene.record for a, b in zip(triggers, triggers[1:]))

    # Echo files hold each firing's channels in lane order
    echo_list = mbf_scene.echoes(scene)
    for (_, _, words), firing, echo in zip(triggers, scene.firings, echo_list):
        codes, flags = echo.channels(firing.aperture_start)
        assert np.array_equal(bm.signed(words & 0x3FFF, 14), codes.T)
        assert np.array_equal((words >> 14) & 1, flags.T)

    # Expected lines equal the datapath model run on each firing alone
    lines = bm.read_lines(os.path.join(out, mbf_gen.EXPECT_FILE))
    assert len(lines) == len(scene.firings) == len(manifest["descriptors"])
    for record, firing, echo in zip(lines, scene.firings, echo_list):
        codes, flags = echo.channels(firing.aperture_start)
        result = bm.line(codes, flags, 0, mbf_scene.bit_entry(scene, firing),
                         mbf_scene.bit_tables(scene))
        assert record["state"] == 2 and record["cause"] == 0
        assert record["words"] == len(firing.beams)
        assert record["samples"] == -(-firing.beams[0].length // firing.beams[0].decimation)
        assert np.array_equal(bm.lanes_to_iq(record["lanes"], record["words"]),
                              result.iq[:, :len(firing.beams)])
        assert np.abs(result.iq).max() > 100


def test_generator_compound_group(tmp_path):
    transmits = [{"model": "plane", "angle_deg": -8.0}, {"model": "plane", "angle_deg": 8.0}]
    path = tiny_scene(tmp_path, transmits=transmits, lines=4)
    out = str(tmp_path / "run")
    scene, descriptors, _ = mbf_gen.generate(path, out)
    assert len(scene.firings) == 2 and len(descriptors) == 1
    assert descriptors[0].members == 2 and descriptors[0].state == 2

    reference = mbf_scene.bit_reference(scene)
    lines = bm.read_lines(os.path.join(out, mbf_gen.EXPECT_FILE))
    iq = bm.lanes_to_iq(lines[0]["lanes"], 4)
    for slot, line in enumerate(reference):
        assert np.array_equal(iq[:, slot, 0] + 1j * iq[:, slot, 1], line.iq)


def test_generator_high_pass(tmp_path):
    path = tiny_scene(tmp_path, lines=4)
    bypassed = mbf_gen.generate(path, str(tmp_path / "bypass"))[1][0]
    filtered = mbf_gen.generate(path, str(tmp_path / "filtered"), hp_shift=2)[1][0]
    writes, _ = read_stimulus(str(tmp_path / "filtered"))
    assert (bm.REG_COND, 2) in writes
    assert filtered.state == bypassed.state == 2
    assert filtered.lanes != bypassed.lanes


def test_minimal_build_drops_wave_lines(tmp_path):
    transmits = [{"model": "plane", "angle_deg": 0.0}]
    path = tiny_scene(tmp_path, transmits=transmits, lines=8)
    _, descriptors, _ = mbf_gen.generate(path, str(tmp_path / "run"),
                                         build=bm.Build(False, False, False))
    assert [(d.state, d.cause) for d in descriptors] == [(3, bm.DROP_CONFIG)] * 2
    lines = bm.read_lines(str(tmp_path / "run" / mbf_gen.EXPECT_FILE))
    assert [(r["state"], r["cause"], r["samples"]) for r in lines] == [(3, 3, 0)] * 2


def test_generator_acceptance_cutoff(tmp_path):
    path = tiny_scene(tmp_path, lines=4)
    source = json.loads(open(path).read())
    source["scan"].update(f_number=0.5, acceptance_deg=20.0)
    open(path, "w").write(json.dumps(source))
    plain = mbf_gen.generate(path, str(tmp_path / "plain"),
                             build=bm.Build(accept_cutoff=False))[1][0]
    cut = mbf_gen.generate(path, str(tmp_path / "cut"))[1][0]
    block = bm.program(read_stimulus(str(tmp_path / "cut"))[0])
    assert block.entry(0).accept_cos == round(np.cos(np.radians(20.0)) * 4096)
    assert plain.state == cut.state == 2 and plain.lanes != cut.lanes


# ----------------------------------------------------------------------------
# Image check
# ----------------------------------------------------------------------------

def test_image_check_on_model_lines(tmp_path, capsys):
    path = tiny_scene(tmp_path, lines=16)
    out = str(tmp_path / "run")
    mbf_gen.generate(path, out)
    assert mbf_image.main([out, "--model"]) == 0
    rows = [r for r in capsys.readouterr().out.splitlines() if r.startswith("IMAGE")]
    verdicts = {r.split()[2]: r.split()[-1] for r in rows}
    assert verdicts == {"figure=axial_0": "PASS", "figure=lateral_0": "PASS"}


def test_image_check_refuses_a_dropped_line(tmp_path):
    path = tiny_scene(tmp_path, lines=8)
    out = str(tmp_path / "run")
    mbf_gen.generate(path, out)
    dump = tmp_path / "dump.txt"
    rows = open(os.path.join(out, mbf_gen.EXPECT_FILE)).read().splitlines()
    second = next(i for i, r in enumerate(rows) if r.startswith("L 1 "))
    dump.write_text("\n".join(rows[:second] + ["L 1 3 5 0 4"]) + "\n")
    with pytest.raises(ValueError):
        mbf_image.main([out, str(dump)])
