# ============================================================================
# test_random.py : random scan generator and its expected descriptors
# ============================================================================

import os
from dataclasses import replace

import numpy as np
import pytest

import mbf_bitmodel as bm
import mbf_gen
import mbf_random as mr
import mbf_release as rel
import mbf_scene

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "release")

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

OPTIONS = dict(tx_kinds=list(mr.TX_KINDS), long_lines=0, big_group=True, storms=1,
               missed=False, foreign=1, early=2, overrange=1, gaps=0, slot_end=False,
               desc_base=0)


def phase(seed, kind="linear", **changes):
    rng = np.random.default_rng(seed)
    options = dict(OPTIONS, **changes)
    result = mr.Phase(rng, kind, options, bm.Build(), seed)
    result.program()
    return result


def short_entry(rng, probe, tables, **fields):
    entry = mr.draw_beam_entry(rng, probe, tables, "focused")
    entry.length, entry.decimation, entry.beams_minus_one = 16, 2, 0
    entry.depth_step, entry.start_sample, entry.accept_cos = 0x2000, 200, 0
    for name, value in fields.items():
        setattr(entry, name, value)
    return entry


def scan_of(entries, triggers, tables, gaps=(), aims=()):
    """Expected descriptors of a small scan on zero ADC data."""
    writes = bm.table_writes(tables, 1)
    for index, entry in enumerate(entries):
        writes += bm.line_writes(entry, 1, index)
    regs = bm.Registers(frame_length=len(entries), slot_stride=1 << 20, slot_count=8)
    writes = bm.register_writes(regs) + writes + [(bm.REG_SWAP, 0xF)]
    block = bm.program(writes)
    total = triggers[-1][0] + 4000
    codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
    flags = np.zeros_like(codes, dtype=bool)
    values, flags, _ = bm.condition(codes, flags, 0, True)
    trigs = [dict(sample=t, desc=d) for t, d in triggers]
    return mr.predict(lambda n: block, values, flags, trigs, block.registers, bm.Build(),
                      set(gaps), set(aims))


# ----------------------------------------------------------------------------
# Draws
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("kind", mr.PROBES)
def test_entries_fit_and_pass_checks(kind):
    p = phase(3, kind)
    for spec in p.specs:
        bm.encode_line_entry(spec.entry)
        assert bm.config_fails(spec.entry, bm.Build()) == spec.config_error
        if not spec.entry.tap:
            assert spec.entry.aperture_start + 64 <= mr.ELEMENTS
            steer = max(abs(b.ux) for b in spec.entry.beams) / (1 << 23)
            assert steer <= np.sin(np.radians(45.0)) + 1e-6


def test_minimal_build_draws_only_what_it_runs():
    minimal = bm.Build(False, False, False)
    for seed in range(4):
        rng = np.random.default_rng(seed)
        options = dict(OPTIONS, tx_kinds=["focused"], taps=False, groups=False,
                       big_group=False, group_storm=False)
        p = mr.Phase(rng, mr.PROBES[seed % 3], options, minimal, seed)
        p.program()
        for spec in p.specs:
            assert not spec.entry.tap
            assert spec.entry.comp_members_minus_one == 0
            assert bm.config_fails(spec.entry, minimal) == spec.config_error
    assert mr.features_value(minimal) & 0x07000000 == 0
    assert mr.features_value(bm.Build()) == mr.FEATURES_VALUE


def test_group_members_share_their_settings():
    for seed in range(6):
        p = phase(seed)
        groups = {}
        for index, spec in enumerate(p.specs):
            e = spec.entry
            if e.comp_members_minus_one and not spec.config_error:
                start = index - e.comp_member
                groups.setdefault(start, []).append(e)
        for members in groups.values():
            keys = {(m.length, m.decimation, m.depth_step, m.beams_minus_one) for m in members}
            assert len(keys) == 1
            assert [m.comp_member for m in members] == list(range(len(members)))


