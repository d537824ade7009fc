#!/usr/bin/env python3
# ============================================================================
# run_formal.py : runs the proofs of formal/proofs.list
# ============================================================================
"""Run every SymbiYosys task of formal/proofs.list and summarize.

Each row names an .sby file, its task and a wall-clock limit in seconds. A
task passes only when SymbiYosys reports PASS. A failure, an error, an
undecided (unknown) result or the limit is a failure. The script ends with
the line "formal: N passed, N failed".
"""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time

LIST = "formal/proofs.list"


def read_rows(path):
    rows = []
    for raw in open(path):
        words = raw.split("#", 1)[0].split()
        if words:
            rows.append((words[0], words[1], int(words[2])))
    return rows


def run_one(sby, task, limit, build):
    name = f"{os.path.splitext(sby)[0]}_{task}"
    work = os.path.abspath(os.path.join(build, name))
    log_path = os.path.abspath(os.path.join(build, name + ".log"))
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-f", "-d", work, sby, task], cwd="formal",
                                   stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return name, "FAIL", f"undecided after {limit} s", time.monotonic() - start
    seconds = time.monotonic() - start
    status_path = os.path.join(work, "status")
    status = open(status_path).read().split()[0] if os.path.exists(status_path) else "ERROR"
    if process.returncode == 0 and status == "PASS":
        return name, "PASS", "", seconds
    if status == "UNKNOWN":
        return name, "FAIL", f"undecided, see {log_path}", seconds
    return name, "FAIL", f"status {status}, see {log_path}", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    rows = read_rows(LIST)
    if args.names:
        rows = [row for row in rows if f"{os.path.splitext(row[0])[0]}_{row[1]}" in args.names]
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, *row, args.build) for row in rows]
        results = [future.result() for future in futures]

    failed = 0
    for name, verdict, note, seconds in results:
        print(f"{verdict}   {name}  [{seconds:.0f} s] {note}".rstrip())
        failed += verdict != "PASS"
    print(f"formal: {len(results) - failed} passed, {failed} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
