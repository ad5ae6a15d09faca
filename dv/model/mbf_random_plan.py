#!/usr/bin/env python3
# ============================================================================
# mbf_random_plan.py : random-scan folders from a release plan
# ============================================================================

import argparse
import os
import sys
from dataclasses import replace

import numpy as np

import mbf_bitmodel as bm
import mbf_gen
import mbf_random as mr
import mbf_release as rel
import mbf_scene

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

TAIL     = 4096               # samples from the last trigger to the end of a phase
AXI      = dict(latency=0, jitter=0, ready_low=0, stress=0)

# ----------------------------------------------------------------------------
# Phase
# ----------------------------------------------------------------------------


def plan_scan(path):
    """Program, triggers and the scan predictor's descriptors of a release plan.

    The ADC lanes stay at zero. A trigger that the timing model counts in a
    BUSY run is marked as a storm trigger, which the scoreboard needs before
    it takes the trigger into a run.
    """
    scene, release = rel.load_case(path)
    plan = dict(release)
    shots = rel.PLANS[plan.pop("plan")](scene, **plan)
    tables = mbf_scene.bit_tables(scene)
    entries = [replace(shot.entry, tx_desc=index) for index, shot in enumerate(shots)]
    writes = mbf_gen.writes_for(entries, tables)
    block = bm.program(writes)
    times = rel.schedule(shots, tables)
    total = times[-1] + TAIL

    codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
    timed = bm.run(block, codes, np.zeros_like(codes, dtype=bool),
                   [(t, e.tx_desc if s.desc is None else s.desc)
                    for t, e, s in zip(times, entries, shots)])
    rejected = {t for d in timed if d.cause == bm.DROP_BUSY for t in d.triggers}

    triggers = [dict(sample=t, desc=e.tx_desc if s.desc is None else s.desc,
                     storm=number in rejected)
                for number, (t, e, s) in enumerate(zip(times, entries, shots))]
    regs = block.registers
    values, flags, _ = bm.condition(codes, np.zeros_like(codes, dtype=bool), regs.hp_shift,
                                    regs.hp_bypass, regs.dead_channels, regs.lane_map,
                                    keep_mean=False)
    expected, decisions = mr.predict(lambda n: block, values, flags, triggers, regs,
                                     bm.Build(), set())
    return writes, triggers, decisions, expected, total


def write_phase(folder, writes, triggers, decisions, expected, total, reset_at=None):
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "program.txt"), "w") as handle:
        for address, data in writes:
            handle.write(f"W {address:05x} {data:08x}\n")
    with open(os.path.join(folder, "schedule.txt"), "w") as handle:
        for trig, d in zip(triggers, decisions):
            handle.write(f"T {trig['sample']} {trig['desc']} {int(trig['storm'])} {d['index']} "
                         f"{int(d['line'])} {d['length']}\n")
        if reset_at is not None:
            handle.write(f"X {reset_at} 2\n")
        handle.write(f"Z {total}\n")
    with open(os.path.join(folder, "axi.txt"), "w") as handle:
        for key, value in AXI.items():
            handle.write(f"{key} {value}\n")
    for name in ("covers.txt", "overrun.txt"):
        open(os.path.join(folder, name), "w").close()
    mr.write_expected(os.path.join(folder, "expect.txt"), expected)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a release plan as a random scan.")
    parser.add_argument("case", help="release case (JSON)")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    writes, triggers, decisions, expected, total = plan_scan(args.case)

    # Phase 0 ends with a reset once idle, so phase 1 starts its numbering
    # afresh. Descriptors owed at that reset are not checked, which leaves
    # the full check to phase 1.
    write_phase(os.path.join(args.out, "phase0"), writes, triggers, decisions, expected,
                total + 1, reset_at=total)
    write_phase(os.path.join(args.out, "phase1"), writes, triggers, decisions, expected, total)
    rejected = sum(t["storm"] for t in triggers)
    print(f"PLAN {os.path.basename(args.case)} triggers={len(triggers)} rejected={rejected} "
          f"descriptors={len(expected)} out={args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
