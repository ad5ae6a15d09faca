#!/usr/bin/env python3
# ============================================================================
# report.py : layout and equivalence figures of the units
# ============================================================================

import argparse
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")

# 64 MHz on the port clock and on the virtual clock of the budgets between
# units
CLOCKS = ("clk", "clk_unit")
CLOCK_PERIOD_NS = 15.625

# Ports without a minimum or maximum delay, register clock pins that no clock
# reaches, endpoints without a check, and exceptions, clock groups, disabled
# arcs or case values in the constraints at sign-off
CONSTRAINT_COUNTS = (
    "inputs_without_delay", "outputs_without_delay", "unclocked_pins",
    "unconstrained_endpoints", "exceptions",
)

LINE_RULES = (
    (re.compile(r"^slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)$"), "slack"),
    (re.compile(r"^groups (\w+) (setup|hold) (\d+)$"), "groups"),
    (re.compile(r"^worst (setup|hold) (-?\d+(?:\.\d+)?)$"), "worst"),
    (re.compile(r"^(cells|macros|nets|unrouted|drc|router_drc_lines) (\d+)$"), "count"),
    (re.compile(rf"^({'|'.join(CONSTRAINT_COUNTS)}) (\d+)$"), "count"),
    (re.compile(r"^period (\w+) (\d+(?:\.\d+)?)$"), "period"),
    (re.compile(r"^(area|utilization) (\d+(?:\.\d+)?)$"), "figure"),
    (re.compile(r"^routed (yes|no)$"), "routed"),
    (re.compile(r"^latency (\w+) (-?\d+(?:\.\d+)?) (-?\d+(?:\.\d+)?)$"), "latency"),
)

REQUIRED = [
    "cells", "macros", "area", "utilization", "nets", "unrouted", "routed", "router_drc_lines", "drc",
    *CONSTRAINT_COUNTS,
]

EQUIVALENCE = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job or reference refused",
    5: "checker could not run",
}

# Units laid out as one lane rather than at a channel count
SCOPE_TEXT = {"mbf_rot_lane": "one pair"}

KEY_WIDTH = 24

# Rounding of the timer's three decimals
SLACK_TOLERANCE = 0.0015
PERIOD_TOLERANCE = 0.0005


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


# Lines of a kept timing report of one corner and check
PATH_GROUP_RE = re.compile(r"^Path Group: \S+")
PATH_SLACK_RE = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)")


def read_paths(path, corner, check, figures):
    """Worst paths of one corner and check, as signoff.tcl keeps them: one path
    a group, each with one slack line, the least of which is the figure."""
    groups = 0
    slacks = []
    violated = 0
    for line in read_text(path).splitlines():
        if PATH_GROUP_RE.match(line):
            groups += 1
        match = PATH_SLACK_RE.match(line)
        if match:
            slacks.append(float(match[1]))
            violated += match[2] == "VIOLATED"
    if groups == 0 or groups != len(slacks):
        raise ReportError(f"{path}: {groups} path groups but {len(slacks)} slack lines")
    if groups != figures[("groups", corner, check)]:
        raise ReportError(f"{path}: {groups} path groups, the sign-off read "
                          f"{figures[('groups', corner, check)]}")
    if abs(min(slacks) - figures[("slack", corner, check)]) > SLACK_TOLERANCE:
        raise ReportError(f"{path}: least slack {min(slacks):.3f} ns, the sign-off read "
                          f"{figures[('slack', corner, check)]:.3f} ns")
    # A slack under 0.0005 ns prints as -0.000, so the timer's own verdict
    # is kept beside the figure
    figures[("violated", corner, check)] = violated