@pytest.mark.parametrize("minimal", [False, True])
def test_widened_draw_reaches_what_the_older_draw_leaves_out(minimal):
    build = bm.Build(False, False, False) if minimal else bm.Build()
    changes = dict(tx_kinds=["focused"], taps=False, groups=False, big_group=False) \
        if minimal else {}
    decimations, sizes, faults, recurring = set(), set(), set(), 0
    for seed in range(8):
        rng = np.random.default_rng(seed)
        options = dict(OPTIONS, wide=True, **changes)
        p = mr.Phase(rng, mr.PROBES[seed % 3], options, build, seed)
        p.program()
        zero = p.specs[0].entry.tx_desc
        for index, spec in enumerate(p.specs):
            entry = spec.entry
            bm.encode_line_entry(entry)
            repeat = index > 0 and entry.tx_desc == zero
            recurring += repeat
            assert (bm.config_fails(entry, build) or repeat) == spec.config_error
            if spec.config_error and not repeat:
                faults.add((entry.comp_members_minus_one > 0, entry.tx_model, entry.tap))
            elif spec.kind in ("beam", "group"):
                decimations.add(entry.decimation)
                assert entry.decimation > 1 or entry.beams_minus_one < 2
            if spec.kind == "group" and entry.comp_member == 0:
                sizes.add(entry.comp_members_minus_one + 1)
    assert decimations - {1, 2, 3, 4, 5, 8, 11, 16}
    assert recurring > 0
    if minimal:
        assert any(compound or model != "focused" or tap for compound, model, tap in faults)
    else:
        assert any(compound for compound, _, _ in faults)
        assert sizes & set(range(5, 16))


def test_schedule_keeps_the_interval_rule_except_where_drawn():
    p = phase(5, early=2)
    p.schedule(2, 1000)
    early = 0
    for before, after in zip(p.triggers, p.triggers[1:]):
        legal = max(p.specs[before["entry"]].entry.length + mr.SWITCH, mr.MIN_INTERVAL)
        if before["storm"] and after["storm"]:
            continue
        if after["sample"] - before["sample"] < legal:
            early += 1
    assert early <= 2
    assert all(b["sample"] > a["sample"] for a, b in zip(p.triggers, p.triggers[1:]))


def test_chunks_cover_every_sample_with_data():
    codes = np.zeros((bm.CHANNELS, 1000), dtype=np.int64)
    flags = np.zeros_like(codes, dtype=bool)
    codes[3, 10:20] = 5
    codes[7, 500] = -1
    flags[0, 900] = True
    runs = mr.chunks(codes, flags)
    assert runs == [(10, 20), (500, 501), (900, 901)]


# ----------------------------------------------------------------------------
# Expected descriptors
# ----------------------------------------------------------------------------

@pytest.fixture(scope="module")
def small():
    rng = np.random.default_rng(11)
    probe = mr.draw_probe(rng, "linear")
    tables, _ = mr.draw_tables(rng, probe)
    tables.dead[:] = False
    return rng, probe, tables


def group(rng, probe, tables, size, first_desc):
    members = []
    for member in range(size):
        members.append(short_entry(rng, probe, tables, tx_desc=first_desc + member,
                                   comp_members_minus_one=size - 1, comp_member=member,
                                   comp_weight=64))
    return members


def test_group_gives_one_descriptor_at_its_last_member(small):
    rng, probe, tables = small
    entries = group(rng, probe, tables, 3, 10)
    out, _ = scan_of(entries, [(0, 10), (400, 11), (800, 12)], tables)
    assert [(d.trigger, d.state, d.members) for d in out] == [(2, 2, 3)]


@pytest.mark.parametrize("place", [0, 1, 2])
def test_token_in_a_member_place_drops_the_group_once(small, place):
    rng, probe, tables = small
    entries = group(rng, probe, tables, 3, 10)
    triggers = [(400 * k, 10 + k) for k in range(3)]
    triggers[place] = (400 * place, 99)
    out, _ = scan_of(entries, triggers, tables)
    assert [(d.trigger, d.state, d.cause) for d in out] == [(2, 3, bm.DROP_COMPOUND)]


