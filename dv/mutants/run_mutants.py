#!/usr/bin/env python3
# ============================================================================
# run_mutants.py : applies each mutant to a copy and runs its test
# ============================================================================
"""Run the mutants of dv/mutants/mutants.tsv.

Each mutant is applied to its own copy of rtl/, dv/ and tools/ under the
build folder and the test named in its row is run there through the normal
test runner. A mutant is killed when the test reports TEST FAILED, an
assertion fails or the testbench's watchdog ends it. A build error or the
wall-clock limit is not a kill. Waived survivors are listed in
dv/mutants/waivers.tsv with their reason.

Usage: run_mutants.py [--build DIR] [--units U ...] [--jobs N]
Prints one line per mutant and ends with "N passed, N failed", where a
killed or waived mutant passes. A survivor listed in
dv/mutants/known_survivors.tsv is reported as a known issue and counted in
neither.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
KNOWN = "dv/mutants/known_survivors.tsv"
TESTS = "dv/tests.list"


def test_line(name):
    for raw in open(TESTS):
        words = raw.split()
        if words and not raw.startswith("#") and words[0] == name:
            return words
    return None


def run_one(row, build, timeout):
    ident, unit, name, number, kind, old, new, test = row
    work = os.path.join(build, ident)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "tools", "sw"):
        shutil.copytree(folder, os.path.join(work, folder))
    target = os.path.join(work, name)
    lines = open(target).read().split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        return ident, "gone", "line no longer holds the drawn text"
    lines[index] = lines[index].replace(old, new, 1)
    open(target, "w").write("\n".join(lines))
    words = test_line(test)
    if words is None:
        return ident, "error", f"test {test} is not in {TESTS}"
    simulator, top, filelist, seed = words[1:5]
    command = ["tools/run_test.sh", simulator, top, filelist, seed, os.path.abspath(os.path.join(work, "run"))]
    command += words[5:]
    env = dict(os.environ, LQ_BUILD=os.path.abspath(os.path.join(work, "build")))
    try:
        result = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "survived", "wall-clock limit reached, not a kill"
    output = result.stdout + result.stderr
    if result.returncode == 3:
        return ident, "nobuild", "the mutant does not build"
    if "TEST FAILED" in output or "Assertion failed" in output or "assert" in output.lower() and result.returncode != 0:
        return ident, "killed", ""
    if result.returncode == 0 and "TEST PASSED" in output:
        return ident, "survived", ""
    return ident, "survived", f"exit {result.returncode} without a failure report"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", nargs="*")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = [line.rstrip("\n").split("\t") for line in open(TABLE)
            if line.strip() and not line.startswith(("id\t", "#"))]
    if args.units:
        rows = [row for row in rows if row[1] in args.units]
    waived = {}
    if os.path.exists(WAIVERS):
        for line in open(WAIVERS):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.rstrip("\n").split("\t", 1)
                waived[ident] = reason

    known = {}
    if os.path.exists(KNOWN):
        for line in open(KNOWN):
            if line.strip() and not line.startswith("#"):
                ident, reason = line.rstrip("\n").split("\t", 1)
                known[ident] = reason

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, os.path.abspath(args.build), args.timeout), rows))
    for ident, outcome, note in results:
        if outcome == "killed":
            passed += 1
            print(f"PASS   {ident}  killed")
        elif outcome == "survived" and ident in waived:
            passed += 1
            print(f"PASS   {ident}  survived, waived: {waived[ident]}")
        elif ident in known:
            print(f"KNOWN  {ident}  {outcome} {note}  ({known[ident]})".rstrip())
        else:
            failed += 1
            print(f"FAIL   {ident}  {outcome} {note}".rstrip())
    print(f"{passed} passed, {failed} failed")


if __name__ == "__main__":
    main()
