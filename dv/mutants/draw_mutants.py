#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py : draws RTL lines with shuf and picks one fault for each
# ============================================================================
"""Add rows to dv/mutants/mutants.tsv.

Candidate lines are the RTL lines of the named units on which one of the
fixed operators applies. Control lines (conditions, state, handshakes) and
data lines are drawn separately, half of each, with shuf and a fixed random
source, so the draw is repeatable. Rows already in the table keep their
place; a new draw only adds rows, numbered after the last one.

Usage: draw_mutants.py --units buf egr ... --count N --seed TEXT
"""
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is a one-line fault that is applied to a\n"
          "# copy of the RTL and must be caught by the test named in its row. None of\n"
          "# them is ever applied to the design itself. Written by draw_mutants.py.\n"
          "id\tunit\tfile\tline\tkind\told\tnew\ttest\n")

# (name, pattern, replacement), tried in this order; the first that applies
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge_to_gt", r">=", ">"),
    ("drop_not", r"~(?=[a-z(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("band_to_bor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bor_to_band", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|ack|_q\s*<=\s*1'b|full|empty|grant|lock)\b")


def rtl_files(unit):
    path = f"rtl/{unit}/{unit}.f"
    files = []
    for raw in open(path):
        raw = raw.strip()
        if raw and not raw.startswith("//") and not raw.startswith("+"):
            files.append(raw)
    return files


def candidates(units):
    control, data = [], []
    for unit in units:
        for name in rtl_files(unit):
            for number, text in enumerate(open(name), start=1):
                code = text.split("//")[0]
                if not code.strip() or code.lstrip().startswith(("input", "output", "localparam",
                                                                  "parameter", "wire [", "reg ",
                                                                  "`", "module", "end")):
                    continue
                for op, pattern, _ in OPERATORS:
                    if re.search(pattern, code):
                        entry = f"{unit}\t{name}\t{number}"
                        (control if CONTROL.search(code) else data).append(entry)
                        break
    return control, data


def shuf(lines, count, seed):
    source = "build/mutants/random_source"
    os.makedirs("build/mutants", exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def mutate(code):
    for op, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return op, re.sub(pattern, replacement, code, count=1)
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TEST, the test each unit's mutants run against")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.test)

    rows = []
    if os.path.exists(TABLE):
        rows = [line for line in open(TABLE)
                if line.strip() and not line.startswith(("id\t", "#"))]
    taken = {tuple(row.split("\t")[2:4]) for row in rows}
    next_id = max([int(row.split("\t")[0][1:]) for row in rows] + [0]) + 1

    control, data = candidates(args.units)
    control = [c for c in control if tuple(c.split("\t")[1:3]) not in taken]
    data = [d for d in data if tuple(d.split("\t")[1:3]) not in taken]
    half = args.count // 2
    drawn = [(e, "control") for e in shuf(control, half, args.seed + "c")]
    drawn += [(e, "data") for e in shuf(data, args.count - half, args.seed + "d")]

    for entry, kind in drawn:
        unit, name, number = entry.split("\t")
        text = open(name).read().splitlines()[int(number) - 1]
        op, new = mutate(text)
        if op is None:
            sys.exit(f"draw_mutants: no operator applies to {name}:{number}")
        rows.append("\t".join([f"M{next_id:02d}", unit, name, number, kind,
                               text.strip(), new.strip(), tests.get(unit, "")]) + "\n")
        next_id += 1

    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.writelines(rows)


if __name__ == "__main__":
    main()
