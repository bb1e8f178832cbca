#!/usr/bin/env python3
"""Layout summary of the OpenROAD flow runs."""

import argparse
import gzip
import os
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# Flow design name and closing clocks of each block, by make target suffix
BLOCKS = {
    "slice-small": ("blh_lbist_small_blh_slice", ("clk",), False),
    "small": ("blh_lbist_small", ("clk", "tck"), False),
    "slice-large": ("blh_lbist_large_blh_slice", ("clk",), False),
    "central-large-access": ("blh_lbist_large_blh_access", ("clk", "tck"), True),
    "central-large-scheduler": ("blh_lbist_large_blh_scheduler", ("clk",), True),
    "central-large-diag": ("blh_lbist_large_blh_diag", ("clk",), True),
    "central-large-fabric": ("blh_lbist_large_blh_fabric", ("clk",), True),
}

CLOCK_PORTS = ("clk", "tck")
NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
SUMMARY_LINES = {
    "design": re.compile(r"^design (\S+)$"),
    "cells": re.compile(r"^cells (\d+)$"),
    "macros": re.compile(r"^macros (\d+)$"),
    "area": re.compile(rf"^area ({NUMBER})$"),
    "utilization": re.compile(rf"^utilization ({NUMBER})$"),
    "unrouted": re.compile(r"^unrouted (\d+)$"),
    "timing": re.compile(rf"^timing (\S+) (\S+) (setup|hold) ({NUMBER}) ({NUMBER}) (\d+)$"),
    "power": re.compile(rf"^power (\S+) ({NUMBER})$"),
    "end": re.compile(r"^end$"),
}
DRC_LOG_LINE = re.compile(r"Number of violations = (\d+)")


class ReportError(Exception):
    pass


def parse_summary(path, clocks):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    summary = {"timing": {}, "power": {}}
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for key, pattern in SUMMARY_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if key == "timing":
            corner, clock, check, worst, total, endpoints = match.groups()
            summary["timing"][(corner, clock, check)] = (float(worst), float(total), int(endpoints))
        elif key == "power":
            summary["power"][match.group(1)] = float(match.group(2))
        elif key == "end":
            ended = True
        elif key == "design":
            summary[key] = match.group(1)
        else:
            summary[key] = float(match.group(1))
    if not ended:
        raise ReportError(f"{path}: report is cut short")
    for key in ("cells", "area", "utilization", "unrouted"):
        if key not in summary:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        if corner not in summary["power"]:
            raise ReportError(f"{path}: no power at {corner}")
        for clock in clocks:
            for check in CHECKS:
                if (corner, clock, check) not in summary["timing"]:
                    raise ReportError(f"{path}: no {check} paths of clock {clock} at {corner}")
    return summary


def drc_count(report_dir, log_dir):
    """Count router violations from the DRC report, or the route log."""
    report = report_dir / "5_route_drc.rpt"
    if report.is_file():
        return sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    log = log_dir / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"{report} and {log} are missing")
    counts = DRC_LOG_LINE.findall(log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def liberty_cells(paths):
    """Read the pin directions of every cell, and which cells hold state."""
    cells = {}
    cell = None
    pin = None
    cell_line = re.compile(r"^\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)")
    pin_line = re.compile(r"^\s*pin\s*\(\s*\"?([^\")]+)\"?\s*\)")
    direction_line = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
    state_line = re.compile(r"^\s*(ff|latch|statetable|ff_bank|latch_bank)\s*\(|clock_gating_integrated_cell")
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = cell_line.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), {"pins": {}, "state": False})
                    pin = None
                    continue
                if cell is None:
                    continue
                match = pin_line.match(line)
                if match:
                    pin = match.group(1)
                    continue
                match = direction_line.match(line)
                if match and pin is not None:
                    cell["pins"][pin] = match.group(1)
                    continue
                if state_line.search(line):
                    cell["state"] = True
    return cells


def expand_range(name, bounds):
    if not bounds:
        return [name]
    high, low = (int(value) for value in bounds.split(":"))
    step = 1 if high >= low else -1
    return [f"{name}[{index}]" for index in range(low, high + step, step)]


