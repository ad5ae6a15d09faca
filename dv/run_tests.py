#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the test list under the simulators
# ============================================================================
"""Run every test of dv/tests.list under the simulator and Verilator.

The simulator command comes from the make include in tools/ through the
environment, so this file stays free of tool names.
"""

import argparse
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time

from jobserver import JobSlots

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VL_BUILD_JOBS = 4
SLOTS = None
TOP_TESTBENCH = "mbf_tb_top"
TOP_DUT = "mbf_top"
MODULE_RE = re.compile(r"^\s*module\s+(\w+)", re.M)
PASS_RE = re.compile(r"^\s*PASS\b")
FAIL_RE = re.compile(r"^\s*(FAIL|FATAL|ERROR)\b|\$fatal|Assertion failed|ProcAssertFail|%Error", re.M)


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected name, runs, file list, top")
            name, runs, filelist, top = words[:4]
            rest = words[4:]
            known = "known" in rest
            plusargs = [w for w in rest if w.startswith("+")]
            params = [w for w in rest if w.startswith("-G")]
            duts = [m for w in rest if w.startswith("dut=") for m in w[4:].split(",") if m]
            seeds = [w[5:] for w in rest if w.startswith("seed=")]
            if len(seeds) > 1 or (seeds and not seeds[0].isdigit()):
                sys.exit(f"{path}:{number}: expected at most one seed=N")
            if not duts and top == TOP_TESTBENCH:
                duts = [TOP_DUT]
            tests.append(dict(name=name, runs=runs.split(","), filelist=filelist,
                              top=top, plusargs=plusargs, params=params, known=known,
                              duts=duts, seed=int(seeds[0]) if seeds else None))
    return tests


def judge(rc, output):
    """A run passes only with exit code 0, a PASS line and no failure text."""
    passed = rc == 0 and any(PASS_RE.match(l) for l in output.splitlines())
    if FAIL_RE.search(output):
        passed = False
    return passed


def run(cmd, log, timeout):
    start = time.time()
    try:
        proc = subprocess.run(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, timeout=timeout, errors="replace")
        rc, out = proc.returncode, proc.stdout
    except subprocess.TimeoutExpired as exc:
        partial = exc.stdout or ""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        rc, out = 124, partial + "\nFAIL wall-clock time-out\n"
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n" + out + "\n")
    return rc, out, time.time() - start


def list_files(filelist):
    """Source files of a file list, nested lists included, relative to the root."""
    files = []
    with open(os.path.join(ROOT, filelist)) as handle:
        words = iter(handle.read().split())
    for word in words:
        if word in ("-f", "-F"):
            files += list_files(next(words))
        elif word.endswith((".sv", ".v")):
            files.append(word)
    return files


def row_seed(test, args):
    """The seed that the row names, or the run's seed."""
    return args.seed if test["seed"] is None else test["seed"]


def random_options(test, args):
    """Options that start the design under test from random state, or an error text.

    The simulator passes over a module it does not find, so every name is
    checked against the modules that the file list declares.
    """
    if args.from_x:
        return [], None
    if not test["duts"]:
        return None, f"FAIL no design under test (dut=) for {test['name']} in the test list\n"
    declared = set()
    for name in list_files(test["filelist"]):
        with open(os.path.join(ROOT, name), errors="replace") as handle:
            declared.update(MODULE_RE.findall(handle.read()))
    missing = [m for m in test["duts"] if m not in declared]
    if missing:
        return None, f"FAIL design under test {' '.join(missing)} not in {test['filelist']}\n"
    options = shlex.split(args.random_seed.format(seed=row_seed(test, args)))
    for module in test["duts"]:
        options += shlex.split(args.random_module.format(module=module))
    return options, None


def run_sim(test, args, build):
    log = os.path.join(build, f"{test['name']}.sim.log")
    open(log, "w").close()
    options, error = random_options(test, args)
    if error:
        with open(log, "a") as handle:
            handle.write(error)
        return False, 0.0, log
    cmd = shlex.split(args.sim) + ["-f", test["filelist"], "--top", test["top"],
                                    "--seed", str(row_seed(test, args))] + options + \
        test["params"] + test["plusargs"]
    rc, out, secs = run(cmd, log, args.timeout)
    return judge(rc, out), secs, log


BUILD_RESULTS = {}
BUILD_STARTED = {}


def build_key(test, args):
    """Tests that share a file list, top and parameters share one build."""
    words = [test["filelist"], test["top"]] + test["params"] + (["cov"] if args.coverage else [])
    words += [] if args.from_x else ["random"]
    return hashlib.sha1(" ".join(words).encode()).hexdigest()[:12]


def build_dir(test, args, build):
    return os.path.join(build, "vl", f"{test['top']}_{build_key(test, args)}")


def build_verilator(test, args, build):
    """One Verilator build, shared by every test with the same key."""
    key = build_key(test, args)
    mdir = build_dir(test, args, build)
    log = os.path.join(build, "vl", f"{test['top']}_{key}.build.log")
    os.makedirs(mdir, exist_ok=True)
    open(log, "w").close()
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
           "-Wno-style", "--timescale", "1ns/1ps", "-j", str(SLOTS.granted()), "--output-split", "20000",
           "--output-split-cfuncs", "2000", "--top-module", test["top"],
           "-f", test["filelist"], "-Mdir", mdir, "-o", "sim",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"] + test["params"]
    if test["top"] == "mbf_tb_top":
        cmd.append(os.path.join("dv", "tb", "mbf_tb.vlt"))
    if not args.from_x:
        cmd += ["--x-initial", "unique", "--x-assign", "unique"]
    if args.coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    BUILD_STARTED[key] = time.time()
    rc, _, secs = run(cmd, log, args.timeout)
    BUILD_RESULTS[key] = rc
    return rc == 0, secs, log