def test_line_that_breaks_a_group_follows_its_compound_drop(small):
    rng, probe, tables = small
    entries = [short_entry(rng, probe, tables, tx_desc=20)] + group(rng, probe, tables, 3, 10)
    out, _ = scan_of(entries, [(0, 20), (400, 10), (800, 11), (1200, 20)], tables)
    assert [(d.trigger, d.state, d.cause, d.index, d.members) for d in out] == [
        (0, 2, bm.DROP_NONE, 0, 1), (2, 3, bm.DROP_COMPOUND, 2, 2), (3, 2, bm.DROP_NONE, 0, 1)]


def test_group_opened_by_a_config_token_is_dropped_at_the_token(small):
    rng, probe, tables = small
    entries = [short_entry(rng, probe, tables, tx_desc=20),
               short_entry(rng, probe, tables, tx_desc=30, comp_members_minus_one=2,
                           comp_weight=64, length=4096 * 2 + 1)]
    assert bm.config_fails(entries[1], bm.Build())
    out, _ = scan_of(entries, [(0, 20), (400, 30), (800, 20)], tables)
    assert [(d.trigger, d.state, d.cause, d.index, d.members) for d in out] == [
        (0, 2, bm.DROP_NONE, 0, 1), (1, 3, bm.DROP_COMPOUND, 1, 1), (2, 2, bm.DROP_NONE, 0, 1)]


def timed_run(entries, triggers, tables):
    """Descriptors of the sequencer's timing model for the same small scan."""
    writes = bm.table_writes(tables, 1)
    for index, entry in enumerate(entries):
        writes += bm.line_writes(entry, 1, index)
    regs = bm.Registers(frame_length=len(entries), slot_stride=1 << 20, slot_count=8)
    block = bm.program(bm.register_writes(regs) + writes + [(bm.REG_SWAP, 0xF)])
    codes = np.zeros((bm.CHANNELS, triggers[-1][0] + 4000), dtype=np.int64)
    return bm.run(block, codes, np.zeros_like(codes, dtype=bool), triggers)


@pytest.mark.parametrize("cause", ["sequence", "config"])
def test_token_on_a_later_place_with_no_group_open_opens_a_group(small, cause):
    rng, probe, tables = small
    lone = short_entry(rng, probe, tables, tx_desc=21, comp_members_minus_one=1, comp_member=1,
                       comp_weight=64, valid=cause != "config")
    entries = [short_entry(rng, probe, tables, tx_desc=20), lone]
    triggers = [(0, 20), (400, 99 if cause == "sequence" else 21), (800, 20)]
    out, decisions = scan_of(entries, triggers, tables)
    assert decisions[1]["cause"] == (bm.DROP_SEQUENCE if cause == "sequence" else bm.DROP_CONFIG)

    # Place 1 of 2 closes the group it opens
    assert [(d.trigger, d.state, d.cause, d.index, d.members, d.grouped) for d in out] == [
        (0, 2, bm.DROP_NONE, 0, 1, False), (1, 3, bm.DROP_COMPOUND, 1, 2, True),
        (2, 2, bm.DROP_NONE, 0, 1, False)]
    timed = timed_run(entries, triggers, tables)
    assert [(d.index, d.state, d.cause, d.members) for d in timed] == \
        [(d.index, d.state, d.cause, d.members) for d in out]


def test_token_group_opened_at_a_later_place_is_broken_off_by_a_plain_line(small):
    rng, probe, tables = small
    lone = short_entry(rng, probe, tables, tx_desc=21, comp_members_minus_one=2, comp_member=1,
                       comp_weight=64)
    entries = [short_entry(rng, probe, tables, tx_desc=20), lone]
    triggers = [(0, 20), (400, 99), (800, 20)]
    out, _ = scan_of(entries, triggers, tables)

    # Broken off at place 1, so the descriptor holds 2 members
    assert [(d.trigger, d.state, d.cause, d.index, d.members) for d in out] == [
        (0, 2, bm.DROP_NONE, 0, 1), (1, 3, bm.DROP_COMPOUND, 1, 2), (2, 2, bm.DROP_NONE, 0, 1)]
    timed = timed_run(entries, triggers, tables)
    assert [(d.index, d.state, d.cause, d.members) for d in timed] == \
        [(d.index, d.state, d.cause, d.members) for d in out]


