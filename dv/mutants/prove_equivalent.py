#!/usr/bin/env python3
# ============================================================================
# prove_equivalent.py : proves a mutant equal to the design
# ============================================================================
"""Prove that a mutant of dv/mutants/mutants.tsv cannot change the design.

The proof of mutant ID is dv/mutants/equiv/ID.ys, a Yosys equivalence
script that ends in "equiv_status -assert", ID.eqy, an eqy check of the
mutated module against the original, or ID.sby, a miter of the two under
the clock and reset rules of the design or an invariant that hides the
mutated value. A proof in several parts adds files named ID-PART with one
of these suffixes, and every part must pass. Each file's line
"# gate: FILE ..." names the repository files that the gate copy needs.
Each is copied under the build folder and the mutant is applied to its own
file. For a Yosys script or a miter, every module defined in the copies is
renamed with the suffix _mutant. In the template, @ROOT@ stands for the repository and
@GATE@ for the copies. The proof passes only when the tool reports PASS.

Usage: prove_equivalent.py [--build DIR] [--timeout S] ID ...
Prints one line per mutant and ends with "N proven, N failed".
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
PROOFS = "dv/mutants/equiv"
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)


def read_rows():
    rows = {}
    for line in open(TABLE):
        if line.strip() and not line.startswith(("id\t", "#")):
            fields = line.rstrip("\n").split("\t")
            rows[fields[0]] = fields
    return rows


def parts(ident):
    """Proof files of a mutant: ID.KIND first, then ID-PART.KIND by name."""
    found = []
    for kind in ("ys", "eqy", "sby"):
        if os.path.exists(os.path.join(PROOFS, f"{ident}.{kind}")):
            found.append((ident, kind))
            break
    pattern = re.compile(rf"^({re.escape(ident)}-[\w]+)\.(ys|eqy|sby)$")
    for entry in sorted(os.listdir(PROOFS)):
        match = pattern.match(entry)
        if match:
            found.append((match.group(1), match.group(2)))
    if not found:
        raise ValueError(f"no proof of {ident} in {PROOFS}")
    return found


def prepare(row, work, part, kind):
    _, _, name, number, _, old, new, _ = row
    template = open(os.path.join(PROOFS, f"{part}.{kind}")).read()
    gate_line = re.search(r"^# gate:(.*)$", template, re.MULTILINE)
    if not gate_line:
        raise ValueError(f"{part}.{kind} has no '# gate:' line")
    files = gate_line.group(1).split()
    if name not in files:
        raise ValueError(f"{part}.{kind} does not copy the mutated file {name}")
    gate = os.path.join(work, "gate")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(gate)

    texts = {path: open(path).read() for path in files}
    lines = texts[name].split("\n")
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        raise ValueError(f"line {number} of {name} no longer holds the drawn text")
    lines[index] = lines[index].replace(old, new, 1)
    texts[name] = "\n".join(lines)

    modules = [module for text in texts.values() for module in MODULE.findall(text)]
    if kind == "eqy":
        modules = []
    for path, text in texts.items():
        for module in modules:
            text = re.sub(rf"\b{module}\b", module + "_mutant", text)
        open(os.path.join(gate, os.path.basename(path)), "w").write(text)

    config = os.path.join(work, f"{part}.{kind}")
    text = template.replace("@ROOT@", os.path.abspath(".")).replace("@GATE@", gate)
    open(config, "w").write(text)
    return config


def prove(ident, row, build, timeout):
    """Runs every part of a mutant's proof. The timeout holds for each part."""
    start = time.monotonic()
    try:
        found = parts(ident)
    except (OSError, ValueError) as error:
        return "FAIL", str(error), 0.0
    for part, kind in found:
        verdict, note, _ = prove_part(row, os.path.join(build, part), part, kind, timeout)
        if verdict != "PROVEN":
            label = f"{part}.{kind}: " if len(found) > 1 else ""
            return verdict, label + note, time.monotonic() - start
    return "PROVEN", "", time.monotonic() - start


def prove_part(row, work, part, kind, timeout):
    work = os.path.abspath(work)
    start = time.monotonic()
    try:
        config = prepare(row, work, part, kind)
    except (OSError, ValueError) as error:
        return "FAIL", str(error), 0.0
    log_path = os.path.join(work, "proof.log")
    with open(log_path, "w") as log:
        if kind == "ys":
            command = ["yosys", "-q", "-s", config]
        else:
            command = [kind, "-f", "-d", os.path.join(work, "run"), config]
        process = subprocess.Popen(command,
                                   cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return "FAIL", f"undecided after {timeout} s", time.monotonic() - start
    seconds = time.monotonic() - start
    if kind == "ys":
        status = "PASS" if process.returncode == 0 else "FAIL"
    elif kind == "eqy":
        text = open(log_path).read()
        status = "PASS" if "Successfully proved designs equivalent" in text else "FAIL"
    else:
        status_path = os.path.join(work, "run", "status")
        status = open(status_path).read().split()[0] if os.path.exists(status_path) else "ERROR"
    if process.returncode == 0 and status == "PASS":
        return "PROVEN", "", seconds
    return "FAIL", f"status {status}, see {log_path}", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants/equiv")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("ids", nargs="+")
    args = parser.parse_args()

    rows = read_rows()
    failed = 0
    for ident in args.ids:
        if ident not in rows:
            verdict, note, seconds = "FAIL", "not in the table", 0.0
        else:
            verdict, note, seconds = prove(ident, rows[ident], args.build, args.timeout)
        failed += verdict != "PROVEN"
        print(f"{verdict:6} {ident}  [{seconds:.0f} s] {note}".rstrip(), flush=True)
    print(f"{len(args.ids) - failed} proven, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
