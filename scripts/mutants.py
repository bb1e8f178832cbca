#!/usr/bin/env python3
# Mutant table draw, check and run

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
COLUMNS = "id unit file line class operator fault old new test anchor".split()
PROOF = ("eqy ", "sby ")
# A formal task that must fail on the mutated copy, judged like a test
FORMAL = "formal "
SEED = "bloemhof"

# Fastest test for each file, longest prefix wins
TOP_TEST = "test-top TOP_BUILDS=small TOP_TEST=bist_e2e"
FILE_TESTS = {
    "rtl/": TOP_TEST, "rtl/access/": "test-access-small", "rtl/common/blh_sync": "test-part-seq-small",
    "rtl/diag/": "test-diag-small", "rtl/fabric/": "test-fabric-small",
    "rtl/fabric/blh_fabric_record.sv": "test-diag-record-small", "rtl/sched/": "test-sched-small",
    "rtl/slice/": "test-slice SLICE_BUILDS=small SLICE_TEST=bist_runs", "rtl/slice/blh_slice.sv": TOP_TEST,
    "rtl/slice/blh_part_": "test-part-seq-small", "rtl/slice/blh_decomp.sv": "test-slice-units-small-blh_slice_ate_tb",
    **{f"rtl/common/blh_{name}.sv": f"test-common COMMON_TESTS=blh_{name}_tb"
       for name in ("fifo", "pipe", "ram_1p", "reset_ctrl", "rr_arb", "reset_sync")},
    **{f"rtl/slice/blh_{name}.sv": f"test-slice-units-small-blh_{name}_tb" for name in ("prpg", "compactor", "clk_ctrl")}}

# Simulator each test builds, which tells a build error from a kill, and
# its usual seconds, which start the longest first
TARGETS = [
    ("test-top", "build/top/small/obj/sim", 300), ("test-slice ", "build/slice/small/obj/sim", 120),
    ("test-slice-units-", "build/slice_units/*/*/obj/sim", 60), ("test-access-", "build/access/obj_small/tb_access", 40),
    ("test-sched-", "build/sched/small/Vblh_sched_tb", 60),
    ("test-diag-record-", "build/sched/diag/record-small/Vblh_diag_record_tb", 30),
    ("test-diag-", "build/sched/diag/small/Vblh_diag_tb", 30), ("test-fabric-", "build/fabric/small/obj/sim", 30),
    ("test-part-seq-", "build/part_seq/small/obj/sim", 30), ("test-common", "build/tests/small/*/obj/sim", 20),
    ("eqy ", None, 200), ("sby ", None, 200), (FORMAL, None, 60)]

# Lines a draw takes or passes over
HANDSHAKE = re.compile(r"valid|ready|ack|grant|credit|full|empty|pop|push|take|fire|done|req")
CONTROL = re.compile(r"state|valid|ready|req|ack|start|done|abort|hold|grant|credit|busy|if \(|case|stall|pending")
RESET_IF = re.compile(r"if \(!\w*(rst|por)_n\w*\)")
TERM = r"!?~?[A-Za-z_]\w*(?:\[[^\[\]]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\[\]]*\])*)*"
SKIP = re.compile(r"^\s*(//|import|export|module|endmodule|input|output|parameter|localparam|typedef|"
                  r"logic|int |genvar|end\b(?! else)|`|\)|always|initial|assert|cover|assume|\$)")
NO_FAULT = re.compile(r"\bfor \(|\$\w+\(|unused|if \([^a-z]*\)")

# Fault operators in a fixed order, a line taking the one with the fewest rows
CONDITION = r"\bif \((.*)\) begin"
BOUND = r"count|limit|timeout|cycle|len|depth|wait|index|credit|level|left"
OPERATORS = [
    ("negate-condition", CONDITION, r"if (!(\1)) begin", "condition inverted", "condition"),
    ("drop-enable", CONDITION, "if (1'b1) begin", "flop loads without its enable", "enable"),
    ("reset-value", r"(<=\s*\w*)'0;|(<=\s*)1'b0;", r"\1\2'1;", "flop resets to all ones", "reset"),
    ("reset-value", r"(<=\s*\w*)'1;|(<=\s*)1'b1;", r"\1\2'0;", "flop resets to zero", "reset"),
    ("eq-to-ne", r"==", "!=", "equality test inverted", "any"),
    ("and-to-or", r"&&", "||", "both conditions made either", "any"),
    ("or-to-and", r"\|\|", "&&", "either condition made both", "any"),
    ("bitand-to-bitor", r"(?<=[\w\])]) & (?=[\w~(!])", " | ", "bitwise AND made OR", "any"),
    ("zero-to-one", r"\b1'b0\b", "1'b1", "constant zero made one", "not reset"),
    ("bound-off-by-one", r"(?<![<=!])<(?![<=])", "<=", "bound off by one (< made <=)", "bound"),
    ("bound-off-by-one", r">=", ">", "bound off by one (>= made >)", "bound"),
    ("drop-handshake", r"\s*&&?\s*(" + TERM + r")(?=\s*(\)|;|&|\|\||\?|$))", "", "transfer no longer waits for {}", "any")]


