# ============================================================================
# test_release.py : rules of groups, BUSY runs, delays and intervals
# ============================================================================

import os
from dataclasses import replace

import numpy as np
import pytest

import mbf_bitmodel as bm
import mbf_gen
import mbf_release as rel
import mbf_scene

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "release")
COMPOUND = bm.DROP_COMPOUND


@pytest.fixture(scope="module")
def scene():
    return rel.load_case(os.path.join(CASES, "last_token.json"))[0]


def group_shots(scene, size, place=None, cause=None):
    base = rel.templates(scene)[0]
    shots = [rel.Shot(rel.member(base, size, m), 0) for m in range(size)]
    if cause == "sequence":
        shots[place].desc = rel.BAD_DESC
    elif cause == "config":
        shots[place].entry.valid = False
    elif cause == "adc":
        shots[place].adc_gap = True
    return [rel.Shot(replace(base), 0)] + shots + [rel.Shot(replace(base), 0)]


def outcomes(descriptors):
    return [(d.index, d.state, d.cause, d.members) for d in descriptors]


# ----------------------------------------------------------------------------
# Compounding groups
# ----------------------------------------------------------------------------

def test_complete_group_gives_one_descriptor(scene):
    descriptors, _ = rel.zero_run(scene, group_shots(scene, 3))
    assert outcomes(descriptors) == [(0, 2, "none", 1), (3, 2, "none", 3), (4, 2, "none", 1)]


