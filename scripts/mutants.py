#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults, and run them against their tests or proofs."""

import argparse
import difflib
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


def drawn_line(ident, path, line, lines):
    """Follow the recorded line through the file's edits since its row was committed."""
    git = ["git", "-C", ROOT]
    commit = subprocess.run(git + ["log", "--reverse", "--format=%H", "-S", ident + "\t", "--",
                                   os.path.relpath(TABLE, ROOT)],
                            capture_output=True, text=True).stdout.split()
    drawn = subprocess.run(git + ["show", f"{commit[0]}:{path}"], capture_output=True,
                           text=True).stdout.splitlines(True) if commit else []
    for tag, old_start, old_end, new_start, _ in difflib.SequenceMatcher(
            None, drawn, lines, autojunk=False).get_opcodes():
        if tag == "equal" and old_start <= int(line) - 1 < old_end:
            return new_start + int(line) - 1 - old_start
    return None


def locate(ident, path, lines, line, old):
    """Find the old text where the file's edits moved its recorded line, else at that line,
    else on the nearest line that holds exactly it."""
    index = int(line) - 1
    followed = drawn_line(ident, path, line, lines)
    if followed is not None and old in lines[followed]:
        return followed, f", moved from {line} to {followed + 1}" if followed != index else ""
    if index < len(lines) and old in lines[index]:
        return index, ""
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None, ""
    nearest = min(matches, key=lambda i: abs(i - index))
    shared = f", one of {len(matches)} lines with that text" if len(matches) > 1 else ""
    return nearest, f", moved from {line} to {nearest + 1}{shared}"


def run_one(row, work):
    """Apply one row to a copy and run its test; a failing test kills it."""
    ident, unit, path, line, _, operator, old, new, test = row
    copy = os.path.join(work, ident)
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: [
        name for name in names if folder == ROOT and name in ("build", ".git")])
    with open(os.path.join(copy, path)) as handle:
        lines = handle.readlines()
    index, moved = locate(ident, path, lines, line, old)
    if index is None:
        return ident, "gone", "the old text is nowhere in the file"
    lines[index] = lines[index].replace(old, new, 1)

    # Write the mutated file over the copy, or beside it for an equivalence proof
    proof = test.startswith("eqy ")
    target = os.path.join(copy, "mutant" if proof else "", path)
    os.makedirs(os.path.dirname(target), exist_ok=True)
    with open(target, "w") as handle:
        handle.writelines(lines)
    if proof:
        command = ["eqy", "-j", "2", "-f", test.split()[1], "-d", "build/eqy"]
    else:
        command = ["make", "-C", copy] + test.split()
    print(f"{ident}: running {' '.join(command)}{moved}", flush=True)
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    log = os.path.join(work, f"{ident}.log")
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    if proof:
        return ident, "proved equivalent" if result.returncode == 0 else "PROOF FAILED", log + moved
    if "Exiting due to" in result.stdout + result.stderr:
        return ident, "build-error", log + moved
    return ident, "killed" if result.returncode != 0 else "SURVIVED", log + moved


def run(tests, jobs, known, only, work):
    """Run every row whose test is enabled, and every proof row, and print one verdict a row."""
    rows = [row for row in read_table()
            if (row[8] in tests or row[8].startswith("eqy ")) and (not only or row[0] in only)]
    if not rows:
        print("no mutant rows for the enabled tests")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(work, exist_ok=True)
    print(f"running {len(rows)} mutants against {', '.join(sorted(tests) + ['eqy'])}")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, work), rows))
    passed = failed = listed = 0
    for ident, verdict, detail in results:
        if verdict == "SURVIVED" and ident in known:
            verdict = "survived (known issue)"
            listed += 1
        print(f"{ident}: {verdict} ({detail})")
        if verdict in ("killed", "proved equivalent"):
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
    run_cmd.add_argument("--tests", default="",
                         help="comma-separated test targets whose rows run, besides the proofs")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--known", default="",
                         help="comma-separated rows that survive today, each a listed known issue")
    run_cmd.add_argument("--only", default="", help="comma-separated rows to run, all if empty")
    run_cmd.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"),
                         help="folder for the mutated copies and logs")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.seed)
        return 0
    split = lambda text: set(item.strip() for item in text.split(",") if item.strip())
    return run(split(args.tests), args.jobs, split(args.known), split(args.only),
               os.path.abspath(args.work))


if __name__ == "__main__":
    sys.exit(main())
