#!/usr/bin/env python3
# ============================================================================
# mbf_random.py : constrained-random scans and their expected descriptors
# ============================================================================

import argparse
import json
import math
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

import mbf_bitmodel as bm

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

SAMPLE_RATE    = 64e6
COORD_LSB      = 1e-6 / 64
ELEMENTS       = 192
RING_BASE      = 0x10000000
DESC_BASE      = 0x0F000000
RING_SAMPLES   = 2048
RING_MARGIN    = 400          # samples of the ring kept free of backlog
OVERRUN_MARGIN = 64           # samples past the lost bound at an aimed first sample
OVERRUN_GAP    = (16, 400)    # trigger interval before an aimed line, cycles
EDGE_SPREAD    = 112          # samples below the lost bound at an edge line's first sample
MIN_INTERVAL   = bm.MIN_INTERVAL    # firing interval floor, cycles
SWITCH         = bm.SWITCH_MAX      # line switch allowance, cycles
SETUP          = bm.SETUP_TIME + 14 # trigger to first output sample, cycles
APB_SPACING    = 6            # samples between posted table writes
DROP_OTHER     = -1
WIDE_FROM      = 161          # first seed of the widened draw
WIDE_GAP       = (1, 65)      # ADC gap cycles of a widened seed
EVENT_ORDER    = {"X": 0, "E": 1, "G": 2, "W": 3, "R": 4, "S": 5, "T": 6}
PROBES         = ("linear", "convex", "phased")
TX_KINDS       = ("focused", "plane", "diverging")

REG_ID         = 0x000
REG_FEATURES   = 0x004
REG_STATUS     = 0x00C
REG_EVENTS     = 0x010
REG_IRQ_ENABLE = 0x014
REG_IRQ_PENDING = 0x018
REG_BANKS      = 0x024
REG_LINE_COUNT = 0x050
REG_DROP_COUNT = 0x054
REG_SAMPLE_COUNT = 0x058
ID_VALUE       = 0x4D424601
FEATURES_VALUE = 0x0704C040


def sample_units(metres, sound_speed):
    return metres * SAMPLE_RATE / sound_speed


# ----------------------------------------------------------------------------
# Probe and tables
# ----------------------------------------------------------------------------

@dataclass
class Probe:
    kind: str
    pitch: float
    radius: float
    sound_speed: float
    positions: np.ndarray            # (192, 2) metres
    normals: np.ndarray              # (192, 2) sin, cos

    def codes(self):
        return np.rint(self.positions / COORD_LSB).astype(np.int64)


def draw_probe(rng, kind):
    sound_speed = float(rng.uniform(1400.0, 1650.0))
    offset = np.arange(ELEMENTS) - (ELEMENTS - 1) / 2
    radius = 0.0
    if kind == "linear":
        pitch = float(rng.uniform(0.15e-3, 0.3e-3))
    elif kind == "phased":
        pitch = float(rng.uniform(0.08e-3, 0.15e-3))
    else:
        pitch = float(rng.uniform(0.2e-3, 0.4e-3))
        radius = float(rng.uniform(30e-3, 70e-3))
    if kind == "convex":
        angle = offset * pitch / radius
        positions = np.stack([radius * np.sin(angle), radius * (np.cos(angle) - 1.0)], axis=-1)
        normals = np.stack([np.sin(angle), np.cos(angle)], axis=-1)
    else:
        positions = np.stack([offset * pitch, np.zeros(ELEMENTS)], axis=-1)
        normals = np.tile([0.0, 1.0], (ELEMENTS, 1))
    return Probe(kind, pitch, radius, sound_speed, positions, normals)


def draw_window(rng):
    position = (np.arange(128) + 0.5) / 128
    shape = rng.choice(["rect", "hann", "hamming", "ramp", "random"])
    if shape == "rect":
        values = np.ones(128)
    elif shape == "hann":
        values = 0.5 + 0.5 * np.cos(np.pi * position)
    elif shape == "hamming":
        values = 0.54 + 0.46 * np.cos(np.pi * position)
    elif shape == "ramp":
        values = 1.0 - position
    else:
        values = rng.random(128)
    return np.rint(4095 * values).astype(np.int64), str(shape)


def draw_fir(rng):
    taps = int(rng.integers(1, 33))
    cutoff = float(rng.uniform(0.05, 0.5))
    n = np.arange(taps) - (taps - 1) / 2
    kernel = np.sinc(2 * cutoff * n) * np.hamming(taps) if taps > 1 else np.ones(1)
    scale = float(rng.choice([0.5, 1.0, 1.0, 1.5, 3.0]))
    kernel = kernel / kernel.sum() * 65536 * scale
    fir = np.zeros(bm.FIR_TAPS, dtype=np.int64)
    fir[:taps] = np.clip(np.rint(kernel), -(1 << 17), (1 << 17) - 1)
    return fir


def draw_gain(rng):
    kind = rng.choice(["flat", "ramp", "random"])
    if kind == "flat":
        gain = np.full(bm.GAIN_ENTRIES, int(rng.integers(2048, 8192)))
    elif kind == "ramp":
        gain = np.linspace(int(rng.integers(1024, 4096)), int(rng.integers(4096, 16384)),
                           bm.GAIN_ENTRIES)
    else:
        gain = rng.integers(0, 1 << 14, bm.GAIN_ENTRIES)
    return np.rint(gain).astype(np.int64), int(rng.integers(0, 9))


def draw_nco(rng):
    profiles = []
    for _ in range(bm.NCO_PROFILES):
        count = int(rng.integers(1, bm.NCO_SEGMENTS + 1))
        starts = np.sort(rng.choice(np.arange(1, 12000), count - 1, replace=False))
        starts = [int(rng.integers(0, 200))] + [int(s) + 200 for s in starts]
        segments = []
        for start in starts:
            freq = int(rng.uniform(1.5e6, 12e6) / SAMPLE_RATE * (1 << 24))
            slope = int(rng.integers(-3000, 3000))
            segments.append((start, freq, slope))
        # A falling start ends the profile; keep a stale segment after it.
        if count < bm.NCO_SEGMENTS and rng.random() < 0.5:
            segments.append((0, int(rng.integers(0, 1 << 24)), 0))
        profiles.append(segments)
    return profiles


def draw_tables(rng, probe):
    sigma = int(round(COORD_LSB * SAMPLE_RATE / probe.sound_speed * 2.0 ** 36))
    dead = rng.random(ELEMENTS) < float(rng.choice([0.0, 0.02, 0.08]))
    window, shape = draw_window(rng)
    gain, gain_shift = draw_gain(rng)
    normals = np.rint(probe.normals * (1 << 14)).astype(np.int64)
    normals = np.clip(normals, -(1 << 15), (1 << 15) - 1)
    tables = bm.Tables(geometry=probe.codes(), dead=dead, sigma=sigma, window=window,
                       fir=draw_fir(rng), gain=gain, nco=draw_nco(rng), gain_shift=gain_shift,
                       normals=normals)
    return tables, shape


# ----------------------------------------------------------------------------
# Line entries
# ----------------------------------------------------------------------------

def direction(angle):
    return int(round(math.sin(angle) * (1 << 23))), int(round(math.cos(angle) * (1 << 23)))


def beam_origin(probe, rng, centre):
    """Origin and local normal angle near a fractional element index."""
    index = float(np.clip(centre + rng.uniform(-4, 4), 0, ELEMENTS - 1))
    low = int(index)
    high = min(low + 1, ELEMENTS - 1)
    part = index - low
    point = probe.positions[low] * (1 - part) + probe.positions[high] * part
    normal = probe.normals[low] * (1 - part) + probe.normals[high] * part
    return point, math.atan2(normal[0], normal[1])


def draw_length(rng, decimation, long_line):
    if long_line:
        return int(rng.integers(12000, 20001))
    kind = rng.random()
    if kind < 0.08:
        return int(rng.integers(1, 8))
    if kind < 0.6:
        return int(rng.integers(16, 600))
    return int(rng.integers(600, 3000))


@dataclass
class Spec:
    """One line-table entry with what the generator knows about it."""
    entry: bm.LineEntry
    kind: str                        # beam, tap, storm
    config_error: bool = False


