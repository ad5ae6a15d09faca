#!/usr/bin/env python3
# ============================================================================
# report.py : line, branch and cover point report of the RTL
# ============================================================================

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from jobserver import JobSlots  # noqa: E402

DESIGN_BUILD_JOBS = 2
SLOTS = None
RTL_GLOB = "rtl/*.sv"
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
DESIGNS = {
    "full": ["rtl/mbf.f"],
    "min": ["rtl/mbf_min.f"],
}
DESIGN_TOP = "mbf_top"
MODEL_LIST = "dv/models/models.f"

Point = collections.namedtuple("Point", "file line column kind comment lines arm name")


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------
def parse_key(key):
    fields = {}
    for item in key.split("\x01")[1:]:
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_known_uncovered():
    """Cover points listed as known issues: a miss is reported, not failed."""
    known = {}
    path = os.path.join(ROOT, "dv", "coverage", "known_uncovered.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}:{number}: a known miss needs a reason")
                known[name] = reason.strip()
    return known


def read_random_plan():
    """Cover points of the random scans: name and what a hit shows."""
    plan = {}
    path = os.path.join(ROOT, "dv", "coverage", "random_covers.txt")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            name, _, text = line.partition(" ")
            if not text.strip():
                sys.exit(f"{path}:{number}: a cover point needs a description")
            plan[name] = text.strip()
    return plan


def read_random_hits(log_dir):
    """Points printed by the simulator runs of the random scans, by seed row."""
    hits = collections.defaultdict(set)
    passed = {}
    for path in sorted(glob.glob(os.path.join(log_dir, "top_random_*.sim.log"))):
        test = os.path.basename(path).split(".")[0]
        with open(path, errors="replace") as handle:
            text = handle.read()
        passed[test] = bool(re.search(r"^PASS random", text, re.M))
        for name in re.findall(r"^COVER random (\S+)", text, re.M):
            hits[name].add(test)
    return hits, passed


def read_dat(path, counts, zero=False):
    """Add the points of one .dat file to counts, keyed by source position."""
    with open(path, errors="replace") as handle:
        for row in handle:
            if not row.startswith("C '"):
                continue
            key, _, value = row[3:].rstrip("\n").rpartition("' ")
            fields = parse_key(key)
            source = os.path.relpath(os.path.join(ROOT, fields.get("f", "")), ROOT)
            line = int(fields.get("l", "0"))
            arm = parse_lines(fields.get("S", "")) or {line}
            kind = fields.get("t", "")
            if fields.get("bin_type") in ("ignore", "illegal"):
                continue

            # Cover points are summed over instances: a cover property by its
            # label, a covergroup bin by group, coverpoint and bin
            name = ""
            if kind == "user":
                name = fields.get("o", "")
            elif kind == "covergroup":
                name = fields.get("h", "") or fields.get("bin", "")
            point = Point(source, line, int(fields.get("n", "0")), kind, fields.get("o", ""),
                          frozenset(arm | {line}), frozenset(arm), name)
            counts[point] += 0 if zero else int(value)


def read_points(path):
    points = collections.Counter()
    read_dat(path, points)
    return points


def merge(dat_files, out_dir):
    """Write the merged database with the tool's own merge, for annotation and lcov."""
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + dat_files, check=True,
                   cwd=ROOT, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info] + dat_files, check=True,
                   cwd=ROOT, stdout=subprocess.DEVNULL)
    return merged


def listed_sources(file_list):
    """Source files named by a file list, following nested -f lists."""
    found = set()
    with open(os.path.join(ROOT, file_list)) as handle:
        words = handle.read().split()
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words):
            found |= listed_sources(words[index + 1])
        elif word.endswith((".sv", ".v")) and not word.startswith(("-", "+")):
            found.add(os.path.relpath(os.path.join(ROOT, word), ROOT))
    return found


def design_fresh(dat, file_lists):
    """A database written after every source of its build can be used again."""
    if not os.path.exists(dat):
        return False
    sources = set()
    for file_list in file_lists + [MODEL_LIST]:
        sources |= listed_sources(file_list)
    newest = max(os.path.getmtime(os.path.join(ROOT, source)) for source in sources)
    return os.path.getmtime(dat) > newest