def read_rows(path):
    lines = [line.rstrip("\n") for line in open(path) if line.strip()]
    header = next(line[2:].split("\t") for line in lines if line.startswith("# id"))
    return [dict(zip(header, line.split("\t"))) for line in lines if not line.startswith("#")]


def place(row, root):
    """Return found, moved, ambiguous or gone, and the path and index of the row's line."""
    def matches(path):
        lines = open(os.path.join(root, path)).read().splitlines() if os.path.exists(os.path.join(root, path)) else []
        exact = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        return lines, exact or [index for index, text in enumerate(lines) if row["old"] in text]

    # Take repeated text only below its anchor, and look for text that left its file in its folder
    path = row["file"]
    lines, found = matches(path)
    if len(found) > 1:
        heads = [index for index, text in enumerate(lines) if row.get("anchor") and text.strip() == row["anchor"]]
        found = [index for index in found if len(heads) == 1 and index > heads[0]][:1]
        if not found:
            return "ambiguous", path, None
    if not found:
        found = [(os.path.relpath(other, root), index)
                 for other in sorted(glob.glob(os.path.join(root, os.path.dirname(path), "*.sv")))
                 for index in matches(os.path.relpath(other, root))[1]]
        if len(found) != 1:
            return ("ambiguous" if found else "gone"), path, None
        path, index = found[0]
        found = [index]
    return ("found" if path == row["file"] and found[0] == int(row["line"]) - 1 else "moved"), path, found[0]


def mutate(text, block, name, pattern, replacement, fault, applies):
    reset_if = RESET_IF.search(text)
    allowed = {"any": True, "condition": not reset_if, "enable": block == "ff" and not reset_if,
               "reset": block == "reset", "not reset": block != "reset", "bound": re.search(BOUND, text)}
    matches = list(re.finditer(pattern, text)) if allowed[applies] else []
    if name == "drop-handshake":
        matches = [match for match in matches if HANDSHAKE.search(match.group(1))][-1:]
    if not matches:
        return None
    match = matches[0]
    return text[:match.start()] + match.expand(replacement) + text[match.end():], fault.format(*match.groups())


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


def anchor(lines, index):
    """Nearest unique line above index with no copy of its text between, or empty."""
    stripped = [text.strip() for text in lines]
    for text in reversed(stripped[:index] if stripped.count(stripped[index]) > 1 else []):
        if text == stripped[index]:
            break
        if text and not text.startswith("//") and stripped.count(text) == 1:
            return text
    return ""


def rtl_files():
    files = sorted(os.path.relpath(path, ROOT) for path in glob.glob(f"{ROOT}/rtl/**/*.sv", recursive=True))
    return [path for path in files if not re.search(r"^rtl/(chk|build)/|_?pkg\.sv$", path)]