def draw_beam_entry(rng, probe, tables, tx_kind, long_line=False, shared=None):
    """Focused, plane or diverging beam line inside the valid ranges."""
    speed = probe.sound_speed
    scale = SAMPLE_RATE / speed
    beams_count = int(rng.integers(1, 5))
    decimation = int(rng.choice([1, 1, 2, 3, 4, 5, 8, 11, 16]))
    if decimation == 1 and beams_count > 2:
        beams_count = int(rng.integers(1, 3))
    length = draw_length(rng, decimation, long_line)
    if shared is not None:
        beams_count, decimation, length = shared["beams"], shared["decimation"], shared["length"]

    centre = float(rng.uniform(24, ELEMENTS - 25))
    aperture_start = int(np.clip(round(centre - 31.5 + rng.uniform(-8, 8)), 0, ELEMENTS - 64))
    if rng.random() < 0.15:
        aperture_start = int(rng.choice([0, ELEMENTS - 64]))
    limit = math.radians(45.0)
    steer = float(rng.uniform(-limit, limit)) if probe.kind != "linear" or rng.random() < 0.5 \
        else float(rng.uniform(-0.3, 0.3))
    spread = float(rng.uniform(0.0, 1.5)) * probe.pitch
    origin, normal_angle = beam_origin(probe, rng, centre)

    beams = []
    thetas = []
    for b in range(bm.BEAMS):
        slot = min(b, beams_count - 1)
        offset = (slot - (beams_count - 1) / 2) * spread
        if probe.kind == "convex":
            theta = float(np.clip(normal_angle + steer, -limit, limit))
            tangent = np.array([math.cos(normal_angle), -math.sin(normal_angle)])
            point = origin + offset * tangent
            tilt = 0.0
        else:
            tilt = float(rng.uniform(-0.02, 0.02)) * slot
            theta = float(np.clip(steer + tilt, -limit, limit))
            point = origin + np.array([offset, 0.0])
        ox, oz = (int(v) for v in np.rint(point / COORD_LSB))
        ux, uz = direction(theta)
        profile = int(rng.integers(0, bm.NCO_PROFILES))
        beams.append(bm.BeamEntry(ox, oz, ux, uz, profile))
        thetas.append(theta)
    thetas = thetas[:beams_count]

    depth = float(rng.uniform(2e-3, 30e-3)) if rng.random() < 0.8 else 2e-3
    start_sample = int(round(2 * depth * scale))
    entry = bm.LineEntry(
        beams=beams, beams_minus_one=beams_count - 1, start_sample=start_sample,
        depth_step=0x2000, length=length, decimation=decimation,
        f_number=int(rng.integers(8, 64)), aperture_start=aperture_start, tx_model=tx_kind,
        accept_cos=int(rng.choice([0, 0, int(rng.integers(0, 3500))])))

    elements = bm.channel_elements(aperture_start)
    element_pos = probe.positions[elements] * scale
    if tx_kind == "focused":
        entry.tx_offset = int(rng.integers(-64, 64)) if rng.random() < 0.3 else 0
        entry.tx_offset = max(entry.tx_offset, 0)
    elif tx_kind == "plane":
        alpha = float(np.clip(steer + rng.uniform(-0.2, 0.2), -limit, limit))
        entry.tx_direction = direction(alpha)
        a = np.array([math.sin(alpha), math.cos(alpha)])
        lead = max(0.0, -float(np.min(element_pos @ a)))
        entry.tx_offset = int(math.ceil((lead + 2) * 256))
        # Now and then the offset is left out, so early delays fall below zero
        if rng.random() < 0.15:
            entry.tx_offset = -(start_sample + int(rng.integers(50, 300))) * 256
        fastest = max(1.0 + math.cos(alpha - t) for t in thetas)
        entry.depth_step = min(int(math.ceil((1 << 14) / fastest)), 0x3FFF)
    else:
        source = np.array([rng.uniform(-10e-3, 10e-3), -rng.uniform(5e-3, 40e-3)])
        entry.tx_source = tuple(int(v) for v in np.rint(source / COORD_LSB))
        nearest = float(np.min(np.hypot(*(element_pos - source * scale).T)))
        entry.tx_offset = -int(math.floor((nearest - 2) * 256))
    if rng.random() < 0.1:
        entry.depth_step = int(rng.integers(entry.depth_step, 0x4000))
    return entry


def draw_tap_entry(rng):
    entry = bm.LineEntry(
        beams=[bm.BeamEntry(0, 0, 0, 1 << 23)] * bm.BEAMS, beams_minus_one=0,
        start_sample=int(rng.integers(0, 400)), depth_step=0x2000,
        length=int(rng.integers(1, 1500)), decimation=1, f_number=16, aperture_start=0,
        tap=True, tap_channels=tuple(int(c) for c in rng.integers(0, 64, 4)))
    return entry


def draw_storm_entry(rng, probe):
    entry = draw_beam_entry(rng, probe, None, "focused")
    entry.length = int(rng.integers(1, 40))
    entry.beams_minus_one = 0
    entry.decimation = int(rng.integers(1, 5))
    entry.start_sample = int(rng.integers(100, 300))
    return entry


def config_fault(rng, entry):
    """Entry that fails one configuration check of word 0."""
    fault = rng.choice(["invalid", "reserved", "length", "beams", "step"])
    entry = replace(entry)
    if fault == "invalid":
        entry.valid = False
    elif fault == "reserved":
        entry.tx_model = "reserved"
    elif fault == "length":
        entry.length = 0
    elif fault == "beams":
        entry.decimation, entry.beams_minus_one, entry.tap = 1, 3, False
    else:
        entry.depth_step, entry.tap = int(rng.integers(0, 0x2000)), False
    return entry, str(fault)


def wide_config_fault(rng, entry, options):
    """Entry that fails a check of word 0 that config_fault leaves out."""
    faults = ["compound_length"]
    if "plane" not in options["tx_kinds"]:
        faults.append("wave")
    if not options.get("taps", True):
        faults.append("tap")
    if not options.get("groups", True):
        faults.append("compound")
    fault = str(rng.choice(faults))
    entry = replace(entry)
    if fault == "compound_length":
        entry.decimation = int(rng.integers(2, 5))
        entry.length = 4096 * entry.decimation + int(rng.integers(1, 200))
        entry.comp_members_minus_one = int(rng.integers(1, 4))
        entry.comp_member, entry.comp_weight = 0, 64
    elif fault == "wave":
        entry.tx_model = str(rng.choice(["plane", "diverging"]))
    elif fault == "tap":
        entry.tap = True
    else:
        entry.comp_members_minus_one, entry.comp_weight = 1, 64
    return entry, fault


def widen_decimation(rng, specs):
    """Every decimation of 1 to 16, on lines alone and on whole groups."""
    index = 0
    while index < len(specs):
        spec = specs[index]
        count = spec.entry.comp_members_minus_one + 1 if spec.kind == "group" else 1
        if spec.kind in ("beam", "group") and rng.random() < 0.4:
            low = 2 if spec.entry.beams_minus_one >= 2 else 1
            decimation = int(rng.integers(low, 17))
            for member in specs[index:index + count]:
                member.entry.decimation = decimation
        index += count


# ----------------------------------------------------------------------------
# Frame
# ----------------------------------------------------------------------------

