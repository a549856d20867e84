#!/usr/bin/env python3
"""Builds and runs the self-checking tests listed in dv/tests.txt."""

import argparse
import fcntl
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "tests"
PASS_MARK = "TEST PASSED"


def parse_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.split("|")]
        if len(fields) != 7:
            sys.exit(f"{path}:{number}: expected 7 fields, got {len(fields)}")
        name, filelist, top, options, prep, plusargs, check = fields
        tests.append(dict(name=name, filelist=filelist, top=top, options=options,
                          prep=prep, plusargs=plusargs, check=check))
    return tests


def known_failures():
    path = ROOT / "dv" / "known_failures.txt"
    names = set()
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                names.add(line.split()[0])
    return names


TIMES = []  # (kind, name, phase, wall seconds, CPU seconds), one row per command
TIMES_LOCK = threading.Lock()


def run(cmd, cwd, log, timeout, record=None, env=None):
    """Runs cmd in its own process group and returns its exit code.

    The CPU time is taken from wait4, which counts every process of the command that its
    shell waited for (the compiler jobs of a build, the simulator, the check script).
    """
    with open(log, "a") as out:
        out.write(f"$ {cmd}\n")
        out.flush()
        start = time.time()
        proc = subprocess.Popen(cmd, shell=True, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                env=dict(os.environ, LBF_ROOT=str(ROOT), **(env or {})),
                                start_new_session=True)
        expired = threading.Event()

        def kill():
            expired.set()
            os.killpg(proc.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, kill)
        timer.start()
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        finally:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    if record:
        row = (*record, time.time() - start, usage.ru_utime + usage.ru_stime)
        with TIMES_LOCK:
            TIMES.append(row)
            with open(BUILD / "times.tsv", "a") as out:
                out.write("\t".join(row[:3]) + f"\t{row[3]:.1f}\t{row[4]:.1f}\n")
    if expired.is_set():
        raise subprocess.TimeoutExpired(cmd, timeout)
    return proc.returncode


BUILT = {}  # models built by this run, by build key

# Every model of the product RTL counts line, branch and cover-point hits unless
# --no-coverage is given, and each simulation leaves coverage.dat in its working directory
# for make coverage. Two kinds of Verilator model have no counters: a copy under build/ (a
# deliberate test bug), and a model at another size than the default 16 channels. The 16-channel
# models run the same RTL, the 128-channel top level is the longest build of make test, and
# the size-dependent modules of a model at another size are merged as copies of their own,
# so the few tests at that size would count their unused branches as misses.
COVERAGE_OPTIONS = "--coverage-line --coverage-user"

# The C++ of every model is compiled at -O1. The 16-channel top level then builds in about
# a fifth of the CPU time of Verilator's default -Os and simulates at nearly its speed,
# while -O0 builds in half the time of -O1 but simulates six times slower.
MODEL_CXX = "-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1"
COVERAGE = True


# A row whose file list is the four-state build runs on that script's Icarus model of the
# block's word-level netlist, which starts from unknown state and has no coverage counters.
# Its options give the channel count and any further iverilog options.
FOUR_STATE_BUILD = "dv/fourstate/build.sh"


def four_state(test):
    return test["filelist"] == FOUR_STATE_BUILD


def counts_coverage(test):
    return (COVERAGE and not test["filelist"].startswith("build/") and not resized(test)
            and not four_state(test))


def model_options(test):
    return f"{test['options']} {COVERAGE_OPTIONS}" if counts_coverage(test) else test["options"]


def build_key(test):
    return hashlib.sha1(f"{test['filelist']}|{test['top']}|{model_options(test)}".encode()).hexdigest()[:10]


def build_env():
    """Compiles through ccache where it is installed, so that models share the runtime objects."""
    env = {}
    if "OBJCACHE" not in os.environ and shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    return env


# Compile jobs per model, set from --jobs. The model is always split into four C++ groups,
# so that its compile time and memory do not depend on the job count.
BUILD_THREADS = 4


def build(test, log):
    key = build_key(test)
    if key in BUILT:
        return BUILT[key]
    obj = BUILD / "obj" / f"{test['top']}_{key}"
    lock = obj.with_suffix(".lock")
    obj.parent.mkdir(parents=True, exist_ok=True)
    # An flock ends with its holder, so that a run that was stopped leaves no stale lock.
    fd = os.open(lock, os.O_CREAT | os.O_RDWR)
    fcntl.flock(fd, fcntl.LOCK_EX)
    if key in BUILT:
        os.close(fd)
        return BUILT[key]
    try:
        if four_state(test):
            channels = (sizes(test) or ["16"])[0]
            options = re.sub(r"-G(NUM_CHANNELS|NC)=\d+", "", test["options"]).strip()
            cmd = f"{FOUR_STATE_BUILD} {obj} {channels} {options}"
            sim = obj / "model.vvp"
        else:
            cmd = (f"verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style "
                   f"--x-assign unique --x-initial unique -O2 -j {BUILD_THREADS} --output-groups 4 "
                   f"-f {test['filelist']} {ROOT}/rtl/lint/verilator.vlt --top-module {test['top']} "
                   f"{model_options(test)} {MODEL_CXX} "
                   f"-Mdir {obj} -o sim")
            sim = obj / "sim"
        # The 128-channel top-level model takes about 12 CPU minutes, far longer on a loaded machine.
        if run(cmd, ROOT, log, 5400, ("model", f"{test['top']}_{key}", "build"), build_env()) != 0:
            return None
    finally:
        os.close(fd)
    BUILT[key] = sim
    return sim


