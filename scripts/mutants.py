#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults, check that every row finds its line, and run each row."""

import argparse
import collections
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RETIRED = os.path.join(ROOT, "dv", "mutants", "retired.tsv")
DRAWS = os.path.join(ROOT, "dv", "mutants", "draws.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "fault", "old", "new", "test", "anchor"]
PROOF = ("eqy ", "sby ")

# Fixed random source of every draw
SEED = "bloemhof"

# Fastest test that should catch a fault in each file, first match wins
TOP_TEST = "test-top TOP_BUILDS=small TOP_TEST=bist_e2e"
FILE_TESTS = [("rtl/access/", "test-access-small")] + [
    (f"rtl/common/blh_{name}.sv", f"test-common COMMON_TESTS=blh_{name}_tb")
    for name in ("fifo", "pipe", "ram_1p", "reset_ctrl", "rr_arb", "reset_sync")] + [
    ("rtl/common/blh_sync", "test-part-seq-small"),
    ("rtl/diag/", "test-diag-small"),
    ("rtl/fabric/blh_fabric_record.sv", "test-diag-record-small"),
    ("rtl/fabric/", "test-fabric-small"),
    ("rtl/sched/", "test-sched-small"),
    ("rtl/slice/blh_part_", "test-part-seq-small")] + [
    (f"rtl/slice/blh_{name}.sv", f"test-slice-units-small-blh_{name}_tb")
    for name in ("prpg", "compactor", "clk_ctrl")] + [
    ("rtl/slice/blh_decomp.sv", "test-slice-units-small-blh_slice_ate_tb"),
    ("rtl/slice/blh_slice.sv", TOP_TEST),
    ("rtl/slice/", "test-slice SLICE_BUILDS=small SLICE_TEST=bist_runs"),
    ("rtl/", TOP_TEST),
]

# Line patterns a draw reads
HANDSHAKE = re.compile(r"valid|ready|ack|grant|credit|full|empty|pop|push|take|fire|done|req")
CONTROL = re.compile(r"state|valid|ready|req|ack|start|done|abort|hold|grant|credit|busy|if \(|case|stall|pending")
RESET_IF = re.compile(r"if \(!\w*(rst|por)_n\w*\)")
TERM = r"!?~?[A-Za-z_]\w*(?:\[[^\[\]]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\[\]]*\])*)*"
SKIP = re.compile(r"^\s*(//|import|export|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|int |genvar|end\b(?! else)|`|\)|always|initial|assert|cover|assume|\$)")

# Simulator each test target builds, to tell a build error from a kill, and
# the seconds a run of it takes, to start the longest first
TARGETS = [
    ("test-top", "build/top/small/obj/sim", 300),
    ("test-slice ", "build/slice/small/obj/sim", 120),
    ("test-slice-units-", "build/slice_units/*/*/obj/sim", 60),
    ("test-access-", "build/access/obj_small/tb_access", 40),
    ("test-sched-", "build/sched/small/Vblh_sched_tb", 60),
    ("test-diag-record-", "build/sched/diag/record-small/Vblh_diag_record_tb", 30),
    ("test-diag-", "build/sched/diag/small/Vblh_diag_tb", 30),
    ("test-fabric-", "build/fabric/small/obj/sim", 30),
    ("test-part-seq-", "build/part_seq/small/obj/sim", 30),
    ("test-common", "build/tests/small/*/obj/sim", 20),
    ("eqy ", None, 200),
    ("sby ", None, 200),
]


def target_of(test):
    return next(target for target in TARGETS if test.startswith(target[0]))


def read_rows(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    header = next(line[2:].split("\t") for line in lines if line.startswith("# id"))
    return [dict(zip(header, line.split("\t"))) for line in lines if not line.startswith("#")]


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is applied to a copy of the repository, never to the product.\n")
        handle.write("# " + "\t".join(COLUMNS) + "\n")
        for row in sorted(rows, key=lambda row: int(row["id"][1:])):
            handle.write("\t".join(row.get(column, "") for column in COLUMNS) + "\n")


def place_row(row, root):
    """Find a row's line: (status, path, index), status found, moved, ambiguous or gone.

    Text on several lines is taken only below the row's anchor, the nearest
    unique line above it, and a line that left its file is looked for in the
    same folder."""
    def matches(path):
        full = os.path.join(root, path)
        lines = open(full).read().splitlines() if os.path.exists(full) else []
        exact = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        return lines, exact or [index for index, text in enumerate(lines) if row["old"] in text]

    path = row["file"]
    lines, found = matches(path)
    if len(found) > 1:
        heads = [index for index, text in enumerate(lines) if row.get("anchor") and text.strip() == row["anchor"]]
        found = [index for index in found if len(heads) == 1 and index > heads[0]][:1]
        if not found:
            return "ambiguous", path, None
    if not found:
        elsewhere = [(os.path.relpath(other, root), index)
                     for other in sorted(glob.glob(os.path.join(root, os.path.dirname(path), "*.sv")))
                     for index in matches(os.path.relpath(other, root))[1]]
        if len(elsewhere) != 1:
            return ("ambiguous" if elsewhere else "gone"), path, None
        path, found = elsewhere[0][0], [elsewhere[0][1]]
    status = "found" if path == row["file"] and found[0] == int(row["line"]) - 1 else "moved"
    return status, path, found[0]


def anchor_for(lines, index):
    """Nearest unique line above index with no copy of its text between, or empty."""
    old = lines[index].strip()
    if sum(text.strip() == old for text in lines) == 1:
        return ""
    for above in range(index - 1, -1, -1):
        text = lines[above].strip()
        if text == old:
            return ""
        if text and not text.startswith("//") and sum(other.strip() == text for other in lines) == 1:
            return text
    return ""


def swap(name, pattern, replacement, fault, when=lambda text, block: True):
    def apply(text, block):
        match = re.search(pattern, text)
        if not match or not when(text, block):
            return None
        return text[:match.start()] + match.expand(replacement) + text[match.end():], fault
    return name, apply


def drop_handshake(text, block):
    terms = [match for match in re.finditer(r"\s*&&?\s*(" + TERM + r")(?=\s*(\)|;|&|\|\||\?|$))", text)
             if HANDSHAKE.search(match.group(1))]
    if not terms:
        return None
    match = terms[-1]
    return text[:match.start()] + text[match.end():], f"transfer no longer waits for {match.group(1)}"


# Fault operators in a fixed order; a line takes the one with the fewest rows
CONDITION = r"\bif \((.*)\) begin"
compare = lambda text, block: re.search(r"count|limit|timeout|cycle|len|depth|wait|index|credit|level|left", text)
OPERATORS = [
    swap("negate-condition", CONDITION, r"if (!(\1)) begin", "condition inverted",
         lambda text, block: not RESET_IF.search(text)),
    swap("drop-enable", CONDITION, "if (1'b1) begin", "flop loads without its enable",
         lambda text, block: block == "ff" and not RESET_IF.search(text)),
    swap("reset-value", r"(<=\s*\w*)'0;|(<=\s*)1'b0;", r"\1\2'1;", "flop resets to all ones",
         lambda text, block: block == "reset"),
    swap("reset-value", r"(<=\s*\w*)'1;|(<=\s*)1'b1;", r"\1\2'0;", "flop resets to zero",
         lambda text, block: block == "reset"),
    swap("eq-to-ne", r"==", "!=", "equality test inverted"),
    swap("and-to-or", r"&&", "||", "both conditions made either"),
    swap("or-to-and", r"\|\|", "&&", "either condition made both"),
    swap("bitand-to-bitor", r"(?<=[\w\])]) & (?=[\w~(!])", " | ", "bitwise AND made OR"),
    swap("zero-to-one", r"\b1'b0\b", "1'b1", "constant zero made one",
         lambda text, block: block != "reset"),
    swap("bound-off-by-one", r"(?<![<=!])<(?![<=])", "<=", "bound off by one (< made <=)", compare),
    swap("bound-off-by-one", r">=", ">", "bound off by one (>= made >)", compare),
    ("drop-handshake", drop_handshake),
]


def rtl_files():
    return sorted(os.path.relpath(path, ROOT)
                  for path in glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)
                  if not re.search(r"^rtl/(chk|build)/|_?pkg\.sv$", os.path.relpath(path, ROOT)))


def blocks(lines):
    """Label each line reset, ff, check or logic by the block around it."""
    labels, block, reset_indent, in_check = [], "logic", None, False
    for text in lines:
        indent = len(text) - len(text.lstrip())
        if re.match(r"\s*(always_ff|always_comb|always_latch|assign|function)\b", text):
            block = "ff" if "always_ff" in text else "logic"
        if re.search(r"`ifndef SYNTHESIS|`ifdef FORMAL", text):
            in_check = True
        elif "`endif" in text:
            in_check = False
        if reset_indent is not None and indent <= reset_indent and text.strip().startswith("end"):
            reset_indent = None
        labels.append("check" if in_check else "reset" if reset_indent is not None else block)
        if RESET_IF.search(text):
            reset_indent = indent
    return labels


def draw(places):
    """Add rows to each place, a file or folder, drawing its lines with shuf."""
    table, retired = read_rows(TABLE), read_rows(RETIRED)
    taken = {(row["file"], row["old"]) for row in table + retired}
    used = collections.Counter(row["operator"] for row in table)
    number = max(int(row["id"][1:]) for row in table + retired)
    added, log = [], []
    for place, count in places.items():
        want = count
        for path in (path for path in rtl_files() if path == place or path.startswith(place.rstrip("/") + "/")):
            lines = open(os.path.join(ROOT, path)).read().splitlines()
            labels = blocks(lines)
            order = subprocess.run(["bash", "-c", f"shuf -i 1-{len(lines)} --random-source=<(yes {SEED})"],
                                   capture_output=True, text=True, check=True).stdout.split()
            for line in map(int, order):
                text, block = lines[line - 1], labels[line - 1]
                if want == 0:
                    break
                if not text.strip() or SKIP.match(text) or (path, text.strip()) in taken:
                    continue
                found = [(used.get(name, 0), rank, name, *result)
                         for rank, (name, apply) in enumerate(OPERATORS)
                         if block != "check" and not re.search(r"\bfor \(|\$\w+\(|unused|if \([^a-z]*\)", text)
                         for result in [apply(text, block)] if result]
                if not found:
                    log.append((path, line, "passed over", "no operator gives a plausible fault", text.strip()))
                    continue
                _, _, operator, new, fault = min(found)
                number, want = number + 1, want - 1
                used[operator] += 1
                taken.add((path, text.strip()))
                test = next(test for prefix, test in FILE_TESTS if path.startswith(prefix))
                row = {"id": f"M{number:02d}", "unit": path.split("/")[1], "file": path, "line": str(line),
                       "class": "control" if CONTROL.search(text) else "data", "operator": operator,
                       "fault": fault, "old": text.strip(), "new": new.strip(), "test": test,
                       "anchor": anchor_for(lines, line - 1)}
                added.append(row)
                log.append((path, line, row["id"], f"{operator}: {fault}", text.strip()))
                print(f"{row['id']}: {path}:{line} {operator}, {row['old']}", flush=True)
        if want:
            print(f"{place}: {want} of {count} rows not found", flush=True)
    with open(TABLE, "a") as handle:
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    with open(DRAWS, "a") as handle:
        for entry in log:
            handle.write("\t".join([f"{time.strftime('%Y-%m-%d')} shuf --random-source=<(yes {SEED})"]
                                   + [str(item) for item in entry]) + "\n")
    print(f"drew {len(added)} rows into {os.path.relpath(TABLE, ROOT)}")
    return 0 if len(added) == sum(places.values()) else 1


def check(update):
    """Place every row on the current tree; with update, record moved lines and retire gone rows."""
    table, counts = read_rows(TABLE), {}
    for row in table:
        status, path, index = place_row(row, ROOT)
        counts[status] = counts.get(status, 0) + 1
        print(f"{row['id']}: {status}" + (f" {path}:{index + 1}" if status == "moved" else ""), flush=True)
        if status == "moved" and update:
            row["file"], row["line"] = path, str(index + 1)
        row["status"] = status
    print("check: " + ", ".join(f"{counts.get(s, 0)} {s}" for s in ("found", "moved", "gone", "ambiguous")))
    if update:
        # Keep gone rows in the retired list, so that their ids are never reused
        with open(RETIRED, "a") as handle:
            for row in (row for row in table if row["status"] == "gone"):
                handle.write("\t".join([row.get(column, "") for column in COLUMNS[:-1]] + ["line gone"]) + "\n")
        write_table([row for row in table if row["status"] != "gone"])

        # Draw a replacement for each gone row, from its folder if its file is gone too
        places = {}
        for row in (row for row in table if row["status"] == "gone"):
            place = row["file"] if os.path.exists(os.path.join(ROOT, row["file"])) else os.path.dirname(row["file"])
            places[place] = places.get(place, 0) + 1
        if places:
            draw(places)
    return 1 if counts.get("ambiguous") or (counts.get("gone") and not update) else 0


def run_one(row, work, timeout):
    """Apply one row to a copy of the tree and run its test or proof; return (verdict, detail, seconds)."""
    test, copy = row["test"], os.path.join(work, row["id"])

    # A proof, an unmutated run that builds its testbench from an empty cache
    # and a top-level row that recompiles much of the top level take longer
    if test.startswith(PROOF):
        timeout *= 2
    elif not row["file"] or test.startswith("test-top"):
        timeout *= 3 if row["file"] else 6
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: [
        name for name in names if folder == ROOT and name in ("build", ".git")])
    moved = ""
    if row["file"]:
        status, path, index = place_row(row, copy)
        if status in ("gone", "ambiguous"):
            return status.upper(), path, 0.0
        moved = f", moved to {path}:{index + 1}" if status == "moved" else ""
        with open(os.path.join(copy, path)) as handle:
            lines = handle.readlines()
        lines[index] = lines[index].replace(row["old"], row["new"], 1)

        # An eqy proof reads the mutated file beside the original
        target = os.path.join(copy, "mutant" if test.startswith("eqy ") else "", path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        with open(target, "w") as handle:
            handle.writelines(lines)

    env = dict(os.environ, TMPDIR="/tmp")
    if test.startswith("eqy "):
        command = ["eqy", "-j", "2", "-f", test.split()[1], "-d", "build/eqy"]
    elif test.startswith("sby "):
        # The sby task proves on the mutated copy that the changed term decides nothing
        command = ["sby", "-f", "-d", "build/sby"] + test.split()[1:]
    else:
        # Build without coverage, at -O1 and the top level at -O0, each C++
        # file alone and without the precompiled header, so ccache serves
        # every file the row leaves unchanged. The make targets' own limits sit above the script's, so
        # that a hang is a time-out and never a kill, and the known-failing
        # lists are emptied, so that a failing test never counts as a kill.
        if shutil.which("ccache"):
            env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"),
                       CCACHE_BASEDIR=copy, CCACHE_NOHASHDIR="1",
                       CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
        limit = str(timeout + 120)
        command = ["make", "-C", copy, "--eval=.SECONDARY:", "COVERAGE=0", "TOP_PARALLEL=1",
                   "TOP_OPT_FAST=-O0", "OPT_FAST=-O1", "OPT_SLOW=-O1", "OPT_GLOBAL=-O1",
                   "VK_PCH_I_FAST=", "VK_PCH_I_SLOW=", "SIM_FLAGS=--output-groups 0",
                   f"SLICE_TIMEOUT={limit}", f"TOP_TIMEOUT={limit}", f"TEST_TIMEOUT={limit}",
                   "TOP_KNOWN_FAILING=", "SLICE_KNOWN_FAILING=", "SLICE_UNITS_KNOWN_FAILING="] + \
            re.findall(r"\w+=(?:[\w-]+(?: (?![\w-]+=)[\w-]+)*)|\S+", test)
    print(f"{row['id']}: running {test}{moved}", flush=True)
    start = time.time()
    log = os.path.join(work, f"{row['id']}.log")
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            status = None
        # Stop the whole session, because eqy and sby start process groups of their own
        subprocess.run(["pkill", "-KILL", "-s", str(process.pid)], capture_output=True)
        process.wait()
    seconds, detail = time.time() - start, os.path.relpath(log, ROOT) + moved
    if status is None:
        return "TIMED OUT", detail, seconds
    if test.startswith("sby ") and status == 0:
        status_file = os.path.join(copy, "build", "sby", "status")
        status = 0 if os.path.exists(status_file) and open(status_file).read().split()[:1] == ["PASS"] else 1
    if test.startswith(PROOF):
        return ("proved equivalent" if status == 0 else "PROOF FAILED"), detail, seconds
    if not glob.glob(os.path.join(copy, target_of(test)[1])):
        return "BUILD ERROR", detail, seconds
    shutil.rmtree(copy, ignore_errors=True)
    if not row["file"]:
        return ("passes" if status == 0 else "FAILS UNMUTATED"), detail, seconds
    return ("killed" if status != 0 else "SURVIVED"), detail, seconds


def run(jobs, known, only, work, timeout):
    """Run each test once unmutated, then its rows, longest first, and print one verdict a row."""
    rows = [row for row in read_rows(TABLE) if not only or row["id"] in only]
    if not rows:
        print("no mutant rows selected")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(work, exist_ok=True)
    tests = sorted({row["test"] for row in rows if not row["test"].startswith(PROOF)})
    bases = {test: {"id": "base-" + re.sub(r"\W+", "-", test).strip("-"), "file": "", "test": test}
             for test in tests}

    # A row waits for its unmutated run, and an unmutated run for the first
    # one of the same build, whose build fills the cache that the others read
    first = {}
    for test, base in bases.items():
        base["after"] = first.setdefault(re.sub(r" (TOP|SLICE)_TEST=.*", "", test), base["id"])
    for row in rows:
        row["after"] = bases[row["test"]]["id"] if row["test"] in bases else None
    queue = sorted(list(bases.values()) + rows, key=lambda item: (
        item["id"].startswith("M") and item["test"] in bases, -target_of(item["test"])[2]))
    results, lock = {}, threading.Condition()

    def worker():
        while True:
            with lock:
                ready = lambda item: item["after"] in (None, item["id"]) or item["after"] in results
                while queue and not any(ready(item) for item in queue):
                    lock.wait()
                if not queue:
                    return
                item = next(item for item in queue if ready(item))
                queue.remove(item)
                skip = item["id"].startswith("M") and item["after"] and results[item["after"]][0] != "passes"
            result = ("NOT JUDGED (test fails unmutated)", "", 0.0) if skip else run_one(item, work, timeout)
            with lock:
                results[item["id"]] = result
                lock.notify_all()

    print(f"running {len(rows)} mutants and {len(bases)} unmutated tests, {jobs} at a time", flush=True)
    start = time.time()
    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    passed = failed = 0
    for test, base in bases.items():
        verdict, detail, seconds = results[base["id"]]
        covered = {row["id"] for row in rows if row["test"] == test}
        forgiven = verdict != "passes" and covered <= known
        print(f"{base['id']}: {verdict}{', its rows are listed known issues' if forgiven else ''} "
              f"in {seconds:.0f} s ({detail})")
        failed += verdict != "passes" and not forgiven
    counts = {}
    for row in sorted(rows, key=lambda row: int(row["id"][1:])):
        verdict, detail, seconds = results[row["id"]]
        if row["id"] in known and (verdict == "SURVIVED" or verdict.startswith("NOT JUDGED")):
            verdict = verdict.split(" (")[0].lower() + " (known issue)"
        counts[verdict] = counts.get(verdict, 0) + 1
        print(f"{row['id']}: {verdict} in {seconds:.0f} s, {row['fault']} ({detail})", flush=True)
        ok = verdict in ("killed", "proved equivalent") or verdict.endswith("(known issue)")
        passed, failed = passed + ok, failed + (not ok)
    print("verdicts: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    print(f"wall time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    global TABLE, RETIRED, DRAWS
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE,
                        help="mutant table, with the retired list and draw log beside it")
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--file", action="append", default=[],
                          help="RTL file or folder to add rows to, every RTL file if none")
    draw_cmd.add_argument("--count", type=int, default=1, help="rows to add to each file or folder")
    check_cmd = sub.add_parser("check")
    check_cmd.add_argument("--update", action="store_true",
                           help="write moved lines and anchors, and retire gone rows")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--known", default="", help="comma-separated rows that survive today, each a listed known issue")
    run_cmd.add_argument("--only", default="", help="comma-separated rows to run, all if empty")
    run_cmd.add_argument("--proofs", action="store_true", help="run only the eqy and sby rows")
    run_cmd.add_argument("--timeout", type=int, default=420,
                         help="wall-clock limit per mutated test row in seconds, three times that per "
                         "top-level row, twice per proof and six times per unmutated run")
    run_cmd.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"),
                         help="folder for the mutated copies and logs")
    args = parser.parse_args()
    folder = os.path.dirname(os.path.abspath(args.table))
    TABLE, RETIRED, DRAWS = (os.path.abspath(args.table), os.path.join(folder, "retired.tsv"),
                             os.path.join(folder, "draws.tsv"))
    if args.command == "draw":
        return draw({place: args.count for place in args.file or rtl_files()})
    if args.command == "check":
        return check(args.update)
    split = lambda text: {item.strip() for item in text.split(",") if item.strip()}
    only = split(args.only)
    if args.proofs:
        only = {row["id"] for row in read_rows(TABLE) if row["test"].startswith(PROOF) and (not only or row["id"] in only)}
    return run(args.jobs, split(args.known), only, os.path.abspath(args.work), args.timeout)


if __name__ == "__main__":
    sys.exit(main())