@pytest.mark.parametrize("size", [2, 3, 16])
@pytest.mark.parametrize("cause", ["sequence", "config", "adc"])
def test_member_drop_gives_one_compound_drop(scene, size, cause):
    # First, middle and last member place alike: one COMPOUND descriptor at
    # the last member's index, holding the member count.
    for place in sorted({0, size // 2, size - 1}):
        descriptors, _ = rel.zero_run(scene, group_shots(scene, size, place, cause))
        assert outcomes(descriptors) == [(0, 2, "none", 1), (size, 3, COMPOUND, size),
                                         (size + 1, 2, "none", 1)], (cause, place)


def test_token_in_last_place_is_compound(scene):
    for cause in ("sequence", "config"):
        descriptors, _ = rel.zero_run(scene, group_shots(scene, 2, 1, cause))
        assert descriptors[1].cause == COMPOUND and descriptors[1].members == 2


def test_token_on_a_later_place_opens_its_own_group(scene):
    descriptors, _ = rel.zero_run(scene, rel.place_tokens(scene))
    assert outcomes(descriptors) == [
        (0, 2, "none", 1), (1, 3, COMPOUND, 2), (2, 2, "none", 1), (3, 3, COMPOUND, 2),
        (4, 2, "none", 1), (5, 3, COMPOUND, 2), (6, 2, "none", 1)]


# ----------------------------------------------------------------------------
# BUSY runs and bursts
# ----------------------------------------------------------------------------

def test_busy_member_advances_walk_and_drops_group(scene):
    shots = rel.busy_group(scene, size=4, storm=2)
    descriptors, _ = rel.zero_run(scene, shots)
    groups = [d for d in descriptors if d.members == 4]
    assert len(groups) == 4 and all(d.cause == COMPOUND for d in groups)
    busy = [d for d in descriptors if d.cause == bm.DROP_BUSY]
    assert [d.rejects for d in busy] == [2, 2, 2, 2]


def test_busy_run_of_a_member_follows_the_group(scene):
    # Run started on member 2: members 0 and 1 are queued, the run is counted
    # in member 1, so its descriptor comes right after the group's.
    shots = rel.busy_group(scene, size=4, storm=2)
    descriptors, _ = rel.zero_run(scene, shots)
    causes = [d.cause for d in descriptors]
    for n, d in enumerate(descriptors):
        if d.cause == bm.DROP_BUSY and descriptors[n - 1].members == 4:
            assert descriptors[n - 1].cause == COMPOUND
    assert causes.count(bm.DROP_BUSY) == 4


@pytest.mark.parametrize("spacing", [1, 2])
@pytest.mark.parametrize("full,run", [(False, 3), (True, 6)])
def test_every_trigger_is_queued_or_counted(scene, spacing, full, run):
    shots = rel.bursts(scene, spacing, full)
    descriptors, _ = rel.zero_run(scene, shots)
    queued = sum(1 for d in descriptors if d.cause != bm.DROP_BUSY)
    counted = sum(d.rejects for d in descriptors if d.cause == bm.DROP_BUSY)
    assert queued + counted == len(shots)
    assert [d.rejects for d in descriptors if d.cause == bm.DROP_BUSY] == [run]


@pytest.mark.parametrize("full", [False, True])
def test_burst_busy_descriptor_follows_newest_queued_line(scene, full):
    descriptors, _ = rel.zero_run(scene, rel.bursts(scene, 1, full))
    for n, d in enumerate(descriptors):
        if d.cause == bm.DROP_BUSY:
            assert descriptors[n - 1].state == 2 and descriptors[n - 1].index == d.index - 1


# ----------------------------------------------------------------------------
# Delay range and depth step
# ----------------------------------------------------------------------------

def test_delay_outside_range_above_is_dropped(scene):
    descriptors, _ = rel.zero_run(scene, rel.delay_steps(scene))
    got = [d.cause for d in descriptors]
    # Plane wave at 40 degrees: its own step, 1/2 and a step too large;
    # diverging: its own step and a step too large.
    assert got == ["none", "none", bm.DROP_DELAY, "none", bm.DROP_DELAY, "none"]


def test_too_large_step_lags_pointer_above_range(scene):
    tables = mbf_scene.bit_tables(scene)
    plane = rel.templates(scene)[1]
    _, frac, _, active = bm.needed_pairs(replace(plane, depth_step=plane.depth_step + 0x800),
                                         tables)
    assert (active & (frac > bm.FRAC_MAX)).any()
    assert not (active & (frac < bm.FRAC_MIN)).any()
    _, frac, _, active = bm.needed_pairs(plane, tables)
    assert not (active & ((frac > bm.FRAC_MAX) | (frac < bm.FRAC_MIN))).any()


# ----------------------------------------------------------------------------
# Order of drop causes
# ----------------------------------------------------------------------------

CAUSE_ORDER = ["none", "delay", "delay", "delay", "delay", "none", "delay", "none",
               "overrun", "window", "none"]


def test_delay_wins_over_buffer_causes_in_either_order(scene):
    tables = mbf_scene.bit_tables(scene)
    shots = rel.cause_order(scene)
    descriptors, _ = rel.zero_run(scene, shots)
    assert [d.cause for d in descriptors] == CAUSE_ORDER
    assert [d.index for d in descriptors] == list(range(len(shots)))

    # The buffer's cause comes first in time on lines 1, 3 and 6, after the
    # DELAY beat on lines 2 and 4.
    delay = [rel.hit_beats(shot.entry, tables)[0] for shot in shots]
    window = [rel.hit_beats(shot.entry, tables)[1] for shot in shots]
    assert shots[1].gap_offset < bm.SETUP_MIN + delay[1]
    assert shots[2].gap_offset == rel.late_gap(shots[2].entry, tables, delay[2])
    assert window[3] == 0 < delay[3]
    assert delay[4] < window[4]

    # With the depth step of the plain line, the same firings at the same
    # offsets raise the buffer's causes alone.
    plain = [replace(shot, entry=replace(shot.entry, depth_step=0x2000)) for shot in shots]
    assert all(rel.hit_beats(shot.entry, tables)[0] is None for shot in plain)
    descriptors, _ = rel.zero_run(scene, plain)
    assert [d.cause for d in descriptors][:7] == [
        "none", bm.DROP_ADC, bm.DROP_ADC, bm.DROP_WINDOW, bm.DROP_WINDOW, "none",
        bm.DROP_OVERRUN]


def test_line_cause_order():
    beats = np.zeros(8, dtype=bool)

    def at(*where):
        hit = beats.copy()
        hit[list(where)] = True
        return hit

    assert bm.line_cause(at(0), at(0), at(7), True) == (bm.DROP_DELAY, 7, 7)
    assert bm.line_cause(at(3), at(3), beats, True) == (bm.DROP_OVERRUN, 3, 7)
    assert bm.line_cause(at(4), at(2), beats, True) == (bm.DROP_WINDOW, 2, 7)
    assert bm.line_cause(beats, beats, beats, True) == (bm.DROP_ADC, 7, 7)
    assert bm.line_cause(beats, beats, beats) == (bm.DROP_NONE, 8, 8)


def test_slot_end_against_an_upstream_cause(scene):
    entry = replace(rel.templates(scene)[0], length=64, decimation=1)
    # One beam and 16 words. With 4 words in the slot the first word that does
    # not fit ends at beat 19, with 3 words at beat 15.
    assert bm.slot_cause("none", 64, entry, 1, 16 * 16) == "none"
    assert bm.slot_cause("none", 64, entry, 1, 4 * 16) == bm.DROP_OVERFLOW
    assert bm.slot_cause(bm.DROP_DELAY, 10, entry, 1, 4 * 16) == bm.DROP_DELAY
    assert bm.slot_cause(bm.DROP_DELAY, 15, entry, 1, 3 * 16) == bm.DROP_DELAY
    with pytest.raises(bm.Undecided):
        bm.slot_cause(bm.DROP_WINDOW, 63, entry, 1, 4 * 16)

    # Reported long after the first word past the slot end left the packer
    long = replace(entry, length=200)
    lead = bm.PACKER_LATENCY + bm.DMA_DROP_MAX - 4
    assert bm.slot_cause(bm.DROP_WINDOW, 19 + lead + 1, long, 1, 4 * 16) == bm.DROP_OVERFLOW
    with pytest.raises(bm.Undecided):
        bm.slot_cause(bm.DROP_WINDOW, 19 + lead, long, 1, 4 * 16)
    assert bm.slot_cause(bm.DROP_DELAY, 19 + lead + 4, long, 1, 4 * 16) == bm.DROP_OVERFLOW
    assert bm.slot_cause(bm.DROP_WINDOW, 63, entry, 1, 4 * 16, grouped=True) == COMPOUND
    assert bm.slot_cause("none", 64, entry, 1, 4 * 16, grouped=True) == COMPOUND


def test_slot_end_gives_overflow_delay_and_compound(scene):
    descriptors, _ = rel.zero_run(scene, rel.slot_end(scene), stride=256)
    assert [(d.index, d.state, d.cause, d.members) for d in descriptors] == [
        (0, 2, "none", 1), (1, 3, bm.DROP_OVERFLOW, 1), (2, 3, bm.DROP_DELAY, 1),
        (5, 3, COMPOUND, 3), (7, 2, "none", 2), (8, 2, "none", 1)]
    descriptors, _ = rel.zero_run(scene, rel.slot_end(scene))
    assert [d.cause for d in descriptors] == ["none", "none", bm.DROP_DELAY, "none", "none",
                                              "none"]


# ----------------------------------------------------------------------------
# Firing interval
# ----------------------------------------------------------------------------

KNEE = bm.MIN_INTERVAL - bm.SWITCH_MAX


def test_min_interval_follows_setup_and_switch():
    assert bm.MIN_INTERVAL == 1 + bm.SETUP_TIME + bm.SWITCH_MAX + 1


@pytest.mark.parametrize("length,interval", [
    (1, bm.MIN_INTERVAL), (16, bm.MIN_INTERVAL), (64, bm.MIN_INTERVAL),
    (KNEE - 3, bm.MIN_INTERVAL), (KNEE, bm.MIN_INTERVAL), (KNEE + 1, bm.MIN_INTERVAL + 1),
    (256, 256 + bm.SWITCH_MAX)])
def test_min_interval(length, interval):
    assert bm.min_interval(length) == interval


def test_short_lines_at_min_interval_complete(scene):
    descriptors, times = rel.zero_run(scene, rel.short_lines(scene))
    assert all(d.state == 2 for d in descriptors) and len(descriptors) == 100
    assert set(np.diff(times)) == {bm.MIN_INTERVAL}
    assert not any(d.flags & bm.FLAG_EARLY for d in descriptors)


def test_short_line_within_min_interval_is_early(scene):
    short = replace(rel.templates(scene)[0], length=64)
    shots = [rel.Shot(replace(short), 0), rel.Shot(replace(short), 0, gap=100),
             rel.Shot(replace(short), 0, gap=bm.MIN_INTERVAL)]
    descriptors, _ = rel.zero_run(scene, shots)
    assert [d.state for d in descriptors] == [2, 2, 2]
    assert [bool(d.flags & bm.FLAG_EARLY) for d in descriptors] == [False, True, False]


def test_first_beat_may_follow_setup_and_switch(scene):
    # Setup done SETUP_TIME cycles after leaving the queue, then a full switch
    short = replace(rel.templates(scene)[0], length=16)
    shots = [rel.Shot(replace(short), 0), rel.Shot(replace(short), 0, gap=2)]
    tables = mbf_scene.bit_tables(scene)
    entries = [replace(shot.entry, tx_desc=n) for n, shot in enumerate(shots)]
    block = bm.program(mbf_gen.writes_for(entries, tables))

    def prepare(firing):
        firing.entry = block.entry(firing.index)
        firing.pairs = bm.needed_pairs(firing.entry, block.tables())

    firings, _ = bm.timing([(0, 0), (2, 1)], bm.Walker(block, bm.Build()), prepare)
    first, second = firings
    assert first.start[1] >= first.leave[1] + bm.SETUP_TIME + bm.SWITCH_MAX + 1
    assert second.leave[0] == first.start[0] + 1
    assert second.start[1] >= first.end[1] + bm.SWITCH_MAX + 1

    # A queued line's first beat is at most 1 + SETUP_TIME + SWITCH_MAX + 1 cycles behind the
    # first beat of the line ahead, the shortest firing interval.
    assert second.leave[1] == first.start[1] + 1
    assert second.start[1] - first.start[1] == 1 + bm.SETUP_TIME + bm.SWITCH_MAX + 1
    assert second.start[1] - first.start[1] == bm.min_interval(short.length)


def ring_firing(lag):
    """A two-sample line whose one needed pair is taken at a given lag."""
    ptr = (100 + np.arange(2)).reshape(2, 1, 1)
    firing = bm.Firing(0, 0, None, bm.DROP_NONE)
    firing.pairs = (ptr, None, None, np.ones(ptr.shape, dtype=bool))
    time = 100 + lag + np.arange(2)
    return firing, time


@pytest.mark.parametrize("lag,late", [(2093, True), (2500, True), (2040, False), (0, False)])
def test_ring_bounds_at_the_pins(lag, late):
    # Lost above 2,088 + 4 at the pins, kept up to 2,040 at any ADC pattern
    firing, time = ring_firing(lag)
    assert bool(bm._late_pairs(firing, time, time)[0].any()) == late


@pytest.mark.parametrize("lag", [2041, 2044, 2092])
def test_ring_bounds_leave_the_edge_open(lag):
    firing, time = ring_firing(lag)
    with pytest.raises(bm.Undecided, match="ring overrun"):
        bm._late_pairs(firing, time, time)


def test_backlog_beyond_ring_is_overrun(scene):
    descriptors, _ = rel.zero_run(scene, rel.member_drops(scene, "overrun", sizes=(2,)))
    groups = [d for d in descriptors if d.members == 2]
    assert [d.cause for d in groups] == [COMPOUND, COMPOUND]


# ----------------------------------------------------------------------------
# Table reads
# ----------------------------------------------------------------------------

def test_read_back_formats():
    block = bm.Block()
    block.active = [1, 1, 1, 1]
    writes = {bm.geom_base(0) + 0x10: 0x800000, bm.geom_base(0) + 0x1C: 1,
              bm.filt_base(0): 0x20000, bm.filt_base(0) + 0x208: 0x800000,
              bm.apod_base(0): 0xFFF, bm.line_base(0) + 4: 0xDEADBEEF}
    for address, data in writes.items():
        block.write(address, data)
    assert bm.read_back(block, bm.geom_base(0) + 0x10) == 0xFF800000
    assert bm.read_back(block, bm.geom_base(0) + 0x1C) == 1
    assert bm.read_back(block, bm.filt_base(0)) == 0xFFFE0000
    assert bm.read_back(block, bm.filt_base(0) + 0x208) == 0xFF800000
    assert bm.read_back(block, bm.apod_base(0)) == 0xFFF
    assert bm.read_back(block, bm.line_base(0) + 4) == 0xDEADBEEF


def test_cause_templates_raise_their_cause(scene):
    # The member variants of the drop cases raise their cause on their own.
    base = rel.templates(scene)
    shots = [rel.Shot(replace(base[0]), 0), rel.Shot(rel.wide(base[0]), 0),
             rel.Shot(replace(base[2], depth_step=base[1].depth_step), 2),
             rel.Shot(replace(base[0]), 0)]
    descriptors, _ = rel.zero_run(scene, shots)
    assert [d.cause for d in descriptors] == ["none", bm.DROP_WINDOW, bm.DROP_DELAY, "none"]


# ----------------------------------------------------------------------------
# Aperture past the last element
# ----------------------------------------------------------------------------

def aperture_shots(scene, starts):
    base = rel.templates(scene)[0]
    return [rel.Shot(replace(base, aperture_start=start), 0) for start in starts]


def test_aperture_past_the_last_element_is_a_config_drop(scene):
    # 128 is the last start whose aperture fits 192 elements. A later start
    # is decided as a line and dropped at setup with the fields of a token.
    descriptors, _ = rel.zero_run(scene, aperture_shots(scene, [128, 129, 200, 255, 0]))
    assert [(d.index, d.state, d.cause) for d in descriptors] == [
        (0, 2, "none"), (1, 3, bm.DROP_CONFIG), (2, 3, bm.DROP_CONFIG), (3, 3, bm.DROP_CONFIG),
        (4, 2, "none")]
    for d in descriptors[1:4]:
        assert (d.samples, d.overrange, d.beams, d.tap, d.members) == (0, 0, 1, False, 1)
    assert [d.triggers for d in descriptors] == [[0], [1], [2], [3], [4]]


def test_aperture_drop_keeps_the_early_check_of_a_line(scene):
    # The dropped line is a line for the early-trigger rule, so it carries the
    # early flag and moves the reference of the next trigger.
    shots = aperture_shots(scene, [0, 129, 0])
    interval = bm.min_interval(shots[0].entry.length)
    shots[1].gap = 2
    shots[2].gap = interval - 1
    tables = mbf_scene.bit_tables(scene)
    entries = [replace(shot.entry, tx_desc=n) for n, shot in enumerate(shots)]
    block = bm.program(mbf_gen.writes_for(entries, tables))
    times = rel.schedule(shots, tables)
    codes = np.zeros((bm.CHANNELS, times[-1] + 4096), dtype=np.int64)
    descriptors = bm.run(block, codes, np.zeros_like(codes, dtype=bool),
                         [(t, e.tx_desc) for t, e in zip(times, entries)])
    assert [d.cause for d in descriptors] == ["none", bm.DROP_CONFIG, "none"]
    assert times[2] - times[0] >= interval
    assert descriptors[1].flags == bm.FLAG_EARLY
    assert descriptors[2].flags & bm.FLAG_EARLY


def test_aperture_drop_in_a_group_is_compound(scene):
    base = rel.templates(scene)[0]
    shots = [rel.Shot(rel.member(base, 3, m), 0) for m in range(3)]
    shots[1].entry.aperture_start = 150
    descriptors, _ = rel.zero_run(scene, shots)
    assert [(d.index, d.state, d.cause, d.members) for d in descriptors] == [
        (2, 3, COMPOUND, 3)]


# ----------------------------------------------------------------------------
# Triggers inside ADC valid gaps
# ----------------------------------------------------------------------------

def test_trigger_inside_a_gap_is_an_adc_drop(scene):
    # Triggers 1 and 3 arrive inside gaps and trigger 4 in the same gap as 3.
    # Each is stamped with the first sample after its gap and dropped with ADC.
    base = rel.templates(scene)[0]
    shots = [rel.Shot(replace(base), 0) for _ in range(6)]
    tables = mbf_scene.bit_tables(scene)
    entries = [replace(shot.entry, tx_desc=0) for shot in shots]
    block = bm.program(mbf_gen.writes_for(entries[:1], tables))
    times = rel.schedule(shots, tables)
    times[4] = times[3]
    inside = {1, 3, 4}
    triggers = [(t, 0, n in inside) for n, t in enumerate(times)]
    gaps = [(times[n], 5) for n in sorted(inside) if n != 4]
    codes = np.zeros((bm.CHANNELS, times[-1] + 4096), dtype=np.int64)
    info = {}
    descriptors = bm.run(block, codes, np.zeros_like(codes, dtype=bool), triggers, gaps=gaps,
                         info=info)
    assert [(d.timestamp, d.cause) for d in descriptors] == [
        (times[0], "none"), (times[1], bm.DROP_ADC), (times[2], "none"), (times[3], bm.DROP_ADC),
        (times[3], bm.DROP_ADC), (times[5], "none")]
    assert info["early"]


def test_gap_before_a_trigger_on_its_sample_leaves_the_line(scene):
    # The same gap with the trigger on the first sample after it
    base = rel.templates(scene)[0]
    shots = [rel.Shot(replace(base), 0) for _ in range(2)]
    tables = mbf_scene.bit_tables(scene)
    block = bm.program(mbf_gen.writes_for([replace(base, tx_desc=0)], tables))
    times = rel.schedule(shots, tables)
    codes = np.zeros((bm.CHANNELS, times[-1] + 4096), dtype=np.int64)
    descriptors = bm.run(block, codes, np.zeros_like(codes, dtype=bool),
                         [(t, 0) for t in times], gaps=[(times[1], 5)])
    assert [d.cause for d in descriptors] == ["none", "none"]


# ----------------------------------------------------------------------------
# Gaps counted across one line
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("count", [1, 255, 256, 257, 511, 512, 513, 1200])
def test_every_gap_count_drops_the_line(scene, count):
    # The model takes each gap alone, so no count wraps to a complete line
    base = rel.templates(scene)[0]
    target = rel.Shot(replace(base, length=rel.LONG_LENGTH), 0, adc_gap=True, gap_count=count,
                      gap_cycles=1)
    tables = mbf_scene.bit_tables(scene)
    last = target.gap_offset + rel.GAP_SPACING * (count - 1)
    assert last + rel.CAUSE_MARGIN < rel.earliest_end(target.entry, tables)
    shots = [rel.Shot(replace(base), 0), target, rel.Shot(replace(base), 0)]
    descriptors, times = rel.zero_run(scene, shots)
    assert len(rel.gaps_of(shots, times)) == count
    assert [(d.state, d.cause) for d in descriptors] == [
        (2, "none"), (3, bm.DROP_ADC), (2, "none")]
    assert descriptors[1].count_fixed and descriptors[1].overrange == 0


@pytest.mark.parametrize("count", [256, 257])
def test_gap_count_plan(scene, count):
    shots = rel.gap_count(scene, count)
    descriptors, times = rel.zero_run(scene, shots)
    gaps = rel.gaps_of(shots, times)
    assert len(gaps) == count and all(cycles == 1 for _, cycles in gaps)
    assert all(times[1] < sample < times[2] for sample, _ in gaps)
    assert [d.cause for d in descriptors] == ["none", bm.DROP_ADC, "none"]


def test_gaps_between_lines_drop_neither(scene):
    # Gaps after the first line's last beat and before the next trigger
    base = rel.templates(scene)[0]
    tables = mbf_scene.bit_tables(scene)
    lead = rel.Shot(replace(base), 0, adc_gap=True, gap_count=100, gap_cycles=1)
    lead.gap_offset = rel.earliest_end(base, tables) + bm.LOAD_MAX + bm.SWITCH_MAX + bm.SETUP_MAX
    shots = [lead, rel.Shot(replace(base), 0)]
    descriptors, times = rel.zero_run(scene, shots)
    assert max(sample for sample, _ in rel.gaps_of(shots, times)) < times[1]
    assert [d.cause for d in descriptors] == ["none", "none"]


# ----------------------------------------------------------------------------
# Clamped window reads
# ----------------------------------------------------------------------------

def _window_line(scene):
    tables = mbf_scene.bit_tables(scene)
    entry = rel.wide(rel.templates(scene)[0], separation=rel.FLAG_SEPARATION)
    ptr, _, _, active = bm.needed_pairs(entry, tables)
    index = ptr - ptr.min(axis=2, keepdims=True)
    clamped = active & (index > bm.WINDOW_DEPTH - 1)
    assert clamped[0].any()
    return tables, entry, ptr, active, clamped


def _stream(ptr):
    samples = int(ptr.max()) + 64
    return np.zeros((bm.CHANNELS, samples), dtype=np.int64), \
        np.zeros((bm.CHANNELS, samples), dtype=bool)


def _reads(ptr, pairs):
    """(channel, sample) read by each pair, clamped to base + 15."""
    base = ptr.min(axis=2, keepdims=True)
    where = base + np.minimum(ptr - base, bm.WINDOW_DEPTH - 1)
    beats, channels, beams = np.nonzero(pairs)
    return channels, where[beats, channels, beams]


def test_clamped_overrange_is_not_counted(scene):
    tables, entry, ptr, active, clamped = _window_line(scene)
    values, flags = _stream(ptr)
    channels, samples = _reads(ptr, clamped)
    flags[channels, samples] = True
    result = bm.line(values, flags, 0, entry, tables)
    assert result.cause == bm.DROP_WINDOW

    # Pairs inside their windows that read the same samples still count
    inside = active & ~clamped
    channels, samples = _reads(ptr, inside)
    assert result.overrange == int(flags[channels, samples].sum())
    channels, samples = _reads(ptr, active)
    assert result.overrange < int(flags[channels, samples].sum())


def test_clamped_lost_sample_is_a_window_error(scene):
    tables, entry, ptr, active, clamped = _window_line(scene)
    values, flags = _stream(ptr)
    result = bm.line(values, flags, 0, entry, tables, late=clamped.copy())
    assert result.cause == bm.DROP_WINDOW and not result.lost
    first = int(np.nonzero(clamped.any(axis=(1, 2)))[0][0])
    assert result.cause_sample == first


def test_overrun_of_another_pair_wins_on_the_clamped_beat(scene):
    tables, entry, ptr, active, clamped = _window_line(scene)
    values, flags = _stream(ptr)
    first = int(np.nonzero(clamped.any(axis=(1, 2)))[0][0])
    late = clamped.copy()
    inside = np.argwhere(active[first] & ~clamped[first])[0]
    late[first, inside[0], inside[1]] = True
    result = bm.line(values, flags, 0, entry, tables, late=late)
    assert (result.cause, result.cause_sample) == (bm.DROP_OVERRUN, first)

    # The overrange of a pair inside its window is still counted
    channels, samples = _reads(ptr, active & ~clamped)
    flags[channels[:1], samples[:1]] = True
    assert bm.line(values, flags, 0, entry, tables).overrange >= 1


def test_window_clamp_plan(scene):
    shots = rel.window_clamp(scene)
    descriptors, _ = rel.zero_run(scene, shots)
    assert [d.cause for d in descriptors] == ["none", bm.DROP_WINDOW, "none", "none",
                                              bm.DROP_WINDOW, "none"]
    assert descriptors[1].count_fixed and descriptors[4].count_fixed
    assert descriptors[1].overrange > 0 and descriptors[4].overrange == 0