def sizes(test):
    return re.findall(r"(?:NUM_CHANNELS|NC)=(\d+)", test["options"])


def large(test):
    return "128" in sizes(test)


def resized(test):
    return any(size != "16" for size in sizes(test))


def prebuild(tests, pool):
    """Starts building every model whose file list exists, the 128-channel ones first."""
    first = {}
    for test in sorted(tests, key=lambda t: not large(t)):
        if (ROOT / test["filelist"]).exists():
            first.setdefault(build_key(test), test)
    logs = BUILD / "obj"
    logs.mkdir(parents=True, exist_ok=True)
    for test in first.values():
        pool.submit(build, test, logs / f"{test['top']}_{build_key(test)}.log")


def run_test(test, seed):
    """Runs one test and leaves its verdict in result.txt, which make coverage reads."""
    name, verdict, seconds = run_steps(test, seed)
    (BUILD / name / "result.txt").write_text(verdict + "\n")
    return name, verdict, seconds


def run_steps(test, seed):
    work = BUILD / test["name"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    log.write_text("")
    (work / "coverage.dat").unlink(missing_ok=True)
    (work / "result.txt").unlink(missing_ok=True)
    start = time.time()
    try:
        if test["prep"] and run(test["prep"], ROOT, log, 1800, ("test", test["name"], "prep")) != 0:
            return test["name"], "prep failed", time.time() - start
        sim = build(test, log)
        if sim is None:
            return test["name"], "build failed", time.time() - start
        plus = test["plusargs"].replace("{work}", str(work))
        if four_state(test):
            cmd = f"vvp -n {sim} {plus}"
        else:
            cmd = f"{sim} +verilator+rand+reset+2 +verilator+seed+{seed} {plus}"
        if run(cmd, work, log, 3600, ("test", test["name"], "simulation")) != 0:
            return test["name"], "simulation failed", time.time() - start
        if PASS_MARK not in log.read_text():
            return test["name"], f"no '{PASS_MARK}' line", time.time() - start
        if test["check"]:
            check = test["check"].replace("{work}", str(work))
            if run(check, ROOT, log, 1800, ("test", test["name"], "check")) != 0:
                return test["name"], "check failed", time.time() - start
    except subprocess.TimeoutExpired:
        return test["name"], "time-out", time.time() - start
    return test["name"], "ok", time.time() - start


def write_times(wall, jobs):
    """Prints the total of build/tests/times.tsv, which holds a row for every command as it ends."""
    builds = sum(row[4] for row in TIMES if row[0] == "model")
    tests = sum(row[4] for row in TIMES if row[0] == "test")
    print(f"wall {wall / 60:.1f} min at {jobs} jobs, CPU {(builds + tests) / 60:.1f} min "
          f"(model builds {builds / 60:.1f}, tests {tests / 60:.1f}), build/tests/times.tsv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", default=["*"])
    parser.add_argument("--list", action="append",
                        help="test list, may be given more than once (default dv/tests.txt)")
    parser.add_argument("--jobs", type=int, default=max(1, 3 * (os.cpu_count() or 2) // 4))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-coverage", action="store_true",
                        help="build the models without coverage counters")
    args = parser.parse_args()
    global BUILD_THREADS, COVERAGE
    BUILD_THREADS = max(1, min(4, args.jobs - 1))
    COVERAGE = not args.no_coverage

    lists = args.list or [str(ROOT / "dv" / "tests.txt")]
    tests = [t for path in lists for t in parse_list(Path(path))
             if any(fnmatch.fnmatch(t["name"], p) for p in args.patterns)]
    if not tests:
        sys.exit("no test matches")
    known = known_failures()
    started = time.time()
    BUILD.mkdir(parents=True, exist_ok=True)
    (BUILD / "times.tsv").write_text("kind\tname\tphase\twall_s\tcpu_s\n")
    # The models build in the background while the small tests run, and the 128-channel
    # tests come last, so that no runner waits for their long build. A failed build is not
    # recorded, so its tests build again and fail with its log.
    builder = ThreadPoolExecutor(max(1, args.jobs // 2))
    prebuild(tests, builder)
    order = sorted(tests, key=large)
    with ThreadPoolExecutor(args.jobs) as pool:
        finished = dict(zip((t["name"] for t in order), pool.map(lambda t: run_test(t, args.seed), order)))
    builder.shutdown(wait=True)
    results = [finished[t["name"]] for t in tests]

    passed = failed = expected = 0
    for name, verdict, seconds in results:
        if verdict == "ok":
            passed += 1
            state = "PASS"
        elif name in known:
            expected += 1
            state = "KNOWN"
        else:
            failed += 1
            state = "FAIL"
        print(f"{state:5} {name:40} {seconds:7.1f} s  {verdict}  build/tests/{name}/log.txt")
    if expected:
        print(f"{expected} listed known failures (dv/known_failures.txt)")
    print(f"{passed} passed, {failed} failed")
    write_times(time.time() - started, args.jobs)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
