#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : runs each mutant of the table against its test
# ============================================================================
"""Apply each one-line fault of the mutant table to a copy of rtl/ and run
the row's test on it under the simulator, or its equivalence proof.

The simulator, its elaboration-only command and the equivalence checker come
from the make include in tools/ through SIM_CMD, SIM_ELAB_CMD and
MUTANT_EQUIV_CMD, so this file stays free of tool names.
"""

import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import judge, parse_list  # noqa: E402

HERE = os.path.join(ROOT, "dv", "mutants")
HEADER = ["id", "file", "line", "unit", "class", "operator", "test", "old", "new", "waiver"]
PROOF_HEADER = ["id", "checker", "target", "files", "options"]
CHECKERS = ("equiv", "eqy")
PROVED_TAG = "proved:"
MAX_WAIVED = 2

KILLED = "killed"
PROVED = "proved"
NO_PROOF = "no proof"
SURVIVED = "survived"
NO_BUILD = "no build"
TIME_OUT = "time-out"
LINE_GONE = "line gone"
NOT_JUDGED = "not judged"


# ============================================================================
# Table and lists
# ============================================================================
def read_table(path):
    with open(path) as handle:
        lines = handle.read().split("\n")
    if not lines or lines[0].split("\t") != HEADER:
        sys.exit(f"run_mutants: {path} does not start with the table header")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        if not line:
            continue
        fields = line.split("\t")
        if len(fields) != len(HEADER):
            sys.exit(f"run_mutants: {path}:{number}: {len(fields)} columns, not {len(HEADER)}")
        rows.append(dict(zip(HEADER, fields)))
    ids = [row["id"] for row in rows]
    if len(ids) != len(set(ids)):
        sys.exit(f"run_mutants: {path}: repeated ids")
    waived = [row["id"] for row in rows if is_waiver(row)]
    if len(waived) > MAX_WAIVED:
        sys.exit(f"run_mutants: {len(waived)} rows waived ({', '.join(waived)}), "
                 f"at most {MAX_WAIVED} are allowed")
    return rows


def is_proved(row):
    """A row whose mutant is equal to the RTL at the ports, by a kept proof."""
    return row["waiver"].strip().startswith(PROVED_TAG)


def is_waiver(row):
    return bool(row["waiver"].strip()) and not is_proved(row)


def read_proofs(path, rows):
    """Proof of each row marked proved, and of no other row."""
    with open(path) as handle:
        lines = handle.read().split("\n")
    if not lines or lines[0].split("\t") != PROOF_HEADER:
        sys.exit(f"run_mutants: {path} does not start with the proof header")
    proofs = {}
    for number, line in enumerate(lines[1:], 2):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(PROOF_HEADER):
            sys.exit(f"run_mutants: {path}:{number}: {len(fields)} columns, "
                     f"not {len(PROOF_HEADER)}")
        proof = dict(zip(PROOF_HEADER, fields))
        if proof["checker"] not in CHECKERS:
            sys.exit(f"run_mutants: {path}:{number}: unknown checker {proof['checker']}")
        proof["files"] = [f for f in proof["files"].split(",") if f]
        proof["options"] = proof["options"].split()
        proofs[proof["id"]] = proof
    marked = {row["id"] for row in rows if is_proved(row)}
    if marked != set(proofs):
        sys.exit(f"run_mutants: rows marked proved ({', '.join(sorted(marked)) or 'none'}) "
                 f"and proofs of {os.path.relpath(path, ROOT)} "
                 f"({', '.join(sorted(proofs)) or 'none'}) differ")
    return proofs


def read_units(path):
    units = []
    with open(path) as handle:
        for line in handle:
            units += line.split("#", 1)[0].split()
    return units


def committed(path):
    """True when the table is tracked and equal to the committed version."""
    tracked = subprocess.run(["git", "ls-files", "--error-unmatch", path], cwd=ROOT,
                             capture_output=True)
    if tracked.returncode != 0:
        return False
    changed = subprocess.run(["git", "diff", "--quiet", "HEAD", "--", path], cwd=ROOT)
    return changed.returncode == 0


