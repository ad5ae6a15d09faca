#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draws one-line RTL faults into the mutant table
# ============================================================================
"""Draw lines of the unit RTL with shuf and pick one fault for each.

Rows are only ever appended. Lines already in the table are never drawn
again, and existing rows are left byte for byte as they are.
"""

import argparse
import glob
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import parse_list  # noqa: E402

SEED = b"Mindanao-BF mutants"
SHIPPED = ["rtl/mbf.f", "rtl/mbf_min.f"]
MODEL_LIST = "dv/models/models.f"
TOP = "mbf_top"
HEADER = ["id", "file", "line", "unit", "class", "operator", "test", "old", "new", "waiver"]

# ----------------------------------------------------------------------------
# Units, their own test and the file stems they own
# ----------------------------------------------------------------------------
# A file rtl/mbf_<stem>.sv or rtl/mbf_<stem>_<part>.sv belongs to the unit
# that lists the stem.
UNITS = {
    "apod":  ("apod",      ["apod"]),
    "bfilt": ("bfilt",     ["bfilt", "cic", "fir"]),
    "comp":  ("comp",      ["comp"]),
    "cond":  ("cond",      ["cond"]),
    "dbuf":  ("dbuf",      ["dbuf"]),
    "delay": ("delay",     ["delay", "isqrt"]),
    "dma":   ("dma",       ["dma"]),
    "lctx":  ("lctx",      ["lctx"]),
    "regs":  ("regs",      ["regs"]),
    "rot":   ("rot",       ["rot", "cordic"]),
    "seq":   ("seq",       ["seq"]),
    "sum":   ("sum",       ["sum"]),
    "tap":   ("tap_delay", ["tap_delay"]),
}
NOT_UNITS = re.compile(r"^mbf_(top|reset|ram_\w+|\w*pkg)\.sv$")

# ----------------------------------------------------------------------------
# Control rule
# ----------------------------------------------------------------------------
CONTROL_WORDS = {
    "valid", "ready", "state", "count", "ptr", "busy", "full", "empty", "push", "pop",
    "accept", "reject", "start", "done", "last", "first", "req", "ack", "grant", "drop",
    "dropped", "err", "error", "irq", "pending", "swap", "bank", "enable", "en", "strobe",
    "sel", "wr", "rd", "we", "index", "tag", "alloc", "free", "hold", "flag", "flags",
    "mode", "cause", "trigger", "restart", "early", "lost", "credit", "outstanding",
    "issued", "wait", "stall", "slot", "head", "tail", "event", "ended", "finish",
    "discard", "apply", "borrow", "walk", "fetch", "invalidate", "decide", "boundary",
    "open", "active", "hit", "seq",
}
CONTROL_ENDINGS = ("valid", "ready", "last", "full", "empty", "state")
LOGIC_OPS = re.compile(r"==|!=|&&|\|\||(?<![<>=!])[<>]=?(?![<>=])|^\s*[!~](?!=)")

