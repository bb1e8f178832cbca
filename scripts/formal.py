#!/usr/bin/env python3
# Formal proof runner

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

RESULTS = ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def sby_lines(sby_file, *args):
    run = subprocess.run(["sby", *args, str(sby_file)], capture_output=True, text=True)
    if run.returncode != 0:
        raise RuntimeError(f"sby {' '.join(args)} {sby_file}: {run.stderr.strip()}")
    return run.stdout.splitlines()


def task_options(sby_file, task):
    args = ["--dumpcfg"]
    run = subprocess.run(["sby", *args, str(sby_file), *([task] if task else [])],
                         capture_output=True, text=True)
    if run.returncode != 0:
        raise RuntimeError(f"sby --dumpcfg {sby_file} {task}: {run.stderr.strip()}")
    options = {}
    section = None
    for line in run.stdout.splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif section == "options" and line:
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines" and line and "engine" not in options:
            options["engine"] = line
    return options


def list_tasks(sby_file):
    harness = sby_file.stem
    tasks = sby_lines(sby_file, "--dumptasks") or [""]
    found = []
    for task in tasks:
        options = task_options(sby_file, task)
        mode = options.get("mode", "")
        depth = options.get("depth", "20")
        engine = options.get("engine", "")
        if mode == "prove" and engine.startswith("abc pdr"):
            depth = "-"
        found.append({
            "sby": sby_file,
            "harness": harness,
            "task": task,
            "mode": mode,
            "depth": depth,
            "engine": engine,
        })
    return found


# Read the result of one finished task
def judge(job, workdir, returncode, timed_out):
    if timed_out:
        return "TIMEOUT", "wall-clock limit reached"
    status_file = workdir / "status"
    if not status_file.is_file():
        return "ERROR", f"no status file (sby exit {returncode})"
    words = status_file.read_text().split()
    result = words[0] if words else ""
    if result not in RESULTS:
        return "ERROR", f"unparsed status '{' '.join(words)}'"
    if result != "PASS":
        return result, ""
    if job["mode"] == "cover":
        log = (workdir / "logfile.txt").read_text(errors="replace")
        reached = len(re.findall(r"summary:\s+reached cover statement", log))
        unreached = len(re.findall(r"unreached cover statement", log, re.IGNORECASE))
        if unreached:
            return "FAIL", f"{unreached} cover statements unreached"
        if reached == 0:
            return "FAIL", "no cover statement reached"
        return "PASS", f"{reached} covers reached"
    return "PASS", ""


def run_task(job, out_dir, limit):
    name = job["harness"] + (f" {job['task']}" if job["task"] else "")
    workdir = out_dir / job["harness"] / (job["task"] or "default")
    workdir.parent.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "-d", str(workdir), str(job["sby"])]
    if job["task"]:
        command.append(job["task"])
    say(f"[formal] start {name} ({job['mode']}, depth {job['depth']})")
    started = time.monotonic()
    environment = dict(os.environ, TMPDIR="/tmp")
    log_path = out_dir / job["harness"] / f"{job['task'] or 'default'}.log"
    timed_out = False
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            timed_out = True
            os.killpg(process.pid, signal.SIGTERM)
            try:
                returncode = process.wait(timeout=10)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                returncode = process.wait()
    seconds = time.monotonic() - started
    result, note = judge(job, workdir, returncode, timed_out)
    say(f"[formal] {result} {name} in {seconds:.0f} s" + (f" ({note})" if note else ""))
    return dict(job, result=result, note=note, seconds=seconds, workdir=workdir)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("sby_files", nargs="*", type=Path)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--out", type=Path, default=Path("build/formal"))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    if not args.sby_files:
        print("[formal] no .sby files given")
        print("0 passed, 1 failed")
        return 1

    # Collect every task, failing a harness that has no cover task
    jobs = []
    failed_setup = []
    for sby_file in args.sby_files:
        try:
            tasks = list_tasks(sby_file)
        except RuntimeError as error:
            say(f"[formal] ERROR {sby_file}: {error}")
            failed_setup.append((sby_file.stem, "-", "-", "ERROR", 0.0))
            continue
        if not any(task["mode"] == "cover" for task in tasks):
            say(f"[formal] FAIL {sby_file.stem}: no cover task")
            failed_setup.append((sby_file.stem, "cover", "-", "FAIL", 0.0))
        jobs.extend(tasks)

    # Run the tasks
    args.out.mkdir(parents=True, exist_ok=True)
    say(f"[formal] running {len(jobs)} tasks, {args.jobs} at a time")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, job, args.out, args.timeout) for job in jobs]
        done = [future.result() for future in futures]

    # Print the summary table
    rows = [(job["harness"] + (f" {job['task']}" if job["task"] else ""), job["mode"],
             job["depth"], job["result"], job["seconds"]) for job in done]
    rows.extend(failed_setup)
    print()
    print(f"{'harness':32} {'mode':7} {'depth':>5} {'result':8} {'seconds':>7}")
    for harness, mode, depth, result, seconds in rows:
        print(f"{harness:32} {mode:7} {depth:>5} {result:8} {seconds:7.0f}")
    passed = sum(1 for row in rows if row[3] == "PASS")
    failed = len(rows) - passed
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
