#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : worst slack per clock from the synthesis reports
# ============================================================================
"""Print the cell count, area and worst setup slack of each clock, and the
failing endpoints grouped by register. Exits 1 when a report is missing or
unreadable, or when a clock has negative slack."""

import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?")


def fail(message):
    print(f"FAIL   synth: {message}")
    sys.exit(1)


def main():
    folder = Path(sys.argv[1])
    build = folder.name
    results = {}
    try:
        for line in (folder / "results.txt").read_text().splitlines():
            words = line.split()
            if len(words) >= 2 and words[0] in ("cells", "registers", "area"):
                results[words[0]] = words[1]
            elif line.startswith("worst slack"):
                results["worst"] = float(line.split()[2])
        clock_lines = (folder / "clock_slack.txt").read_text().splitlines()
        end_lines = (folder / "worst_endpoints.txt").read_text().splitlines()
    except (OSError, ValueError, IndexError) as error:
        fail(f"{build}: reports unreadable: {error}")
    for key in ("cells", "registers", "area", "worst"):
        if key not in results:
            fail(f"{build}: results.txt has no {key}")

    # worst slack per clock
    slacks = {}
    clock = None
    for line in clock_lines:
        if line.startswith("clock "):
            clock = line.split()[1]
            continue
        match = ENDPOINT.match(line)
        if match and clock is not None and clock not in slacks:
            slacks[clock] = float(match.group(2))
    if not slacks:
        fail(f"{build}: no clock slack parsed")

    # failing endpoints by register, bit indices folded
    groups = {}
    for line in end_lines:
        match = ENDPOINT.match(line)
        if not match:
            continue
        slack = float(match.group(2))
        if slack >= 0:
            continue
        name = re.sub(r"\[\d+\]\$", "$", match.group(1))
        name = re.sub(r"\$_.*", "", name)
        worst, count = groups.get(name, (0.0, 0))
        groups[name] = (min(worst, slack), count + 1)

    print(f"synth {build}: {results['cells']} cells, {results['registers']} registers, "
          f"area {results['area']} um2")
    print(f"{'clock':<16} {'worst slack (ps)':>17}")
    for name, slack in slacks.items():
        print(f"{name:<16} {slack:>17.1f}")
    if groups:
        print("failing registers (worst slack ps, failing bits among the 1,000 worst endpoints):")
        for name, (worst, count) in sorted(groups.items(), key=lambda item: item[1][0]):
            print(f"  {worst:>9.1f}  {count:>4}  {name}")
    missed = [name for name, slack in slacks.items() if slack < 0]
    if missed:
        print(f"FAIL   synth {build}: negative setup slack on {', '.join(missed)}")
        return 1
    print(f"PASS   synth {build}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
