#!/usr/bin/env python3
# ============================================================================
# elab_check.py : synthesis lint of one build, every output line judged
# ============================================================================
"""Run gatesyn lint with the chip rules and judge its run record and output.

The build passes only if gatesyn exits 0, its run record ends in "pass",
and every line it printed is either its banner, a note, or a warning whose
code is listed in tools/elab_allowed.txt with a reason. Any other line fails.
"""

import json
import os
import re
import subprocess
import sys

BANNER = re.compile(r"^generated-by: gatesyn ")
MESSAGE = re.compile(r"^(Note|Warning|ERROR): \[([A-Z]+-[0-9]+(?:/r[0-9]+)?)\] (.*)$")


def allowed_codes(path):
    codes = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.split("#", 1)[0].strip()
            if line:
                code, _, reason = line.partition(" ")
                if not reason.strip():
                    sys.exit(f"{path}: {code} has no reason")
                codes[code] = reason.strip()
    return codes


def main():
    top, filelist, name, logdir = sys.argv[1:5]
    params = sys.argv[5:]
    os.makedirs(logdir, exist_ok=True)
    record = os.path.join(logdir, f"gatesyn_{top}_{name}.json")
    log = os.path.join(logdir, f"gatesyn_{top}_{name}.log")
    if os.path.exists(record):
        os.remove(record)
    command = ["gatesyn", "--run-record", record, "lint", "--top", top, "--rules", "chip",
               "--no-latches", "-f", filelist] + [f"-G{p}" for p in params]
    process = subprocess.run(command, capture_output=True, text=True)
    output = process.stdout + process.stderr
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)

    allowed = allowed_codes("tools/elab_allowed.txt")
    problems = []
    for line in output.splitlines():
        if not line.strip() or BANNER.match(line):
            continue
        match = MESSAGE.match(line)
        if not match:
            problems.append(f"unparsed: {line}")
        elif match.group(1) == "ERROR":
            problems.append(line)
        elif match.group(1) == "Warning" and match.group(2) not in allowed:
            problems.append(line)
    try:
        with open(record) as handle:
            end = json.load(handle).get("end")
    except (OSError, ValueError) as error:
        end = None
        problems.append(f"no readable run record: {error}")
    if end != "pass":
        problems.append(f"run record ends in {end!r}")
    if process.returncode != 0:
        problems.append(f"exit code {process.returncode}")

    if problems:
        print(f"FAIL   elab {top} {name}  ({log})")
        for problem in problems[:20]:
            print(f"       {problem}")
        return 1
    print(f"PASS   elab {top} {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