def design_points(name, file_lists, out_dir):
    """Elaborate one shipped build with no stimulus, so untested code still counts."""
    mdir = os.path.join(out_dir, "design", name)
    dat = os.path.join(mdir, "design.dat")
    log = os.path.join(mdir, "build.log")
    if design_fresh(dat, file_lists):
        return dat
    os.makedirs(mdir, exist_ok=True)
    if os.path.exists(dat):
        os.remove(dat)
    cmd = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
           "--timescale", "1ns/1ps", "-j", str(SLOTS.granted()), "--coverage-line", "--coverage-user",
           "--top-module", DESIGN_TOP, "-f", MODEL_LIST, "-Mdir", mdir, "-o", "sim",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
    for file_list in file_lists:
        cmd += ["-f", file_list]
    with open(log, "w") as handle:
        built = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return None
        try:
            ran = subprocess.run([os.path.join(mdir, "sim"), f"+verilator+coverage+file+{dat}"],
                                 cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=300)
        except subprocess.TimeoutExpired:
            return None
    return dat if ran.returncode == 0 and os.path.exists(dat) else None


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def class_lines(kind, text):
    """Line numbers of one class of code that carries no design behavior."""
    found = set()
    if kind == "synthesis-off":
        depth = 0
        for number, line in enumerate(text, 1):
            word = line.strip()
            if depth:
                found.add(number)
                if re.match(r"`if(n)?def\b", word):
                    depth += 1
                elif word.startswith("`endif"):
                    depth -= 1
                elif word.startswith(("`else", "`elsif")) and depth == 1:
                    depth = 0
            elif re.match(r"`ifndef\s+SYNTHESIS\b", word):
                depth = 1
                found.add(number)
    elif kind == "assertions":
        inside = None
        for number, line in enumerate(text, 1):
            code = line.split("//", 1)[0]
            if inside is None:
                if re.search(r"^\s*(property|sequence)\b", code):
                    inside = "end" + re.search(r"(property|sequence)", code).group(1)
                elif re.search(r"\b(assert|assume|cover)\s+(property|final)\b|"
                               r"\b(assert|assume)\s*\(", code):
                    inside = ";"
                    if number > 1 and re.fullmatch(r"\s*\w+\s*:\s*", text[number - 2]):
                        found.add(number - 1)
            if inside is not None:
                found.add(number)
                if inside == ";" and code.rstrip().endswith(";") and \
                        code.count("(") <= code.count(")"):
                    inside = None
                elif inside != ";" and re.search(r"\b" + inside + r"\b", code):
                    inside = None
    else:
        raise ValueError(kind)
    return found