SKIP_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "localparam", "parameter",
    "typedef", "function", "endfunction", "task", "endtask", "input", "output", "inout",
    "genvar", "import", "always_ff", "always_comb", "always_latch", "always", "begin", "end",
    "endcase", "for", "generate", "endgenerate", "endmodule", "module", "initial", "else",
    "default", "unique", "priority",
}
IDENT = r"[A-Za-z_][\w$]*"
LVALUE = rf"(\{{[^}}]*\}}|{IDENT}(\s*(\[[^\]]*\]|\.{IDENT}))*)"
ASSIGN_RE = re.compile(rf"^(\s*(assign\s+)?){LVALUE}\s*(<=|=)(?!=)")
LABEL_RE = re.compile(r"^(\s*([\w']+(\s*,\s*[\w']+)*|default)\s*:)(?!:)\s*\S")
COND_RE = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\s*\(")
DECL_RE = re.compile(rf"^\s*{IDENT}(::{IDENT})?(\s+signed)?\s*(\[[^\]]*\]\s*)*"
                     rf"{IDENT}\s*(\[[^\]]*\]\s*)*(,\s*{IDENT}\s*(\[[^\]]*\]\s*)*)*;")
INSTANCE_RE = re.compile(rf"^\s*{IDENT}\s*(#\s*\(|{IDENT}\s*\()")


def match_close(text, start):
    """Index of the bracket closing the one at start, or -1."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(text)):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")]}":
            if not stack or stack.pop() != char:
                return -1
            if not stack:
                return index
    return -1


# ============================================================================
# Logic lines of one file
# ============================================================================
def logic_lines(path):
    """Yield (line number, text, code, protected span end, class) per logic line."""
    with open(path) as handle:
        lines = handle.read().split("\n")

    in_header = False
    skip_block = 0
    in_typedef = False
    in_comment = False
    depth = 0
    reset_depth = None
    statement = None

    for number, text in enumerate(lines, 1):
        code = text
        if in_comment:
            if "*/" not in code:
                continue
            in_comment = False
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
        if "/*" in code:
            if "*/" not in code[code.index("/*"):]:
                in_comment = True
            code = code[:code.index("/*")]
        code = code.split("//", 1)[0].rstrip()
        stripped = code.strip()
        if not stripped:
            continue
        # A block name after begin ends the line as begin does
        ending = re.sub(r"\bbegin\s*:\s*[\w$]+$", "begin", stripped)

        # Assertion and other conditional blocks
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            skip_block += 1
            continue
        if skip_block:
            if stripped.startswith("`endif"):
                skip_block -= 1
            continue
        if stripped.startswith("`"):
            continue

        # Module header and type definitions
        if re.match(r"module\b", stripped):
            in_header = True
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if re.match(r"typedef\b", stripped) and not stripped.endswith(";"):
            in_typedef = True
            continue
        if in_typedef:
            if stripped.startswith("}") and stripped.endswith(";"):
                in_typedef = False
            continue

        # Block depth and the reset branch
        opens = len(re.findall(r"\bbegin\b", code))
        closes = len(re.findall(r"\bend\b", code))
        depth -= closes
        if reset_depth is not None and depth <= reset_depth:
            reset_depth = None
        in_reset = reset_depth is not None
        if re.search(r"\bif\s*\(\s*[!~]\s*i_rst_n\s*\)", code) and opens:
            reset_depth = depth
        depth += opens

        # Statement continuation
        if statement is not None:
            kind = statement
            statement = None if ending.endswith((";", "begin")) else statement
            if kind == "skip":
                continue
            yield number, text, code, 0, kind
            continue

        first_word = re.match(r"[\w$`]*", stripped).group(0)
        cond = COND_RE.match(code)
        assign = ASSIGN_RE.match(code)
        label = LABEL_RE.match(code) if not assign and not cond else None
        if label and not re.match(r"\s*default\s*:\s*begin\b", code):
            body = code[label.end(1):]
            inner = ASSIGN_RE.match(body)
            protect = label.end(1) + (inner.end() if inner else 0)
            target = inner.group(3) if inner else ""
        elif assign:
            protect = assign.end()
            target = assign.group(3)
        elif cond:
            protect = 0
            target = None
        elif first_word == "return":
            protect = len(re.match(r"\s*return\b", code).group(0))
            target = ""
        else:
            if (first_word in SKIP_WORDS or stripped[0] in ".)}" or DECL_RE.match(code)
                    or INSTANCE_RE.match(code)):
                if not ending.endswith((";", "begin", "end")) and first_word not in (
                        "always_ff", "always_comb", "else", "begin", "end", "for"):
                    statement = "skip"
                continue
            protect = 0
            target = ""

        if cond:
            kind = "control"
        else:
            words = set(re.split(r"[^a-z0-9]+", target.lower())) if target else set()
            logical = LOGIC_OPS.search(code[protect:]) is not None
            named = bool(words & CONTROL_WORDS) or any(w.endswith(CONTROL_ENDINGS) for w in words)
            kind = "control" if (in_reset or named or logical) else "data"
        if not ending.endswith((";", "begin", "end", ")")) or (
                not cond and not ending.endswith((";", "begin", "end"))):
            statement = kind
        yield number, text, code, protect, kind


# ============================================================================
# Fault operators
# ============================================================================
def match_open(text, end):
    """Index of the bracket opening the one at end, or -1."""
    pairs = {")": "(", "]": "[", "}": "{"}
    stack = []
    for index in range(end, -1, -1):
        char = text[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in "([{":
            if not stack or stack.pop() != char:
                return -1
            if not stack:
                return index
    return -1


def fixed_spans(code):
    """Strings, cast widths and replication counts, which take no fault.

    A cast width or a replication count changed by one is nearly always
    undone by the silent extension or truncation to the target width.
    """
    spans = [(m.start(), m.end()) for m in re.finditer(r'"(\\.|[^"\\])*"', code)]
    for match in re.finditer(r"'\(", code):
        end = match.start()
        if end and code[end - 1] == ")":
            start = match_open(code, end - 1)
        else:
            token = re.search(r"[\w$]+$", code[:end])
            start = token.start() if token else -1
        if start >= 0:
            spans.append((start, end))
    for match in re.finditer(r"\{([^{}]+?)\{", code):
        spans.append((match.start(1), match.end(1)))
    return spans


def free(code, index, protect, spans):
    return index >= protect and not any(a <= index < b for a, b in spans)


def prev_char(code, index):
    rest = code[:index].rstrip()
    return rest[-1] if rest else ""


def parse_operand(code, index):
    """End of the operand starting at index, or -1."""
    while index < len(code) and code[index] == " ":
        index += 1
    while index < len(code) and code[index] in "!~-+":
        index += 1
    if index >= len(code):
        return -1
    if code[index] in "({":
        end = match_close(code, index)
        if end < 0:
            return -1
        index = end + 1
        if code[index:index + 2] == "'(":
            end = match_close(code, index + 1)
            if end < 0:
                return -1
            index = end + 1
    else:
        match = re.match(r"(\d+)?'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|'[01xXzZ]|[\w$]+(::[\w$]+)?",
                         code[index:])
        if not match:
            return -1
        index += match.end()
        if code[index:index + 2] == "'(" or code[index:index + 1] == "(":
            start = index + 1 if code[index] == "'" else index
            end = match_close(code, start)
            if end < 0:
                return -1
            index = end + 1
    while index < len(code):
        if code[index] == "[":
            end = match_close(code, index)
            if end < 0:
                return -1
            index = end + 1
        elif code[index] == "." and re.match(r"\.[A-Za-z_]", code[index:]):
            index += re.match(r"\.[\w$]+", code[index:]).end()
        else:
            break
    return index


def binary_sites(code, protect, spans):
    """Binary operators as (start, end, text)."""
    sites = []
    for match in re.finditer(r"&&|\|\||==|!=|<=|>=|<<<?|>>>?|[-+&|^<>]", code):
        start, end, op = match.start(), match.end(), match.group(0)
        if not free(code, start, protect, spans):
            continue
        after = code[end:end + 1]
        before = code[start - 1:start] if start else ""
        if op in ("==", "!=") and (after == "=" or before in "=!<>"):
            continue
        if op in "+-" and (after in "+-:=>" or before in "+-"):
            continue
        if op in "&|" and (after in "-=" or code[end:end + 2] == "->"):
            continue
        if op in ("<", ">") and (before in "-=|<>" or after in "<>="):
            continue
        if op in ("<=", ">=") and before in "<>":
            continue
        # An operator that opens a line continues the previous one
        unary = prev_char(code, start) in ("(", "[", "{", ",", "?", ":", "=", "!", "~",
                                           "&", "|", "^", "+", "-", "*", "<", ">")
        sites.append((start, end, op, unary))
    return sites


def operator_sites(code, protect, kind_is_cond):
    """Each applicable fault as (operator, new code)."""
    spans = fixed_spans(code)
    faults = []
    binaries = binary_sites(code, protect, spans)

    # invert a condition
    if kind_is_cond:
        match = re.match(r"^\s*(end\s+)?(else\s+)?if\s*\(", code)
        if match:
            open_paren = match.end() - 1
            close = match_close(code, open_paren)
            if close > 0:
                inner = code[open_paren + 1:close]
                faults.append(("invert_condition",
                               code[:open_paren + 1] + "!(" + inner + ")" + code[close:]))

    # == and !=
    for start, end, op, _ in binaries:
        if op in ("==", "!="):
            swap = "!=" if op == "==" else "=="
            faults.append(("eq_to_ne", code[:start] + swap + code[end:]))

    # relational edge
    edges = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    for start, end, op, _ in binaries:
        if op in edges:
            faults.append(("lt_to_le", code[:start] + edges[op] + code[end:]))

    # + and -
    for start, end, op, unary in binaries:
        if op in "+-" and not unary:
            swap = "-" if op == "+" else "+"
            faults.append(("add_to_sub", code[:start] + swap + code[end:]))

    # & and |
    for start, end, op, _ in binaries:
        if op in ("&", "|"):
            swap = "|" if op == "&" else "&"
            faults.append(("and_to_or", code[:start] + swap + code[end:]))

    # && and ||
    for start, end, op, _ in binaries:
        if op in ("&&", "||"):
            swap = "||" if op == "&&" else "&&"
            faults.append(("land_to_lor", code[:start] + swap + code[end:]))

    # constant plus one
    for match in re.finditer(r"(?<![\w$'.])(\d+)?'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)(?![\w$])"
                             r"|(?<![\w$'.])(\d+)(?![\w$'.])", code):
        if not free(code, match.start(), protect, spans):
            continue
        if match.group(5) is not None:
            value = str(int(match.group(5)) + 1)
        else:
            base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(3).lower()]
            digits = match.group(4).replace("_", "")
            try:
                number = int(digits, base) + 1
            except ValueError:
                continue
            if match.group(1):
                number %= 1 << int(match.group(1))
            form = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
            text = format(number, form).zfill(len(digits) if base != 10 else 1)
            value = (match.group(1) or "") + "'" + match.group(2) + match.group(3) + text
        faults.append(("constant_plus_one", code[:match.start()] + value + code[match.end():]))

    # drop a term
    for start, end, op, unary in binaries:
        if op not in ("+", "-", "&", "|", "&&", "||") or unary:
            continue
        stop = parse_operand(code, end)
        if stop < 0:
            continue
        begin = start
        while begin > 0 and code[begin - 1] == " " and code[:begin - 1].strip():
            begin -= 1
        faults.append(("drop_term", code[:begin] + code[stop:]))

    # swap the arms of a mux
    for index, char in enumerate(code):
        if char != "?" or not free(code, index, protect, spans):
            continue
        level, nested, colon = 0, 0, -1
        for scan in range(index + 1, len(code)):
            char = code[scan]
            if char in "([{":
                level += 1
            elif char in ")]}":
                level -= 1
                if level < 0:
                    break
            elif level == 0 and char == "?":
                nested += 1
            elif level == 0 and char == ":" and code[scan + 1:scan + 2] != ":" \
                    and code[scan - 1] != ":":
                if nested:
                    nested -= 1
                else:
                    colon = scan
                    break
        if colon < 0:
            continue
        level, stop = 0, -1
        for scan in range(colon + 1, len(code)):
            char = code[scan]
            if char in "([{":
                level += 1
            elif char in ")]}":
                level -= 1
                if level < 0:
                    stop = scan
                    break
            elif level == 0 and char in ";,":
                stop = scan
                break
        if stop < 0:
            continue
        true_arm = code[index + 1:colon].strip()
        false_arm = code[colon + 1:stop].strip()
        if not true_arm or not false_arm or true_arm == false_arm:
            continue
        faults.append(("swap_mux", code[:index + 1] + " " + false_arm + " : " + true_arm
                       + code[stop:]))
    return faults


def pick_fault(path, text, faults):
    digest = int.from_bytes(hashlib.sha256(f"{path}\n{text}".encode()).digest()[:8], "big")
    operators = sorted({name for name, _ in faults}, key=OPERATORS.index)
    operator = operators[digest % len(operators)]
    choices = [code for name, code in faults if name == operator]
    return operator, choices[(digest // len(operators)) % len(choices)]


OPERATORS = ["invert_condition", "eq_to_ne", "lt_to_le", "add_to_sub", "and_to_or",
             "land_to_lor", "constant_plus_one", "drop_term", "swap_mux"]


# ============================================================================
# Lines that the shipped builds elaborate
# ============================================================================
def tree_nodes(node):
    stack = [node]
    while stack:
        item = stack.pop()
        if isinstance(item, dict):
            yield item
            stack.extend(item.values())
        elif isinstance(item, list):
            stack.extend(item)


def build_lines(filelist, scratch):
    """(file, line) of every node of one build after parameter elaboration.

    Only modules that the top reaches through its instances count, because
    the dump also keeps each module with its default parameters, and a
    generate branch that the build does not take has no node there.
    """
    tree = os.path.join(scratch, "design.tree.json")
    meta = os.path.join(scratch, "design.meta.json")
    cmd = ["verilator", "--json-only", "--timescale", "1ns/1ps", "lint/verilator.vlt",
           "-f", filelist, "-f", MODEL_LIST, "--top-module", TOP,
           "--json-only-output", tree, "--json-only-meta-output", meta,
           "-Mdir", scratch, "--dump-tree-json"]
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    except OSError as exc:
        sys.exit(f"draw_mutants: verilator: {exc.strerror}")
    if result.returncode != 0:
        sys.exit(f"draw_mutants: elaboration of {filelist} failed:\n{result.stderr}")
    stages = glob.glob(os.path.join(scratch, "*_param.tree.json"))
    if len(stages) != 1:
        sys.exit(f"draw_mutants: {len(stages)} dumps after parameter elaboration of {filelist}")

    with open(meta) as handle:
        names = {key: value["filename"] for key, value in json.load(handle)["files"].items()}
    with open(stages[0]) as handle:
        design = json.load(handle)
    modules = {module["addr"]: module for module in design["modulesp"]}
    tops = [module["addr"] for module in design["modulesp"] if module["name"] == TOP]
    if len(tops) != 1:
        sys.exit(f"draw_mutants: no single {TOP} in the elaboration of {filelist}")

    # Modules that the top reaches
    reached = set()
    pending = tops
    while pending:
        addr = pending.pop()
        if addr in reached:
            continue
        reached.add(addr)
        pending += [node["modp"] for node in tree_nodes(modules[addr])
                    if node.get("type") == "CELL"]

    lines = set()
    for addr in reached:
        for node in tree_nodes(modules[addr]):
            match = re.match(r"(\w+),(\d+):", node.get("loc", ""))
            if match and match.group(1) in names:
                lines.add((os.path.normpath(names[match.group(1)]), int(match.group(2))))
    return lines


def elaborated_lines(filelists):
    """Union of the elaborated lines of the given builds."""
    lines = set()
    for filelist in filelists:
        with tempfile.TemporaryDirectory(prefix="mbf_elab_") as scratch:
            found = build_lines(filelist, scratch)
        if not found:
            sys.exit(f"draw_mutants: no elaborated line in {filelist}")
        lines |= found
    return lines


# ============================================================================
# Draw
# ============================================================================
def shuffled(items, tag):
    """Permutation of items by shuf, from a fixed byte stream per tag."""
    if len(items) < 2:
        return list(items)
    with tempfile.NamedTemporaryFile(prefix="mbf_mutants_") as source:
        block = hashlib.sha256(SEED + b"\n" + tag.encode()).digest()
        for counter in range(16384):
            source.write(hashlib.sha256(block + counter.to_bytes(4, "big")).digest())
        source.flush()
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.split("\n")[:-1]


def unit_files():
    """RTL file names of each unit. Every unit file must have an owner."""
    files = {unit: [] for unit in UNITS}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not (name.startswith("mbf_") and name.endswith(".sv")) or NOT_UNITS.match(name):
            continue
        owners = [unit for unit, (_, stems) in UNITS.items()
                  if any(re.match(rf"mbf_{stem}(_\w+)?\.sv$", name) for stem in stems)]
        if len(owners) != 1:
            sys.exit(f"draw_mutants: rtl/{name} belongs to {len(owners)} units")
        files[owners[0]].append(name)
    return files


def candidates(names, elaborated=None):
    """Logic lines with at least one fault, keyed 'file:line'.

    With a set of elaborated lines, a line outside it is left out.
    """
    found = {}
    for name in names:
        relative = "rtl/" + name
        path = os.path.join(ROOT, relative)
        with open(path) as handle:
            texts = handle.read().split("\n")
        counts = {}
        for text in texts:
            counts[text] = counts.get(text, 0) + 1
        for number, text, code, protect, kind in logic_lines(path):
            # Only lines unique in their file, so that a moved line is found again
            if counts[text] != 1 or "\t" in text or not text.startswith(code):
                continue
            if elaborated is not None and (relative, number) not in elaborated:
                continue
            faults = operator_sites(code, protect, COND_RE.match(code) is not None)
            faults = [(name_, new + text[len(code):]) for name_, new in faults
                      if new + text[len(code):] != text]
            if faults:
                found[f"{relative}:{number}"] = (relative, number, text, kind, faults)
    return found


def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        lines = handle.read().split("\n")
    if lines[0].split("\t") != HEADER:
        sys.exit(f"draw_mutants: {path} does not start with the table header")
    for line in lines[1:]:
        if line:
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows into the table.")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--units", default="", help="comma-separated units, default all")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--builds", default=",".join(SHIPPED),
                        help="comma-separated file lists of the builds whose lines can be drawn")
    parser.add_argument("--dry-run", action="store_true", help="print the rows only")
    args = parser.parse_args()

    files = unit_files()

    units = [u for u in args.units.split(",") if u] or sorted(UNITS)
    for unit in units:
        if unit not in UNITS:
            sys.exit(f"draw_mutants: unknown unit {unit}")
    listed = {test["name"] for test in parse_list(args.list)}
    for unit in units:
        if UNITS[unit][0] not in listed:
            print(f"draw_mutants: warning: test {UNITS[unit][0]} of {unit} is not in "
                  f"{os.path.relpath(args.list, ROOT)}", file=sys.stderr)
    if args.count < 1:
        sys.exit("draw_mutants: the count must be at least 1")

    rows = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])

    # Candidate queues per unit and class, on lines that a shipped build holds
    elaborated = elaborated_lines([b for b in args.builds.split(",") if b])
    queues = {}
    for unit in units:
        found = candidates(files[unit], elaborated)
        for kind in ("control", "data"):
            keys = sorted(k for k, v in found.items()
                          if v[3] == kind and (v[0], v[2]) not in taken)
            queues[unit, kind] = [found[k] for k in shuffled(keys, f"{unit}:{kind}")]

    # One round robin over the units in a drawn order, control lines first and
    # data lines from the next unit on. An odd count gives its extra line to
    # the class that the table holds fewer rows of.
    control_rows = sum(row["class"] == "control" for row in rows)
    need_control = args.count // 2
    if args.count % 2 and control_rows <= len(rows) - control_rows:
        need_control += 1
    order = shuffled(sorted(units), "units")
    drawn = []
    position = 0
    for kind, need in (("control", need_control), ("data", args.count - need_control)):
        idle = 0
        while need:
            unit = order[position % len(order)]
            position += 1
            if queues[unit, kind]:
                drawn.append((unit, kind, queues[unit, kind].pop(0)))
                need -= 1
                idle = 0
            else:
                idle += 1
                if idle == len(order):
                    sys.exit(f"draw_mutants: too few {kind} lines in {','.join(units)}")

    new_rows = []
    for unit, kind, (relative, number, text, _, faults) in drawn:
        operator, new = pick_fault(relative, text, faults)
        new_rows.append([f"M{next_id:02d}", relative, str(number), unit, kind, operator,
                         UNITS[unit][0], text, new, ""])
        next_id += 1

    lines = ["\t".join(row) + "\n" for row in new_rows]
    if args.dry_run:
        sys.stdout.writelines(lines)
        return 0
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    fresh = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if fresh:
            handle.write("\t".join(HEADER) + "\n")
        handle.writelines(lines)
    print(f"draw_mutants: {len(new_rows)} rows added to {os.path.relpath(args.table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
