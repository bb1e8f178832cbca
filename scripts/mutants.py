#!/usr/bin/env python3
"""Mutant table: check that every row finds its line, and run each row against its test or proof."""

import argparse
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
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "fault", "old", "new", "test", "anchor"]
PROOF = ("eqy ", "sby ")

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
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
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
    if args.command == "check":
        return check(args.update)
    split = lambda text: {item.strip() for item in text.split(",") if item.strip()}
    only = split(args.only)
    if args.proofs:
        only = {row["id"] for row in read_rows(TABLE) if row["test"].startswith(PROOF) and (not only or row["id"] in only)}
    return run(args.jobs, split(args.known), only, os.path.abspath(args.work), args.timeout)


if __name__ == "__main__":
    sys.exit(main())