def read_exclusions(path, sources):
    """Each rule: file pattern, where (/regex/, /from/../to/ or class:NAME), reason."""
    rules = []
    with open(path) as handle:
        for number, row in enumerate(handle, 1):
            row = row.rstrip("\n")
            if not row.strip() or row.lstrip().startswith("#"):
                continue
            words = row.split(None, 2)
            if len(words) < 3 or len(words[2].strip()) < 10:
                sys.exit(f"{path}:{number}: an exclusion needs a file, a place and a reason")
            rules.append(dict(where=f"{os.path.relpath(path, ROOT)}:{number}", files=words[0],
                              place=words[1], reason=words[2].strip(), hits=set()))

    excluded = collections.defaultdict(dict)
    for rule in rules:
        for source, text in sources.items():
            if not fnmatch.fnmatch(source, rule["files"]):
                continue
            place = rule["place"]
            span = re.fullmatch(r"/(.+)/\.\./(.+)/", place)
            if place.startswith("class:"):
                lines = class_lines(place[6:], text)
            elif span:
                # The first line matching the second pattern at or after each
                # line matching the first
                first, then = re.compile(span.group(1)), re.compile(span.group(2))
                lines = set()
                for start, line in enumerate(text, 1):
                    if first.search(line):
                        found = next((n for n in range(start, len(text) + 1)
                                      if then.search(text[n - 1])), None)
                        lines |= set() if found is None else {found}
            elif place.startswith("/") and place.endswith("/") and len(place) > 2:
                pattern = re.compile(place[1:-1])
                lines = {n for n, line in enumerate(text, 1) if pattern.search(line)}
            else:
                sys.exit(f"{rule['where']}: place '{place}' is no /regex/, /from/../to/ or "
                         "class:NAME (line numbers are refused, because they move with edits)")
            for line in lines:
                excluded[source].setdefault(line, rule)
    return rules, excluded


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def missed_ranges(lines):
    """Runs of missed lines, joined across lines that carry no point."""
    spans = []
    previous_missed = False
    for number in sorted(lines):
        missed = lines[number] == 0
        if missed and previous_missed:
            spans[-1][1] = number
        elif missed:
            spans.append([number, number])
        previous_missed = missed
    return spans


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point report")
    parser.add_argument("--cov-dir", default=os.path.join(ROOT, "build", "coverage", "cov"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage",
                                                             "exclusions.txt"))
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    parser.add_argument("--no-design", action="store_true",
                        help="count only code that the tests built")
    parser.add_argument("--design-only", action="store_true",
                        help="only build and run the shipped builds at zero count, for a "
                             "later report")
    parser.add_argument("--jobs", type=int, default=2 * DESIGN_BUILD_JOBS,
                        help="most jobs at once; under make -j the slots come from make")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    failures = []

    # Shipped builds at zero count
    global SLOTS
    SLOTS = JobSlots(args.jobs)
    designs = {}
    if not args.no_design:
        for name, dat in SLOTS.run(lambda n: design_points(n, DESIGNS[n], args.out),
                                   list(DESIGNS), width=lambda n: DESIGN_BUILD_JOBS):
            designs[name] = dat
            if dat is None:
                failures.append(f"design build '{name}' did not elaborate, see "
                                f"{os.path.relpath(os.path.join(args.out, 'design', name), ROOT)}")
    if args.design_only:
        for failure in failures:
            print(f"FAIL {failure}")
        print(f"{sum(dat is not None for dat in designs.values())} design builds ready, "
              f"{len(failures)} failed")
        return 1 if failures else 0

    # Test databases
    dat_files = sorted(glob.glob(os.path.join(args.cov_dir, "*.dat")))
    if not dat_files:
        print(f"FAIL no coverage database in {os.path.relpath(args.cov_dir, ROOT)}")
        return 1
    merge(dat_files, args.out)
    counts = collections.Counter()
    for path in dat_files:
        read_dat(path, counts)

    # Points are mapped by line number, so a source edited after its run
    # would be reported against the wrong lines
    hit_by = collections.defaultdict(list)
    for path in dat_files:
        written = os.path.getmtime(path)
        points = read_points(path)
        test = os.path.splitext(os.path.basename(path))[0]
        for point, count in points.items():
            if point.kind in ("user", "covergroup") and count:
                hit_by[(point.name, point.file, point.line)].append(test)
        for source in sorted({point.file for point in points}):
            if source.startswith("rtl/") and os.path.exists(os.path.join(ROOT, source)) and \
                    os.path.getmtime(os.path.join(ROOT, source)) > written:
                failures.append(f"{source} changed after {os.path.relpath(path, ROOT)} "
                                "was written, so rerun the tests")

    elaborated = set()
    for name, dat in designs.items():
        if dat is not None:
            read_dat(dat, counts, zero=True)
            for file_list in DESIGNS[name]:
                elaborated |= listed_sources(file_list)

    # RTL sources
    sources = {}
    for path in sorted(glob.glob(os.path.join(ROOT, RTL_GLOB))):
        with open(path, errors="replace") as handle:
            sources[os.path.relpath(path, ROOT)] = handle.read().split("\n")
    rules, excluded = read_exclusions(args.exclusions, sources)

    # Lines and branches per file
    line_hits = collections.defaultdict(dict)
    branches = collections.defaultdict(list)
    cover_points = collections.Counter()
    for point, count in counts.items():
        if point.kind in ("user", "covergroup"):
            label = "property" if point.kind == "user" else point.kind
            cover_points[(label, point.name, point.file, point.line)] += count
            continue
        if point.file not in sources or point.kind not in ("line", "branch"):
            continue
        skipped = excluded[point.file]
        for line in point.lines:
            if line in skipped:
                skipped[line]["hits"].add((point.file, line))
                continue
            line_hits[point.file][line] = max(line_hits[point.file].get(line, 0), count)
        is_branch = point.kind == "branch" or point.comment in BRANCH_KINDS
        if is_branch and not all(line in skipped for line in point.arm):
            branches[point.file].append((point, count))

    table = []
    gaps = []
    totals = [0, 0, 0, 0]
    for source in sources:
        if source not in line_hits and source not in branches:
            continue
        lines = line_hits[source]
        line_hit = sum(1 for c in lines.values() if c)
        branch_hit = sum(1 for _, c in branches[source] if c)
        row = [line_hit, len(lines), branch_hit, len(branches[source])]
        totals = [a + b for a, b in zip(totals, row)]
        table.append((source, row))
        for first, last in missed_ranges(lines):
            gaps.append((source, first, last, "line", sources[source][first - 1].strip()))
        for point, count in sorted(branches[source], key=lambda b: (b[0].line, b[0].column)):
            if count == 0:
                text = sources[source][point.line - 1].strip()
                gaps.append((source, point.line, point.line, point.comment, text))

    # Files of instances and continuous assignments alone carry no point
    pointless = [s for s in sources if s not in dict(table)]

    # Report
    out = []
    out.append(f"{'file':34s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    out.append("-" * 76)
    for source, (lh, lt, bh, bt) in table:
        out.append(f"{source:34s} {f'{lh}/{lt}':>13s} {percent(lh, lt):6.1f} "
                   f"{f'{bh}/{bt}':>13s} {percent(bh, bt):6.1f}")
    lh, lt, bh, bt = totals
    line_total = percent(lh, lt)
    branch_total = percent(bh, bt)
    out.append("-" * 76)
    out.append(f"{'total':34s} {f'{lh}/{lt}':>13s} {line_total:6.1f} "
               f"{f'{bh}/{bt}':>13s} {branch_total:6.1f}")
    for source in pointless:
        if source in elaborated:
            out.append(f"{source:34s} {'no line or branch point':>41s}")
        else:
            out.append(f"{source:34s} {'never built':>41s}")
            failures.append(f"{source} is built by no test and no shipped build")
    out.append("")

    out.append(f"{'exclusion':34s} {'place':34s} {'lines':>5s}  reason")
    out.append("-" * 76)
    for rule in rules:
        out.append(f"{rule['where']:34s} {rule['place']:34s} {len(rule['hits']):5d}  "
                   f"{rule['files']}: {rule['reason']}")
        if not rule["hits"]:
            failures.append(f"exclusion {rule['where']} matches no coverage point")
    out.append("")

    out.append(f"{'cover point':28s} {'kind':8s} {'hits':>8s}  {'source':22s} hit by")
    out.append("-" * 76)
    known = read_known_uncovered()
    known_misses = []
    for (kind, name, source, line), count in sorted(cover_points.items()):
        tests = sorted(set(hit_by[(name, source, line)]))
        shown = ", ".join(tests[:2]) + (f" +{len(tests) - 2}" if len(tests) > 2 else "")
        out.append(f"{name:28s} {kind:8s} {count:8d}  {f'{source}:{line}':22s} {shown or '-'}")
        if count == 0 and name in known:
            known_misses.append(f"cover point {name} never hit: {known[name]}")
        elif count == 0:
            failures.append(f"cover point {name} ({source}:{line}) never hit")
    if not cover_points:
        out.append("none in the database")
        failures.append("no covergroup or cover property in the database")
    out.append("")

    # Cover points of the random scans, from the simulator logs
    plan = read_random_plan()
    random_hits, random_passed = read_random_hits(os.path.dirname(os.path.abspath(args.cov_dir)))
    out.append(f"{'random scan cover point':34s} {'seeds':>5s}  hit by")
    out.append("-" * 76)
    if not random_passed:
        failures.append("no log of a random scan next to the coverage databases")
    for name in plan:
        tests = sorted(random_hits.get(name, ()))
        shown = " ".join(t.replace("top_random_", "") + ("" if random_passed[t] else "*")
                         for t in tests)
        out.append(f"{name:34s} {len(tests):5d}  {shown or '-'}")
        if not tests and name in known:
            known_misses.append(f"random cover point {name} never reached: {known[name]}")
        elif not tests:
            failures.append(f"random cover point {name} never reached")
    for name in sorted(set(random_hits) - set(plan)):
        out.append(f"{name:34s} {len(random_hits[name]):5d}  not in the plan")
    failing = [t for t, ok in random_passed.items() if not ok]
    if failing:
        out.append(f"* seed whose run failed: {', '.join(sorted(failing))}")
    out.append("")

    if line_total < args.line_goal:
        failures.append(f"line coverage {line_total:.1f}% is below {args.line_goal:.0f}%")
    if branch_total < args.branch_goal:
        failures.append(f"branch coverage {branch_total:.1f}% is below {args.branch_goal:.0f}%")

    with open(os.path.join(args.out, "gaps.txt"), "w") as handle:
        for source, first, last, kind, text in sorted(gaps, key=lambda g: (g[0], g[1],
                                                                          g[3] != "line")):
            place = f"{source}:{first}" + (f"-{last}" if last != first else "")
            handle.write(f"{place:40s} {kind:9s} {text}\n")
    with open(os.path.join(args.out, "covers.txt"), "w") as handle:
        for (kind, name, source, line), count in sorted(cover_points.items()):
            tests = " ".join(sorted(set(hit_by[(name, source, line)]))) or "-"
            handle.write(f"{name:28s} {count:8d}  {tests}\n")
    gap_file = os.path.relpath(os.path.join(args.out, "gaps.txt"), ROOT)
    out.append(f"{len(gaps)} gaps listed in {gap_file}")
    for miss in known_misses:
        out.append(f"KNOWN {miss}")
    for failure in failures:
        out.append(f"FAIL {failure}")
    out.append("PASS coverage" if not failures else f"FAIL coverage ({len(failures)} findings)")

    text = "\n".join(out) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