def flatten(filelist, seen=None):
    """Arguments of a file list with nested -f and -F lists expanded."""
    seen = seen or set()
    if filelist in seen:
        sys.exit(f"run_mutants: {filelist} includes itself")
    seen = seen | {filelist}
    words = []
    with open(os.path.join(ROOT, filelist)) as handle:
        for line in handle:
            words += shlex.split(line.split("//", 1)[0].split("#", 1)[0])
    result = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if word == "-F":
                nested = os.path.join(os.path.dirname(filelist), nested)
            result += flatten(os.path.normpath(nested), seen)
            index += 2
            continue
        result.append(word)
        index += 1
    return result


# ============================================================================
# One mutant
# ============================================================================
def run(cmd, log, timeout, cwd=ROOT):
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
    try:
        proc = subprocess.run(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout, errors="replace")
        rc, out, timed_out = proc.returncode, proc.stdout, False
    except subprocess.TimeoutExpired as exc:
        out = exc.stdout or ""
        if isinstance(out, bytes):
            out = out.decode(errors="replace")
        rc, timed_out = 124, True
    except OSError as exc:
        rc, out, timed_out = 127, f"run_mutants: {cmd[0]}: {exc.strerror}", False
    with open(log, "a") as handle:
        handle.write(out + "\n")
    return rc, out, timed_out


def apply_fault(row, copy_rtl):
    """Edit the copy. Returns (state, note) with state None when applied."""
    path = os.path.join(copy_rtl, os.path.relpath(row["file"], "rtl"))
    if not os.path.exists(path):
        return LINE_GONE, "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1] == row["old"]):
        matches = [i + 1 for i, text in enumerate(lines) if text == row["old"]]
        if not matches:
            return LINE_GONE, ""
        if len(matches) > 1:
            return NOT_JUDGED, f"old text on {len(matches)} lines"
        number = matches[0]
        note = f"moved to line {number}"
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None, note


def write_list(path, files):
    with open(path, "w") as handle:
        handle.write("\n".join(files) + "\n")


def run_proof(row, proof, args):
    """Equivalence of the mutant and the RTL, by the proof kept for the row."""
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    copy_rtl = os.path.join(work, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), copy_rtl)
    log = os.path.join(work, "run.log")
    open(log, "w").close()
    start = time.time()

    state, note = apply_fault(row, copy_rtl)
    if state:
        return state, note, time.time() - start, log
    if row["file"] not in proof["files"]:
        return NOT_JUDGED, f"{row['file']} is not in the proof", 0.0, log

    # File lists of both sides, the copy in place of rtl/ on the mutant side
    golden = os.path.join(work, "golden.f")
    candidate = os.path.join(work, "candidate.f")
    write_list(golden, [os.path.join(ROOT, f) for f in proof["files"]])
    write_list(candidate, [os.path.join(copy_rtl, os.path.relpath(f, "rtl"))
                           if f.startswith("rtl/") else os.path.join(ROOT, f)
                           for f in proof["files"]])

    if proof["checker"] == "equiv":
        cmd = (shlex.split(args.equiv) + ["--top", proof["target"], "--golden", golden,
                                          "--candidate", candidate,
                                          "--work", os.path.join(work, "equiv"),
                                          "--wall", str(args.proof_timeout)] + proof["options"])
    else:
        # The configuration reads golden.f and candidate.f from its own folder
        config = os.path.join(work, os.path.basename(proof["target"]))
        shutil.copy(os.path.join(ROOT, proof["target"]), config)
        cmd = shlex.split(args.eqy) + ["-f", "-d", os.path.join(work, "eqy")] + \
            proof["options"] + [config]
    rc, out, timed_out = run(cmd, log, args.proof_timeout + 120,
                             cwd=work if proof["checker"] == "eqy" else ROOT)
    if timed_out:
        return TIME_OUT, "in the proof", time.time() - start, log
    if rc != 0 or (proof["checker"] == "eqy" and not eqy_passed(out)):
        return NO_PROOF, out.strip().splitlines()[-1][:80] if out.strip() else "", \
            time.time() - start, log
    return PROVED, note, time.time() - start, log