def test_gap_drops_its_line_with_adc(small):
    rng, probe, tables = small
    entries = [short_entry(rng, probe, tables, tx_desc=5)]
    out, _ = scan_of(entries, [(0, 5), (400, 5)], tables, gaps=[1])
    assert [(d.state, d.cause) for d in out] == [(2, bm.DROP_NONE), (3, bm.DROP_ADC)]


def test_fraction_above_the_applied_range_is_a_delay_drop(small):
    rng, probe, tables = small
    steep = short_entry(rng, probe, tables, tx_desc=5, depth_step=0x3800, length=600,
                        f_number=8)
    plain = short_entry(rng, probe, tables, tx_desc=5, length=600, f_number=8)
    result = mr.line_outcome(np.zeros((64, 5000), np.int64), np.zeros((64, 5000), bool), 0,
                             steep, tables, bm.Build())
    base = bm.line(np.zeros((64, 5000), np.int64), np.zeros((64, 5000), bool), 0, steep, tables,
                   True, True)
    assert base.frac.max() > bm.FRAC_MAX
    assert result.cause == bm.DROP_DELAY
    kept = mr.line_outcome(np.zeros((64, 5000), np.int64), np.zeros((64, 5000), bool), 0, plain,
                           tables, bm.Build())
    assert kept.cause == bm.DROP_NONE


def test_slot_end_turns_a_long_line_into_overflow(small):
    rng, probe, tables = small
    entries = [short_entry(rng, probe, tables, tx_desc=5)]
    writes = bm.table_writes(tables, 1) + bm.line_writes(entries[0], 1, 0)
    regs = bm.Registers(frame_length=1, slot_stride=16, slot_count=2)
    block = bm.program(bm.register_writes(regs) + writes + [(bm.REG_SWAP, 0xF)])
    codes = np.zeros((bm.CHANNELS, 3000), dtype=np.int64)
    values, flags, _ = bm.condition(codes, codes.astype(bool), 0, True)
    out, _ = mr.predict(lambda n: block, values, flags, [dict(sample=0, desc=5)],
                        block.registers, bm.Build(), set())
    assert (out[0].state, out[0].cause) == (3, bm.DROP_OVERFLOW)


# ----------------------------------------------------------------------------
# BUSY rejects on group places
# ----------------------------------------------------------------------------

def through_rejects(out, decisions, rejected, times):
    """Expected descriptors once the rejected triggers are known.

    The scan model decides every trigger as a line or token. A rejected
    trigger gives no descriptor of its own, and a group whose last places
    were rejected is written on its last item that was not, with that
    item's index and timestamp and the full member count.
    """
    seen = []
    first = 0
    for d in out:
        items = range(first, d.trigger + 1) if d.grouped else [d.trigger]
        first = d.trigger + 1
        kept = [t for t in items if t not in rejected]
        if not kept:
            continue
        state, cause = d.state, d.cause
        if d.grouped and len(kept) < len(items):
            state, cause = 3, bm.DROP_COMPOUND
        seen.append((decisions[kept[-1]]["index"], times[kept[-1]], state, cause, d.members))
    return seen


