#!/usr/bin/env python3
# ============================================================================
# choose_tests.py : smallest set of tests for the coverage run
# ============================================================================
"""Choose the fewest tests that reach the RTL points of a set of coverage runs.

Each named test folder must hold the coverage.dat of one run. The tests of
--keep are taken first. The others are then taken greedily, each time the
one that adds the most points not yet reached, until no test adds a point.
The line printed for each test gives the points it adds and its run time.
"""

import argparse
import os
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from report import read_exclusions, read_info, excluded  # noqa: E402


def points_of(path, exclusions):
    """Lines and branch arms of rtl/ that the run at path reached."""
    with tempfile.TemporaryDirectory() as folder:
        info = os.path.join(folder, "run.info")
        subprocess.run(["verilator_coverage", "--write-info", info, path], check=True,
                       capture_output=True)
        files = read_info(info)
    reached = set()
    for source, (lines, branches) in files.items():
        if not source.startswith("rtl/"):
            continue
        for number, count in lines.items():
            if count and not excluded(exclusions, source, number):
                reached.add((source, number, "line"))
        for key, count in branches.items():
            if count and not excluded(exclusions, source, key[0]):
                reached.add((source, *key))
    return reached


def seconds_of(folder):
    try:
        with open(os.path.join(folder, "seconds")) as handle:
            return float(handle.read())
    except (OSError, ValueError):
        return 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", required=True, help="folder of the test work folders")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--keep", nargs="*", default=[], help="tests taken in any case")
    parser.add_argument("names", nargs="+", help="tests to choose from")
    args = parser.parse_args()
    exclusions = read_exclusions(args.exclusions)

    runs = {}
    for name in sorted(set(args.names) | set(args.keep)):
        path = os.path.join(args.tests, name, "coverage.dat")
        if not os.path.exists(path):
            sys.exit(f"{path} is missing")
        runs[name] = points_of(path, exclusions)

    reached = set()
    for name in args.keep:
        reached |= runs[name]
    print(f"kept {len(args.keep)} tests: {len(reached)} points")
    left = [name for name in runs if name not in args.keep]
    while left:
        best = max(left, key=lambda name: (len(runs[name] - reached), -seconds_of(
            os.path.join(args.tests, name))))
        gain = len(runs[best] - reached)
        if gain == 0:
            break
        reached |= runs[best]
        left.remove(best)
        print(f"take {best:<28} +{gain:<5} {seconds_of(os.path.join(args.tests, best)):7.0f} s cpu")
    for name in left:
        print(f"skip {name:<28} +0")
    print(f"{len(reached)} points reached")
    return 0


if __name__ == "__main__":
    sys.exit(main())