def eqy_passed(out):
    """Every partition of the open checker proved, none failed or left unknown."""
    return ("Successfully proved designs equivalent" in out
            and "Failed to prove" not in out)


def run_mutant(row, test, args):
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    copy_rtl = os.path.join(work, "rtl")
    shutil.copytree(os.path.join(ROOT, "rtl"), copy_rtl)
    log = os.path.join(work, "run.log")
    open(log, "w").close()
    start = time.time()

    state, note = apply_fault(row, copy_rtl)
    if state:
        return state, note, time.time() - start, log

    # File list with the copy in place of rtl/
    words = flatten(test["filelist"])
    if row["file"] not in [os.path.normpath(w) for w in words]:
        return NOT_JUDGED, f"{row['file']} is not in {test['filelist']}", 0.0, log
    words = [os.path.relpath(os.path.join(copy_rtl, os.path.relpath(w, "rtl")), ROOT)
             if os.path.normpath(w).startswith("rtl/") else w for w in words]
    filelist = os.path.join(work, "files.f")
    with open(filelist, "w") as handle:
        handle.write("\n".join(words) + "\n")

    # Build, then run
    cmd = shlex.split(args.elab) + ["-f", filelist, "--top", test["top"]] + test["params"]
    rc, _, timed_out = run(cmd, log, args.timeout)
    if timed_out:
        return TIME_OUT, "in the build", time.time() - start, log
    if rc != 0:
        return NO_BUILD, "", time.time() - start, log
    cmd = (shlex.split(args.sim) + ["-f", filelist, "--top", test["top"],
                                    "--seed", str(args.seed)] + test["params"] + test["plusargs"])
    rc, out, timed_out = run(cmd, log, args.timeout)
    if timed_out:
        return TIME_OUT, "", time.time() - start, log
    return (SURVIVED if judge(rc, out) else KILLED), note, time.time() - start, log