def draw(places):
    table, retired = read_rows(TABLE), read_rows(RETIRED)
    taken = {(row["file"], row["old"]) for row in table + retired}
    used = collections.Counter(row["operator"] for row in table)
    number, added, log = max(int(row["id"][1:]) for row in table + retired), [], []
    for folder, count in places.items():
        want = count
        for path in [path for path in rtl_files() if path == folder or path.startswith(folder.rstrip("/") + "/")]:
            lines = open(os.path.join(ROOT, path)).read().splitlines()
            labels = blocks(lines)
            order = subprocess.run(["bash", "-c", f"shuf -i 1-{len(lines)} --random-source=<(yes {SEED})"],
                                   capture_output=True, text=True, check=True).stdout.split()
            for line in map(int, order):
                text, block = lines[line - 1].strip(), labels[line - 1]
                if not want:
                    break
                if not text or SKIP.match(lines[line - 1]) or (path, text) in taken:
                    continue
                found = [] if block == "check" or NO_FAULT.search(text) else [
                    (used[operator[0]], rank, operator[0], *result) for rank, operator in enumerate(OPERATORS)
                    for result in [mutate(lines[line - 1], block, *operator)] if result]
                if not found:
                    log.append((path, line, "passed over", "no operator gives a plausible fault", text))
                    continue
                _, _, operator, new, fault = min(found)
                number, want = number + 1, want - 1
                used[operator] += 1
                taken.add((path, text))
                test = FILE_TESTS[max((prefix for prefix in FILE_TESTS if path.startswith(prefix)), key=len)]
                kind = "control" if CONTROL.search(text) else "data"
                added.append([f"M{number:02d}", path.split("/")[1], path, str(line), kind, operator, fault, text,
                              new.strip(), test, anchor(lines, line - 1)])
                log.append((path, line, added[-1][0], f"{operator}: {fault}", text))
                print(f"{added[-1][0]}: {path}:{line} {operator}, {text}", flush=True)
        if want:
            print(f"{folder}: {want} of {count} rows not found", flush=True)
    with open(TABLE, "a") as handle:
        handle.writelines("\t".join(row) + "\n" for row in added)
    with open(DRAWS, "a") as handle:
        stamp = f"{time.strftime('%Y-%m-%d')} shuf --random-source=<(yes {SEED})"
        handle.writelines("\t".join([stamp, *map(str, entry)]) + "\n" for entry in log)
    print(f"drew {len(added)} rows into {os.path.relpath(TABLE, ROOT)}")
    return 0 if len(added) == sum(places.values()) else 1


def check(update):
    table, counts = read_rows(TABLE), collections.Counter()
    for row in table:
        row["status"], path, index = place(row, ROOT)
        counts[row["status"]] += 1
        print(f"{row['id']}: {row['status']}" + (f" {path}:{index + 1}" if row["status"] == "moved" else ""), flush=True)
        if row["status"] == "moved" and update:
            row["file"], row["line"] = path, str(index + 1)
    print("check: " + ", ".join(f"{counts[status]} {status}" for status in ("found", "moved", "gone", "ambiguous")))
    gone = [row for row in table if row["status"] == "gone"]
    if update:
        # Retire gone rows, so that their ids are never reused
        with open(RETIRED, "a") as handle:
            handle.writelines("\t".join([row.get(column, "") for column in COLUMNS[:-1]] + ["line gone"]) + "\n"
                              for row in gone)
        header = [line for line in open(TABLE) if line.startswith("#")]
        with open(TABLE, "w") as handle:
            handle.writelines(header + ["\t".join(row.get(column, "") for column in COLUMNS) + "\n"
                                        for row in sorted(table, key=lambda row: int(row["id"][1:]))
                                        if row["status"] != "gone"])

        # Draw a replacement for each, from its folder if its file is gone too
        places = collections.Counter(row["file"] if os.path.exists(os.path.join(ROOT, row["file"]))
                                     else os.path.dirname(row["file"]) for row in gone)
        if places:
            draw(places)
    return 1 if counts["ambiguous"] or (gone and not update) else 0


def wait_counted(process, timeout):
    """Reap the process, returning its exit status, None on a time-out, and its processor seconds."""
    end = None if timeout is None else time.time() + timeout
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if end is None else os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.time() > end:
            return None, 0.0
        time.sleep(0.5)


