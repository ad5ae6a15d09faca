#!/usr/bin/env python3
# ============================================================================
# mbf_release.py : firing plans for drops, groups, bursts and reads
# ============================================================================

import json
import math
import os
from dataclasses import dataclass, field, replace

import numpy as np

import mbf_bitmodel as bm
import mbf_gen
import mbf_geom
import mbf_scene

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

GAP_FILE       = "gaps.txt"
READ_FILE      = "reads.txt"
STALL_FILE     = "stalls.txt"
DESCRIPTOR_FILE = "descriptors.txt"
SLACK          = 256          # samples after the last needed one before a relaxed trigger
GAP_OFFSET     = 8            # ADC gap this many samples after its line's trigger
GAP_CYCLES     = 5
LATE_OFFSET    = 64           # a late member follows its long predecessor this soon
LONG_LENGTH    = 2400         # a line this long makes the line after it overrun
BURST_FILL     = 5            # the shadow line and four queue entries
SHORT_LENGTHS  = (1, 16, 64, 125)
READ_ENTRIES   = 8            # line-table entries read in each bank
BAD_DESC       = 0xEE         # a descriptor that no entry expects
TEMPLATES      = ("focused", "plane40", "plane0", "diverging")
CAUSES         = ("config", "sequence", "busy", "adc", "overrun", "window", "delay")
STORM_LEAD     = 2000         # samples from the last line that holds a tag to the storm
STALL_TAIL     = 1200         # bus stall past the last storm trigger
NEAR_SEPARATION = 4e-3        # wide beams whose window error starts at beat 0
CAUSE_MARGIN   = 32           # samples on either side of a late ADC gap
GAP_SPACING    = 2            # samples between the one-cycle gaps of a counted run
FLAG_SEPARATION = 8e-3        # wide beams whose clamped pairs read loaded samples
LOW_BEAM_HEIGHT = 3.5e-3      # depth of the nearly flat beam at the line's first sample
LOW_BEAM_STEER  = 80.0        # degrees from the normal, so no element is in its aperture
LOW_F_NUMBER    = 4.0


@dataclass
class Shot:
    """One trigger of a plan: its entry, descriptor, spacing and echo."""
    entry: bm.LineEntry
    template: int
    gap: float = None                # samples after the previous trigger, None for relaxed
    desc: int = None                 # trigger descriptor, the entry's own when None
    adc_gap: bool = False
    gap_offset: int = GAP_OFFSET     # ADC gap this many samples after the trigger
    gap_count: int = 1               # gaps GAP_SPACING samples apart from gap_offset on
    gap_cycles: int = GAP_CYCLES
    stall: int = None                # bus stalled this many samples from the trigger
    overrange: list = None           # (channel, sample after the trigger) flagged in the echo


# ----------------------------------------------------------------------------
# Templates
# ----------------------------------------------------------------------------

def step_for(angle):
    """Depth step that advances a line tilted by angle one sample per output."""
    return int(math.floor((1 << 14) / (1.0 + math.cos(angle))))


def templates(scene):
    """Line entries of the scene's transmits, with their own depth steps."""
    result = []
    for firing, spec in zip(scene.firings, scene.source["transmits"]):
        entry = mbf_scene.bit_entry(scene, firing)
        entry.comp_members_minus_one = entry.comp_member = entry.comp_weight = 0
        if "depth_step" in spec:
            entry.depth_step = int(spec["depth_step"])
        elif spec["model"] == "plane":
            entry.depth_step = step_for(np.radians(spec.get("angle_deg", 0.0)))
        result.append(entry)
    return result


def member(entry, size, place):
    entry = replace(entry)
    entry.comp_members_minus_one = size - 1
    entry.comp_member = place
    entry.comp_weight = int(round(128 / size))
    return entry


def wide(entry, separation=12e-3, f_number=0.5):
    """Two beams far apart with a wide aperture, so a weighted pair leaves its window."""
    entry = replace(entry, beams=[replace(b) for b in entry.beams])
    entry.beams_minus_one = 1
    entry.f_number = int(round(f_number * 16))
    for b, beam in enumerate(entry.beams):
        offset = (-0.5 if b == 0 else 0.5) * separation
        beam.ox = int(round(offset / 1e-6 * 64))
    return entry


