#!/usr/bin/env python3
# ============================================================================
# report.py : layout and equivalence figures of one unit
# ============================================================================

import argparse
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

LINE_RULES = (
    (re.compile(r"^slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^(cells|macros|nets|unrouted|drc|router_drc_lines) (\d+)$"), "count"),
    (re.compile(r"^(area|utilization) (\d+(?:\.\d+)?)$"), "figure"),
    (re.compile(r"^routed (yes|no)$"), "routed"),
)

REQUIRED = [
    "cells", "macros", "area", "utilization", "nets", "unrouted", "routed", "router_drc_lines", "drc"
]


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for pattern, kind in LINE_RULES:
            match = pattern.match(line)
            if not match:
                continue
            if kind == "slack":
                figures[("slack", match[1], match[2])] = float(match[3])
            elif kind == "count":
                figures[match[1]] = int(match[2])
            elif kind == "figure":
                figures[match[1]] = float(match[2])
            else:
                figures["routed"] = match[1]
            break
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")

    missing = [name for name in REQUIRED if name not in figures]
    missing += [
        f"slack {corner} {check}"
        for corner in CORNERS
        for check in CHECKS
        if ("slack", corner, check) not in figures
    ]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    return figures


def read_equivalence(folder):
    path = folder / "exit_code"
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: unparsed line: {text}")
    code = int(text)
    meaning = {
        0: "equivalent",
        1: "not equivalent",
        2: "no answer",
        3: "netlist refused",
        4: "job or reference refused",
        5: "checker could not run",
    }
    return code, meaning.get(code, f"exit {code}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit_dir", type=pathlib.Path)
    args = parser.parse_args()

    unit_dir = args.unit_dir
    unit = unit_dir.name
    misses = []
    lines = [f"{'unit':<24} {unit}"]

    try:
        channels_path = unit_dir / "channels"
        if not channels_path.is_file():
            raise ReportError(f"missing report {channels_path}")
        channels = channels_path.read_text().strip()
        if not channels.isdigit():
            raise ReportError(f"{channels_path}: unparsed line: {channels}")
        signoff = read_signoff(unit_dir / "reports" / "ihp-sg13g2" / unit / "base" / "6_signoff.rpt")
        equiv_code, equiv_text = read_equivalence(unit_dir / "equiv")
    except ReportError as error:
        print(f"{unit}: {error}", file=sys.stderr)
        return 1

    lines.append(f"{'channels':<24} {channels}")
    lines.append(f"{'cells':<24} {signoff['cells']} ({signoff['macros']} macros)")
    lines.append(f"{'area um2':<24} {signoff['area']:.0f}")
    lines.append(f"{'utilization %':<24} {signoff['utilization']:.1f}")
    for corner in CORNERS:
        for check in CHECKS:
            slack = signoff[("slack", corner, check)]
            lines.append(f"{f'{check} slack {corner} ns':<24} {slack:.3f}")
            if slack < 0:
                misses.append(f"negative {check} slack at the {corner} corner ({slack:.3f} ns)")
    lines.append(f"{'nets':<24} {signoff['nets']} ({signoff['unrouted']} unrouted)")
    lines.append(f"{'drc':<24} {signoff['drc']}")
    lines.append(f"{'equivalence':<24} {equiv_text}")

    if signoff["unrouted"] != 0 or signoff["routed"] != "yes":
        misses.append(f"{signoff['unrouted']} nets unrouted")
    if signoff["drc"] != 0:
        misses.append(f"{signoff['drc']} DRC violations")
    if signoff["router_drc_lines"] != 0:
        misses.append("the router's last pass left DRC violations")
    if equiv_code != 0:
        misses.append(f"equivalence: {equiv_text}")

    lines.append(f"{'result':<24} {'pass' if not misses else 'fail'}")
    lines += [f"{'miss':<24} {miss}" for miss in misses]
    text = "\n".join(lines) + "\n"
    (unit_dir / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