def run_baseline(test, args):
    """The test must pass on the real RTL before its mutants can be judged."""
    log = os.path.join(args.build, "baseline", f"{test['name']}.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    open(log, "w").close()
    cmd = (shlex.split(args.sim) + ["-f", test["filelist"], "--top", test["top"],
                                    "--seed", str(args.seed)] + test["params"] + test["plusargs"])
    rc, out, timed_out = run(cmd, log, args.timeout)
    return not timed_out and judge(rc, out)


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser(description="Run the mutants of the mutant table.")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default="", help="comma-separated units to run")
    parser.add_argument("--ci", action="store_true",
                        help="run the units listed in dv/mutants/units_in_ci.txt")
    parser.add_argument("--ids", default="", help="comma-separated ids to run")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--sim", default=os.environ.get("SIM_CMD", ""))
    parser.add_argument("--elab", default=os.environ.get("SIM_ELAB_CMD", ""))
    parser.add_argument("--equiv", default=os.environ.get("MUTANT_EQUIV_CMD", ""),
                        help="equivalence proof of the team's checker")
    parser.add_argument("--eqy", default="eqy", help="open equivalence checker")
    parser.add_argument("--proofs", default=os.path.join(HERE, "proofs.tsv"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--proof-timeout", type=int, default=900,
                        help="wall budget of one equivalence proof, in s")
    args = parser.parse_args()
    if not args.sim or not args.elab:
        sys.exit("run_mutants: no simulator command (SIM_CMD and SIM_ELAB_CMD); "
                 "see tools/README.rst")
    args.build = os.path.abspath(args.build)
    table = os.path.abspath(args.table)
    if not os.path.exists(table):
        print(f"run_mutants: no table {os.path.relpath(table, ROOT)}")
        print("0 passed, 1 failed")
        return 1

    # The committed table is run only as committed
    inside = not os.path.relpath(table, ROOT).startswith("..")
    in_build = os.path.relpath(table, ROOT).startswith("build" + os.sep)
    if inside and not in_build and not committed(os.path.relpath(table, ROOT)):
        print(f"run_mutants: {os.path.relpath(table, ROOT)} differs from the committed table; "
              "commit it before the run")
        print("0 passed, 1 failed")
        return 1

    rows = read_table(table)
    proofs = read_proofs(os.path.abspath(args.proofs), rows)
    if args.ci:
        units = read_units(os.path.join(HERE, "units_in_ci.txt"))
    else:
        units = [u for u in args.units.split(",") if u] or sorted({r["unit"] for r in rows})
    ids = [i for i in args.ids.split(",") if i]
    chosen = [r for r in rows if r["unit"] in units and (not ids or r["id"] in ids)]
    later = [r for r in rows if r not in chosen]
    tests = {t["name"]: t for t in parse_list(args.list)}

    # Baselines of the tests in use
    results = {}
    needed = sorted({r["test"] for r in chosen if r["test"] in tests and r["id"] not in proofs})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(zip(needed, pool.map(lambda n: run_baseline(tests[n], args), needed)))

    # Mutants
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in chosen:
            if row["id"] in proofs:
                if proofs[row["id"]]["checker"] == "equiv" and not args.equiv:
                    results[row["id"]] = (NOT_JUDGED, "no equivalence checker command "
                                          "(MUTANT_EQUIV_CMD)", 0.0, "")
                else:
                    futures[pool.submit(run_proof, row, proofs[row["id"]], args)] = row["id"]
            elif row["test"] not in tests:
                results[row["id"]] = (NOT_JUDGED, f"no test {row['test']} in the test list",
                                      0.0, "")
            elif not baseline[row["test"]]:
                results[row["id"]] = (NOT_JUDGED, f"test {row['test']} fails on the real RTL",
                                      0.0, os.path.join(args.build, "baseline",
                                                        row["test"] + ".log"))
            else:
                futures[pool.submit(run_mutant, row, tests[row["test"]], args)] = row["id"]
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    # Report
    print(f"{'id':5s} {'unit':6s} {'class':7s} {'operator':18s} {'test':10s} {'result':11s} "
          f"{'time':>6s}  where")
    passed = failed = killed = proved = waived = survived = 0
    survivors = []
    for row in chosen:
        state, note, secs, _ = results[row["id"]]
        shown = state
        if state == KILLED:
            passed += 1
            killed += 1
        elif state == PROVED:
            passed += 1
            proved += 1
        elif is_waiver(row):
            waived += 1
            shown = state + " (waived)"
        else:
            failed += 1
            survived += state == SURVIVED
        if state == SURVIVED:
            survivors.append(row)
        where = f"{row['file']}:{row['line']}" + (f"  {note}" if note else "")
        print(f"{row['id']:5s} {row['unit']:6s} {row['class']:7s} {row['operator']:18s} "
              f"{row['test']:10s} {shown:11s} {secs:6.1f}  {where}")
    for row in later:
        print(f"{row['id']:5s} {row['unit']:6s} {row['class']:7s} {row['operator']:18s} "
              f"{row['test']:10s} {'not run yet':11s} {'':6s}  {row['file']}:{row['line']}")

    for row in survivors:
        print(f"\nsurvivor {row['id']} {row['file']}:{row['line']} ({row['test']})")
        print(f"  old: {row['old'].strip()}")
        print(f"  new: {row['new'].strip()}")
        if row["waiver"].strip():
            print(f"  waived: {row['waiver'].strip()}")

    print()
    print(f"killed {killed}, proved equivalent {proved}, waived {waived}, "
          f"survived {survived}, other failures {failed - survived}")
    if later:
        print(f"{len(later)} not run yet")
    if not chosen:
        print("run_mutants: no mutant selected")
        failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