def run_one(row, work, timeout):
    test, copy, moved = row["test"], os.path.join(work, row["id"]), ""
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: {"build", ".git"} & set(names) if folder == ROOT else [])

    # Apply the row, for eqy beside the original
    if row["file"]:
        status, path, index = place(row, copy)
        if status in ("gone", "ambiguous"):
            return status.upper(), path, (0.0, 0.0)
        moved = f", moved to {path}:{index + 1}" if status == "moved" else ""
        lines = open(os.path.join(copy, path)).readlines()
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        target = os.path.join(copy, "mutant" if test.startswith("eqy ") else "", path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        with open(target, "w") as handle:
            handle.writelines(lines)

    # Build at low optimization without coverage or precompiled header, so that
    # ccache serves every C++ file the row leaves unchanged. The make limits sit
    # above the script's, so that a hang is a time-out, and the known-failing
    # lists are emptied, so that a failing test is never a kill. A run stops at
    # its first failed RTL assertion, or in the Access testbench its first
    # failed check, either of which already fails the test.
    timeout *= 2 if test.startswith(PROOF + (FORMAL,)) else 6 if not row["file"] else 3 if test.startswith("test-top") else 1
    env = dict(os.environ, TMPDIR="/tmp")
    if test.startswith("eqy "):
        command = ["eqy", "-j", "2", "-f", test.split()[1], "-d", "build/eqy"]
    elif test.startswith(("sby ", FORMAL)):
        command = ["sby", "-f", "-d", "build/sby"] + test.split()[1:]
    else:
        if shutil.which("ccache"):
            env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(ROOT, "build", "ccache"), CCACHE_BASEDIR=copy,
                       CCACHE_NOHASHDIR="1", CCACHE_SLOPPINESS="pch_defines,time_macros,include_file_mtime,include_file_ctime")
        # A top-level row changes the top's root header, which every C++ file
        # includes, so ccache would miss nearly all of them. Build those with
        # the precompiled header and the default grouping instead.
        cached = [] if test.startswith("test-top") else ["VK_PCH_I_FAST=", "VK_PCH_I_SLOW=", "SIM_FLAGS=--output-groups 0"]
        command = ["make", "-C", copy, "--eval=.SECONDARY:", "COVERAGE=0", "TOP_PARALLEL=1", "TOP_OPT_FAST=-O0",
                   *cached, "TOP_KNOWN_FAILING=", "SLICE_KNOWN_FAILING=",
                   "SLICE_UNITS_KNOWN_FAILING=", "TOP_ERROR_LIMIT=1", "SLICE_ERROR_LIMIT=1",
                   "ACCESS_PLUSARGS=+stop_at_error"] + [f"{name}_TIMEOUT={timeout + 120}" for name in ("SLICE", "TOP", "TEST")]
        command += re.findall(r"\w+=(?:[\w-]+(?: (?![\w-]+=)[\w-]+)*)|\S+", test)
    print(f"{row['id']}: running {test}{moved}", flush=True)
    start, log = time.time(), os.path.join(work, f"{row['id']}.log")
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=copy, stdout=handle, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        status, cpu = wait_counted(process, timeout)

        # Kill the whole session, because eqy and sby start process groups of their own
        subprocess.run(["pkill", "-KILL", "-s", str(process.pid)], capture_output=True)
        if status is None:
            cpu = wait_counted(process, None)[1]

    # Judge the run, never counting a time-out or a build error as a kill
    seconds, detail = (time.time() - start, cpu), os.path.relpath(log, ROOT) + moved
    status_file = os.path.join(copy, "build", "sby", "status")
    if test.startswith("sby ") and status == 0:
        status = 0 if os.path.exists(status_file) and open(status_file).read().split()[:1] == ["PASS"] else 1
    if status is None or test.startswith(PROOF):
        verdict = "TIMED OUT" if status is None else "proved equivalent" if status == 0 else "PROOF FAILED"
    elif test.startswith(FORMAL):
        # Only a failed property kills. A design that does not elaborate stops
        # SymbiYosys with ERROR, which is a build error.
        result = open(status_file).read().split()[:1] if os.path.exists(status_file) else []
        if result in (["PASS"], ["FAIL"]):
            shutil.rmtree(copy, ignore_errors=True)
            verdict = ("passes" if result == ["PASS"] else "FAILS UNMUTATED") if not row["file"] else \
                "killed" if result == ["FAIL"] else "SURVIVED"
        else:
            verdict = "BUILD ERROR"
    elif not glob.glob(os.path.join(copy, next(sim for prefix, sim, _ in TARGETS if test.startswith(prefix)))):
        verdict = "BUILD ERROR"
    else:
        shutil.rmtree(copy, ignore_errors=True)
        verdict = ("passes" if status == 0 else "FAILS UNMUTATED") if not row["file"] else \
            "killed" if status != 0 else "SURVIVED"
    return verdict, detail, seconds


