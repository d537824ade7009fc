#!/usr/bin/env python3
# ============================================================================
# run_tests.py : runs the test list in parallel and counts results
# ============================================================================
"""Run every test of a test list and print one line per test.

A test passes only if its simulator exits with 0 and the last line that the
testbench printed starting with "TEST " is "TEST PASSED". Tests in the
known-failure list still run; their failures are reported as known issues
and not counted. The last line printed is "N passed, N failed".
"""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

RESULT_LINE = re.compile(r"^TEST (PASSED|FAILED)\s*$")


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


def run_one(test, runner, build_dir, timeout):
    name, simulator, top, filelist, seed = test[:5]
    plusargs = test[5:]
    workdir = os.path.join(build_dir, "tests", name)
    os.makedirs(workdir, exist_ok=True)
    log_path = os.path.join(workdir, "run.log")
    command = [runner, simulator, top, filelist, seed, workdir] + plusargs
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            process = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                     timeout=timeout)
            code = process.returncode
        except subprocess.TimeoutExpired:
            return name, False, f"wall-clock timeout after {timeout} s", log_path
    verdict = None
    with open(log_path, errors="replace") as log:
        for line in log:
            match = RESULT_LINE.match(line)
            if match:
                verdict = match.group(1)
    if code != 0:
        return name, False, f"exit code {code}", log_path
    if verdict is None:
        return name, False, "no TEST PASSED or TEST FAILED line", log_path
    if verdict != "PASSED":
        return name, False, "testbench reported TEST FAILED", log_path
    return name, True, "", log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_fail.list")
    parser.add_argument("--runner", required=True)
    parser.add_argument("--build", default="build")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=min(6, os.cpu_count() or 1))
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_table(args.list, 5)
    names = [test[0] for test in tests]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"{args.list}: duplicate test names {sorted(duplicates)}")
    known = {}
    if os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    if not reason.strip():
                        sys.exit(f"{args.known}: {name} has no reason")
                    known[name] = reason.strip()
    if args.names:
        missing = set(args.names) - set(names)
        if missing:
            sys.exit(f"unknown tests {sorted(missing)}")
        tests = [test for test in tests if test[0] in args.names]

    passed = failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, args.runner, args.build, args.timeout)
                   for test in tests]
        for future in futures:
            name, ok, reason, log_path = future.result()
            if name in known:
                if ok:
                    print(f"PASS   {name}  (listed as known issue: {known[name]}; remove it)")
                    passed += 1
                else:
                    print(f"KNOWN  {name}  {reason}  ({known[name]})  {log_path}")
            elif ok:
                print(f"PASS   {name}")
                passed += 1
            else:
                print(f"FAIL   {name}  {reason}  {log_path}")
                failed += 1
            sys.stdout.flush()
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
