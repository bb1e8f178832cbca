#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults, and run them against their tests."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")

# Unit folders and the make target that tests each, small build
UNITS = {
    "access": "test-access-small",
    "sched": "test-sched-small",
    "diag": "test-diag-small",
    "fabric": "test-fabric-small",
    "slice": "test-slice SLICE_BUILDS=small",
}

# Files of a unit folder that have a test of their own
FILE_TESTS = {
    "blh_part_seq.sv": "test-part-seq-small",
    "blh_part_guard.sv": "test-part-seq-small",
}

# Fault operators, tried in order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("xor-to-xnor", r"\^(?!~)", "^~"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("negate-condition", r"if \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|req|ack|start|done|abort|hold|grant|credit|busy|if \(|case|stall|pending"
)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|logic|end|`)")


def candidate_lines():
    """List (path, number, text, is_control) over the units' RTL."""
    rows = []
    for unit in UNITS:
        folder = os.path.join(ROOT, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join("rtl", unit, name)
            with open(os.path.join(ROOT, path)) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    if SKIP.match(text) or not text.strip():
                        continue
                    if any(re.search(op[1], text) for op in OPERATORS):
                        rows.append((unit, path, number, text, bool(CONTROL_WORDS.search(text))))
    return rows


def mutate(text):
    """Apply the first operator that matches, returning (operator, new text)."""
    for name, pattern, replacement in OPERATORS:
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            return name, new
    return None, text


def draw(count, seed):
    """Draw lines with shuf, half in control logic, and append rows to the table."""
    rows = candidate_lines()
    table = read_table() if os.path.exists(TABLE) else []
    existing = {(fields[2], fields[3]) for fields in table}
    pools = {True: [], False: []}
    for index, row in enumerate(rows):
        if (row[1], str(row[2])) not in existing:
            pools[row[4]].append(index)
    picked = []
    for control, want in ((True, count // 2), (False, count - count // 2)):
        listing = "\n".join(str(i) for i in pools[control]) + "\n"
        shuffled = subprocess.run(
            ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
            input=listing, capture_output=True, text=True, check=True).stdout.split()
        picked += [int(i) for i in shuffled[:want]]
    new_table = not os.path.exists(TABLE)
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    # Number after the highest id, since rows that did not build leave gaps
    number = max((int(fields[0][1:]) for fields in table), default=0)
    with open(TABLE, "a") as handle:
        if new_table:
            handle.write("# Deliberate test bugs. Each row is applied to a copy of the repository, never to the product.\n")
            handle.write("# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for index in picked:
            unit, path, line, text, control = rows[index]
            operator, new = mutate(text)
            number += 1
            handle.write("\t".join([f"M{number:02d}", unit, path, str(line),
                                    "control" if control else "data", operator,
                                    text.strip(), new.strip(),
                                    FILE_TESTS.get(os.path.basename(path), UNITS[unit])]) + "\n")
    print(f"drew {len(picked)} rows into {os.path.relpath(TABLE, ROOT)}")


def read_table():
    with open(TABLE) as handle:
        return [line.rstrip("\n").split("\t") for line in handle
                if line.strip() and not line.startswith("#")]


def run_one(row, work):
    """Apply one row to a copy and run its test; a failing test kills it."""
    ident, unit, path, line, _, operator, old, new, test = row
    copy = os.path.join(work, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: [
        name for name in names if folder == ROOT and name in ("build", ".git")])
    target = os.path.join(copy, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(line) - 1
    if index >= len(lines) or old not in lines[index]:
        return ident, "gone", f"line {line} no longer holds the old text"
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run(["make", "-C", copy] + test.split(), capture_output=True, text=True)
    log = os.path.join(work, f"{ident}.log")
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if "Exiting due to" in result.stdout + result.stderr:
        return ident, "build-error", log
    return ident, "killed" if result.returncode != 0 else "SURVIVED", log


def run(tests, jobs, known):
    """Run every row whose test is enabled and print one verdict a row."""
    rows = [row for row in read_table() if row[8] in tests]
    if not rows:
        print("no mutant rows for the enabled tests")
        print("0 passed, 1 failed")
        return 1
    work = os.path.join(ROOT, "build", "mutants")
    os.makedirs(work, exist_ok=True)
    print(f"running {len(rows)} mutants against {', '.join(sorted(tests))}")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work), rows))
    passed = failed = listed = 0
    for ident, verdict, detail in results:
        if verdict == "SURVIVED" and ident in known:
            verdict = "survived (known issue)"
            listed += 1
        print(f"{ident}: {verdict} ({detail})")
        if verdict == "killed":
            passed += 1
        elif ident not in known:
            failed += 1
    print(f"known survivors: {listed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="bloemhof")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--tests", required=True,
                         help="comma-separated test targets whose rows run")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--known", default="",
                         help="comma-separated rows that survive today, each a listed known issue")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    return run(set(t.strip() for t in args.tests.split(",") if t.strip()), args.jobs,
               set(k.strip() for k in args.known.split(",") if k.strip()))


if __name__ == "__main__":
    sys.exit(main())