def run(rows, jobs, known, work, timeout):
    if not rows:
        print("no mutant rows selected\n0 passed, 1 failed")
        return 1
    os.makedirs(work, exist_ok=True)

    # Order the runs. A row waits for its test's unmutated run, and that for
    # the first one of its build, whose build fills the cache.
    bases, first = {}, {}
    for test in sorted({row["test"] for row in rows if not row["test"].startswith(PROOF)}):
        name = "base-" + re.sub(r"\W+", "-", test).strip("-")
        bases[test] = {"id": name, "file": "", "test": test,
                       "after": first.setdefault(re.sub(r" (TOP|SLICE)_TEST=.*", "", test), name)}
    for row in rows:
        row["after"] = bases[row["test"]]["id"] if row["test"] in bases else None
    queue = sorted(list(bases.values()) + rows, key=lambda item: (item["file"] != "" and item["test"] in bases,
                   -next(seconds for prefix, _, seconds in TARGETS if item["test"].startswith(prefix))))
    results, lock = {}, threading.Condition()
    ready = lambda item: item["after"] in (None, item["id"]) or item["after"] in results

    def worker():
        while True:
            with lock:
                lock.wait_for(lambda: not queue or any(map(ready, queue)))
                if not queue:
                    return
                item = next(filter(ready, queue))
                queue.remove(item)
                skip = item["file"] and item["after"] and results[item["after"]][0] != "passes"
            result = ("NOT JUDGED (test fails unmutated)", "", (0.0, 0.0)) if skip else run_one(item, work, timeout)
            with lock:
                results[item["id"]] = result
                lock.notify_all()

    print(f"running {len(rows)} mutants and {len(bases)} unmutated tests, {jobs} at a time", flush=True)
    start, threads = time.time(), [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Report the unmutated runs, then every row
    passed = failed = 0
    for test, base in bases.items():
        verdict, detail, (seconds, cpu) = results[base["id"]]
        forgiven = verdict != "passes" and {row["id"] for row in rows if row["test"] == test} <= known
        print(f"{base['id']}: {verdict}{', its rows are listed known issues' if forgiven else ''} "
              f"in {seconds:.0f} s, CPU {cpu:.0f} s ({detail})")
        failed += verdict != "passes" and not forgiven
    counts = collections.Counter()
    for row in sorted(rows, key=lambda row: int(row["id"][1:])):
        verdict, detail, (seconds, cpu) = results[row["id"]]
        if row["id"] in known and (verdict == "SURVIVED" or verdict.startswith("NOT JUDGED")):
            verdict = verdict.split(" (")[0].lower() + " (known issue)"
        counts[verdict] += 1
        print(f"{row['id']}: {verdict} in {seconds:.0f} s, CPU {cpu:.0f} s, {row['fault']} ({detail})", flush=True)
        ok = verdict in ("killed", "proved equivalent") or verdict.endswith("(known issue)")
        passed, failed = passed + ok, failed + (not ok)
    print("verdicts: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))
    cpu = sum(result[2][1] for result in results.values()) / 60
    print(f"wall time {time.time() - start:.0f} s, CPU {cpu:.1f} min\n{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    global TABLE, RETIRED, DRAWS
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("draw", "check", "run"))
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--file", action="append", default=[], help="draw: RTL file or folder, all if none")
    parser.add_argument("--count", type=int, default=1, help="draw: rows to add to each file or folder")
    parser.add_argument("--update", action="store_true", help="check: record moved lines, retire gone rows")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--known", default="", help="run: comma-separated rows that survive as known issues")
    parser.add_argument("--only", default="", help="run: comma-separated rows, all if empty")
    parser.add_argument("--proofs", action="store_true", help="run: only the eqy and sby rows")
    parser.add_argument("--timeout", type=int, default=420, help="run: seconds per mutated unit or slice test")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    args = parser.parse_args()
    TABLE = os.path.abspath(args.table)
    RETIRED, DRAWS = (os.path.join(os.path.dirname(TABLE), name) for name in ("retired.tsv", "draws.tsv"))
    if args.command == "draw":
        return draw({path: args.count for path in args.file or rtl_files()})
    if args.command == "check":
        return check(args.update)
    split = lambda text: {item.strip() for item in text.split(",") if item.strip()}
    only = split(args.only)
    rows = [row for row in read_rows(TABLE)
            if (not only or row["id"] in only) and (not args.proofs or row["test"].startswith(PROOF))]
    return run(rows, args.jobs, split(args.known), os.path.abspath(args.work), args.timeout)


if __name__ == "__main__":
    sys.exit(main())
