#!/usr/bin/env python3
# ============================================================================
# box_defaults.py : kept-module instances written without parameter values
# ============================================================================

import argparse
import pathlib
import re
import sys

RTL_PARAMETER = re.compile(r"^\s*parameter\s+int\s+(\w+)\s*=\s*(\d+)\s*[,)]?\s*$")
NETLIST_VALUE = re.compile(r"^(\d+)'s?([hdb])([0-9a-fA-F_]+)$")
BASES = {"h": 16, "d": 10, "b": 2}


class BoxError(Exception):
    pass


def rtl_defaults(path, module):
    """Integer defaults of the parameters that the module declares."""
    text = path.read_text().splitlines()
    start = next((i for i, line in enumerate(text) if re.match(rf"^\s*module\s+{module}\b", line)),
                 None)
    if start is None:
        raise BoxError(f"{path}: no module {module}")
    defaults = {}
    for line in text[start:]:
        if re.match(r"^\s*\)\s*\(", line) or re.match(r"^\s*\(\s*$", line):
            break
        match = RTL_PARAMETER.match(line)
        if match:
            defaults[match[1]] = int(match[2])
        elif "parameter" in line:
            raise BoxError(f"{path}: unparsed parameter line: {line.strip()}")
    return defaults


def netlist_value(text):
    match = NETLIST_VALUE.match(text.strip())
    if not match:
        raise BoxError(f"unparsed parameter value {text}")
    return int(match[3].replace("_", ""), BASES[match[2]])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--keep", nargs="+", required=True)
    parser.add_argument("--rtl", type=pathlib.Path, required=True)
    args = parser.parse_args()

    # A kept module is synthesized alone with its defaults, so an instance
    # may drop its parameter values only where they are those defaults. The
    # layout's netlist reader takes no parameter values on an instance.
    try:
        defaults = {m: rtl_defaults(args.rtl / f"{m}.sv", m) for m in args.keep}
        lines = args.netlist.read_text().splitlines(keepends=True)
        written = 0
        for number, line in enumerate(lines):
            for module in args.keep:
                match = re.match(rf"^(\s*){module}\s+#\((.*)\)\s+(\S+)\s+\($", line.rstrip("\n"))
                if not match:
                    continue
                for name, value in re.findall(r"\.(\w+)\(([^()]*)\)", match[2]):
                    if name not in defaults[module]:
                        raise BoxError(f"{args.netlist}:{number + 1}: {module} has no "
                                       f"integer parameter {name}")
                    if netlist_value(value) != defaults[module][name]:
                        raise BoxError(f"{args.netlist}:{number + 1}: {name} of {match[3]} is "
                                       f"{netlist_value(value)}, its default "
                                       f"{defaults[module][name]}")
                lines[number] = f"{match[1]}{module} {match[3]} (\n"
                written += 1
        args.netlist.write_text("".join(lines))
    except BoxError as error:
        print(f"box_defaults: {error}", file=sys.stderr)
        return 1
    print(f"box_defaults: {written} instances written without parameter values")
    return 0


if __name__ == "__main__":
    sys.exit(main())