def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        return text[1:].strip()
    return text


def read_netlist(path, top):
    """Return the ports, the cell pins on each net and the assign pairs."""
    text = re.sub(r"//[^\n]*|\(\*.*?\*\)", "", path.read_text(), flags=re.S)
    module = re.search(rf"\bmodule\s+{re.escape(top)}\b(.*?)\bendmodule\b", text, re.S)
    if not module:
        raise ReportError(f"{path}: no module {top}")
    inputs, outputs, instances, assigns = [], [], [], []
    declaration = re.compile(r"^(input|output|inout|wire)\s*(?:\[(\d+:\d+)\])?\s*(.*)$", re.S)
    instance = re.compile(r"^(\S+)\s+(\\\S+|\S+)\s*\((.*)\)$", re.S)
    connection = re.compile(r"\.(\w+)\s*\(\s*(\\\S+\s|[^()\s]+)?\s*\)")
    for statement in module.group(1).split(";")[1:]:
        statement = " ".join(statement.split())
        if not statement:
            continue
        match = declaration.match(statement)
        if match:
            kind, bounds, names = match.groups()
            for name in names.split(","):
                bits = expand_range(net_name(name), bounds)
                if kind == "input":
                    inputs.extend(bits)
                elif kind == "output":
                    outputs.extend(bits)
            continue
        if statement.startswith("assign "):
            left, right = statement[len("assign "):].split("=", 1)
            assigns.append((net_name(left), net_name(right)))
            continue
        match = instance.match(statement)
        if not match:
            raise ReportError(f"{path}: cannot parse '{statement[:80]}'")
        cell_type, name, body = match.groups()
        pins = {pin: net_name(net) for pin, net in connection.findall(body + " ") if net}
        instances.append((cell_type, net_name(name), pins))
    return inputs, outputs, instances, assigns


def flop_to_port(netlist, top, cells):
    """List the ports that reach logic other than buffers before a flop."""
    inputs, outputs, instances, assigns = read_netlist(netlist, top)
    instance_pins = {name: pins for _, name, pins in instances}
    drivers = {}
    loads = {}
    for cell_type, name, pins in instances:
        cell = cells.get(cell_type)
        if cell is None:
            raise ReportError(f"{netlist}: cell {cell_type} is in no liberty file")
        for pin, net in pins.items():
            direction = cell["pins"].get(pin)
            if direction is None:
                raise ReportError(f"{netlist}: {cell_type} has no pin {pin}")
            entry = (cell_type, name, pin, cell)
            if direction == "output":
                drivers[net] = entry
            else:
                loads.setdefault(net, []).append(entry)
    aliases = {}
    for left, right in assigns:
        aliases.setdefault(right, []).append(left)

    def is_buffer(cell_type, cell):
        return not cell["state"] and re.match(r"^(BUF|INV|HB)", cell_type) is not None

    failures = []
    output_set = set(outputs)
    for port in inputs:
        if port in CLOCK_PORTS:
            continue
        pending = [port]
        seen = set()
        failed_before = len(failures)
        while pending and len(failures) == failed_before:
            net = pending.pop()
            if net in seen:
                continue
            seen.add(net)
            pending.extend(aliases.get(net, []))
            if net in output_set:
                failures.append(f"input {port} reaches output {net} without a flop")
            for cell_type, name, pin, cell in loads.get(net, []):
                if cell["state"]:
                    continue
                if is_buffer(cell_type, cell):
                    pending.extend(buffer_net for buffer_pin, buffer_net in instance_pins[name].items()
                                   if cell["pins"].get(buffer_pin) == "output")
                else:
                    failures.append(f"input {port} reaches {cell_type} {name}")
                    break
    reverse = {left: right for left, right in assigns}
    for port in outputs:
        net = port
        for _ in range(1000):
            if net in reverse:
                net = reverse[net]
                continue
            driver = drivers.get(net)
            if driver is None:
                if net not in inputs:
                    break
                failures.append(f"output {port} comes from input {net} without a flop")
                break
            cell_type, name, pin, cell = driver
            if cell["state"] or cell_type.startswith("TIE"):
                break
            if not is_buffer(cell_type, cell):
                failures.append(f"output {port} comes from {cell_type} {name}")
                break
            net = next(buffer_net for buffer_pin, buffer_net in instance_pins[name].items()
                       if cell["pins"].get(buffer_pin) == "input")
    return failures