def test_group_closed_by_busy_rejects_stands_on_its_last_item():
    scene = rel.load_case(os.path.join(CASES, "last_token.json"))[0]
    tables = mbf_scene.bit_tables(scene)
    shots = rel.busy_group(scene, size=4, storm=2)
    timed, times = rel.zero_run(scene, shots)
    rejected = {t for d in timed if d.cause == bm.DROP_BUSY for t in d.triggers}

    # L0 L1 B B X: the group's descriptor is L1's, then the run of 2, then X
    closing = [n for n, d in enumerate(timed) if d.members == 4 and len(d.triggers) == 2
               and timed[n + 1].triggers == [d.triggers[-1] + 1, d.triggers[-1] + 2]]
    assert len(closing) == 1
    group, run = timed[closing[0]], timed[closing[0] + 1]
    last = group.triggers[-1]
    assert (group.index, group.timestamp, group.state, group.cause, group.members) == \
        (last, times[last], 3, bm.DROP_COMPOUND, 4)
    assert (run.cause, run.rejects, run.index) == (bm.DROP_BUSY, 2, last + 1)
    assert timed[closing[0] + 2].triggers == [last + 3]

    # The scan model puts that group on the second reject, so it must be
    # moved back to L1 once the rejects are known
    entries = [replace(shot.entry, tx_desc=index) for index, shot in enumerate(shots)]
    block = bm.program(mbf_gen.writes_for(entries, tables))
    regs = block.registers
    codes = np.zeros((bm.CHANNELS, times[-1] + 4096), dtype=np.int64)
    values, flags, _ = bm.condition(codes, codes.astype(bool), regs.hp_shift, regs.hp_bypass,
                                    regs.dead_channels, regs.lane_map)
    triggers = [dict(sample=t, desc=index if shot.desc is None else shot.desc)
                for index, (t, shot) in enumerate(zip(times, shots))]
    out, decisions = mr.predict(lambda n: block, values, flags, triggers, regs, bm.Build(), set())
    assert [d.trigger for d in out if d.grouped and d.members == 4][2] == last + 2
    assert through_rejects(out, decisions, rejected, times) == [
        (d.index, d.timestamp, d.state, d.cause, d.members) for d in timed
        if d.cause != bm.DROP_BUSY]


# ----------------------------------------------------------------------------
# Ring overruns
# ----------------------------------------------------------------------------

def overrun_pair(rng, probe, tables, lead_length):
    lead = short_entry(rng, probe, tables, tx_desc=5, length=lead_length)
    victim = short_entry(rng, probe, tables, tx_desc=6, length=64)
    after = short_entry(rng, probe, tables, tx_desc=7, length=64)
    return [lead, victim, after]


def test_line_fired_into_a_long_backlog_is_an_overrun_drop(small):
    rng, probe, tables = small
    entries = overrun_pair(rng, probe, tables, 3000)
    reach = mr.first_reach(entries[1], tables, bm.Build())
    assert reach is not None
    triggers = [(0, 5), (100, 6), (9000, 7)]
    out, _ = scan_of(entries, triggers, tables, aims=[1])
    assert [(d.trigger, d.state, d.cause) for d in out] == [
        (0, 2, bm.DROP_NONE), (1, 3, bm.DROP_OVERRUN), (2, 2, bm.DROP_NONE)]
    alone, _ = scan_of(entries, triggers, tables)
    assert alone[2].lanes == out[2].lanes


def test_aimed_overrun_that_the_bound_leaves_open_stops_the_draw(small):
    rng, probe, tables = small
    entries = overrun_pair(rng, probe, tables, 3000)
    ptr, _, _, active = bm.needed_pairs(entries[1], tables)
    nearest = int(ptr[0][active[0]].min())
    # Fastest first sample of the victim: lead trigger, setup, lead length
    interval = bm.SETUP_MIN + 1 + 3000 - nearest - bm.LAG_LOST - bm.COND_LATENCY
    with pytest.raises(RuntimeError, match="not certain"):
        scan_of(entries, [(0, 5), (interval, 6), (9000, 7)], tables, aims=[1])
    out, _ = scan_of(entries, [(0, 5), (interval - 1, 6), (9000, 7)], tables, aims=[1])
    assert out[1].cause == bm.DROP_OVERRUN


def test_aim_on_a_token_stops_the_draw(small):
    rng, probe, tables = small
    entries = overrun_pair(rng, probe, tables, 3000)
    with pytest.raises(RuntimeError, match="decision"):
        scan_of(entries, [(0, 5), (100, 99), (9000, 7)], tables, aims=[1])