def low_beam(scene, entry, height=LOW_BEAM_HEIGHT, steer=LOW_BEAM_STEER, f_number=LOW_F_NUMBER):
    """Beam 1 nearly parallel to the face, just above beam 0's first focus.

    Its pointers are the smallest on the channels under beam 0, so it sets
    their window base while it weights no element, and every weighted pair
    of beam 0 there reads far above the base.
    """
    entry = replace(entry, beams=[replace(b) for b in entry.beams])
    entry.beams_minus_one = 1
    entry.f_number = int(round(f_number * 16))
    first = entry.beams[0]
    angle = np.radians(steer)
    start = entry.start_sample / 2 * scene.sound_speed / scene.sample_rate
    origin = np.array([mbf_geom.from_table(first.ox) - start * np.sin(angle),
                       height - start * np.cos(angle)])
    code_x, code_z = (int(v) for v in mbf_geom.to_table(origin))
    entry.beams[1] = bm.BeamEntry(code_x, code_z, *mbf_scene.direction_code(angle),
                                  first.nco_profile)
    return entry


# ----------------------------------------------------------------------------
# Plans
# ----------------------------------------------------------------------------

def _busy_lead(shots, filler, queued_members):
    """A long line, then fillers in a burst so that the next trigger is BUSY.

    The burst holds BURST_FILL triggers: fillers first, then the members
    already given. It starts once the long line runs.
    """
    shots.append(Shot(replace(filler, length=1200), 0))
    fill = BURST_FILL - len(queued_members)
    burst = [Shot(replace(filler), 0) for _ in range(fill)] + queued_members
    burst[0].gap = 700
    for shot in burst[1:]:
        shot.gap = 2
    return burst