def library_paths(flow_home, build):
    lib_dir = flow_home / "platforms" / "asap7" / "lib" / "NLDM"
    paths = sorted(lib_dir.glob("asap7sc7p5t_*_RVT_FF_nldm_*.lib*"))
    ram = {"large": "fakeram7_256x256", "small": "fakeram7_64x256"}[build]
    paths.append(lib_dir / f"{ram}.lib")
    for path in paths:
        if not path.is_file():
            raise ReportError(f"{path}: liberty file is missing")
    return paths


def report_block(work, target, flow_home):
    design, clocks, central = BLOCKS[target]
    results = work / "results" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"
    summary = parse_summary(reports / "6_blh_summary.rpt", clocks)
    drc = drc_count(reports, logs)
    problems = []

    print(f"{target} ({summary['design']}, make pnr-{target})")
    print(f"  cells {int(summary['cells'])} (macros {int(summary['macros'])}), "
          f"area {summary['area']:.1f} um2, utilization {summary['utilization']:.1f}%, "
          f"DRC {drc}, unrouted {int(summary['unrouted'])}")
    print(f"  {'corner':6} {'clock':5} {'setup WNS':>10} {'setup TNS':>10} {'hold WNS':>10} {'hold TNS':>10}")
    for corner in CORNERS:
        for clock in sorted({key[1] for key in summary["timing"] if key[0] == corner}):
            setup = summary["timing"].get((corner, clock, "setup"), (float("nan"), 0.0, 0))
            hold = summary["timing"].get((corner, clock, "hold"), (float("nan"), 0.0, 0))
            print(f"  {corner:6} {clock:5} {setup[0]:10.1f} {setup[1]:10.1f} {hold[0]:10.1f} {hold[1]:10.1f}")
            if clock not in clocks:
                problems.append(f"unexpected clock {clock} at {corner}")
            for check, (worst, _, _) in zip(CHECKS, (setup, hold)):
                if worst < 0:
                    problems.append(f"{check} slack of {clock} at {corner} is {worst:.1f} ps")
        print(f"  {corner:6} power {summary['power'][corner] * 1e3:.3f} mW")
    if drc:
        problems.append(f"{drc} router DRC violations")
    if summary["unrouted"]:
        problems.append(f"{int(summary['unrouted'])} unrouted nets")

    if central:
        build = "large"
        netlist = results / "6_final.v"
        if not netlist.is_file():
            raise ReportError(f"{netlist}: netlist is missing")
        module = design.split(f"blh_lbist_{build}_", 1)[1]
        failures = flop_to_port(netlist, module, liberty_cells(library_paths(flow_home, build)))
        buses = {}
        for failure in failures:
            direction, port = failure.split()[:2]
            buses.setdefault((direction, port.split("[")[0]), []).append(failure)
        print(f"  flop-to-port: {'every port' if not failures else f'{len(failures)} port bits fail'}")
        for (direction, bus), bits in sorted(buses.items()):
            print(f"    {direction} {bus}: {len(bits)} bits, first: {bits[0]}")
        if failures:
            problems.append(f"{len(failures)} port bits in {len(buses)} ports are not flop-to-port")

    for problem in problems:
        print(f"  FAIL: {problem}")
    if not problems:
        print("  PASS")
    return not problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="flow WORK_HOME")
    parser.add_argument("--flow-home", type=Path, default=os.environ.get("FLOW_HOME"))
    parser.add_argument("blocks", nargs="+", choices=sorted(BLOCKS))
    args = parser.parse_args()
    if args.flow_home is None:
        print("pnr_report: FLOW_HOME is not set")
        return 1

    passed = 0
    failed = 0
    for target in args.blocks:
        print(f"=== pnr report: {target}")
        try:
            ok = report_block(args.work, target, args.flow_home)
        except ReportError as error:
            print(f"  FAIL: {error}")
            ok = False
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
