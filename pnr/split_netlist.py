#!/usr/bin/env python3
# ============================================================================
# split_netlist.py : routed netlist taken apart at kept modules
# ============================================================================

import argparse
import pathlib
import re
import sys

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")


class SplitError(Exception):
    pass


def read_modules(path):
    """Text of each module and the text outside all modules."""
    modules = {}
    outside = []
    name = None
    body = []
    for number, line in enumerate(path.read_text().splitlines(keepends=True), 1):
        if name is None:
            match = MODULE_START.match(line)
            if match:
                name = match[1]
                body = [line]
            else:
                outside.append(line)
            continue
        body.append(line)
        if MODULE_START.match(line):
            raise SplitError(f"{path}:{number}: module {name} has no endmodule")
        if MODULE_END.match(line):
            if name in modules:
                raise SplitError(f"{path}:{number}: module {name} is written twice")
            modules[name] = "".join(body)
            name = None
    if name is not None:
        raise SplitError(f"{path}: module {name} has no endmodule")
    return modules, "".join(outside)


def instantiated(text, modules):
    """Modules of the netlist that a module instantiates."""
    found = set()
    for line in text.splitlines()[1:]:
        match = INSTANCE.match(line)
        if match and match[1] in modules:
            found.add(match[1])
    return found


def closure(name, modules):
    """The module and every module below it, the lowest first."""
    order = []

    def visit(current, path):
        if current in path:
            raise SplitError(f"module {current} instantiates itself")
        for child in sorted(instantiated(modules[current], modules)):
            visit(child, path + [current])
        if current not in order:
            order.append(current)

    visit(name, [])
    return order


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--keep", nargs="+", required=True, help="modules proved apart")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    try:
        modules, outside = read_modules(args.netlist)
        if args.top not in modules:
            raise SplitError(f"{args.netlist}: no module {args.top}")
        below_top = closure(args.top, modules)

        # Every kept module must still stand as a module under the top, or the
        # layout has flattened it and the proof in parts would cover nothing
        for kept in args.keep:
            if kept not in modules:
                raise SplitError(f"{args.netlist}: kept module {kept} is not in the netlist")
            if kept not in below_top:
                raise SplitError(f"{args.netlist}: the top {args.top} does not instantiate {kept}")

        # Modules of the netlist that are neither kept nor below a kept one
        # stay in the top's part. A variant of a kept module under another
        # name would stay there as well, and its proof then fails.
        below_kept = set()
        for kept in args.keep:
            below_kept.update(closure(kept, modules))
        args.out.mkdir(parents=True, exist_ok=True)
        top_part = [name for name in below_top if name not in below_kept]
        (args.out / f"{args.top}.v").write_text(outside + "".join(modules[name] for name in top_part))
        for kept in args.keep:
            part = closure(kept, modules)
            (args.out / f"{kept}.v").write_text(outside + "".join(modules[name] for name in part))
            print(f"{kept}: {len(part)} module(s), instantiated by the top part")
        print(f"{args.top}: {len(top_part)} module(s), kept modules as boxes: {' '.join(args.keep)}")
    except SplitError as error:
        print(f"split_netlist: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
