#!/usr/bin/env python3
# ============================================================================
# report.py : merges coverage runs and checks the RTL figure
# ============================================================================
"""Merge the coverage files of the passing tests and report the RTL figure.

The results file is that of run_tests.py, whose last column names the
simulator of each test. The coverage.dat of every Verilator test that passed
is merged with verilator_coverage
into merged.dat, written as lcov (merged.info) and annotated sources. Lines
(DA records) and branches (BRDA records) of files under rtl/ are counted per
unit, the folder below rtl/, after the exclusions are taken off. The cover
points of the test plan are the names its cover point table gives, counted
from the "COVER name" lines in the logs of passing tests on either
simulator. The exit code is 1 when lines or branches in total are below the
target, when a Verilator test failed or passed without a coverage file,
when a source file with always blocks has no points, or when a cover point
was not reached. A known failure is left out of the merge and listed. A
cover point whose tests (the plan's Test column, matched to the +test= words
of the test list) ran only as known failures is listed as known, not failed.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_results(path):
    """Rows of name, verdict, reason and simulator."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.rstrip("\n").split("\t")
            if len(words) < 6:
                sys.exit(f"{path}:{number}: expected six columns, the last the simulator")
            rows.append((words[0], words[1], words[2], words[5]))
    return rows


def read_exclusions(path):
    """Rows of path pattern, line range and reason."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected a path, a line range and a reason")
            pattern, span, reason = words
            if span == "*":
                first, last = 0, sys.maxsize
            else:
                low, _, high = span.partition("-")
                first, last = int(low), int(high or low)
            rows.append([pattern, first, last, reason.strip(), 0, span])
    return rows


def read_info(path):
    """Per source file: {line: count} and {(line, block, branch): count}."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(os.path.normpath(line[3:]), ({}, {}))
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                lines = current[0]
                lines[int(number)] = lines.get(int(number), 0) + int(count)
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",", 3)
                key = (int(number), block, branch)
                branches = current[1]
                branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
            elif line == "end_of_record":
                current = None
    return files


COVER_LINE = re.compile(r"^COVER (\S+)\s*$")


def read_plan(path):
    """Cover point names of the plan's "Cover points" table, by row."""
    with open(path) as handle:
        text = handle.read()
    match = re.search(r"^\.\. list-table:: Cover points\n(.*?)(?=^\S)", text, re.S | re.M)
    if not match:
        sys.exit(f"{path}: no list-table named Cover points")
    rows, cell = [], None
    for line in match.group(1).split("\n"):
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:])
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    header, points = rows[0], []
    if header[-1] != "Printed as":
        sys.exit(f"{path}: the last column of Cover points is not 'Printed as'")
    for row in rows[1:]:
        names = re.findall(r"``(\w+)``", row[-1])
        if len(row) != len(header) or not names:
            sys.exit(f"{path}: cover point row '{row[0]}' has no names")
        owners = re.findall(r"``(\w+)``", row[2]) if len(row) > 2 else []
        points.append((row[0], names, owners))
    return points


def read_list_tests(path):
    """{testbench test name: [list test names]} from the +test= words of a test list."""
    owners = {}
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            for word in words[5:]:
                if word.startswith("+test="):
                    owners.setdefault(word[6:], []).append(words[0])
    return owners


def read_cover(results):
    """{name: [tests]} from the logs of the passing tests of each results file.

    A results file of run_tests.py has the work folders of its tests in the
    folder tests beside it.
    """
    reached, missing = {}, []
    for path in results:
        if not os.path.exists(path):
            missing.append(path)
            continue
        for name, verdict, _, _ in read_results(path):
            log = os.path.join(os.path.dirname(path), "tests", name, "run.log")
            if verdict != "PASS" or not os.path.exists(log):
                continue
            with open(log, errors="replace") as handle:
                for line in handle:
                    match = COVER_LINE.match(line)
                    if match:
                        tests = reached.setdefault(match.group(1), [])
                        if name not in tests:
                            tests.append(name)
    return reached, missing


