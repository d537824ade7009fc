#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Run the mutants of dv/mutants/mutants.tsv.

Each mutant is applied to its own copy of rtl/, dv/, sw/ and tools/ under
the build folder. The models of all copies are built first, in parallel
under one make job server of --jobs jobs, and the test named in each row
then runs in its copy through the normal test runner, --jobs at a time.
A mutant is killed when the test reports TEST FAILED, an assertion fails
or the testbench's watchdog ends it. A build error or the wall-clock limit
is not a kill. Waived survivors are listed in dv/mutants/waivers.tsv with
their reason.

Usage: run_mutants.py [--build DIR] [--units U ...] [--ids M ...]
                      [--test NAME] [--jobs N]
--test runs the chosen mutants against another test of the lists, to
compare tests; the table is not changed.

A row whose test is "equivalence" is proved equal to the design instead,
by dv/mutants/prove_equivalent.py and its proof in dv/mutants/equiv/.

Prints one line per mutant and ends with "N passed, N failed", where a
killed, proven or waived mutant passes. A survivor listed in
dv/mutants/known_survivors.tsv is reported as a known issue and counted in
neither.
"""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import prove_equivalent  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
KNOWN = "dv/mutants/known_survivors.tsv"
TEST_LISTS = ("dv/tests.list", "dv/tests_long.list")
RUNNER = "tools/run_test.sh"
FOLDERS = ("rtl", "dv", "tools", "sw")
# "TEST FAILED" may carry a count; "TEST PASSED" must stand alone
RESULT_LINE = re.compile(r"^TEST (PASSED\s*$|FAILED\b)", re.MULTILINE)
MAKE_VARIABLES = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")


def test_line(name):
    for path in TEST_LISTS:
        if not os.path.exists(path):
            continue
        for raw in open(path):
            words = raw.split("#", 1)[0].split()
            if words and words[0] == name:
                return words
    return None


def read_reasons(path):
    reasons = {}
    if os.path.exists(path):
        for line in open(path):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.rstrip("\n").split("\t", 1)
                reasons[ident] = reason
    return reasons


def environment(work, cache):
    env = {key: value for key, value in os.environ.items() if key not in MAKE_VARIABLES}
    env["LQ_BUILD"] = os.path.join(work, "build")
    env["PWD"] = work
    # One compiler cache for the tree and every copy, so that the parts of
    # a model that a mutant leaves alone are not compiled again
    env.setdefault("LQ_COMPILER_CACHE", cache)
    return env


# ----------------------------------------------------------------------------
# Copies
# ----------------------------------------------------------------------------
def prepare(row, build, test_name):
    """Copy the tree and apply the mutant. Returns (work, words) or an outcome."""
    ident, unit, name, number, kind, old, new, test = row
    test = test_name or test
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in FOLDERS:
        shutil.copytree(folder, os.path.join(work, folder), symlinks=True)
    target = os.path.join(work, name)
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return None, (ident, "gone", "line no longer holds the drawn text", test, (0.0, 0.0))
    lines[index] = lines[index].replace(old, new, 1)
    open(target, "w").write("\n".join(lines))
    words = test_line(test)
    if words is None:
        return None, (ident, "error", f"test {test} is in neither test list", test, (0.0, 0.0))
    return (work, words), None


def build_all(prepared, build, jobs, cache):
    """Build every copy's model under one job server. Returns the failed ids."""
    makefile = os.path.join(build, "models.mk")
    runner = os.path.abspath(RUNNER)
    targets = sorted(prepared)
    with open(makefile, "w") as handle:
        handle.write("# Written by dv/mutants/run_mutants.py, one target a mutant\n")
        handle.write("all: " + " ".join(targets) + "\n")
        handle.write(".PHONY: all " + " ".join(targets) + "\n")
        for ident in targets:
            work, words = prepared[ident]
            command = " ".join(shlex.quote(word) for word in [runner, "build", *words[1:4]])
            log = shlex.quote(os.path.join(work, "build.log"))
            status = shlex.quote(os.path.join(work, "build.status"))
            handle.write(f"{ident}:\n")
            handle.write(f"\t+@cd {shlex.quote(work)} && LQ_BUILD={shlex.quote(work)}/build "
                         f"PWD={shlex.quote(work)} {command} >{log} 2>&1; echo $$? >{status}\n")
    env = environment(build, cache)
    subprocess.run(["make", "-k", "-s", f"-j{max(1, jobs)}", "-f", makefile, "all"],
                   env=env, check=False)
    failed = set()
    for ident in targets:
        work, _ = prepared[ident]
        try:
            code = int(open(os.path.join(work, "build.status")).read().strip())
        except (OSError, ValueError):
            code = -1
        if code != 0:
            failed.add(ident)
    return failed


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def run_one(ident, work, words, timeout, cache):
    simulator, top, filelist, seed = words[1:5]
    command = [RUNNER, simulator, top, filelist, seed, os.path.join(work, "run")] + words[5:]
    log_path = os.path.join(work, "run.log")
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=work, env=environment(work, cache), stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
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
    seconds = (time.monotonic() - start, usage.ru_utime + usage.ru_stime)
    if expired.is_set():
        return ident, "survived", "wall-clock limit reached, not a kill", words[0], seconds
    output = open(log_path, errors="replace").read()
    code = process.returncode
    verdicts = [verdict.strip() for verdict in RESULT_LINE.findall(output)]
    if code == 3 and not verdicts:
        return ident, "nobuild", "the mutant does not build", words[0], seconds
    if (verdicts and verdicts[-1] == "FAILED") or "Assertion failed" in output:
        return ident, "killed", "", words[0], seconds
    if code != 0 and "assert" in output.lower():
        return ident, "killed", "", words[0], seconds
    if code == 0 and verdicts and verdicts[-1] == "PASSED":
        return ident, "survived", "", words[0], seconds
    return ident, "survived", f"exit {code} without a failure report", words[0], seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--ids", nargs="*")
    parser.add_argument("--test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = [line.rstrip("\n").split("\t") for line in open(TABLE)
            if line.strip() and not line.startswith(("id\t", "#"))]
    proofs = [row for row in rows if row[7] == "equivalence" and not args.test]
    rows = [row for row in rows if row not in proofs]
    if args.units:
        rows = [row for row in rows if row[1] in args.units]
    if args.ids:
        rows = [row for row in rows if row[0] in args.ids]
    waived = read_reasons(WAIVERS)
    known = read_reasons(KNOWN)

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    cache = os.path.abspath(os.path.join(os.path.dirname(build), "ccache"))
    start = time.monotonic()
    results = []
    prepared = {}
    if args.units:
        proofs = [row for row in proofs if row[1] in args.units]
    if args.ids:
        proofs = [row for row in proofs if row[0] in args.ids]
    for row in rows:
        ready, outcome = prepare(row, build, args.test)
        if outcome:
            results.append(outcome)
        else:
            prepared[row[0]] = ready

    failed_builds = build_all(prepared, build, args.jobs, cache)
    print(f"mutant models ready in {time.monotonic() - start:.0f} s", flush=True)
    for ident in sorted(failed_builds):
        results.append((ident, "nobuild", "the mutant does not build", prepared[ident][1][0], (0.0, 0.0)))

    # Longest tests first, by the processor time each took in the test suite
    def last_time(ident):
        name = prepared[ident][1][0]
        try:
            return float(open(os.path.join(os.path.dirname(build), "tests", name, "seconds")).read())
        except (OSError, ValueError):
            return float("inf")

    runnable = sorted((ident for ident in prepared if ident not in failed_builds),
                      key=last_time, reverse=True)
    def run_proof(row):
        verdict, note, seconds = prove_equivalent.prove(
            row[0], row, os.path.join(build, "equiv"), args.timeout)
        outcome = "proven" if verdict == "PROVEN" else "survived"
        return row[0], outcome, note, "equivalence", (seconds, 0.0)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_proof, row) for row in proofs]
        futures += [pool.submit(run_one, ident, *prepared[ident], args.timeout, cache)
                    for ident in runnable]
        results += [future.result() for future in futures]

    passed = failed = 0
    for ident, outcome, note, test, seconds in sorted(results):
        timing = f"[{test}, {seconds[0]:.0f} s, cpu {seconds[1]:.0f} s]"
        if outcome == "killed":
            passed += 1
            print(f"PASS   {ident}  killed  {timing}")
        elif outcome == "proven":
            passed += 1
            print(f"PASS   {ident}  proven equivalent  {timing}")
        elif outcome == "survived" and ident in waived:
            passed += 1
            print(f"PASS   {ident}  survived, waived: {waived[ident]}  {timing}")
        elif ident in known:
            print(f"KNOWN  {ident}  {outcome} {note}  ({known[ident]})  {timing}")
        else:
            failed += 1
            print(f"FAIL   {ident}  {outcome} {note}  {timing}")
    print(f"mutants ran in {time.monotonic() - start:.0f} s with {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
