#!/usr/bin/env python3
# ============================================================================
# run_tests.py : builds the models, runs the tests and counts results
# ============================================================================
"""Run every test of a test list and print one line per test.

The model of each top and file list is built once, all models in parallel
under one make job server of --jobs jobs, before any test starts. The tests
then run --jobs at a time from those models, the longest of the last run
first. A test passes only if its simulator exits with 0 and the last line
that the testbench printed starting with "TEST " is "TEST PASSED". Tests in
the known-failure list still run; their failures are reported as known
issues and not counted. The last line printed is "N passed, N failed".
"""

import argparse
import hashlib
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

RESULT_LINE = re.compile(r"^TEST (PASSED|FAILED)\s*$")

# Make variables of an outer make are dropped, so that the model builds
# get the job server of their own make call.
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")


def read_table(path, min_columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < min_columns:
                sys.exit(f"{path}:{number}: expected at least {min_columns} columns")
            rows.append(words)
    return rows


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    if not reason.strip():
                        sys.exit(f"{path}: {name} has no reason")
                    known[name] = reason.strip()
    return known


def clean_environment(build_dir):
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    env["LQ_BUILD"] = build_dir
    return env


def source_count(filelist, seen=None):
    """Number of lines a file list names, with its nested lists."""
    seen = set() if seen is None else seen
    if filelist in seen or not os.path.exists(filelist):
        return 0
    seen.add(filelist)
    count = 0
    with open(filelist) as handle:
        for line in handle:
            words = line.split("//", 1)[0].split()
            if len(words) == 2 and words[0] in ("-f", "-F"):
                count += source_count(words[1], seen)
            elif words:
                count += 1
    return count


def read_seconds(path):
    try:
        with open(path) as handle:
            return float(handle.read().strip())
    except (OSError, ValueError):
        return None


def build_cpu(path):
    """Processor seconds of the children, from the second line of "times"."""
    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
        total = 0.0
        for word in lines[1].split():
            minutes, _, rest = word.partition("m")
            total += 60 * float(minutes) + float(rest.rstrip("s"))
        return total
    except (OSError, ValueError, IndexError):
        return 0.0


def write_seconds(path, seconds):
    with open(path, "w") as handle:
        handle.write(f"{seconds:.1f}\n")


# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
def build_models(tests, runner, build_dir, jobs):
    """Build one model per simulator, top and file list.

    Returns a map from each of these keys to None when built, or to the path
    of the log when the build failed.
    """
    models = sorted({tuple(test[1:4]) for test in tests})
    model_dir = os.path.join(build_dir, "models")
    os.makedirs(model_dir, exist_ok=True)

    # Largest first: the last build time, or the file list's length
    def stem(model):
        digest = hashlib.sha1(model[2].encode()).hexdigest()[:8]
        return os.path.join(model_dir, f"{model[0]}_{model[1]}_{digest}")

    def cost(model):
        seconds = read_seconds(stem(model) + ".seconds")
        return (seconds if seconds is not None else 0.0, source_count(model[2]))

    entries = [(model, stem(model)) for model in sorted(models, key=cost, reverse=True)]

    makefile = os.path.join(model_dir, "models.mk")
    runner_path = os.path.abspath(runner)
    with open(makefile, "w") as handle:
        handle.write("# Written by dv/run_tests.py, one target a model\n")
        handle.write("all: " + " ".join(f"model{index}" for index in range(len(entries))) + "\n")
        handle.write(".PHONY: all " + " ".join(f"model{index}" for index in range(len(entries))) + "\n")
        for index, (model, stem) in enumerate(entries):
            command = " ".join(shlex.quote(word) for word in [runner_path, "build", *model])
            log = shlex.quote(stem + ".log")
            status = shlex.quote(stem + ".status")
            handle.write(f"model{index}:\n")
            # "times" gives the processor time of the build as its second line
            handle.write(f"\t+@rm -f {status}; start=$$(date +%s.%N); "
                         f"{command} >{log} 2>&1; echo $$? >{status}; "
                         f"awk -v s=$$start -v e=$$(date +%s.%N) 'BEGIN {{ printf \"%.1f\\n\", e - s }}' "
                         f">{shlex.quote(stem + '.seconds')}; times >{shlex.quote(stem + '.times')}\n")

    start = time.monotonic()
    subprocess.run(["make", "-k", "-s", f"-j{max(1, jobs)}", "-f", makefile, "all"],
                   env=clean_environment(build_dir), check=False)
    results = {}
    for model, stem in entries:
        code = read_seconds(stem + ".status")
        results[model] = None if code == 0 else stem + ".log"
        seconds = read_seconds(stem + ".seconds")
        if model[0] != "sim" and model[0] != "native":
            state = "built" if code == 0 else "FAILED"
            print(f"model  {model[1]} ({model[2]}) {state}  [{seconds or 0:.0f} s, "
                  f"cpu {build_cpu(stem + '.times'):.0f} s]", flush=True)
    print(f"models ready in {time.monotonic() - start:.0f} s", flush=True)
    return results


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
def run_command(command, log, timeout, env):
    """Run a command in its own process group; returns (code, cpu seconds).

    The code is None when the wall-clock limit ended it.
    """
    process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, env=env,
                               start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def run_one(test, runner, build_dir, timeout):
    name, simulator, top, filelist, seed = test[:5]
    plusargs = test[5:]
    workdir = os.path.join(build_dir, "tests", name)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(workdir, "run.log")
    command = [runner, simulator, top, filelist, seed, workdir] + plusargs
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        code, cpu = run_command(command, log, timeout, clean_environment(build_dir))
    seconds = (time.monotonic() - start, cpu)
    if code is None:
        return name, False, f"wall-clock timeout after {timeout} s", log_path, seconds
    write_seconds(os.path.join(workdir, "seconds"), seconds[1])
    verdict = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT_LINE.match(line)
            if match:
                verdict = match.group(1)
    if code != 0:
        return name, False, f"exit code {code}", log_path, seconds
    if verdict is None:
        return name, False, "no TEST PASSED or TEST FAILED line", log_path, seconds
    if verdict != "PASSED":
        return name, False, "testbench reported TEST FAILED", log_path, seconds
    return name, True, "", log_path, seconds


def report(outcome, known):
    name, ok, reason, log_path, seconds = outcome
    if name in known:
        if ok:
            line = f"PASS   {name}  (listed as known issue: {known[name]}; remove it)"
        else:
            line = f"KNOWN  {name}  {reason}  ({known[name]})  {log_path}"
    elif ok:
        line = f"PASS   {name}"
    else:
        line = f"FAIL   {name}  {reason}  {log_path}"
    print(f"{line}  [{seconds[0]:.0f} s, cpu {seconds[1]:.0f} s]", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_fail.list")
    parser.add_argument("--runner", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_table(args.list, 5)
    names = [test[0] for test in tests]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"{args.list}: duplicate test names {sorted(duplicates)}")
    known = read_known(args.known)
    if args.names:
        missing = set(args.names) - set(names)
        if missing:
            sys.exit(f"unknown tests {sorted(missing)}")
        tests = [test for test in tests if test[0] in args.names]

    start = time.monotonic()
    models = build_models(tests, args.runner, args.build, args.jobs)

    # Longest first, by the last run's processor time; new tests go first
    def last_time(test):
        seconds = read_seconds(os.path.join(args.build, "tests", test[0], "seconds"))
        return float("inf") if seconds is None else seconds

    passed = failed = 0
    outcomes = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for test in sorted(tests, key=last_time, reverse=True):
            build_log = models.get(tuple(test[1:4]))
            if build_log is not None:
                outcomes.append((test[0], False, "model build failed", build_log, (0.0, 0.0)))
            else:
                futures.append(pool.submit(run_one, test, args.runner, args.build, args.timeout))
        for future in as_completed(futures):
            outcomes.append(future.result())
            report(outcomes[-1], known)
    for outcome in outcomes:
        if outcome[2] == "model build failed":
            report(outcome, known)
    for name, ok, reason, log_path, seconds in outcomes:
        if ok:
            passed += 1
        elif name not in known:
            failed += 1
    print(f"suite ran in {time.monotonic() - start:.0f} s with {args.jobs} jobs", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
