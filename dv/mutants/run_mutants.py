#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : runs each mutant of the table against its test
# ============================================================================
"""Apply each one-line fault of the mutant table to a copy of its RTL file and run
the row's test on it under the simulator, or its equivalence proof.

The simulator, its elaboration-only command and the equivalence checker come
from the make include in tools/ through SIM_CMD, SIM_ELAB_CMD and
MUTANT_EQUIV_CMD, so this file stays free of tool names.
"""

import argparse
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv"))
from jobserver import JobSlots  # noqa: E402
from run_tests import FAIL_RE, PASS_RE, judge, parse_list, row_seed  # noqa: E402

HERE = os.path.join(ROOT, "dv", "mutants")
HEADER = ["id", "file", "line", "unit", "class", "operator", "test", "old", "new", "waiver"]
PROOF_HEADER = ["id", "checker", "target", "files", "options"]
CHECKERS = ("equiv", "eqy")
PROVED_TAG = "proved:"
MAX_WAIVED = 2
KEEP_CHARS = 1 << 20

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
def session(leader):
    """Processes of the session that a command leads. The proof tools start
    process groups of their own, so ending the command's group alone would
    leave solvers running."""
    members = []
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == leader:
            members.append(int(entry))
    return members


def run(cmd, log, timeout, cwd=ROOT, stop_at_failure=False):
    """Exit code, output, time-out flag and CPU seconds of one command.

    With stop_at_failure the command is ended at its first line of failure
    text, because judge() can then only fail the run and the rest of the test
    adds nothing to the verdict.
    """
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
    try:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", start_new_session=True)
    except OSError as exc:
        out = f"run_mutants: {cmd[0]}: {exc.strerror}"
        with open(log, "a") as handle:
            handle.write(out + "\n")
        return 127, out, False, 0.0

    timed_out = threading.Event()

    def end_group():
        for pid in session(proc.pid):
            try:
                os.kill(pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    def expire():
        timed_out.set()
        end_group()

    # Output goes to the log as it comes. Past KEEP_CHARS only the first PASS
    # line and the first failure line are kept in memory, which is all that
    # judge() needs, because a broken test can print gigabytes.
    timer = threading.Timer(timeout, expire)
    timer.start()
    kept = []
    size = 0
    left_out = 0
    have_pass = have_failure = stopped = False
    with open(log, "a") as handle:
        for line in proc.stdout:
            handle.write(line)
            failure = bool(FAIL_RE.search(line))
            passing = bool(PASS_RE.match(line))
            if size < KEEP_CHARS or (failure and not have_failure) or (passing and not have_pass):
                kept.append(line)
                size += len(line)
            else:
                left_out += 1
            have_failure |= failure
            have_pass |= passing
            if stop_at_failure and failure and not stopped:
                stopped = True
                handle.write("run_mutants: stopped at the first failure\n")
                end_group()
    timer.cancel()
    proc.stdout.close()

    # Usage of the command and of every process it waited for
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    rc = 124 if timed_out.is_set() else proc.returncode
    if left_out:
        kept.append(f"run_mutants: {left_out} lines only in {log}\n")
    out = "".join(kept)
    with open(log, "a") as handle:
        handle.write(f"\nrun_mutants: exit {rc}, {cpu:.1f} s of CPU\n")
    return rc, out, timed_out.is_set(), cpu


def apply_fault(row, copy_rtl):
    """Write the faulty copy of the row's file. Returns (state, note), state None
    when applied."""
    source = os.path.join(ROOT, row["file"])
    if not os.path.exists(source):
        return LINE_GONE, "file gone"
    with open(source) as handle:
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
    os.makedirs(copy_rtl, exist_ok=True)
    with open(copied(row, copy_rtl), "w") as handle:
        handle.write("\n".join(lines))
    return None, note


def copied(row, copy_rtl):
    """Path of the faulty copy of the row's file."""
    return os.path.join(copy_rtl, os.path.relpath(row["file"], "rtl"))


def write_list(path, files):
    with open(path, "w") as handle:
        handle.write("\n".join(files) + "\n")


def prepare(row, args):
    """Fresh work folder of a row, its log and the folder of the faulty file."""
    work = os.path.join(args.build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    log = os.path.join(work, "run.log")
    open(log, "w").close()
    return work, os.path.join(work, "rtl"), log


def run_proof(row, proof, args):
    """Equivalence of the mutant and the RTL, by the proof kept for the row."""
    work, copy_rtl, log = prepare(row, args)
    start = time.time()

    state, note = apply_fault(row, copy_rtl)
    if state:
        return state, note, time.time() - start, 0.0, log
    if row["file"] not in proof["files"]:
        return NOT_JUDGED, f"{row['file']} is not in the proof", 0.0, 0.0, log

    # File lists of both sides, the faulty copy on the mutant side
    golden = os.path.join(work, "golden.f")
    candidate = os.path.join(work, "candidate.f")
    write_list(golden, [os.path.join(ROOT, f) for f in proof["files"]])
    write_list(candidate, [copied(row, copy_rtl) if f == row["file"] else os.path.join(ROOT, f)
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
    rc, out, timed_out, cpu = run(cmd, log, args.proof_timeout + 120,
                                  cwd=work if proof["checker"] == "eqy" else ROOT)
    if timed_out:
        return TIME_OUT, "in the proof", time.time() - start, cpu, log
    if rc != 0 or (proof["checker"] == "eqy" and not eqy_passed(out)):
        return NO_PROOF, out.strip().splitlines()[-1][:80] if out.strip() else "", \
            time.time() - start, cpu, log
    return PROVED, note, time.time() - start, cpu, log


def eqy_passed(out):
    """Every partition of the open checker proved, none failed or left unknown."""
    return ("Successfully proved designs equivalent" in out
            and "Failed to prove" not in out)


def run_mutant(row, test, args):
    work, copy_rtl, log = prepare(row, args)
    start = time.time()

    state, note = apply_fault(row, copy_rtl)
    if state:
        return state, note, time.time() - start, 0.0, log

    # File list with the faulty copy in place of the row's file
    words = flatten(test["filelist"])
    if row["file"] not in [os.path.normpath(w) for w in words]:
        return NOT_JUDGED, f"{row['file']} is not in {test['filelist']}", 0.0, 0.0, log
    words = [os.path.relpath(copied(row, copy_rtl), ROOT)
             if os.path.normpath(w) == row["file"] else w for w in words]
    filelist = os.path.join(work, "files.f")
    write_list(filelist, words)

    # Build, then run up to the first failure
    cmd = shlex.split(args.elab) + ["-f", filelist, "--top", test["top"]] + test["params"]
    rc, _, timed_out, build_cpu = run(cmd, log, args.timeout)
    if timed_out:
        return TIME_OUT, "in the build", time.time() - start, build_cpu, log
    if rc != 0:
        return NO_BUILD, "", time.time() - start, build_cpu, log
    cmd = (shlex.split(args.sim) + ["-f", filelist, "--top", test["top"],
                                    "--seed", str(row_seed(test, args))] + test["params"] + test["plusargs"])
    rc, out, timed_out, run_cpu = run(cmd, log, args.timeout, stop_at_failure=True)
    cpu = build_cpu + run_cpu
    if timed_out:
        return TIME_OUT, "", time.time() - start, cpu, log
    return (SURVIVED if judge(rc, out) else KILLED), note, time.time() - start, cpu, log


def run_baseline(test, args):
    """The test must pass on the real RTL before its mutants can be judged."""
    log = os.path.join(args.build, "baseline", f"{test['name']}.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    open(log, "w").close()
    start = time.time()
    cmd = (shlex.split(args.sim) + ["-f", test["filelist"], "--top", test["top"],
                                    "--seed", str(row_seed(test, args))] + test["params"] + test["plusargs"])
    rc, out, timed_out, cpu = run(cmd, log, args.timeout)
    return not timed_out and judge(rc, out), time.time() - start, cpu


# ============================================================================
# Order and pool
# ============================================================================
# Wall seconds of items without a time of an earlier run: the open checker's
# proofs take minutes, and a baseline runs its whole test
FIRST_GUESS = {"eqy": 300.0, "equiv": 30.0, "baseline": 60.0, "mutant": 20.0}


def first_guess(item, proofs):
    kind, key = item
    return FIRST_GUESS[proofs[key]["checker"] if kind == "proof" else kind]


def seconds(item, result):
    return result[1] if item[0] == "baseline" else result[2]


def read_times(path):
    """Wall seconds of each item in the last run into the same build folder."""
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 3:
                    times[(fields[0], fields[1])] = float(fields[2])
    return times


def write_times(path, times):
    with open(path, "w") as handle:
        for (kind, key), value in sorted(times.items()):
            handle.write(f"{kind} {key} {value:.1f}\n")


def run_pool(jobs, items, work):
    """work(item) of every item, at most jobs at a time, started in the order
    given, with slots from make's jobserver under make -j. Returns the results
    in that order."""
    results = {}
    slots = JobSlots(jobs)
    for index, result in slots.run(lambda i: work(items[i]), list(range(len(items)))):
        results[index] = result
    return [results[index] for index in range(len(items))]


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

    # Baselines, proofs and mutants share one pool. A mutant starts before its
    # baseline has passed, and its result is set aside when the baseline fails.
    results = {}
    needed = sorted({r["test"] for r in chosen if r["test"] in tests and r["id"] not in proofs})
    items = [("baseline", name) for name in needed]
    for row in chosen:
        if row["id"] in proofs:
            if proofs[row["id"]]["checker"] == "equiv" and not args.equiv:
                results[row["id"]] = (NOT_JUDGED, "no equivalence checker command "
                                      "(MUTANT_EQUIV_CMD)", 0.0, 0.0, "")
            else:
                items.append(("proof", row["id"]))
        elif row["test"] not in tests:
            results[row["id"]] = (NOT_JUDGED, f"no test {row['test']} in the test list",
                                  0.0, 0.0, "")
        else:
            items.append(("mutant", row["id"]))
    by_id = {row["id"]: row for row in chosen}

    def work(item):
        kind, key = item
        if kind == "baseline":
            return run_baseline(tests[key], args)
        if kind == "proof":
            return run_proof(by_id[key], proofs[key], args)
        return run_mutant(by_id[key], tests[by_id[key]["test"]], args)

    # Longest first, so that no long item starts last
    history = os.path.join(args.build, "times.tsv")
    before = read_times(history)
    items.sort(key=lambda item: before.get(item, first_guess(item, proofs)), reverse=True)
    start = time.time()
    done = dict(zip(items, run_pool(args.jobs, items, work)))
    wall = time.time() - start
    write_times(history, {item: seconds(item, done[item]) for item in items})

    baseline = {name: done[("baseline", name)][0] for name in needed}
    for kind, key in items:
        if kind == "baseline":
            continue
        test = by_id[key]["test"]
        if kind == "mutant" and not baseline[test]:
            results[key] = (NOT_JUDGED, f"test {test} fails on the real RTL", 0.0, 0.0,
                            os.path.join(args.build, "baseline", test + ".log"))
        else:
            results[key] = done[(kind, key)]

    # Report
    print(f"{'id':5s} {'unit':6s} {'class':7s} {'operator':18s} {'test':10s} {'result':11s} "
          f"{'time':>6s} {'cpu':>6s}  where")
    passed = failed = killed = proved = waived = survived = 0
    survivors = []
    for row in chosen:
        state, note, secs, cpu, _ = results[row["id"]]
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
              f"{row['test']:10s} {shown:11s} {secs:6.1f} {cpu:6.1f}  {where}")
    for row in later:
        print(f"{row['id']:5s} {row['unit']:6s} {row['class']:7s} {row['operator']:18s} "
              f"{row['test']:10s} {'not run yet':11s} {'':6s} {'':6s}  {row['file']}:{row['line']}")

    for row in survivors:
        print(f"\nsurvivor {row['id']} {row['file']}:{row['line']} ({row['test']})")
        print(f"  old: {row['old'].strip()}")
        print(f"  new: {row['new'].strip()}")
        if row["waiver"].strip():
            print(f"  waived: {row['waiver'].strip()}")

    print()
    cpu = sum(result[-1] if item[0] == "baseline" else result[3] for item, result in done.items())
    print(f"wall {wall:.0f} s, CPU {cpu:.0f} s on {args.jobs} jobs")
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