def run_verilator(test, args, build):
    log = os.path.join(build, f"{test['name']}.vl.log")
    open(log, "w").close()
    key = build_key(test, args)
    mdir = build_dir(test, args, build)
    cov_file = os.path.join(build, "cov", test["name"] + ".dat")
    if args.coverage and os.path.exists(cov_file):
        os.remove(cov_file)
    if BUILD_RESULTS.get(key) != 0:
        with open(log, "a") as handle:
            handle.write(f"FAIL Verilator build failed, see vl/{test['top']}_{key}.build.log\n")
        return False, 0.0, log
    # Verilator draws one value for every word of an array, so the memory
    # models fill their words themselves on +RANDOM_RAM.
    cmd = [os.path.join(mdir, "sim"), f"+verilator+seed+{row_seed(test, args)}"] + test["plusargs"]
    if not args.from_x:
        cmd += ["+verilator+rand+reset+2", "+RANDOM_RAM"]
    if args.coverage:
        cmd.append(f"+verilator+coverage+file+{cov_file}")
    rc, out, secs = run(cmd, log, args.timeout)
    passed = judge(rc, out)

    # A failing run earns no coverage. A passing one is dated to its build,
    # so that the report can tell an RTL edit made after the build.
    if args.coverage and os.path.exists(cov_file):
        if passed:
            os.utime(cov_file, (BUILD_STARTED[key], BUILD_STARTED[key]))
        else:
            os.remove(cov_file)
    return passed, secs, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--sim", default=os.environ.get("SIM_CMD", ""))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="most jobs at once; under make -j the slots come from make")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--coverage", action="store_true",
                        help="instrument the Verilator runs, each writing cov/<test>.dat; "
                             "without a simulator command only the Verilator runs are made")
    parser.add_argument("--random-seed", default=os.environ.get("SIM_RANDOM_SEED", ""),
                        help="simulator option that draws the start state from {seed}")
    parser.add_argument("--random-module", default=os.environ.get("SIM_RANDOM_MODULE", ""),
                        help="simulator option that names one {module} of the design under test")
    parser.add_argument("--from-x", action="store_true",
                        help="start from unknown values instead of random state")
    args = parser.parse_args()
    if not args.sim and not args.coverage:
        sys.exit("run_tests: no simulator command (SIM_CMD); see tools/README.rst")
    if args.sim and not args.from_x and not (args.random_seed and args.random_module):
        sys.exit("run_tests: no random start state (SIM_RANDOM_SEED and SIM_RANDOM_MODULE); "
                 "see tools/README.rst, or give --from-x")
    print(f"run_tests: seed {args.seed}, start state "
          f"{'unknown (--from-x)' if args.from_x else 'random'}", flush=True)
    os.makedirs(os.path.join(args.build, "cov"), exist_ok=True)
    os.makedirs(os.path.join(args.build, "vl"), exist_ok=True)

    jobs = []
    for test in parse_list(args.list):
        if args.only and not re.search(args.only, test["name"]):
            continue
        for kind in test["runs"]:
            if kind not in ("sim", "vl"):
                sys.exit(f"run_tests: unknown run kind {kind} in {test['name']}")

            # Coverage comes from the Verilator runs only
            if args.coverage and not args.sim and kind != "vl":
                continue
            jobs.append((test, kind))

    global SLOTS
    SLOTS = JobSlots(args.jobs)
    results = []

    def report(test, kind, outcome):
        passed, secs, log = outcome
        state = "PASS" if passed else ("KNOWN-FAIL" if test["known"] else "FAIL")
        print(f"{state:10s} {test['name']:28s} {kind:3s} {secs:7.1f}s  {os.path.relpath(log, ROOT)}",
              flush=True)
        results.append((test, kind, passed, secs))

    # Verilator builds, one for every file list, top and parameters
    builds = {}
    for test, kind in jobs:
        if kind == "vl":
            builds.setdefault(build_key(test, args), test)

    def work(job):
        test, kind = job
        if kind == "build":
            return build_verilator(test, args, args.build)
        if kind == "sim":
            return run_sim(test, args, args.build)
        return run_verilator(test, args, args.build)

    def width(job):
        return VL_BUILD_JOBS if job[1] == "build" else 1

    def ready(job):
        return job[1] != "vl" or build_key(job[0], args) in BUILD_RESULTS

    # The builds first, the top-level ones ahead, then the Verilator runs,
    # which are the longest, then the simulator runs. A Verilator run waits
    # for its build, and the simulator runs go on meanwhile.
    jobs.sort(key=lambda job: job[1] != "vl")
    build_jobs = sorted(((test, "build") for test in builds.values()),
                        key=lambda job: job[0]["top"] != TOP_TESTBENCH)
    for (test, kind), outcome in SLOTS.run(work, build_jobs + jobs, width=width, ready=ready):
        if kind != "build":
            report(test, kind, outcome)
            continue
        passed, secs, log = outcome
        print(f"{'BUILT' if passed else 'FAIL':10s} {test['top']:28s} vl  {secs:7.1f}s  "
              f"{os.path.relpath(log, ROOT)}", flush=True)

    passed = sum(1 for _, _, p, _ in results if p)
    failed = sum(1 for t, _, p, _ in results if not p and not t["known"])
    known = sum(1 for t, _, p, _ in results if not p and t["known"])
    if known:
        print(f"known issues: {known} run(s) failing as listed in the README")
    if not results:
        print("run_tests: no test selected")
        return 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