def read_signoff(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        for pattern, kind in LINE_RULES:
            match = pattern.match(line)
            if not match:
                continue
            size = len(figures)
            if kind == "slack":
                figures[("slack", match[1], match[2])] = float(match[3])
            elif kind == "groups":
                figures[("groups", match[1], match[2])] = int(match[3])
            elif kind == "worst":
                figures[("worst", match[1])] = float(match[2])
            elif kind == "count":
                figures[match[1]] = int(match[2])
            elif kind == "figure":
                figures[match[1]] = float(match[2])
            elif kind == "latency":
                figures[("latency", match[1])] = (float(match[2]), float(match[3]))
            elif kind == "period":
                figures[("period", match[1])] = float(match[2])
            else:
                figures["routed"] = match[1]
            if len(figures) == size:
                raise ReportError(f"{path}:{number}: repeated line: {line}")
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
    missing += [
        f"groups {corner} {check}"
        for corner in CORNERS
        for check in CHECKS
        if figures.get(("groups", corner, check), 0) == 0
    ]
    missing += [f"worst {check}" for check in CHECKS if ("worst", check) not in figures]
    missing += [f"latency {corner}" for corner in CORNERS if ("latency", corner) not in figures]
    missing += [f"period {clock}" for clock in CLOCKS if ("period", clock) not in figures]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")

    # Each corner figure must be the least slack of its kept report, over
    # every path group in it
    for corner in CORNERS:
        for check in CHECKS:
            read_paths(path.parent / f"6_signoff_{check}_{corner}.rpt", corner, check, figures)

    # The least corner figure must be the timer's worst slack over every
    # group and corner, or a path group was not read
    for check in CHECKS:
        least = min(figures[("slack", corner, check)] for corner in CORNERS)
        worst = figures[("worst", check)]
        if abs(least - worst) > SLACK_TOLERANCE:
            raise ReportError(
                f"{path}: worst {check} slack {worst:.3f} ns is not the least corner figure "
                f"{least:.3f} ns"
            )
    return figures


def read_equivalence(folder, unit):
    path = folder / "exit_code"
    text = read_text(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: unparsed line: {text}")
    code = int(text)
    return code, EQUIVALENCE.get(code, f"exit {code}"), read_parts(folder, unit, code)


def read_parts(folder, unit, code):
    """Result of each part of a unit proved in parts, which must agree with the
    code of the unit: the first part that did not pass sets it. The unit's own
    part, with the kept modules as boxes, and at least one module must be
    there, each once."""
    path = folder / "jobs.txt"
    if not path.exists():
        return []
    parts = []
    for number, line in enumerate(read_text(path).splitlines(), 1):
        match = re.fullmatch(r"(\w+) (\d+)", line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if match[1] in (name for name, _ in parts):
            raise ReportError(f"{path}:{number}: repeated line: {line}")
        parts.append((match[1], int(match[2])))
    names = [name for name, _ in parts]
    if unit not in names or len(names) < 2:
        raise ReportError(f"{path}: missing sections: {unit} and its kept modules")
    first = next((part_code for _, part_code in parts if part_code != 0), 0)
    if first != code:
        raise ReportError(f"{path}: the parts give exit {first}, the unit exit {code}")
    return [(name, EQUIVALENCE.get(part_code, f"exit {part_code}")) for name, part_code in parts]


def read_run(unit_dir):
    """Channel count, commit, tree state, wall time and peak memory of a run."""
    run = {}

    channels_path = unit_dir / "channels"
    channels = read_text(channels_path).strip()
    if not channels.isdigit():
        raise ReportError(f"{channels_path}: unparsed line: {channels}")
    run["channels"] = channels

    commit_path = unit_dir / "commit"
    commit = read_text(commit_path).strip()
    if not re.fullmatch(r"[0-9a-f]{40}", commit):
        raise ReportError(f"{commit_path}: unparsed line: {commit}")
    run["commit"] = commit

    tree_path = unit_dir / "tree"
    tree = read_text(tree_path).strip()
    if tree not in ("clean", "modified"):
        raise ReportError(f"{tree_path}: unparsed line: {tree}")
    run["tree"] = tree

    # The timer writes a line of its own ahead of the figures when the steps fail
    usage_path = unit_dir / "usage.txt"
    for number, line in enumerate(read_text(usage_path).splitlines(), 1):
        match = re.fullmatch(r"(wall_s|peak_kb) (\d+(?:\.\d+)?)", line.strip())
        if match:
            run[match[1]] = float(match[2])
        elif not line.startswith(("Command exited with non-zero status", "Command terminated by signal")):
            raise ReportError(f"{usage_path}:{number}: unparsed line: {line}")
    for name in ("wall_s", "peak_kb"):
        if name not in run:
            raise ReportError(f"{usage_path}: missing sections: {name}")
    return run


def key(name):
    return f"{name:<{KEY_WIDTH}}"


def summarize(unit_dir, steps_status):
    unit = unit_dir.name
    lines = [f"{key('unit')} {unit}"]
    misses = []

    try:
        run = read_run(unit_dir)
        lines.append(f"{key('channels')} {run['channels']}")
        lines.append(f"{key('commit')} {run['commit']}")
        lines.append(f"{key('tree')} {run['tree']}")
        lines.append(f"{key('wall time s')} {run['wall_s']:.0f}")
        lines.append(f"{key('peak memory MB')} {run['peak_kb'] / 1024:.0f}")
        if steps_status != 0:
            raise ReportError(f"synthesis, layout or equivalence stopped with exit {steps_status}")
        signoff = read_signoff(unit_dir / "reports" / "ihp-sg13g2" / unit / "base" / "6_signoff.rpt")
        equiv_code, equiv_text, equiv_parts = read_equivalence(unit_dir / "equiv", unit)
    except ReportError as error:
        print(f"{unit}: {error}", file=sys.stderr)
        lines.append(f"{key('result')} fail")
        lines.append(f"{key('miss')} {error}")
        (unit_dir / "summary.txt").write_text("\n".join(lines) + "\n")
        return 1

    lines.append(f"{key('cells')} {signoff['cells']} ({signoff['macros']} macros)")
    lines.append(f"{key('area um2')} {signoff['area']:.0f}")
    lines.append(f"{key('utilization %')} {signoff['utilization']:.1f}")
    for corner in CORNERS:
        for check in CHECKS:
            slack = signoff[("slack", corner, check)]
            lines.append(f"{key(f'{check} slack {corner} ns')} {slack:.3f}")
            if slack < 0 or signoff[("violated", corner, check)]:
                misses.append(f"negative {check} slack at the {corner} corner ({slack:.3f} ns)")
    for corner in CORNERS:
        early, late = signoff[("latency", corner)]
        lines.append(f"{key(f'clock latency {corner} ns')} {early:.3f} to {late:.3f}")
    periods = {name[1]: value for name, value in signoff.items()
               if isinstance(name, tuple) and name[0] == "period"}
    lines += [f"{key(f'period {clock} ns')} {period:.3f}" for clock, period in periods.items()]
    lines.append(f"{key('ports without delay')} {signoff['inputs_without_delay']} inputs, "
                 f"{signoff['outputs_without_delay']} outputs")
    lines.append(f"{key('unclocked pins')} {signoff['unclocked_pins']}")
    lines.append(f"{key('unconstrained endpoints')} {signoff['unconstrained_endpoints']}")
    lines.append(f"{key('exceptions')} {signoff['exceptions']}")
    lines.append(f"{key('nets')} {signoff['nets']} ({signoff['unrouted']} unrouted)")
    lines.append(f"{key('drc')} {signoff['drc']}")
    lines.append(f"{key('equivalence')} {equiv_text}")
    lines += [f"{key('equivalence part')} {name} {text}" for name, text in equiv_parts]

    if signoff["unrouted"] != 0:
        misses.append(f"{signoff['unrouted']} nets unrouted")
    if signoff["routed"] != "yes":
        misses.append("the router does not find the design routed")
    if signoff["drc"] != 0:
        misses.append(f"{signoff['drc']} DRC violations")
    if signoff["router_drc_lines"] != 0:
        misses.append("the router's last pass left DRC violations")
    if equiv_code != 0:
        misses.append(f"equivalence: {equiv_text}")
    for clock, period in periods.items():
        if abs(period - CLOCK_PERIOD_NS) > PERIOD_TOLERANCE:
            misses.append(f"{clock} has a period of {period:.3f} ns, not {CLOCK_PERIOD_NS:.3f} ns")
    if signoff["inputs_without_delay"] or signoff["outputs_without_delay"]:
        misses.append(f"{signoff['inputs_without_delay']} inputs and {signoff['outputs_without_delay']} "
                      f"outputs lack a minimum or maximum delay")
    if signoff["unclocked_pins"]:
        misses.append(f"{signoff['unclocked_pins']} register clock pins unclocked")
    if signoff["unconstrained_endpoints"]:
        misses.append(f"{signoff['unconstrained_endpoints']} endpoints unconstrained")
    if signoff["exceptions"]:
        misses.append(f"{signoff['exceptions']} timing exceptions in the constraints")

    lines.append(f"{key('result')} {'pass' if not misses else 'fail'}")
    lines += [f"{key('miss')} {miss}" for miss in misses]
    text = "\n".join(lines) + "\n"
    (unit_dir / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if misses else 0


# ----------------------------------------------------------------------------
# Rows of the results tables
# ----------------------------------------------------------------------------
SUMMARY_RUN = ("unit", "channels", "commit", "tree", "wall time s", "peak memory MB", "result")
SUMMARY_FIGURES = (
    "cells", "area um2", "utilization %", "nets", "drc", "equivalence",
    "setup slack slow ns", "hold slack slow ns", "setup slack fast ns", "hold slack fast ns",
)


def read_summary(unit_dir):
    path = unit_dir / "summary.txt"
    summary = {"miss": []}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        name, value = line[:KEY_WIDTH].strip(), line[KEY_WIDTH:].strip()
        if not name or not value:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if name in ("miss", "equivalence part"):
            summary.setdefault(name, []).append(value)
        else:
            summary[name] = value
    missing = [name for name in SUMMARY_RUN if name not in summary]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    if "cells" not in summary:
        raise ReportError(f"{path}: no figures, the run stopped: {'; '.join(summary['miss'])}")
    missing = [name for name in SUMMARY_FIGURES if name not in summary]
    if missing:
        raise ReportError(f"{path}: missing sections: {', '.join(missing)}")
    return summary


def number(text):
    return f"{int(text):,}"


def result_rows(unit_dirs):
    rows = []
    for unit_dir in unit_dirs:
        summary = read_summary(unit_dir)
        unit = summary["unit"]
        cells = re.fullmatch(r"(\d+) \((\d+) macros\)", summary["cells"])
        nets = re.fullmatch(r"(\d+) \((\d+) unrouted\)", summary["nets"])
        if not cells or not nets:
            raise ReportError(f"{unit_dir / 'summary.txt'}: unparsed cells or nets")
        routed = int(nets[1]) - int(nets[2])
        fields = [
            f"``{unit}``",
            SCOPE_TEXT.get(unit, summary["channels"]),
            f"{number(cells[1])} ({cells[2]})",
            f"{float(summary['area um2']) / 1e6:.2f}",
            f"{float(summary['utilization %']):.0f}",
            f"{summary['setup slack slow ns']} / {summary['setup slack fast ns']}",
            f"{summary['hold slack slow ns']} / {summary['hold slack fast ns']}",
            f"{routed:,} of {int(nets[1]):,}",
            summary["drc"],
            summary["equivalence"],
            f"``make pnr UNIT={unit}``",
        ]
        rows.append("   * - " + fields[0])
        rows += [f"     - {field}" for field in fields[1:]]
    return rows


def usage_rows(unit_dirs):
    rows = []
    for unit_dir in unit_dirs:
        summary = read_summary(unit_dir)
        minutes, seconds = divmod(int(summary["wall time s"]), 60)
        peak_gb = int(summary["peak memory MB"]) / 1024
        rows.append(f"{'``' + summary['unit'] + '``':<20}  {f'{minutes} min {seconds:02d} s':<12}  "
                    f"{f'{peak_gb:.1f} GB':<11}  {summary['result']}")
    return rows


def commits(unit_dirs):
    runs = {}
    for unit_dir in unit_dirs:
        summary = read_summary(unit_dir)
        runs.setdefault((summary["commit"], summary["tree"]), []).append(summary["unit"])
    return [f"commit {commit} ({tree} tree): {' '.join(units)}" for (commit, tree), units in runs.items()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit_dirs", type=pathlib.Path, nargs="+")
    parser.add_argument("--steps-status", type=int, default=0,
                        help="exit code of the synthesis, layout and equivalence steps")
    parser.add_argument("--table", choices=("results", "usage"),
                        help="print rows of a results table from the summaries of the units")
    args = parser.parse_args()

    if args.table is None:
        if len(args.unit_dirs) != 1:
            parser.error("one unit folder without --table")
        return summarize(args.unit_dirs[0], args.steps_status)

    try:
        rows = result_rows(args.unit_dirs) if args.table == "results" else usage_rows(args.unit_dirs)
        for line in commits(args.unit_dirs):
            print(f".. {line}")
    except ReportError as error:
        print(error, file=sys.stderr)
        return 1
    print("\n".join(rows))
    return 0


if __name__ == "__main__":
    sys.exit(main())
