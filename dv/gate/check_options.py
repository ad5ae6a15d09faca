#!/usr/bin/env python3
# ============================================================================
# check_options.py : options of a build seen in its netlist
# ============================================================================
"""Count the cells of each build option in a netlist of mbf_top.

An option set to 0 by a -G line of the file list must leave no cell in its
part of the design, and an option left at 1 must leave some, so that the
check is seen to find them. The SRAM macros are counted by kind.
"""

import argparse
import re
import sys
from collections import Counter

# Instance path of each option's logic in the flat netlist
OPTION_PATHS = {
    "HAS_COMPOUND": re.compile(r"^g_comp\."),
    "HAS_TAP": re.compile(r"^g_tap\."),
    "HAS_WAVE_TX": re.compile(r"^u_delay\.g_tx\[\d+\]\.g_lane\."),
}

INSTANCE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(")
MACRO = re.compile(r"^RM_IHPSG13_")
DECLARATIONS = ("module", "input", "output", "inout", "wire", "assign")


def read_options(list_path):
    options = {name: 1 for name in OPTION_PATHS}
    with open(list_path) as handle:
        for line in handle:
            line = re.sub(r"(//|#).*$", "", line).strip()
            match = re.match(r"^-G(\w+)=(\S+)$", line)
            if match:
                name, value = match.groups()
                if name not in options:
                    sys.exit(f"FAIL {list_path}: no instance path known for -G{name}")
                options[name] = int(value, 0)
    return options


def read_instances(netlist_path):
    """Leaf instances of mbf_top by kind and path, through kept modules."""
    modules = {}
    module = None
    with open(netlist_path) as handle:
        for line in handle:
            match = re.match(r"^module\s+(\S+?)\s*\(", line)
            if match:
                module = match.group(1)
                modules[module] = []
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            match = INSTANCE.match(line)
            if module is None or not match or match.group(1) in DECLARATIONS:
                continue
            kind, name = match.groups()
            modules[module].append((kind, name.lstrip("\\")))
    if "mbf_top" not in modules:
        sys.exit(f"FAIL {netlist_path}: no module mbf_top")

    kinds = Counter()
    cells = Counter()
    macros = Counter()
    pending = [("", "mbf_top")]
    while pending:
        prefix, module = pending.pop()
        for kind, name in modules[module]:
            path = prefix + name
            if kind in modules:
                pending.append((path + ".", kind))
                continue
            kinds[kind] += 1
            if MACRO.match(kind):
                macros[kind] += 1
            for option, pattern in OPTION_PATHS.items():
                if pattern.match(path):
                    cells[option] += 1
    if not kinds:
        sys.exit(f"FAIL {netlist_path}: no instance of mbf_top read")
    return kinds, cells, macros


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--list", required=True, help="RTL file list with the -G lines of the build")
    args = parser.parse_args()

    options = read_options(args.list)
    kinds, cells, macros = read_instances(args.netlist)

    failed = False
    print(f"instances {sum(kinds.values())}")
    for kind in sorted(macros):
        print(f"macro {kind} {macros[kind]}")
    for option, value in options.items():
        count = cells[option]
        good = (count == 0) if value == 0 else (count > 0)
        failed |= not good
        verdict = "ok" if good else "FAIL"
        print(f"{verdict} {option}={value} cells {count} under {OPTION_PATHS[option].pattern}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