@pytest.mark.parametrize("seed", [1, 7])
def test_each_phase_aims_one_overrun_and_drains_after_it(seed, tmp_path):
    summary, phases = mr.generate(seed, str(tmp_path))
    assert len(phases[0].edges) == 0
    assert sum(len(phase.edges) for phase in phases) == (tmp_path / "phase1" / "overrun.txt") \
        .read_text().count("O ")
    for phase in phases:
        assert len(phase.aims) == 1
        victim = min(phase.aims)
        outcome = [d for d in phase.expected if d.trigger == victim
                   or (d.grouped and d.trigger - d.members < victim <= d.trigger)]
        assert len(outcome) == 1 and outcome[0].state == 3
        expected = bm.DROP_COMPOUND if outcome[0].grouped else bm.DROP_OVERRUN
        assert outcome[0].cause == expected
        assert phase.triggers[victim - 1]["sample"] < phase.triggers[victim]["sample"]

        # An edge line fires after the same lead in the second frame
        for edge in phase.edges:
            lead = phase.specs[phase.triggers[edge - 1]["entry"]].entry
            fastest = mr.fastest_end(lead, phase.tables[1], phase.build) + 1
            interval = phase.triggers[edge]["sample"] - phase.triggers[edge - 1]["sample"]
            lag = fastest - interval - phase.overrun["reach"]
            assert bm.LAG_LOST - mr.EDGE_SPREAD <= lag <= bm.LAG_LOST
            assert phase.triggers[edge]["entry"] == phase.overrun["victim"]

        # The line after the victim waits until its backlog fits the ring again
        if victim + 1 < len(phase.triggers):
            following = phase.triggers[victim + 1]
            spec = phase.specs[following["entry"]]
            first, _, _ = mr.pointer_span(spec.entry, phase.tables[1], phase.build)
            lag = phase.front_end[victim] - following["sample"] - first
            assert lag <= mr.RING_SAMPLES - mr.RING_MARGIN


def test_delay_fault_wins_over_an_earlier_overrun(small):
    rng, probe, tables = small
    steep = short_entry(rng, probe, tables, tx_desc=5, depth_step=0x3800, length=600,
                        f_number=8)
    plain = short_entry(rng, probe, tables, tx_desc=5, length=600, f_number=8)
    values = np.zeros((64, 5000), np.int64)
    flags = np.zeros((64, 5000), bool)

    def first_lost(entry):
        _, _, _, active = bm.needed_pairs(entry, tables)
        assert active[0].any()
        late = np.zeros(active.shape, dtype=bool)
        late[0] = active[0]
        return late

    result = mr.line_outcome(values, flags, 0, steep, tables, bm.Build(), first_lost(steep))
    assert result.cause == bm.DROP_DELAY and result.cause_sample > 0
    result = mr.line_outcome(values, flags, 0, plain, tables, bm.Build(), first_lost(plain))
    assert (result.cause, result.cause_sample) == (bm.DROP_OVERRUN, 0)
    assert mr.first_reach(steep, tables, bm.Build()) is None


def test_slot_end_of_a_group_is_a_compound_drop(small):
    rng, probe, tables = small
    entries = group(rng, probe, tables, 2, 10)
    writes = bm.table_writes(tables, 1)
    for index, entry in enumerate(entries):
        writes += bm.line_writes(entry, 1, index)
    regs = bm.Registers(frame_length=2, slot_stride=16, slot_count=2)
    block = bm.program(bm.register_writes(regs) + writes + [(bm.REG_SWAP, 0xF)])
    codes = np.zeros((bm.CHANNELS, 3000), dtype=np.int64)
    values, flags, _ = bm.condition(codes, codes.astype(bool), 0, True)
    out, _ = mr.predict(lambda n: block, values, flags,
                        [dict(sample=0, desc=10), dict(sample=400, desc=11)],
                        block.registers, bm.Build(), set())
    assert [(d.trigger, d.state, d.cause) for d in out] == [(1, 3, bm.DROP_COMPOUND)]
