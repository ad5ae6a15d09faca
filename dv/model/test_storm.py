# ============================================================================
# test_storm.py : trigger record of BUSY runs and trigger storms
# ============================================================================

import os
from dataclasses import replace

import pytest

import mbf_bitmodel as bm
import mbf_release as rel

CASES = os.path.join(os.path.dirname(__file__), "..", "tests", "cases", "release")
BUSY = bm.DROP_BUSY


@pytest.fixture(scope="module")
def scene():
    return rel.load_case(os.path.join(CASES, "last_token.json"))[0]


def busy_runs(descriptors):
    return [(n, d) for n, d in enumerate(descriptors) if d.cause == BUSY]


# ----------------------------------------------------------------------------
# Every trigger in exactly one descriptor
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("plan, options", [
    ("bursts", dict(spacing=2, full=True)),
    ("tag_storm", {}),
    ("tag_storm", dict(token=True)),
    ("tag_storm", dict(storm=10, stall=False, spacing=8)),
])
def test_record_holds_every_trigger_once(scene, plan, options):
    shots = rel.PLANS[plan](scene, **options)
    descriptors, times = rel.zero_run(scene, shots)
    assert bm.record_problems(descriptors, len(times)) == []
    assert sum(len(d.triggers) for d in descriptors) == len(times)


def test_record_finds_a_lost_and_a_doubled_trigger():
    line = bm.Descriptor(0, 0, 2, bm.DROP_NONE, triggers=[0])
    run = bm.Descriptor(0, 1, 3, BUSY, rejects=2, triggers=[1, 2])
    assert bm.record_problems([line, run], 3) == []
    assert bm.record_problems([line, replace(run, rejects=1, triggers=[1])], 3)
    assert bm.record_problems([line, run, replace(line, triggers=[2])], 3)
    assert bm.record_problems([replace(line, triggers=[3]), run, line], 4)


def test_queued_run_follows_its_line(scene):
    # A burst against a full queue: each run follows the newest queued line,
    # and its triggers come right after that line's trigger.
    descriptors, _ = rel.zero_run(scene, rel.bursts(scene, spacing=2, full=True))
    runs = busy_runs(descriptors)
    assert runs
    for n, run in runs:
        owner = descriptors[n - 1]
        assert owner.cause != BUSY
        assert run.triggers[0] == max(owner.triggers) + 1
        assert run.triggers == list(range(run.triggers[0], run.triggers[0] + run.rejects))


# ----------------------------------------------------------------------------
# The sequencer's own run
# ----------------------------------------------------------------------------

def test_own_run_goes_ahead_of_the_next_line(scene):
    shots = rel.tag_storm(scene, storm=100)
    descriptors, times = rel.zero_run(scene, shots)
    runs = busy_runs(descriptors)
    assert len(runs) == 1
    n, run = runs[0]
    first = bm.LINE_TAGS
    assert run.rejects == 100 and run.triggers == list(range(first, first + 100))
    assert run.index == first and run.timestamp == times[first]
    assert descriptors[n - 1].triggers == [first - 1]
    assert descriptors[n + 1].triggers == [first + 100]
    assert all(d.state == 2 for d in descriptors if d.cause != BUSY)


def test_own_run_goes_ahead_of_a_token(scene):
    descriptors, _ = rel.zero_run(scene, rel.tag_storm(scene, storm=20, token=True))
    n, run = busy_runs(descriptors)[0]
    assert run.rejects == 20
    assert descriptors[n + 1].cause == bm.DROP_SEQUENCE


def test_storm_with_free_tags_is_counted_by_queued_lines(scene):
    # A short storm with the bus running, 8 cycles apart so that the intake
    # never overflows: the queue takes lines and every other trigger is
    # counted in the newest queued line.
    shots = rel.tag_storm(scene, storm=10, stall=False, spacing=8)
    descriptors, _ = rel.zero_run(scene, shots)
    runs = busy_runs(descriptors)
    assert runs and all(descriptors[n - 1].cause != BUSY for n, _ in runs)
    storm = range(bm.LINE_TAGS, bm.LINE_TAGS + 10)
    lines = [d for d in descriptors if d.cause != BUSY and d.triggers[0] in storm]
    assert len(lines) >= bm.FIRING_QUEUE
    assert sum(d.rejects for _, d in runs) + len(lines) == 10


def test_storm_at_one_cycle_meets_setup_reads(scene):
    # One trigger per cycle while lines are set up: the cycle of the setup
    # reads is left open, so which triggers find the intake full is too.
    with pytest.raises(bm.Undecided, match="intake"):
        rel.zero_run(scene, rel.tag_storm(scene, storm=100, stall=False))


def test_tag_outcome_near_the_bound_is_undecided(scene):
    # The storm starts while the last line may still hold its place in the
    # queue or the bus may have freed a tag: the model refuses to guess.
    shots = rel.tag_storm(scene, storm=10)
    shots[bm.LINE_TAGS].gap = 200
    with pytest.raises(bm.Undecided):
        rel.zero_run(scene, shots)


def test_run_item_is_queued_once_a_tag_is_free(scene):
    # No trigger after the storm: the run item is still queued once the bus
    # frees a tag, and is the last descriptor.
    shots = rel.tag_storm(scene, storm=10)[:bm.LINE_TAGS + 10]
    descriptors, _ = rel.zero_run(scene, shots)
    assert descriptors[-1].cause == BUSY and descriptors[-1].rejects == 10
    assert bm.record_problems(descriptors, len(shots)) == []
