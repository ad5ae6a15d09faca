#!/usr/bin/env python3
# ============================================================================
# mbf_gen.py : testbench stimulus and expected lines from a scene
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

import mbf_bitmodel as bm
import mbf_scene

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

PROGRAM_FILE   = "program.txt"
TRIGGER_FILE   = "triggers.txt"
EXPECT_FILE    = "expect.txt"
MANIFEST_FILE  = "manifest.json"
FLAGS_FILE     = "flags.txt"
TABLE_BANK     = 1            # shadow bank of every table after reset
RING_BASE      = 0x10000000
DESC_BASE      = 0x0F000000
SLACK          = 256          # samples between the last needed sample and the next trigger


def parse_groups(text, count):
    """Group list from "all", "3" or "2-5,8"."""
    if text == "all":
        return list(range(count))
    groups = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        groups += range(int(first), int(last or first) + 1)
    return sorted(set(groups))


# ----------------------------------------------------------------------------
# Programming
# ----------------------------------------------------------------------------

def entries(scene):
    """Line-table entry of every firing, tx_desc equal to the entry index."""
    result = []
    for index, firing in enumerate(scene.firings):
        entry = mbf_scene.bit_entry(scene, firing)
        entry.tx_desc = index
        result.append(entry)
    return result


def slot_bytes(entry):
    lanes = 2 if entry.tap else entry.beams_minus_one + 1
    samples = entry.length if entry.tap else -(-entry.length // entry.decimation)
    return 256 * -(-(4 * lanes * samples) // 256)


def writes_for(line_entries, tables, hp_shift=None, slots=None):
    if len(line_entries) > bm.LINE_ENTRIES:
        raise ValueError("more firings than line-table entries")
    registers = bm.Registers(
        hp_shift=hp_shift or 0, hp_bypass=hp_shift is None, frame_length=len(line_entries),
        ring_base=RING_BASE, slot_stride=max(slot_bytes(e) for e in line_entries),
        slot_count=slots or len(line_entries), desc_base=DESC_BASE)
    writes = bm.register_writes(registers)
    writes += bm.table_writes(tables, TABLE_BANK)
    for index, entry in enumerate(line_entries):
        writes += bm.line_writes(entry, TABLE_BANK, index)
    writes.append((bm.REG_SWAP, 0xF))
    writes.append((bm.REG_CTRL, 1))
    return writes


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def schedule(scene, line_entries, tables):
    """Trigger sample of every firing, the first at 0."""
    times = [0]
    for entry in line_entries[:-1]:
        ptr, _ = bm.delay_engine(entry, tables)
        needed = int(ptr.max()) + bm.WINDOW_DEPTH + SLACK
        times.append(times[-1] + max(scene.record, needed, entry.length + 16))
    return times


def stream(scene, echo_list, times, tail):
    """ADC lanes of the whole run, zero outside the echo files."""
    total = times[-1] + tail
    codes = np.zeros((bm.CHANNELS, total), dtype=np.int64)
    flags = np.zeros((bm.CHANNELS, total), dtype=bool)
    for number, (firing, echo) in enumerate(zip(scene.firings, echo_list)):
        data, over = echo.channels(firing.aperture_start)
        end = times[number + 1] if number + 1 < len(times) else total
        count = min(data.shape[1], end - times[number])
        codes[:, times[number]:times[number] + count] = data[:, :count]
        flags[:, times[number]:times[number] + count] = over[:, :count]
    return codes, flags


def write_echo(path, codes, overrange):
    bm.write_lane_words(path, codes, overrange)


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def generate(scene_path, out, groups="all", hp_shift=None, slots=None, build=None):
    scene = mbf_scene.load(scene_path)
    chosen = parse_groups(groups, max(f.group for f in scene.firings) + 1)
    scene = mbf_scene.select(scene, chosen)
    build = build or bm.Build()
    os.makedirs(out, exist_ok=True)

    tables = mbf_scene.bit_tables(scene)
    line_entries = entries(scene)
    writes = writes_for(line_entries, tables, hp_shift, slots)
    block = bm.program(writes)
    if block.refused:
        raise RuntimeError(f"the block refuses {len(block.refused)} writes of the program")

    echo_list = mbf_scene.echoes(scene)
    times = schedule(scene, line_entries, tables)
    last_ptr, _ = bm.delay_engine(line_entries[-1], tables)
    tail = max(scene.record, int(last_ptr.max()) + bm.WINDOW_DEPTH + SLACK)
    codes, flags = stream(scene, echo_list, times, tail)
    triggers = [(t, e.tx_desc) for t, e in zip(times, line_entries)]
    descriptors = bm.run(block, codes, flags, triggers, build)

    # Files for the testbench
    with open(os.path.join(out, PROGRAM_FILE), "w") as handle:
        for address, data in writes:
            handle.write(f"W {address:05x} {data:08x}\n")
    names = []
    with open(os.path.join(out, TRIGGER_FILE), "w") as handle:
        for number, ((time, descriptor), firing, echo) in enumerate(
                zip(triggers, scene.firings, echo_list)):
            name = f"echo_{number:03d}.hex"
            data, over = echo.channels(firing.aperture_start)
            write_echo(os.path.join(out, name), data, over)
            handle.write(f"T {time} {descriptor} {name}\n")
            names.append(name)
    bm.write_expected(descriptors, os.path.join(out, EXPECT_FILE))
    with open(os.path.join(out, FLAGS_FILE), "w") as handle:
        for n, d in enumerate(descriptors):
            handle.write(f"F {n} {d.overrange} {d.flags}\n")

    # Descriptor to scan lines, for the image check
    firing_of = {index: firing for index, firing in enumerate(scene.firings)}
    manifest = dict(scene=os.path.abspath(scene_path), groups=chosen, triggers=len(triggers),
                    hp_shift=hp_shift, build=vars(build), descriptors=[])
    for d in descriptors:
        firing = firing_of[d.index]
        manifest["descriptors"].append(dict(index=d.index, group=firing.group,
                                            beams=len(firing.beams), state=d.state,
                                            cause=d.cause, samples=d.samples))
    with open(os.path.join(out, MANIFEST_FILE), "w") as handle:
        json.dump(manifest, handle, indent=1)
    return scene, descriptors, manifest


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write testbench stimulus for a scene.")
    parser.add_argument("scene")
    parser.add_argument("--groups", default="all",
                        help='firing groups to fire, "all" or a list such as 2-4,7')
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--hp-shift", type=int, help="DC high-pass shift, bypassed when absent")
    parser.add_argument("--slots", type=int, help="frame-ring slots, one per line by default")
    parser.add_argument("--minimal", action="store_true",
                        help="build without compounding, tap and wave transmit")
    parser.add_argument("--no-accept", action="store_true",
                        help="leave out the acceptance-angle cutoff of accept_cos")
    args = parser.parse_args(argv)

    with open(args.scene) as handle:
        if "release" in json.load(handle):
            import mbf_release
            build = bm.Build(False, False, False) if args.minimal else None
            shots, descriptors = mbf_release.generate(args.scene, args.out, build)
            complete = sum(d.state == 2 for d in descriptors)
            print(f"GEN {os.path.basename(args.scene)} triggers={len(shots)} "
                  f"descriptors={len(descriptors)} complete={complete} out={args.out}")
            return 0

    build = bm.Build(False, False, False) if args.minimal else bm.Build()
    build.accept_cutoff = not args.no_accept
    scene, descriptors, manifest = generate(args.scene, args.out, args.groups, args.hp_shift,
                                            args.slots, build)
    complete = sum(d.state == 2 for d in descriptors)
    print(f"GEN {scene.name} triggers={manifest['triggers']} descriptors={len(descriptors)} "
          f"complete={complete} out={args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