def draw_frame(rng, probe, tables, options):
    """Line-table entries of one frame with their kinds."""
    specs = []
    kinds = options["tx_kinds"]
    wide = options.get("wide_rng")
    target = int(rng.integers(10, 22))
    long_left = options["long_lines"]
    while len(specs) < target:
        roll = rng.random()
        tx_kind = str(rng.choice(kinds))
        if roll < 0.18 and options.get("groups", True):
            size = int(rng.choice([2, 3, 4, 16] if options["big_group"] else [2, 3, 4]))
            options["big_group"] = options["big_group"] and size != 16
            if size == 16:
                target += 16
            # Sixteen firings of short focused lines, so the group can come out whole
            if size == 16:
                tx_kind = "focused"
            first = draw_beam_entry(rng, probe, tables, tx_kind)
            if size == 16:
                first.length = int(rng.integers(16, 200))
                first.depth_step = 0x2000
                first.beams_minus_one, first.f_number, first.accept_cos = 0, 48, 0

            # Groups of 5 to 15 firings, kept short so the scan stays short
            elif wide is not None and wide.random() < 0.4:
                size = int(wide.integers(5, 16))
                first.length = int(wide.integers(16, 400))
            shared = dict(beams=first.beams_minus_one + 1, decimation=first.decimation,
                          length=first.length)
            weight = max(1, min(255, int(round(128 / size * rng.uniform(0.8, 1.25)))))
            members = []
            for member in range(size):
                entry = first if member == 0 else draw_beam_entry(
                    rng, probe, tables, "focused" if size == 16 else str(rng.choice(kinds)),
                    shared=shared)
                if size == 16:
                    entry.f_number, entry.accept_cos = 48, 0
                entry.comp_members_minus_one = size - 1
                entry.comp_member = member
                entry.comp_weight = weight
                members.append(entry)
            # Members share the step of the one whose delay runs fastest
            step = min(e.depth_step for e in members)
            for entry in members:
                entry.depth_step = step
                specs.append(Spec(entry, "group"))
        elif roll < 0.28 and options.get("taps", True):
            specs.append(Spec(draw_tap_entry(rng), "tap"))
        elif roll < 0.34 and options["storms"] > 0:
            options["storms"] -= 1
            for _ in range(int(rng.integers(8, 14))):
                specs.append(Spec(draw_storm_entry(rng, probe), "storm"))
        else:
            specs.append(Spec(draw_beam_entry(rng, probe, tables, tx_kind, long_left > 0),
                              "beam"))
            long_left -= 1
    if options["storms"] > 0:
        starts = [i for i, spec in enumerate(specs) if spec.entry.comp_member == 0]
        at = int(rng.choice(starts))
        count = int(rng.integers(8, 14))
        storm = [Spec(draw_storm_entry(rng, probe), "storm") for _ in range(count)]
        specs[at:at] = storm
        options["storms"] -= 1
    if options.get("group_storm"):
        starts = [i for i, spec in enumerate(specs) if spec.entry.comp_member == 0]
        at = int(rng.choice(starts))
        size = int(rng.integers(4, 9))
        members = [draw_storm_entry(rng, probe) for _ in range(size)]
        for member, entry in enumerate(members):
            entry.length, entry.decimation = members[0].length, members[0].decimation
            entry.depth_step = 0x2000
            entry.comp_members_minus_one, entry.comp_member = size - 1, member
            entry.comp_weight = max(1, 128 // size)
        specs[at:at] = [Spec(entry, "group_storm") for entry in members]
    if wide is not None:
        widen_decimation(wide, specs)
    for _ in range(int(rng.integers(0, 3))):
        position = int(rng.integers(1, len(specs)))
        if specs[position].kind in ("beam", "tap"):
            entry, fault = config_fault(rng, specs[position].entry)
            specs[position] = Spec(entry, specs[position].kind, config_error=True)
    if wide is not None:
        for _ in range(int(wide.integers(0, 3))):
            position = int(wide.integers(1, len(specs)))
            if specs[position].kind == "beam" and not specs[position].config_error:
                entry, fault = wide_config_fault(wide, specs[position].entry, options)
                specs[position] = Spec(entry, "beam", config_error=True)
    for index, spec in enumerate(specs):
        spec.entry.tx_desc = (index * 7 + options["desc_base"]) % 251

    # Entry 0's descriptor recurring later in the frame is a CONFIG token
    if wide is not None and wide.random() < 0.5:
        lone = [i for i, s in enumerate(specs[1:bm.LINE_ENTRIES], 1)
                if s.kind == "beam" and not s.config_error]
        if lone:
            position = int(wide.choice(lone))
            specs[position].entry.tx_desc = specs[0].entry.tx_desc
            specs[position].config_error = True
    return specs[:bm.LINE_ENTRIES]


# ----------------------------------------------------------------------------
# Model of one scan
# ----------------------------------------------------------------------------

@dataclass
class Expected:
    trigger: int
    state: int
    cause: str
    members: int = 1
    beams: int = 1
    tap: bool = False
    index: int = 0
    lanes: list = field(default_factory=list)
    lanes_per_sample: int = 1
    overrange: int = 0
    samples: int = 0
    grouped: bool = False


def line_outcome(values, flags, timestamp, entry, tables, build, late=None, adc=False):
    """Model line of one trigger with the build's options."""
    pairs = bm.needed_pairs(entry, tables, build.has_wave_tx, build.accept_cutoff)
    return bm.line(values, flags, timestamp, entry, tables, build.has_wave_tx,
                   build.accept_cutoff, late, pairs, adc)


def first_reach(entry, tables, build):
    """Highest pointer of the needed pairs at a line's first output sample.

    None when no pair is needed there, when a needed pair there is outside
    its window, or when the line raises DELAY anywhere, because DELAY is
    reported ahead of the delay buffer's cause.
    """
    try:
        ptr, frac, _, active = bm.needed_pairs(entry, tables, build.has_wave_tx,
                                               build.accept_cutoff)
    except (ValueError, OverflowError):
        return None
    needed = active[0]
    if not needed.any():
        return None
    index = ptr[0] - ptr[0].min(axis=1, keepdims=True)
    outside = (frac < bm.FRAC_MIN) | (frac > bm.FRAC_MAX)
    if (needed & (index > bm.WINDOW_DEPTH - 1)).any() or \
            (not entry.tap and (active & outside).any()):
        return None
    return int(ptr[0][needed].max())


def fastest_end(entry, tables, build):
    """Fewest cycles from a trigger on an idle front to the line's last beat.

    Setup starts in the cycle after the trigger, and no sample is taken
    before the newest sample its needed pairs read has arrived.
    """
    ptr, _, _, active = bm.needed_pairs(entry, tables, build.has_wave_tx, build.accept_cutoff)
    count = ptr.shape[0]
    beats = np.arange(count)
    newest = np.where(active, ptr, -1).max(axis=(1, 2))
    data = np.maximum.accumulate(newest - beats) + beats
    return int(np.maximum(1 + bm.SETUP_MIN + beats, data + 1)[-1])


def overrun_late(entry, tables, build, lag):
    """Needed pairs surely overwritten at the first output sample.

    lag is the lowest front time of the first sample less the trigger. Only
    the first sample is marked, because later lags are not bounded.
    """
    ptr, _, _, active = bm.needed_pairs(entry, tables, build.has_wave_tx, build.accept_cutoff)
    late = np.zeros(active.shape, dtype=bool)
    late[0] = active[0] & (lag - ptr[0] > bm.LAG_LOST + bm.COND_LATENCY)
    return late


def walk_decision(position, descriptor, entry_at, frame, build):
    zero = entry_at(0)

    def following(i):
        return 0 if i + 1 >= frame else i + 1

    current = entry_at(position)
    if position != 0 and descriptor == zero.tx_desc and current.tx_desc != zero.tx_desc:
        cause = bm.DROP_CONFIG if bm.config_fails(zero, build) else bm.DROP_NONE
        return 0, cause, following(0)
    if descriptor != current.tx_desc:
        cause = bm.DROP_SEQUENCE
    elif position != 0 and current.tx_desc == zero.tx_desc:
        cause = bm.DROP_CONFIG
    elif bm.config_fails(current, build):
        cause = bm.DROP_CONFIG
    else:
        cause = bm.DROP_NONE
    return position, cause, following(position)


def predict(block_of, values, flags, triggers, regs, build, gaps, aims=()):
    """Expected descriptors of a trigger list, with the trigger of each.

    block_of(n) gives the Block whose active banks trigger n captures. A group
    yields one descriptor at its last member, COMPOUND when a member was
    dropped or stood in by a token, and a token counts as the member whose
    entry it was decided on.

    A trigger in aims is a line fired into a backlog. Its needed pairs at the
    first output sample are overwritten when even the fastest front allowed
    takes that sample more than LAG_LOST samples after it arrived.
    """
    position = regs.walk_pos
    out = []
    decisions = []
    group = None
    front_low = None

    # A group broken off takes the timestamp and index of its last item
    def close(cause):
        out.append(Expected(group["last"], 3, cause, members=group["member"] + 1,
                            index=group["index"], grouped=True))

    for number, trig in enumerate(triggers):
        block = block_of(number)
        entry_at = block.entry
        index, cause, position = walk_decision(position, trig["desc"], entry_at,
                                               regs.frame_length, build)
        entry = entry_at(index)
        decisions.append(dict(index=index, cause=cause, length=entry.length,
                              line=cause == bm.DROP_NONE))

        # Fastest front: setup from the cycle after the trigger, one sample a
        # cycle after the last line. Storm triggers may be BUSY and tokens
        # take one beat, so both are left out of the bound.
        late = None
        if cause == bm.DROP_NONE and not trig.get("storm"):
            first = trig["sample"] + 1 + bm.SETUP_MIN
            if front_low is not None:
                first = max(first, front_low + 1)
            if number in aims:
                late = overrun_late(entry, block.tables(), build, first - trig["sample"])
                if not late[0].any():
                    raise RuntimeError(f"trigger {number}: aimed overrun not certain, "
                                       f"first sample at {first - trig['sample']} after it")
            front_low = first + max(entry.length, 1) - 1
        elif number in aims:
            raise RuntimeError(f"trigger {number}: aimed overrun on a {cause} decision")
        size = entry.comp_members_minus_one + 1
        member_entry = not entry.tap and size > 1 and build.has_compound
        fits = (group is not None and member_entry and size == group["size"]
                and entry.length == group["length"] and entry.decimation == group["decimation"]
                and entry.comp_member == group["member"] + 1)
        if group is not None and not fits:
            close(bm.DROP_COMPOUND)
            group = None

        # A token on a group place opens a group at any place, like a line
        if cause != bm.DROP_NONE:
            if member_entry:
                if group is None:
                    group = dict(size=size, length=entry.length, decimation=entry.decimation,
                                 iq=[], weights=[], dropped=False)
                group.update(member=entry.comp_member, index=index, last=number, dropped=True)
                if group["member"] == size - 1:
                    close(bm.DROP_COMPOUND)
                    group = None
                continue
            out.append(Expected(number, 3, cause, index=index))
            continue

        result = line_outcome(values, flags, trig["sample"], entry, block.tables(), build, late,
                              number in gaps)
        own = result.cause
        lanes = 2 if entry.tap else entry.beams_minus_one + 1
        if not member_entry:
            own = bm.slot_cause(own, result.report, entry, lanes, regs.slot_stride)
        if member_entry:
            if group is None:
                group = dict(size=size, length=entry.length, decimation=entry.decimation,
                             iq=[], weights=[], dropped=entry.comp_member != 0)
            group.update(member=entry.comp_member, index=index, last=number)
            group["dropped"] |= own != bm.DROP_NONE
            group["iq"].append(result.iq)
            group["weights"].append(entry.comp_weight)
            if group["member"] < size - 1:
                continue
            if group["dropped"] or bm.slot_cause(bm.DROP_NONE, 0, entry, lanes, regs.slot_stride,
                                                 True) != bm.DROP_NONE:
                close(bm.DROP_COMPOUND)
            else:
                iq, _ = bm.compound(group["iq"], group["weights"])
                beams = entry.beams_minus_one + 1
                out.append(Expected(number, 2, bm.DROP_NONE, members=size, beams=beams,
                                    index=index, lanes=bm.beam_lanes(iq, beams),
                                    lanes_per_sample=beams, samples=len(iq),
                                    overrange=result.overrange, grouped=True))
            group = None
            continue

        if own != bm.DROP_NONE:
            out.append(Expected(number, 3, own, index=index, beams=entry.beams_minus_one + 1,
                                tap=entry.tap))
        elif entry.tap:
            lanes = bm.tap_lanes(result.tap)
            out.append(Expected(number, 2, bm.DROP_NONE, tap=True, index=index, lanes=lanes,
                                lanes_per_sample=2, samples=len(lanes) // 2,
                                overrange=result.overrange))
        else:
            beams = entry.beams_minus_one + 1
            lanes = bm.beam_lanes(result.iq, beams)
            out.append(Expected(number, 2, bm.DROP_NONE, beams=beams, index=index, lanes=lanes,
                                lanes_per_sample=beams, samples=len(lanes) // beams,
                                overrange=result.overrange))
    return out, decisions


# ----------------------------------------------------------------------------
# ADC stream
# ----------------------------------------------------------------------------

def pointer_span(entry, tables, build):
    """Lowest and highest pointer at sample 0 and last pointer of a line."""
    if entry.tap or not entry.valid or entry.length == 0:
        return entry.start_sample, entry.start_sample, entry.start_sample + max(entry.length, 1)
    try:
        ptr, _ = bm.delay_engine(entry, tables, build.has_wave_tx)
    except (ValueError, OverflowError):
        return 0, entry.start_sample, entry.start_sample + entry.length
    return int(ptr[0].min()), int(ptr[0].max()), int(ptr.max())


def add_echoes(rng, codes, probe, entry, lane_of_channel, start, count):
    """Point echoes along one beam of a line, with noise around them."""
    scale = SAMPLE_RATE / probe.sound_speed
    elements = bm.channel_elements(entry.aperture_start)
    positions = probe.positions[elements] * scale
    total = codes.shape[1]
    frequency = float(rng.uniform(2e6, 10e6)) / SAMPLE_RATE
    for _ in range(count):
        beam = entry.beams[int(rng.integers(0, entry.beams_minus_one + 1))]
        origin = np.array([beam.ox, beam.oz]) * COORD_LSB * scale
        unit = np.array([beam.ux, beam.uz]) / float(1 << 23)
        depth = (entry.start_sample + rng.uniform(0, max(entry.length, 1))) / 2
        point = origin + depth * unit
        delay = depth + np.hypot(*(positions - point).T)
        amplitude = float(rng.uniform(300, 4000))
        for channel in range(bm.CHANNELS):
            centre = start + delay[channel]
            first = int(centre) - 12
            span = np.arange(max(first, 0), min(first + 25, total))
            if len(span) == 0:
                continue
            tau = span - centre
            wave = amplitude * np.exp(-0.5 * (tau / 4.0) ** 2) * np.cos(2 * np.pi * frequency * tau)
            wave += rng.normal(0.0, 2.0, len(span))
            lane = lane_of_channel[channel]
            codes[lane, span] = np.clip(codes[lane, span] + np.rint(wave), -8192, 8191)


def chunks(codes, flags, gap=64):
    """Runs of samples holding data, split where the lanes stay idle."""
    busy = np.nonzero((codes != 0).any(axis=0) | flags.any(axis=0))[0]
    if len(busy) == 0:
        return []
    runs = []
    first = last = int(busy[0])
    for i in busy[1:]:
        i = int(i)
        if i - last > gap:
            runs.append((first, last + 1))
            first = i
        last = i
    runs.append((first, last + 1))
    return runs


def write_chunk(path, codes, flags):
    bm.write_lane_words(path, codes, flags)


# ----------------------------------------------------------------------------
# APB traffic during a scan
# ----------------------------------------------------------------------------

def table_read_checks(rng, block, bank_tables, count):
    """Reads of written table words with their expected values."""
    reads = []
    memory = block.memory
    addresses = [a for a in memory if bm.table_of(a) is not None]
    for address in rng.choice(addresses, min(count, len(addresses)), replace=False):
        address = int(address)
        table, bank = bm.table_of(address)
        value = memory[address]
        offset = address - [bm.line_base, bm.geom_base, bm.apod_base, bm.filt_base][table](bank)
        if table == 1 and offset >= 0x10 and (offset - 0x10) % 16 in (0, 4):
            value = bm.signed(value & 0xFFFFFF, 24) & 0xFFFFFFFF
        elif table == 1 and offset >= 0x10 and (offset - 0x10) % 16 == 12:
            value &= 1
        elif table == 3 and offset < 0x80:
            value = bm.signed(value & 0x3FFFF, 18) & 0xFFFFFFFF
        elif table == 3 and offset >= 0x200 and (offset - 0x200) % 16 == 8:
            value = bm.signed(value & 0xFFFFFF, 24) & 0xFFFFFFFF
        reads.append((address, value, 0xFFFFFFFF))
    return reads


def features_value(build):
    """FEATURES with the option bits of the build."""
    options = (build.has_compound << 24) | (build.has_tap << 25) | (build.has_wave_tx << 26)
    return (FEATURES_VALUE & ~0x07000000) | options


def register_checks(regs, enable_value=1, irq_enable=0, build=None):
    """Reads of every register with its value, or a mask on reserved bits."""
    dead = sum(1 << c for c in range(bm.CHANNELS) if regs.dead_channels[c])
    features = features_value(build or bm.Build())
    checks = [(REG_ID, ID_VALUE, 0xFFFFFFFF), (REG_FEATURES, features, 0xFFFFFFFF),
              (bm.REG_CTRL, enable_value, 0xFFFFFFFF), (REG_STATUS, 0, 0xFFFFFE08),
              (REG_EVENTS, 0, 0xFFFC0000), (REG_IRQ_ENABLE, irq_enable, 0xFFFFFFFF),
              (REG_IRQ_PENDING, 0, 0xFFFC0000), (bm.REG_SWAP, 0, 0xFFFFFF00),
              (REG_BANKS, 0, 0xFFFF00F0),
              (bm.REG_FRAME_LEN, regs.frame_length, 0xFFFFFFFF),
              (bm.REG_WALK_POS, 0, 0xFFFFFF00),
              (bm.REG_COND, (int(regs.hp_bypass) << 8) | regs.hp_shift, 0xFFFFFFFF),
              (bm.REG_RING_BASE, regs.ring_base, 0xFFFFFFFF),
              (bm.REG_SLOT_STRIDE, regs.slot_stride, 0xFFFFFFFF),
              (bm.REG_SLOT_COUNT, regs.slot_count, 0xFFFFFFFF),
              (bm.REG_DESC_BASE, regs.desc_base, 0xFFFFFFFF),
              (REG_LINE_COUNT, 0, 0), (REG_DROP_COUNT, 0, 0), (REG_SAMPLE_COUNT, 0, 0),
              (bm.REG_DEAD_LO, dead & 0xFFFFFFFF, 0xFFFFFFFF),
              (bm.REG_DEAD_HI, dead >> 32, 0xFFFFFFFF)]
    for w in range(bm.CHANNELS // 4):
        value = sum(int(regs.lane_map[4 * w + j]) << (8 * j) for j in range(4))
        checks.append((bm.REG_LANE_MAP + 4 * w, value, 0xFFFFFFFF))
    return checks


def refused_writes(rng, block):
    """Writes that the block refuses while enabled, one of each case."""
    active = block.active
    writes = [(0x0001C, 0x1234), (0x00FFC, 1), (REG_ID, 0), (REG_FEATURES, 0), (REG_STATUS, 0),
              (REG_IRQ_PENDING, 1), (REG_BANKS, 0), (REG_SAMPLE_COUNT, 5),
              (bm.REG_FRAME_LEN, 3), (bm.REG_WALK_POS, 1), (bm.REG_RING_BASE, 0x100),
              (bm.REG_SLOT_STRIDE, 0x200), (bm.REG_SLOT_COUNT, 2), (bm.REG_DESC_BASE, 0x10),
              (bm.REG_DEAD_LO, 1), (bm.REG_DEAD_HI, 1),
              (bm.REG_LANE_MAP + 4 * int(rng.integers(0, 16)), 0),
              (bm.line_base(active[0]) + 128 * int(rng.integers(0, 256)), 0),
              (bm.geom_base(active[1]) + 0x10, 0), (bm.apod_base(active[2]), 0),
              (bm.filt_base(active[3]) + 0x80, 0)]
    return writes


# ----------------------------------------------------------------------------
# Phase of a scan
# ----------------------------------------------------------------------------

class Phase:
    """Programming, events and expected descriptors from reset to the end."""

    def __init__(self, rng, probe_kind, options, build, seed):
        self.rng = rng
        self.seed = seed
        self.build = build
        self.options = options
        self.probe = draw_probe(rng, probe_kind)
        self.tables = {}
        self.tables[1], window_1 = draw_tables(rng, self.probe)
        self.tables[0], window_0 = draw_tables(rng, self.probe)
        self.summary = dict(probe=probe_kind, sound_speed=round(self.probe.sound_speed, 1),
                            windows=[window_1, window_0])
        self.events = []
        self.triggers = []
        self.front_end = []
        self.starts = []
        self.gaps = set()
        self.overrun = None
        self.aims = set()
        self.edges = set()
        # Overrun draws take a stream of their own and shift no other draw directly
        self.aim_rng = np.random.default_rng([seed, options.get("phase", 0), 4])
        # Widened draws take another stream, so older seeds keep their scenes
        self.wide_rng = np.random.default_rng([seed, options.get("phase", 0), 5]) \
            if options.get("wide") else None
        options["wide_rng"] = self.wide_rng

    # Registers, tables and frame
    def program(self):
        rng = self.rng
        self.specs = draw_frame(rng, self.probe, self.tables[1], self.options)
        if self.options.get("overrun"):
            self.overrun = self.aim_overrun()
        entries = [s.entry for s in self.specs]
        dead = np.zeros(bm.CHANNELS, dtype=bool)
        if rng.random() < 0.5:
            dead[rng.choice(bm.CHANNELS, int(rng.integers(1, 6)), replace=False)] = True
        lane_map = np.arange(bm.CHANNELS)
        if rng.random() < 0.4:
            lane_map = rng.permutation(bm.CHANNELS)
        hp = rng.random() < 0.4
        largest = max(mbf_slot_bytes(e) for e in entries)
        stride = 256 * -(-largest // 256)
        self.slot_end = False
        if self.options["slot_end"]:
            stride = max(256, stride - 256 * int(rng.integers(1, 4)))
            self.slot_end = True
        slots = int(rng.choice([3, 5, 8, 200]))
        self.regs = bm.Registers(
            hp_shift=int(rng.integers(2, 13)) if hp else 0, hp_bypass=not hp,
            dead_channels=dead, lane_map=lane_map, frame_length=len(entries),
            walk_pos=0, ring_base=RING_BASE, slot_stride=stride, slot_count=slots,
            desc_base=DESC_BASE)
        writes = bm.register_writes(self.regs)
        writes += bm.table_writes(self.tables[1], 1)
        for index, entry in enumerate(entries):
            writes += bm.line_writes(entry, 1, index)
        self.irq_enable = int(rng.integers(0, 1 << 18))
        writes.append((REG_IRQ_ENABLE, self.irq_enable))
        writes.append((bm.REG_SWAP, 0xF))
        writes.append((bm.REG_CTRL, 1))
        self.writes = writes
        self.block_1 = bm.program(writes)
        if self.block_1.refused:
            raise RuntimeError(f"{len(self.block_1.refused)} programming writes refused")
        self.summary.update(
            entries=len(entries), hp_shift=self.regs.hp_shift if hp else None,
            dead_channels=int(dead.sum()), lane_map="permuted" if lane_map[1] != 1 else "identity",
            dead_elements=int(self.tables[1].dead.sum()), slots=slots, stride=stride,
            slot_end=self.slot_end)

    # Ring overrun of one line in the first frame
    def aim_overrun(self):
        """Two lines in a row, the second fired into the first one's backlog.

        A line alone is preferred as the second. The first is lengthened, if
        it stands alone, so that at the fastest front allowed the second
        line's first output sample comes more than LAG_LOST plus a margin
        after its newest needed sample arrived.
        """
        rng = self.aim_rng
        tables = self.tables[1]
        interval = int(rng.integers(*OVERRUN_GAP))
        alone, grouped = [], []
        for lead in range(len(self.specs) - 1):
            first, second = self.specs[lead], self.specs[lead + 1]
            if first.config_error or second.config_error or first.kind not in \
                    ("beam", "tap", "group") or second.kind not in ("beam", "tap", "group"):
                continue
            reach = first_reach(second.entry, tables, self.build)
            if reach is None:
                continue
            # Group members share their length, so only a line alone is lengthened
            shortest = bm.LAG_LOST + OVERRUN_MARGIN + reach + interval - bm.SETUP_MIN
            if first.kind == "group" and first.entry.length < shortest:
                continue
            (grouped if second.kind == "group" else alone).append((lead, shortest))
        candidates = alone or grouped
        if not candidates:
            self.summary["overrun"] = None
            return None
        lead, shortest = candidates[int(rng.integers(0, len(candidates)))]
        entry = self.specs[lead].entry
        if self.specs[lead].kind != "group":
            entry.length = max(entry.length, shortest + int(rng.integers(0, 1500)))
        self.summary["overrun"] = dict(lead=lead, interval=interval, lead_length=entry.length)
        reach = shortest - (bm.LAG_LOST + OVERRUN_MARGIN + interval - bm.SETUP_MIN)
        return dict(lead=lead, victim=lead + 1, interval=interval, reach=reach)

    # Trigger times
    def schedule(self, frames, first_sample):
        rng = self.rng
        specs = self.specs
        tables = self.tables[1]
        spans = [pointer_span(s.entry, tables, self.build) for s in specs]
        time = first_sample
        front_free = time
        order = []
        for frame in range(frames):
            order += list(range(len(specs)))
        skip = set()
        if self.options["missed"]:
            skip.add(int(rng.integers(len(order) - len(specs) // 3, len(order))))
        foreign = set(int(i) for i in rng.choice(len(order), self.options["foreign"],
                                                  replace=False))
        early_budget = self.options["early"]
        storm_spacing = int(rng.choice([1, 1, 2, 3, 5, 12]))
        quiet_at = int(len(order) * 0.8) if self.options.get("quiet") else -1
        gap_at = int(len(order) * 0.3)
        previous = None
        starts = []

        # The aimed pair in the first frame must be decided as two lines, so
        # foreign descriptors and forced pauses move off it. With the edge
        # option the pair fires again in the second frame, at the edge of
        # the lost bound.
        aim = self.overrun
        armed = -10
        edge = -10
        if aim is not None:
            victims = [aim["victim"]]
            if self.options.get("edge") and frames > 1 and \
                    not any(s <= len(specs) + aim["victim"] for s in skip):
                victims.append(len(specs) + aim["victim"])
                edge = victims[1] - 2
            for victim in victims:
                free = [n for n in range(victim + 1, len(order))
                        if n not in foreign and n - 1 not in victims and n not in victims]
                for moved in sorted(foreign & {victim - 1, victim}):
                    foreign = (foreign - {moved}) | {free.pop(0)}
                if quiet_at == victim:
                    quiet_at += 1
                if gap_at == victim:
                    gap_at += 1
            armed = victims[0] - 2

        for number, index in enumerate(order):
            if number in skip:
                continue
            spec = specs[index]
            entry = spec.entry
            descriptor = entry.tx_desc
            if number in foreign:
                descriptor = 251 + int(rng.integers(0, 5))
            if previous is not None:
                prev_spec, prev_time = previous
                length = max(prev_spec.entry.length, 1)
                legal = max(length + SWITCH, MIN_INTERVAL)
                last_member = spec.entry.comp_member == spec.entry.comp_members_minus_one
                if prev_spec.kind == "storm" and spec.kind == "storm":
                    interval = storm_spacing
                elif prev_spec.kind == "group_storm" and spec.kind == "group_storm" \
                        and not last_member:
                    interval = max(storm_spacing, 3)
                else:
                    interval = legal + int(rng.choice([0, 0, 5, 40, 300, 1500]))
                    if early_budget > 0 and rng.random() < 0.2 and spec.kind != "storm":
                        interval = max(1, legal - int(rng.integers(1, min(legal, 120))))
                        early_budget -= 1
                # Keep the backlog inside the ring and the firing queue, and
                # leave storms time to drain
                first_ptr, _, _ = spans[index]
                lag_free = front_free - RING_SAMPLES + RING_MARGIN - first_ptr
                drawn = interval
                interval = max(interval, lag_free - prev_time)
                rejectable = spec.kind == "storm" or (spec.kind == "group_storm"
                                                      and not last_member)
                if not rejectable and len(starts) >= 3:
                    interval = max(interval, starts[-3] - prev_time)

                # The lead of an aimed pair fires on an idle front, so the
                # firing queue is free when the aimed line goes into its backlog
                if number in (armed + 1, edge + 1):
                    interval = max(interval, max(self.front_end) - prev_time)
                if number == armed + 2 and (len(starts) < 3
                                            or starts[-3] <= prev_time + aim["interval"]):
                    if drawn < legal:
                        early_budget += 1
                    interval = aim["interval"]
                    self.aims.add(len(self.triggers))

                # At the edge the fastest front takes the first sample of the
                # newest needed pair up to EDGE_SPREAD samples short of the
                # lost bound, so the outcome is left to the block's timing
                if number == edge + 2:
                    lead = specs[order[number - 1]].entry
                    lag = bm.LAG_LOST - int(self.aim_rng.integers(0, EDGE_SPREAD + 1))
                    gap = fastest_end(lead, tables, self.build) + 1 - aim["reach"] - lag
                    if len(starts) < 3 or starts[-3] <= prev_time + gap:
                        if drawn < legal:
                            early_budget += 1
                        interval = gap
                        self.edges.add(len(self.triggers))
                if prev_spec.kind in ("storm", "group_storm") and not rejectable:
                    interval = max(interval, 600 * 16)
                if number in (quiet_at, gap_at):
                    interval = max(interval, max(self.front_end) - prev_time + 4000)
                time = prev_time + interval
            _, ready, last_ptr = spans[index]
            start = max(front_free + SWITCH, time + SETUP, time + ready + 24)
            starts.append(start)
            self.starts.append(start)
            front_free = max(start + max(entry.length, 1), time + last_ptr + 24)
            self.front_end.append(front_free)
            if len(self.triggers) in self.aims:
                self.summary["overrun"]["trigger"] = len(self.triggers)
            if len(self.triggers) in self.edges:
                self.summary["overrun"]["edge"] = len(self.triggers)
            last_member = entry.comp_member == entry.comp_members_minus_one
            self.triggers.append(dict(sample=time, desc=descriptor, entry=index,
                                      storm=spec.kind == "storm" or
                                      (spec.kind == "group_storm" and not last_member)))
            previous = (spec, time)
        self.end = front_free + 2000

    # ADC stream
    def stream(self):
        rng = self.rng
        total = self.end + 64
        codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
        flags = np.zeros((bm.CHANNELS, total), dtype=bool)
        lane_of_channel = np.asarray(self.regs.lane_map)
        for trig in self.triggers:
            spec = self.specs[trig["entry"]]
            if spec.entry.tap or rng.random() < 0.3:
                continue
            add_echoes(rng, codes, self.probe, spec.entry, lane_of_channel, trig["sample"],
                       int(rng.integers(1, 4)))
        for _ in range(int(self.options["overrange"])):
            trig = self.triggers[int(rng.integers(0, len(self.triggers)))]
            first = trig["sample"] + int(rng.integers(0, 2000))
            span = slice(first, min(first + int(rng.integers(5, 80)), total))
            lanes = rng.choice(bm.CHANNELS, int(rng.integers(1, 12)), replace=False)
            for lane in lanes:
                codes[lane, span] = 8191 if rng.random() < 0.5 else -8192
                flags[lane, span] = True
        self.codes, self.flags = codes, flags

    # ADC gaps in lines that stand alone at the front
    def draw_gaps(self):
        rng = self.rng
        count = self.options["gaps"]
        if self.wide_rng is not None:
            count += int(self.wide_rng.integers(0, 2))
        candidates = []
        for number in range(1, len(self.triggers) - 1):
            trig = self.triggers[number]
            spec = self.specs[trig["entry"]]
            after = self.triggers[number + 1]["sample"]
            busy_until = max(self.front_end[:number]) + 200
            fits = mbf_slot_bytes(spec.entry) <= self.regs.slot_stride
            if spec.kind == "beam" and not spec.config_error and trig["sample"] > busy_until \
                    and fits \
                    and after - trig["sample"] > 600 and trig["desc"] == spec.entry.tx_desc:
                candidates.append(number)
        for number in rng.permutation(candidates)[:count]:
            self.gaps.add(int(number))
            sample = self.triggers[number]["sample"] + int(rng.integers(3, 60))
            cycles = int(rng.integers(1, 6))
            if self.wide_rng is not None:
                cycles = int(self.wide_rng.integers(*WIDE_GAP))
            self.events.append((sample, "G", [cycles]))

    # APB traffic while the scan runs
    def traffic(self, swaps):
        rng = self.rng
        samples = [t["sample"] for t in self.triggers]
        first, last = samples[0], samples[-1]
        block = self.block_1
        self.swaps = []
        if swaps:
            self.draw_swaps()
        # Writes to an active bank are refused only until the first swap request
        refuse_end = min([s["sample"] for s in self.swaps] + [last])
        checks = register_checks(self.regs, 1, self.irq_enable, self.build)
        checks += table_read_checks(rng, block, self.tables, 60)
        for address, value, mask in checks:
            self.events.append((int(rng.integers(first, last + 1)), "R",
                                [address, value, mask, 0]))
        for address in (0x0001C, 0x00034, 0x00140, 0x0FFFC):
            self.events.append((int(rng.integers(first, last + 1)), "R",
                                [address, 0, 0xFFFFFFFF, 1]))
        for address, data in refused_writes(rng, block):
            self.events.append((int(rng.integers(first, refuse_end)), "W", [address, data, 1]))
        self.events.append((int(rng.integers(first, last + 1)), "W",
                            [REG_IRQ_ENABLE, self.irq_enable, 0]))
        self.events.append((int(rng.integers(first, last + 1)), "W", [REG_EVENTS, 0, 0]))
        self.events.append((int(rng.integers(first, last + 1)), "W", [bm.REG_CTRL, 1, 0]))
        cond = (int(self.regs.hp_bypass) << 8) | self.regs.hp_shift
        self.events.append((int(rng.integers(first, last + 1)), "W", [bm.REG_COND, cond, 0]))
        # Counters loaded before the first trigger, while no descriptor can be written
        for address in (REG_LINE_COUNT, REG_DROP_COUNT):
            self.events.append((first - 100, "W", [address, int(rng.integers(0, 1 << 32)), 0]))

    def draw_swaps(self):
        """Shadow-bank loads and swaps at line and frame boundaries."""
        rng = self.rng
        triggers = self.triggers
        writes = bm.table_writes(self.tables[0], 0)
        variant = []
        for index, spec in enumerate(self.specs):
            entry = replace(spec.entry)
            if spec.kind in ("beam", "tap") and not spec.config_error and rng.random() < 0.5:
                entry.length = max(1, entry.length // 2 + int(rng.integers(0, 8)))
            variant.append(entry)
            writes += bm.line_writes(entry, 0, index)
        self.variant = variant

        # Loads go out after the first trigger, the swaps in long intervals after them
        start = triggers[0]["sample"] + 50
        ready = start + APB_SPACING * len(writes) * 2 + 4000
        after = max(self.aims, default=0)
        candidates = [n for n in range(1, len(triggers))
                      if triggers[n - 1]["sample"] > ready and n > after
                      and triggers[n]["sample"] - triggers[n - 1]["sample"] > 1200
                      and not triggers[n]["storm"] and not triggers[n - 1]["storm"]]
        if not candidates:
            return
        for k, (address, data) in enumerate(writes):
            self.events.append((start + APB_SPACING * k, "W", [address, data, 0]))
        shadow = [bm.line_base, bm.geom_base, bm.apod_base, bm.filt_base]
        tables = int(rng.integers(1, 16))
        bank = 0
        for order in range(2):
            candidates = [n for n in candidates if not self.swaps or n > self.swaps[-1]["applied"]]
            if not candidates:
                break
            n = int(rng.choice(candidates))
            at_frame = bool(rng.random() < 0.5)
            value = (tables << 4) if at_frame else tables
            sample = (triggers[n - 1]["sample"] + triggers[n]["sample"]) // 2
            self.events.append((sample, "S", [bm.REG_SWAP, value, 0]))
            self.events.append((sample + 1, "S", [bm.REG_SWAP, tables, 1]))
            table = int(np.nonzero([(tables >> t) & 1 for t in range(4)])[0][0])
            self.events.append((sample + 2, "S", [shadow[table](bank) + 0x10 * (table == 1),
                                                  0, 1]))
            self.swaps.append(dict(after=n, tables=tables, at_frame=at_frame, sample=sample,
                                   applied=len(triggers)))
            self.swaps[-1]["applied"] = self.applied(len(self.swaps) - 1)
            bank = 1

    def applied(self, number):
        """Trigger at which a swap takes effect, from a dry run of the walk."""
        swap = self.swaps[number]
        position = self.regs.walk_pos
        block = bm.Block(memory=self.block_1.memory, registers=self.regs, active=[1, 1, 1, 1])
        for n, trig in enumerate(self.triggers):
            entry = block.entry(position)
            boundary = entry.comp_members_minus_one == 0 or entry.comp_member == 0
            if n >= swap["after"] and ((swap["at_frame"] and position == 0)
                                       or (not swap["at_frame"] and boundary)):
                return n
            _, _, position = walk_decision(position, trig["desc"], block.entry,
                                           self.regs.frame_length, self.build)
        return len(self.triggers)

    def reset_point(self, aim):
        """Sample of the reset, in the second half of the scan.

        Aim 0 resets inside a storm of short lines, so lines are queued. Aim 1
        resets just before a trigger that follows the end of the previous line
        closely, so that line's data is still on its way out, and aim 2 in a
        long interval after every line has drained. Both come after the swaps.
        """
        rng = self.rng
        samples = [t["sample"] for t in self.triggers]
        first = max([s["applied"] + 1 for s in self.swaps if s["applied"] < len(samples)]
                    + [int(len(samples) * 0.5)])
        first = min(first, len(samples) - 1)
        chosen = []
        for k in range(1, len(samples)):
            done = max(self.front_end[:k])
            # A storm comes once a frame, so it may come before the swaps
            if aim == 0 and k >= len(samples) // 2 and self.triggers[k]["storm"] \
                    and self.triggers[k - 1]["storm"]:
                chosen.append(samples[k] + 1)
            if k < first:
                continue
            if aim == 1 and k + 1 < len(samples) and self.front_end[k] - samples[k] > 400 \
                    and self.front_end[k] < samples[k + 1] < self.front_end[k] + 400:
                chosen.append(samples[k + 1] - 20)
            elif aim == 2 and samples[k] - done > 3000:
                chosen.append(done + 2500)
        self.summary["reset_aim"] = aim if chosen else None
        if not chosen:
            chosen = [samples[int(rng.integers(first, len(samples)))] + int(rng.integers(0, 400))]
        return int(rng.choice(chosen))

    def banks_of(self):
        """Active bank of each table per trigger, from the swaps."""
        active = [1, 1, 1, 1]
        pending = {}
        result = []
        swaps = {s["after"]: s for s in self.swaps}
        position = self.regs.walk_pos
        for number, trig in enumerate(self.triggers):
            if number in swaps:
                s = swaps[number]
                for t in range(4):
                    if s["tables"] >> t & 1:
                        pending[t] = s["at_frame"]
            line_bank = active[0]
            entry = (self.block_for(active)).entry(position)
            line_boundary = entry.comp_members_minus_one == 0 or entry.comp_member == 0
            for t, at_frame in list(pending.items()):
                if (at_frame and position == 0) or (not at_frame and line_boundary):
                    active[t] ^= 1
                    del pending[t]
            result.append(list(active))
            block = self.block_for(active)
            _, _, position = walk_decision(position, trig["desc"], block.entry,
                                           self.regs.frame_length, self.build)
        self.pending_at_end = bool(pending)
        return result

    def block_for(self, active):
        key = tuple(active)
        if key not in self.blocks:
            block = bm.Block(memory=self.memory, registers=self.regs, active=list(active),
                             enable=True)
            decoded = block.tables()
            block.tables = lambda: decoded
            self.blocks[key] = block
        return self.blocks[key]

    def expect(self):
        self.memory = dict(self.block_1.memory)
        if getattr(self, "variant", None) is not None and self.swaps:
            for address, data in bm.table_writes(self.tables[0], 0):
                self.memory[address] = data
            for index, entry in enumerate(self.variant):
                for address, data in bm.line_writes(entry, 0, index):
                    self.memory[address] = data
        self.blocks = {}
        banks = self.banks_of()
        values, flags, _ = bm.condition(self.codes, self.flags, self.regs.hp_shift,
                                        self.regs.hp_bypass, self.regs.dead_channels,
                                        self.regs.lane_map, keep_mean=False)
        self.expected, self.decisions = predict(
            lambda n: self.block_for(banks[n]), values, flags, self.triggers, self.regs,
            self.build, self.gaps, self.aims)
        self.banks = banks

    # Cover points of one trigger's draw
    def draws(self, number):
        trig = self.triggers[number]
        d = self.decisions[number]
        entry = self.block_for(self.banks[number]).entry(d["index"])
        names = []
        if not d["line"]:
            return names
        if number in self.edges:
            names.append("overrun_edge")
        if entry.tap:
            names.append("tap_line")
            for slot, channel in enumerate(entry.tap_channels):
                if channel != slot:
                    names.append(f"tap_slot{slot}")
            return names
        names.append(f"{self.probe.kind}_{entry.tx_model}")
        names.append(f"beams_{entry.beams_minus_one + 1}")
        names.append(f"decimation_{entry.decimation}")
        if entry.length >= 12000:
            names.append("length_12000_or_more")
        if entry.length < 8:
            names.append("length_below_8")
        if entry.comp_members_minus_one > 0:
            names.append(f"group_member_of_{entry.comp_members_minus_one + 1}")
        if entry.depth_step > 0x2000:
            names.append("depth_step_above_half")
        if entry.accept_cos > 0:
            names.append("acceptance_angle")
        if trig["storm"]:
            names.append("storm_trigger")
        steer = max(abs(b.ux) for b in entry.beams[:entry.beams_minus_one + 1]) / (1 << 23)
        if steer > 0.68:
            names.append("steer_beyond_43_degrees")
        if entry.start_sample * (self.probe.sound_speed / SAMPLE_RATE) / 2 < 2.5e-3:
            names.append("start_below_2m5")
        if number > 0 and trig["sample"] - self.triggers[number - 1]["sample"] == 1:
            names.append("triggers_one_cycle_apart")
        return names

    # Files
    def write(self, folder, axi):
        os.makedirs(folder, exist_ok=True)
        for name in os.listdir(folder):
            if name.startswith("adc_") and name.endswith(".hex"):
                os.remove(os.path.join(folder, name))
        base = self.triggers[0]["sample"]
        with open(os.path.join(folder, "program.txt"), "w") as handle:
            for address, data in self.writes:
                handle.write(f"W {address:05x} {data:08x}\n")
        events = list(self.events)
        for number, trig in enumerate(self.triggers):
            d = self.decisions[number]
            events.append((trig["sample"], "T", [trig["desc"], int(trig["storm"]), d["index"],
                                                 int(d["line"]), d["length"]]))
        for number, (first, last) in enumerate(chunks(self.codes, self.flags)):
            name = f"adc_{number:03d}.hex"
            write_chunk(os.path.join(folder, name), self.codes[:, first:last],
                        self.flags[:, first:last])
            events.append((first, "E", [name]))
        events.sort(key=lambda e: (e[0], EVENT_ORDER[e[1]]))
        with open(os.path.join(folder, "schedule.txt"), "w") as handle:
            for sample, kind, args in events:
                words = " ".join(f"{a:x}" if kind in "WRS" and i < 3 else str(a)
                                 for i, a in enumerate(args))
                handle.write(f"{kind} {sample - base} {words}\n")
            handle.write(f"Z {self.end - base}\n")
        with open(os.path.join(folder, "covers.txt"), "w") as handle:
            for number, trig in enumerate(self.triggers):
                for name in self.draws(number):
                    handle.write(f"C {number} {name}\n")
        with open(os.path.join(folder, "overrun.txt"), "w") as handle:
            for number in sorted(self.edges):
                handle.write(f"O {number}\n")
        with open(os.path.join(folder, "axi.txt"), "w") as handle:
            for key, value in axi.items():
                if key != "errors":
                    handle.write(f"{key} {value}\n")
            for kind, trigger, burst, resp in axi.get("errors", []):
                handle.write(f"error {kind} {self.triggers[trigger]['sample'] - base} {burst} "
                             f"{resp}\n")
        write_expected(os.path.join(folder, "expect.txt"), self.expected)


def write_expected(path, expected):
    with open(path, "w") as handle:
        for d in expected:
            handle.write(f"D {d.trigger} {d.state} {bm.CAUSE_CODES[d.cause]} {d.samples} "
                         f"{d.lanes_per_sample} {d.overrange} {d.members} {d.beams} "
                         f"{int(d.tap)} {d.index} {int(d.grouped)}\n")
            for s in range(d.samples):
                row = d.lanes[s * d.lanes_per_sample:(s + 1) * d.lanes_per_sample]
                handle.write(" ".join(f"{int(v) & 0xFFFFFFFF:08x}" for v in row) + "\n")


def mbf_slot_bytes(entry):
    lanes = 2 if entry.tap else entry.beams_minus_one + 1
    samples = max(entry.length, 1) if entry.tap else -(-max(entry.length, 1) // entry.decimation)
    return 4 * lanes * samples


# ----------------------------------------------------------------------------
# Seed
# ----------------------------------------------------------------------------

def draw_axi(rng, phase, stress, latency=None):
    if latency is None:
        latency = int(rng.choice([0, 1, 8, 32, 64]))
    if stress:
        latency = int(rng.integers(65, 120))
    axi = dict(latency=latency, jitter=int(rng.integers(0, 9)),
               ready_low=int(rng.choice([0, 10, 30, 50])), stress=int(stress), errors=[])
    # Storm lines may be rejected as BUSY, so errors aim at other lines. The
    # response alternates over kinds and phases, so each seed aims both.
    lines = [d for d in phase.expected if d.state == 2 and not phase.triggers[d.trigger]["storm"]]
    if lines:
        for order, kind in enumerate(("data", "open", "final")):
            d = lines[int(rng.integers(0, len(lines)))]
            resp = 2 + (phase.seed + phase.options.get("phase", 0) + order) % 2
            axi["errors"].append((kind, d.trigger, 0 if kind != "data" else
                                  int(rng.integers(0, max(1, 4 * len(d.lanes) // 256 + 1))),
                                  resp))
    return axi


def generate(seed, out, build=None, frames=2):
    rng = np.random.default_rng(seed)
    build = build or bm.Build()
    probe_kinds = [PROBES[seed % 3], PROBES[(seed + 1) % 3]]
    summary = dict(seed=seed, phases=[])
    phases = []
    for number, kind in enumerate(probe_kinds):
        options = dict(tx_kinds=list(TX_KINDS), long_lines=1 if number == 0 else 0,
                       quiet=number == 0 and seed % 3 == 2,
                       big_group=number == 0, storms=1 if number == 0 else 0, missed=number == 1,
                       group_storm=number == 1,
                       foreign=2, early=3, overrange=2, gaps=1, slot_end=bool(rng.random() < 0.3),
                       desc_base=int(rng.integers(0, 251)), overrun=True, edge=number == 1,
                       phase=number, wide=seed >= WIDE_FROM)
        # The build without options draws only what it can run, so that its
        # CONFIG tokens come from the drawn faults alone
        if not build.has_wave_tx:
            options["tx_kinds"] = ["focused"]
        options["taps"] = build.has_tap
        options["groups"] = build.has_compound
        if not build.has_compound:
            options["big_group"] = options["group_storm"] = False
        phase = Phase(rng, kind, options, build, seed)
        phase.program()
        phase.schedule(frames, 1000)
        phase.stream()
        phase.draw_gaps()
        phase.traffic(swaps=number == 0)
        phase.expect()
        axi = draw_axi(rng, phase, stress=seed % 4 == 3 and number == 1,
                       latency=(0, 8, 32, 64)[seed % 4] if number == 1 else None)
        folder = os.path.join(out, f"phase{number}")
        if number == 0:
            at = phase.reset_point(seed % 3)
            phase.events.append((at, "X", [seed % 3]))
            phase.reset_at = at
        phase.write(folder, axi)
        counts = {}
        for d in phase.expected:
            key = "complete" if d.state == 2 else d.cause
            counts[key] = counts.get(key, 0) + 1
        phase.summary.update(triggers=len(phase.triggers), descriptors=len(phase.expected),
                             outcomes=counts, swaps=phase.swaps, axi=axi,
                             gaps=sorted(phase.gaps),
                             cycles=phase.end - phase.triggers[0]["sample"],
                             tx=sorted({s.entry.tx_model for s in phase.specs}),
                             decimations=sorted({s.entry.decimation for s in phase.specs}),
                             groups=sorted({s.entry.comp_members_minus_one + 1
                                            for s in phase.specs}))
        summary["phases"].append(phase.summary)
        phases.append(phase)
    with open(os.path.join(out, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1, default=str)
    return summary, phases


def main(argv=None):
    parser = argparse.ArgumentParser(description="Draw a random scan and its expected lines.")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--frames", type=int, default=2, help="frames of the walk in each phase")
    parser.add_argument("--minimal", action="store_true",
                        help="expect the build without compounding, tap and wave transmits")
    args = parser.parse_args(argv)
    build = bm.Build(False, False, False) if args.minimal else bm.Build()
    summary, _ = generate(args.seed, args.out, build, args.frames)
    for number, phase in enumerate(summary["phases"]):
        print(f"RANDOM seed={args.seed} phase={number} probe={phase['probe']} "
              f"triggers={phase['triggers']} descriptors={phase['descriptors']} "
              f"outcomes={phase['outcomes']} cycles={phase['cycles']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