def member_drops(scene, cause, sizes=(2, 3, 16)):
    base = templates(scene)
    group_template = 1 if cause == "delay" else 0
    shots = []
    for size in sizes:
        for place in sorted({0, size // 2, size - 1}):
            entry = base[group_template]
            if cause == "overrun":
                entry = replace(entry, length=LONG_LENGTH if place else entry.length)
            group = [Shot(member(entry, size, m), group_template) for m in range(size)]
            target = group[place]
            if cause == "config":
                target.entry.valid = False
            elif cause == "sequence":
                target.desc = BAD_DESC
            elif cause == "adc":
                target.adc_gap = True
            elif cause == "window":
                target.entry = member(wide(base[0]), size, place)
                target.template = 0
            elif cause == "delay":
                target.entry = member(replace(base[2], depth_step=entry.depth_step), size, place)
                target.template = 2
            elif cause == "overrun":
                if place == 0:
                    shots.append(Shot(replace(base[0], length=LONG_LENGTH), 0))
                target.gap = LATE_OFFSET
                if place + 1 < size:
                    group[place + 1].gap = None
            if cause == "busy":
                # Earlier members fill the queue behind a running line, the
                # member in place is rejected and the rest follow relaxed.
                if place >= BURST_FILL + 1:
                    shots += group[:place - BURST_FILL]
                    burst = group[place - BURST_FILL:place]
                    burst[0].gap = 460
                    for shot in burst[1:]:
                        shot.gap = 2
                    shots += burst
                else:
                    shots += _busy_lead(shots, base[0], group[:place])
                target.gap = 2
                shots.append(target)
                shots += group[place + 1:]
                continue
            shots += group
        shots.append(Shot(replace(base[0]), 0))
    return shots


def busy_group(scene, size=4, storm=2):
    base = templates(scene)
    shots = []
    for start in range(size):
        group = [Shot(member(base[0], size, m), 0) for m in range(size)]
        shots += _busy_lead(shots, base[0], group[:start])
        rest = group[start:] + [Shot(replace(base[0]), 0)]
        for shot in rest[:storm]:
            shot.gap = 2
        shots += rest
    shots.append(Shot(replace(base[0]), 0))
    return shots


def bursts(scene, spacing=1, full=False):
    """Triggers spacing cycles apart while a line runs.

    Mid-line, eight triggers meet an empty queue. With full set, five
    triggers fill it first and a burst of six meets it full.
    """
    base = templates(scene)
    short = replace(base[0], length=64)
    shots = [Shot(replace(base[0], length=1200), 0)]
    if full:
        fill = [Shot(replace(short), 0) for _ in range(BURST_FILL)]
        fill[0].gap = 600
        for shot in fill[1:]:
            shot.gap = 20
        burst = [Shot(replace(short), 0) for _ in range(6)]
        burst[0].gap = 100
        shots += fill
    else:
        burst = [Shot(replace(short), 0) for _ in range(8)]
        burst[0].gap = 700
    for shot in burst[1:]:
        shot.gap = spacing
    shots += burst
    shots.append(Shot(replace(base[0]), 0))
    return shots


def delay_steps(scene):
    base = templates(scene)
    plane, diverging = base[1], base[3]
    shots = [Shot(replace(plane), 1),
             Shot(replace(plane, depth_step=0x2000), 1),
             Shot(replace(plane, depth_step=plane.depth_step + 0x0800), 1),
             Shot(replace(diverging), 3),
             Shot(replace(diverging, depth_step=diverging.depth_step + 0x0800), 3),
             Shot(replace(base[0]), 0)]
    return shots


def last_token(scene):
    base = templates(scene)
    shots = []
    for size in (2, 3):
        for cause in ("sequence", "config", None):
            group = [Shot(member(base[0], size, m), 0) for m in range(size)]
            if cause == "sequence":
                group[-1].desc = BAD_DESC
            elif cause == "config":
                group[-1].entry.valid = False
            shots += group
    shots.append(Shot(replace(base[0]), 0))
    return shots


def place_tokens(scene):
    """Tokens on a later group place while no group is open.

    Each token opens a group of its own: a SEQUENCE and a CONFIG token on
    the last place of 2 close it at once, and a SEQUENCE token on place 1 of
    3 leaves it open until the plain line after it breaks it off.
    """
    base = templates(scene)
    shots = []
    for size, cause in ((2, "sequence"), (3, "sequence"), (2, "config")):
        shots.append(Shot(replace(base[0]), 0))
        token = Shot(member(base[0], size, 1), 0)
        if cause == "sequence":
            token.desc = BAD_DESC
        else:
            token.entry.valid = False
        shots.append(token)
    shots.append(Shot(replace(base[0]), 0))
    return shots


def short_lines(scene, rounds=25):
    base = templates(scene)
    shots = [Shot(replace(base[0], length=length), 0)
             for _ in range(rounds) for length in SHORT_LENGTHS]
    for previous, shot in zip(shots, shots[1:]):
        shot.gap = bm.min_interval(previous.entry.length)
    return shots


def interval_scan(scene, lines=100):
    base = templates(scene)
    shots = [Shot(replace(base[0], length=64 if n % 2 else base[0].length), 0)
             for n in range(lines)]
    for previous, shot in zip(shots, shots[1:]):
        shot.gap = bm.min_interval(previous.entry.length)
    return shots


def tag_storm(scene, storm=100, length=16, after=4, stall=True, token=False, spacing=1):
    """Every tag held by lines whose descriptors the bus holds back, then a storm.

    Sixteen short lines at the shortest interval take every tag while the bus
    is stalled. The storm starts once the last of them has surely left the
    firing queue, so no queued line can count it and the sequencer keeps the
    run. The bus runs again after the storm, and the first trigger after it
    (a token when token is set) comes once every tag is surely free. Storm
    triggers are spacing cycles apart.
    """
    base = templates(scene)
    short = replace(base[0], length=length)
    interval = bm.min_interval(length)
    shots = [Shot(replace(short), 0, gap=interval) for _ in range(bm.LINE_TAGS)]
    shots[0].gap = None
    burst = [Shot(replace(short), 0, gap=spacing) for _ in range(storm)]
    burst[0].gap = STORM_LEAD
    span = (bm.LINE_TAGS - 1) * interval + STORM_LEAD + storm * spacing + STALL_TAIL
    if stall:
        shots[0].stall = span
    rest = [Shot(replace(short), 0, gap=interval) for _ in range(after)]
    rest[0].gap = STALL_TAIL + bm.RELEASE_SPAN + interval
    if token:
        rest[0].desc = BAD_DESC
    return shots + burst + rest


def hit_beats(entry, tables):
    """First beats that raise DELAY and WINDOW on a line, None where none does."""
    ptr, frac, _, active = bm.needed_pairs(entry, tables)
    index = ptr - ptr.min(axis=2, keepdims=True)
    outside = (frac < bm.FRAC_MIN) | (frac > bm.FRAC_MAX)
    first = []
    for hit in (active & outside, active & (index > bm.WINDOW_DEPTH - 1)):
        beats = np.nonzero(hit.any(axis=(1, 2)))[0]
        first.append(int(beats[0]) if len(beats) else None)
    return tuple(first)


def late_gap(entry, tables, beat):
    """ADC gap offset after the latest front time of beat and before the line's end.

    The line must follow a relaxed trigger, so its front is idle and its setup
    starts at once.
    """
    ptr, _, _, active = bm.needed_pairs(entry, tables)
    count = ptr.shape[0]
    needed = np.where(active, ptr, -1).max(axis=(1, 2))
    data = np.maximum.accumulate(needed - np.arange(count)) + np.arange(count)
    latest = max(3 + bm.SETUP_MAX + bm.SWITCH_MAX + 1 + beat, int(data[beat]) + bm.LOAD_MAX)
    earliest_end = int(data[-1]) + 1
    if earliest_end - latest < 2 * CAUSE_MARGIN:
        raise ValueError(f"no room for a gap between beat {beat} and the line's end")
    return (latest + earliest_end) // 2


def cause_order(scene, step=0x2400):
    """Lines that meet DELAY and a delay-buffer cause, in both orders in time.

    The steep lines raise DELAY within a few beats. The gap, window error or
    overrun of the delay buffer comes before or after that beat. The last
    cases meet two buffer causes.
    """
    tables = mbf_scene.bit_tables(scene)
    base = templates(scene)
    steep = replace(base[0], depth_step=step)
    near = replace(wide(base[0], separation=NEAR_SEPARATION), depth_step=step)
    far = replace(wide(base[0]), depth_step=step)
    delay_beat, _ = hit_beats(steep, tables)
    shots = [Shot(replace(base[0]), 0),
             Shot(replace(steep), 0, adc_gap=True),
             Shot(replace(steep), 0, adc_gap=True,
                  gap_offset=late_gap(steep, tables, delay_beat)),
             Shot(near, 0),
             Shot(far, 0),
             Shot(replace(base[0], length=LONG_LENGTH), 0),
             Shot(replace(steep), 0, gap=LATE_OFFSET),
             Shot(replace(base[0], length=LONG_LENGTH), 0),
             Shot(wide(base[0], separation=NEAR_SEPARATION), 0, gap=LATE_OFFSET),
             Shot(wide(base[0]), 0, adc_gap=True),
             Shot(replace(base[0]), 0)]
    return shots


def slot_end(scene, step=0x2400, short=64):
    """Lines, a DELAY line and groups against a slot shorter than the long lines.

    The case sets a slot stride that holds the short lines only. The DELAY
    line raises its cause long before its first word that does not fit.
    """
    base = templates(scene)
    steep = replace(base[0], depth_step=step)
    shots = [Shot(replace(base[0], length=short), 0),
             Shot(replace(base[0]), 0),
             Shot(steep, 0)]
    shots += [Shot(member(base[0], 3, m), 0) for m in range(3)]
    shots += [Shot(member(replace(base[0], length=short), 2, m), 0) for m in range(2)]
    shots.append(Shot(replace(base[0], length=short), 0))
    return shots


def earliest_end(entry, tables):
    """Fewest samples from a line's trigger to its last beat, bound by its data.

    Only pairs inside their windows hold the front.
    """
    ptr, _, _, active = bm.needed_pairs(entry, tables)
    count = ptr.shape[0]
    active = active & (ptr - ptr.min(axis=2, keepdims=True) <= bm.WINDOW_DEPTH - 1)
    needed = np.where(active, ptr, -1).max(axis=(1, 2))
    return int((np.maximum.accumulate(needed - np.arange(count)) + np.arange(count))[-1]) + 1


def gap_count(scene, gaps=256):
    """A line across which a run of one-cycle ADC gaps begins, between plain lines.

    Each gap counts alone, so the line is an ADC drop for any number of them.
    """
    tables = mbf_scene.bit_tables(scene)
    plain = templates(scene)[0]
    target = Shot(replace(plain), 0, adc_gap=True, gap_count=gaps, gap_cycles=1)
    last = target.gap_offset + GAP_SPACING * (gaps - 1)
    if last + CAUSE_MARGIN > earliest_end(target.entry, tables):
        raise ValueError(f"{gaps} gaps do not fit inside the line")
    return [Shot(replace(plain), 0), target, Shot(replace(plain), 0)]


def clamped_reads(entry, tables):
    """(beat, channel, sample after the trigger) of every clamped read of a needed pair."""
    ptr, _, _, active = bm.needed_pairs(entry, tables)
    base = ptr.min(axis=2)
    clamped = (active & (ptr - base[:, :, None] > bm.WINDOW_DEPTH - 1)).any(axis=2)
    beats, channels = np.nonzero(clamped)
    return beats, channels, base[beats, channels] + bm.WINDOW_DEPTH - 1


def window_clamp(scene):
    """Window-error lines whose clamped sample carries a flag that must not be reported.

    On the first, the sample at base + 15 of every clamped pair is flagged as
    overrange. The pairs that read within their windows hold the front, so
    those samples are normally loaded when the clamped pairs read them. On
    the second, every weighted pair is clamped and the line waits behind a
    long one until those samples are overwritten in the ring.
    """
    tables = mbf_scene.bit_tables(scene)
    plain = templates(scene)[0]
    flagged = Shot(wide(plain, separation=FLAG_SEPARATION), 0)
    _, channels, samples = clamped_reads(flagged.entry, tables)
    if len(channels) == 0:
        raise ValueError("no weighted pair of the flagged line leaves its window")
    flagged.overrange = sorted(set(zip(channels.tolist(), samples.tolist())))
    long = Shot(replace(plain, length=LONG_LENGTH), 0)
    late = Shot(low_beam(scene, plain), 0, gap=LATE_OFFSET)

    # The late line's first beat follows the long line's last, which cannot
    # come before its data. Every clamped sample of beat 0 must be lost then.
    ptr, _, _, active = bm.needed_pairs(late.entry, tables)
    beats, _, samples = clamped_reads(late.entry, tables)
    inside = active & (ptr - ptr.min(axis=2, keepdims=True) <= bm.WINDOW_DEPTH - 1)
    lag = earliest_end(long.entry, tables) + 1 - LATE_OFFSET - samples[beats == 0]
    if inside[0].any() or len(lag) == 0 or lag.min() <= bm.LAG_LOST + bm.COND_LATENCY:
        raise ValueError("the late line's clamped samples are not surely lost at its first beat")
    return [Shot(replace(plain), 0), flagged, Shot(replace(plain), 0), long, late,
            Shot(replace(plain), 0)]


PLANS = dict(member_drops=member_drops, busy_group=busy_group, bursts=bursts,
             delay_steps=delay_steps, last_token=last_token, place_tokens=place_tokens,
             short_lines=short_lines, interval_scan=interval_scan, tag_storm=tag_storm,
             cause_order=cause_order, slot_end=slot_end, gap_count=gap_count,
             window_clamp=window_clamp)


# ----------------------------------------------------------------------------
# Table reads
# ----------------------------------------------------------------------------

def table_addresses(entries):
    """Every mapped table word of both banks that a read should return."""
    addresses = []
    for bank in (0, 1):
        for index in range(entries):
            base = bm.line_base(bank) + 128 * index
            addresses += range(base, base + 128, 4)
        geometry = bm.geom_base(bank)
        addresses.append(geometry)
        addresses += range(geometry + 0x10, geometry + 0x10 + 16 * bm.MAX_ELEMENTS, 4)
        addresses += range(bm.apod_base(bank), bm.apod_base(bank) + 4 * bm.APOD_ENTRIES, 4)
        filt = bm.filt_base(bank)
        addresses += range(filt, filt + 4 * bm.FIR_TAPS, 4)
        addresses += range(filt + 0x80, filt + 0x80 + 4 * bm.GAIN_ENTRIES, 4)
        addresses.append(filt + 0x180)
        for p in range(bm.NCO_PROFILES):
            for s in range(bm.NCO_SEGMENTS):
                segment = filt + 0x200 + 0x80 * p + 0x10 * s
                addresses += [segment, segment + 4, segment + 8]
    return addresses


def shadow_tables(tables):
    """A second table set, different in every field, for the other bank."""
    return bm.Tables(geometry=tables.geometry[::-1].copy(), dead=~tables.dead,
                     sigma=tables.sigma ^ 0x5A5A5, window=4095 - np.asarray(tables.window),
                     fir=-np.asarray(tables.fir)[::-1], gain=np.arange(bm.GAIN_ENTRIES) * 997,
                     nco=[[(7 * s + p, 0x123456 + s, -(s + 1) * 4099) for s in range(8)]
                          for p in range(4)],
                     gain_shift=13,
                     normals=-np.asarray(tables.normals)[::-1])


# ----------------------------------------------------------------------------
# Case
# ----------------------------------------------------------------------------

def load_case(path):
    """Scene of a release case, merged over the base scene it names."""
    with open(path) as handle:
        case = json.load(handle)
    source = {}
    if "base" in case:
        with open(os.path.join(os.path.dirname(path), case["base"])) as handle:
            source = json.load(handle)
    source.update({k: v for k, v in case.items() if k != "base"})
    return mbf_scene.expand(source), source["release"]


def schedule(shots, tables):
    """Trigger samples: a relaxed gap clears the previous line's needs."""
    times = [0]
    for previous, shot in zip(shots, shots[1:]):
        if shot.gap is not None:
            times.append(times[-1] + int(shot.gap))
            continue
        clear = 0
        if not bm.aperture_fails(previous.entry):
            ptr, _ = bm.delay_engine(previous.entry, tables)
            clear = int(ptr.max()) + bm.WINDOW_DEPTH + SLACK
        times.append(times[-1] + max(clear, bm.min_interval(previous.entry.length))
                     + backlog(shots, shots.index(previous)))
    return times


def backlog(shots, last):
    """Work still queued behind a burst or a late line that ends at shot last."""
    total = 0
    position = last
    while position > 0 and shots[position].gap is not None:
        total += shots[position - 1].entry.length + bm.SETUP_MAX
        position -= 1
    return total


def gaps_of(shots, times):
    """ADC valid gaps (sample, cycles) of the shots that ask for one."""
    return [(t + shot.gap_offset + GAP_SPACING * n, shot.gap_cycles)
            for t, shot in zip(times, shots) if shot.adc_gap for n in range(shot.gap_count)]


def stalls_of(shots, times):
    """Bus stall windows (start, end) in samples from the first trigger."""
    return [(t, t + shot.stall) for t, shot in zip(times, shots) if shot.stall]


def with_stride(writes, stride):
    """Program writes with the slot stride replaced, when one is given."""
    if stride is None:
        return writes
    return [(address, stride if address == bm.REG_SLOT_STRIDE else data)
            for address, data in writes]


def zero_run(scene, shots, tables=None, stride=None):
    """Descriptors of a plan on silent ADC data with its own flags, for rule checks."""
    tables = tables or mbf_scene.bit_tables(scene)
    entries = [replace(shot.entry, tx_desc=index) for index, shot in enumerate(shots)]
    block = bm.program(with_stride(mbf_gen.writes_for(entries, tables), stride))
    times = schedule(shots, tables)
    total = times[-1] + 4096
    triggers = [(t, e.tx_desc if shot.desc is None else shot.desc)
                for t, e, shot in zip(times, entries, shots)]
    gaps = gaps_of(shots, times)
    codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
    flags = np.zeros_like(codes, dtype=bool)
    for time, shot in zip(times, shots):
        for channel, sample in shot.overrange or ():
            flags[channel, time + sample] = True
    return bm.run(block, codes, flags, triggers, gaps=gaps,
                  stalls=stalls_of(shots, times)), times


def generate(path, out, build=None):
    """Program, triggers, gaps, reads and expected lines of a release case."""
    scene, release = load_case(path)
    plan = dict(release)
    stride = plan.pop("slot_stride", None)
    shots = PLANS[plan.pop("plan")](scene, **plan)
    if len(shots) > bm.LINE_ENTRIES:
        raise ValueError("more triggers than line-table entries")

    tables = mbf_scene.bit_tables(scene)
    entries = []
    for index, shot in enumerate(shots):
        shot.entry = replace(shot.entry, tx_desc=index)
        entries.append(shot.entry)
    reads = release.get("plan") == "interval_scan"
    writes = with_stride(mbf_gen.writes_for(entries, tables), stride)
    if reads:
        other = shadow_tables(tables)
        extra = bm.table_writes(other, 0)
        for index, entry in enumerate(entries):
            extra += bm.line_writes(replace(entry, length=entry.length ^ 0x55), 0, index)
        writes = writes[:-1] + extra + writes[-1:]
    block = bm.program(writes)
    if block.refused:
        raise RuntimeError(f"the block refuses {len(block.refused)} writes of the program")

    echo_list = mbf_scene.echoes(scene)
    times = schedule(shots, tables)
    last_ptr, _ = bm.delay_engine(entries[-1], tables)
    tail = max(scene.record, int(last_ptr.max()) + bm.WINDOW_DEPTH + SLACK)
    total = times[-1] + tail
    codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
    flags = np.zeros((bm.CHANNELS, total), dtype=bool)
    channel_data = [echo.channels(f.aperture_start) for f, echo in zip(scene.firings, echo_list)]

    # A shot with its own overrange flags plays an echo file of its own
    for shot in shots:
        if shot.overrange:
            data, over = channel_data[shot.template]
            over = over.copy()
            channels, samples = zip(*shot.overrange)
            over[list(channels), list(samples)] = True
            channel_data.append((data, over))
            shot.template = len(channel_data) - 1
    for number, shot in enumerate(shots):
        data, over = channel_data[shot.template]
        end = times[number + 1] if number + 1 < len(times) else total
        count = min(data.shape[1], end - times[number])
        codes[:, times[number]:times[number] + count] = data[:, :count]
        flags[:, times[number]:times[number] + count] = over[:, :count]

    triggers = [(t, shot.entry.tx_desc if shot.desc is None else shot.desc)
                for t, shot in zip(times, shots)]
    gaps = gaps_of(shots, times)
    info = {}
    stalls = stalls_of(shots, times)
    descriptors = bm.run(block, codes, flags, triggers, build, gaps=gaps, info=info,
                         stalls=stalls)
    problems = bm.record_problems(descriptors, len(triggers))
    if problems:
        raise RuntimeError("trigger record: " + "; ".join(problems))
    events, fixed = bm.expected_events(descriptors, info["early"])

    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, mbf_gen.PROGRAM_FILE), "w") as handle:
        for address, data in writes:
            handle.write(f"W {address:05x} {data:08x}\n")
    for template, (data, over) in enumerate(channel_data):
        mbf_gen.write_echo(os.path.join(out, f"echo_{template:03d}.hex"), data, over)
    with open(os.path.join(out, mbf_gen.TRIGGER_FILE), "w") as handle:
        for (time, descriptor), shot in zip(triggers, shots):
            handle.write(f"T {time} {descriptor} echo_{shot.template:03d}.hex\n")
    with open(os.path.join(out, GAP_FILE), "w") as handle:
        for sample, cycles in gaps:
            handle.write(f"G {sample} {cycles}\n")
    with open(os.path.join(out, STALL_FILE), "w") as handle:
        for start, end in stalls:
            handle.write(f"B {start} {end}\n")
    with open(os.path.join(out, READ_FILE), "w") as handle:
        if reads:
            handle.write(f"S {times[2]}\n")
            for address in table_addresses(READ_ENTRIES):
                handle.write(f"R {address:05x} {bm.read_back(block, address):08x}\n")
    bm.write_expected(descriptors, os.path.join(out, mbf_gen.EXPECT_FILE))
    bm.write_descriptors(descriptors, os.path.join(out, DESCRIPTOR_FILE))
    with open(os.path.join(out, DESCRIPTOR_FILE), "a") as handle:
        handle.write(f"E {events:08x} {fixed:08x}\n")
    return shots, descriptors