# ----------------------------------------------------------------------------
# Counting
# ----------------------------------------------------------------------------
def excluded(exclusions, path, number):
    for row in exclusions:
        if fnmatch.fnmatch(path, row[0]) and row[1] <= number <= row[2]:
            row[4] += 1
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def count(files, exclusions):
    units = {}
    holes = []
    for path in sorted(files):
        if not path.startswith("rtl/"):
            continue
        lines, branches = files[path]
        figures = units.setdefault(unit_of(path), [0, 0, 0, 0])
        for number in sorted(lines):
            if excluded(exclusions, path, number):
                continue
            figures[1] += 1
            if lines[number]:
                figures[0] += 1
            else:
                holes.append(f"{path}:{number} line")
        for key in sorted(branches):
            if excluded(exclusions, path, key[0]):
                continue
            figures[3] += 1
            if branches[key]:
                figures[2] += 1
            else:
                holes.append(f"{path}:{key[0]} branch {key[2]}")
    return units, holes


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--results", required=True, help="results file of run_tests.py")
    parser.add_argument("--tests", required=True, help="folder of the test work folders")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--sources", required=True, help="file list of the RTL")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--plan", required=True, help="test plan with the cover point table")
    parser.add_argument("--list", required=True, help="test list whose +test= words name the plan's tests")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    problems = []

    # Passing Verilator tests only
    data, left_out = [], []
    for name, verdict, reason, simulator in read_results(args.results):
        path = os.path.join(args.tests, name, "coverage.dat")
        if simulator != "verilator":
            continue
        if verdict == "KNOWN":
            left_out.append(f"{name} (known failure: {reason})")
        elif verdict != "PASS":
            problems.append(f"{name} failed ({reason}), so its coverage is missing")
        elif not os.path.exists(path):
            problems.append(f"{name} passed but wrote no coverage.dat")
        else:
            data.append(path)
    if not data:
        print("coverage: no coverage data", file=sys.stderr)
        return 1

    # Merge
    merged = os.path.join(args.out, "merged.dat")
    info = os.path.join(args.out, "merged.info")
    for command in (["verilator_coverage", "--write", merged, *data],
                    ["verilator_coverage", "--write-info", info, merged],
                    ["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                     "--annotate-min", "1", merged]):
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            print(result.stdout + result.stderr, file=sys.stderr)
            print(f"coverage: {command[0]} {command[1]} failed", file=sys.stderr)
            return 1

    exclusions = read_exclusions(args.exclusions)
    files = read_info(info)
    units, holes = count(files, exclusions)

    # A file without points that has always blocks was never elaborated by
    # a test. One with assignments and instances alone has no points.
    with open(args.sources) as handle:
        sources = [os.path.normpath(word) for line in handle
                   for word in line.split("//", 1)[0].split() if word.endswith(".v")]
    no_points = []
    for path in sources:
        if path in files or any(fnmatch.fnmatch(path, row[0]) for row in exclusions):
            continue
        with open(path) as handle:
            if re.search(r"\balways", handle.read()):
                problems.append(f"{path} has always blocks and no points")
            else:
                no_points.append(path)

    lines = [f"{'Unit':<8} {'Lines':>13} {'%':>6}  {'Branches':>13} {'%':>6}"]
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        figures = units[unit]
        total = [a + b for a, b in zip(total, figures)]
        mark = "" if min(percent(*figures[0:2]), percent(*figures[2:4])) >= args.target else "  below"
        lines.append(f"{unit:<8} {figures[0]:>6}/{figures[1]:<6} {percent(*figures[0:2]):>6.1f}  "
                     f"{figures[2]:>6}/{figures[3]:<6} {percent(*figures[2:4]):>6.1f}{mark}")
    line_figure = percent(*total[0:2])
    branch_figure = percent(*total[2:4])
    lines.append(f"{'total':<8} {total[0]:>6}/{total[1]:<6} {line_figure:>6.1f}  "
                 f"{total[2]:>6}/{total[3]:<6} {branch_figure:>6.1f}")
    lines.append(f"target {args.target:.0f}% of lines and of branches; "
                 f"{len(data)} tests merged")
    for row in exclusions:
        lines.append(f"excluded {row[0]} lines {row[5]}: {row[4]} points, {row[3]}")
    for name in left_out:
        lines.append(f"left out {name}")
    for path in no_points:
        lines.append(f"no points {path}")

    # Cover points
    points = read_plan(args.plan)
    reached, absent = read_cover([args.results])
    for path in absent:
        problems.append(f"results file {path} is missing, so its cover points are not counted")
    names = [name for _, group, _ in points for name in group]
    unmet = [name for name in names if name not in reached]

    # A point missed only because every run of its tests is a known failure
    # is listed as known, so it fails the step again once a test is fixed.
    verdicts = {row[0]: row[1] for row in read_results(args.results)}
    list_tests = read_list_tests(args.list)
    known_unmet = []
    for _, group, owners in points:
        runs = [test for owner in owners for test in list_tests.get(owner, [])]
        if runs and all(verdicts.get(test) == "KNOWN" for test in runs):
            known_unmet += [name for name in group if name in unmet]
    unmet = [name for name in unmet if name not in known_unmet]
    cover_lines = [f"{name:<26} {', '.join(reached[name]) if name in reached else 'MISSED'}" for name in names]
    lines.append(f"cover points: {len(reached.keys() & set(names))} of {len(names)} reached")
    for name in sorted(set(reached) - set(names)):
        lines.append(f"not in the plan {name}, printed by {', '.join(reached[name])}")
    for event, group, owners in points:
        missed = [name for name in group if name in unmet]
        if missed:
            lines.append(f"missed {' '.join(missed)} ({event})")
        known = [name for name in group if name in known_unmet]
        if known:
            lines.append(f"missed {' '.join(known)} ({event}), known: every run of "
                         f"{', '.join(owners)} is a known failure")

    with open(os.path.join(args.out, "cover_points.txt"), "w") as handle:
        handle.write("\n".join(cover_lines) + "\n")
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, "holes.txt"), "w") as handle:
        handle.write("\n".join(holes) + "\n")
    print("\n".join(lines))

    for problem in problems:
        print(f"coverage: {problem}", file=sys.stderr)
    code = 0
    if line_figure < args.target or branch_figure < args.target:
        print(f"FAIL   coverage  lines {line_figure:.1f}%, branches {branch_figure:.1f}%, "
              f"target {args.target:.0f}%")
        code = 1
    elif problems:
        print("FAIL   coverage  missing data")
        code = 1
    else:
        print(f"PASS   coverage  lines {line_figure:.1f}%, branches {branch_figure:.1f}%")
    if unmet:
        print(f"FAIL   cover_points  {len(unmet)} of {len(names)} missed")
        code = 1
    else:
        print(f"PASS   cover_points  {len(names) - len(known_unmet)} of {len(names)} reached, "
              f"{len(known_unmet)} missed by known failures")
    return code


if __name__ == "__main__":
    sys.exit(main())
