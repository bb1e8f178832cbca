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

# Ports of a large central block that leave the subsystem. They meet the
# SoC, not a neighbouring block, so no budget is shared across a cut there.
# Their timing is set by the port budget of the block's SDC, and the APB
# and TAP protocols at those pins are specified with their own wait states.
# The check lists them apart and does not fail on them.
TOP_LEVEL_PORTS = {
    "access": ("por_n", "PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PSTRB", "PPROT",
               "PRDATA", "PREADY", "PSLVERR", "tms", "tdi", "tdo", "tdo_en", "trst_n"),
    "scheduler": ("sm_test_req", "sm_abort"),
    "diag": ("sm_done", "sm_result", "sm_fault_valid", "sm_fault_ready", "sm_fault_partition",
             "sm_fault_code", "sm_fault_interval", "irq"),
    "fabric": ("phase_ref", "ate_in_valid", "ate_in_ready", "ate_in_data", "ate_out_valid",
               "ate_out_ready", "ate_out_data"),
}

# Resets between blocks reach only the clear and preset pins of flops
RESET_PORTS = ("rst_n",)

# Largest large central block after synthesis that routes in the machine's
# memory, which takes about 18 GB for 60,000 cells
SYNTH_CELL_LIMIT = 50000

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
    """Read the pin directions of every cell, which cells hold state, and
    which of their pins take data."""
    cells = {}
    cell = None
    pin = None
    cell_line = re.compile(r"^\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)")
    pin_line = re.compile(r"^\s*(?:pin|bus)\s*\(\s*\"?([^\")]+)\"?\s*\)")
    direction_line = re.compile(r"^\s*direction\s*:\s*\"?(\w+)\"?")
    state_line = re.compile(r"^\s*(ff|latch|statetable|ff_bank|latch_bank|memory)\s*\(|clock_gating_integrated_cell")
    next_state_line = re.compile(r"^\s*(next_state|data_in)\s*:\s*\"([^\"]*)\"")
    for path in paths:
        opener = gzip.open if path.suffix == ".gz" else open
        with opener(path, "rt") as handle:
            for line in handle:
                match = cell_line.match(line)
                if match:
                    cell = cells.setdefault(match.group(1), {"pins": {}, "state": False, "data": set()})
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
                match = next_state_line.match(line)
                if match:
                    cell["data"].update(re.findall(r"\w+", match.group(2)))
                    continue
                if state_line.search(line):
                    cell["state"] = True
    # A memory macro registers every input on its clock
    for cell in cells.values():
        if cell["state"] and not cell["data"]:
            cell["data"] = {pin for pin, direction in cell["pins"].items() if direction == "input"}
    return cells


def net_name(text):
    text = text.strip()
    if text.startswith("\\"):
        return text[1:].strip()
    return text


def split_top(text):
    """Split a concatenation body at the commas outside nested braces."""
    parts, depth, current = [], 0, ""
    for char in text:
        if char == "{":
            depth += 1
        elif char == "}":
            depth -= 1
        if char == "," and depth == 0:
            parts.append(current)
            current = ""
        else:
            current += char
    parts.append(current)
    return parts


CONSTANT = re.compile(r"^(\d*)'[sS]?([bhdo])([0-9a-fA-FxXzZ_]+)$")
SELECT = re.compile(r"^(.*?)\s*\[(\d+)(?::(\d+))?\]$")


def expand_bits(expression, widths):
    """Return the net bits of a netlist expression, most significant first."""
    expression = expression.strip()
    if not expression:
        return []
    if expression.startswith("{"):
        bits = []
        for part in split_top(expression[1:-1]):
            bits.extend(expand_bits(part, widths))
        return bits
    match = CONSTANT.match(expression)
    if match:
        return ["<const>"] * int(match.group(1) or 1)
    if expression.startswith("\\"):
        name, _, rest = expression[1:].partition(" ")
        match = SELECT.match(rest.strip())
        if rest.strip() and match and not match.group(1):
            expression = f"{name}[{match.group(2)}" + (f":{match.group(3)}]" if match.group(3) else "]")
        else:
            return widths.get(name, [name])
    match = SELECT.match(expression)
    if match and match.group(1) in widths:
        name, high, low = match.group(1), int(match.group(2)), match.group(3)
        low = high if low is None else int(low)
        step = -1 if high >= low else 1
        return [f"{name}[{index}]" for index in range(high, low + step, step)]
    return widths.get(expression, [expression])


def read_netlist(path, top):
    """Return the input and output port bits, the instances with the net bits
    on each pin, and the assigned bit pairs."""
    text = re.sub(r"//[^\n]*|/\*.*?\*/|\(\*.*?\*\)", "", path.read_text(), flags=re.S)
    module = re.search(rf"\bmodule\s+{re.escape(top)}\b(.*?)\bendmodule\b", text, re.S)
    if not module:
        raise ReportError(f"{path}: no module {top}")
    inputs, outputs, instances, assigns = [], [], [], []
    widths = {}
    declaration = re.compile(r"^(input|output|inout|wire)\s*(?:\[(\d+):(\d+)\])?\s*(.*)$", re.S)
    instance = re.compile(r"^(\S+)\s+(\\\S+|\S+)\s*\((.*)\)$", re.S)
    connection = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
    for statement in module.group(1).split(";")[1:]:
        statement = " ".join(statement.split())
        if not statement:
            continue
        match = declaration.match(statement)
        if match:
            kind, high, low, names = match.groups()
            for name in names.split(","):
                name = net_name(name)
                if high is None:
                    bits = [name]
                else:
                    step = -1 if int(high) >= int(low) else 1
                    bits = [f"{name}[{index}]" for index in range(int(high), int(low) + step, step)]
                widths[name] = bits
                if kind == "input":
                    inputs.extend(bits)
                elif kind == "output":
                    outputs.extend(bits)
            continue
        if statement.startswith("assign "):
            left, right = statement[len("assign "):].split("=", 1)
            assigns.append((left, right))
            continue
        match = instance.match(statement)
        if not match:
            raise ReportError(f"{path}: cannot parse '{statement[:80]}'")
        cell_type, name, body = match.groups()
        instances.append((cell_type, net_name(name), connection.findall(body)))
    assigned = []
    for left, right in assigns:
        left_bits, right_bits = expand_bits(left, widths), expand_bits(right, widths)
        if len(left_bits) != len(right_bits):
            raise ReportError(f"{path}: assign of {len(right_bits)} bits to {len(left_bits)} bits")
        assigned.extend(zip(left_bits, right_bits))
    wired = []
    for cell_type, name, pins in instances:
        wired.append((cell_type, name, [(pin, bit) for pin, expression in pins
                                        for bit in expand_bits(expression, widths)]))
    return inputs, outputs, wired, assigned


def is_buffer(cell_type, cell):
    return not cell["state"] and re.match(r"^(BUF|INV|HB)", cell_type) is not None


def flop_to_port(netlist, top, cells, skipped_ports):
    """List the port bits that are not flop-to-port: an input must reach only
    flop data pins, through buffers and inverters, and an output must come
    from a flop the same way. Resets must reach only flop clear and preset
    pins. Ports in skipped_ports are left out."""
    inputs, outputs, instances, assigns = read_netlist(netlist, top)
    drivers = {}
    loads = {}
    instance_pins = {}
    for cell_type, name, pins in instances:
        cell = cells.get(cell_type)
        if cell is None:
            raise ReportError(f"{netlist}: cell {cell_type} is in no liberty file")
        instance_pins[name] = pins
        for pin, net in pins:
            direction = cell["pins"].get(pin)
            if direction is None:
                raise ReportError(f"{netlist}: {cell_type} has no pin {pin}")
            entry = (cell_type, name, pin, cell)
            if direction == "output":
                drivers[net] = entry
            else:
                loads.setdefault(net, []).append(entry)
    aliases = {}
    reverse = {}
    for left, right in assigns:
        aliases.setdefault(right, []).append(left)
        reverse[left] = right

    def port_of(bit):
        return bit.split("[")[0]

    failures = []
    input_set = set(inputs)
    output_set = set(outputs)
    for port in inputs:
        if port_of(port) in CLOCK_PORTS or port_of(port) in skipped_ports:
            continue
        reset = port_of(port) in RESET_PORTS
        pending = [port]
        seen = set()
        failure = None
        while pending and failure is None:
            net = pending.pop()
            if net in seen:
                continue
            seen.add(net)
            pending.extend(aliases.get(net, []))
            if net in output_set:
                failure = f"input {port} reaches output {net} without a flop"
                break
            for cell_type, name, pin, cell in loads.get(net, []):
                if cell["state"]:
                    if (pin in cell["data"]) != reset:
                        continue
                    kind = "data" if reset else "clock, clear or preset"
                    failure = f"input {port} reaches {kind} pin {pin} of {cell_type} {name}"
                    break
                if is_buffer(cell_type, cell):
                    pending.extend(buffer_net for buffer_pin, buffer_net in instance_pins[name]
                                   if cell["pins"].get(buffer_pin) == "output")
                    continue
                failure = f"input {port} reaches {cell_type} {name}"
                break
        if failure:
            failures.append(failure)
    for port in outputs:
        if port_of(port) in skipped_ports:
            continue
        net = port
        for _ in range(1000):
            if net in reverse:
                net = reverse[net]
                continue
            if net == "<const>":
                break
            if net in input_set:
                failures.append(f"output {port} comes from input {net} without a flop")
                break
            driver = drivers.get(net)
            if driver is None:
                failures.append(f"output {port} has no driver")
                break
            cell_type, name, pin, cell = driver
            if cell["state"] or cell_type.startswith("TIE"):
                break
            if not is_buffer(cell_type, cell):
                failures.append(f"output {port} comes from {cell_type} {name}")
                break
            net = next(buffer_net for buffer_pin, buffer_net in instance_pins[name]
                       if cell["pins"].get(buffer_pin) == "input")
        else:
            failures.append(f"output {port}: buffer chain does not end")
    return failures


def library_paths(flow_home, build):
    lib_dir = flow_home / "platforms" / "asap7" / "lib" / "NLDM"
    paths = sorted(lib_dir.glob("asap7sc7p5t_*_RVT_FF_nldm_*.lib*"))
    rams = {"large": ["fakeram7_256x256", "fakeram7_256x32"], "small": ["fakeram7_64x256"]}[build]
    paths.extend(lib_dir / f"{ram}.lib" for ram in rams)
    for path in paths:
        if not path.is_file():
            raise ReportError(f"{path}: liberty file is missing")
    return paths


def check_ports(netlist, target, flow_home):
    """Print the flop-to-port check of one central block and return its problems."""
    if not netlist.is_file():
        raise ReportError(f"{netlist}: netlist is missing")
    module = BLOCKS[target][0].split("blh_lbist_large_", 1)[1]
    unit = target.split("central-large-", 1)[1]
    skipped = TOP_LEVEL_PORTS.get(unit, ())
    failures = flop_to_port(netlist, module, liberty_cells(library_paths(flow_home, "large")), skipped)
    buses = {}
    for failure in failures:
        direction, port = failure.split()[:2]
        buses.setdefault((direction, port.split("[")[0]), []).append(failure)
    print(f"  flop-to-port: {'every port between blocks' if not failures else f'{len(failures)} port bits fail'}")
    if skipped:
        print(f"  top-level I/O, not checked: {' '.join(skipped)}")
    for (direction, bus), bits in sorted(buses.items()):
        print(f"    {direction} {bus}: {len(bits)} bits, first: {bits[0]}")
    if failures:
        return [f"{len(failures)} port bits in {len(buses)} ports are not flop-to-port"]
    return []


SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")


def report_synth(work, target, flow_home):
    """Check the synthesized netlist of a large central block: its size and its cuts."""
    design, _, central = BLOCKS[target]
    if not central:
        raise ReportError(f"{target} is not a large central block")
    results = work / "results" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"
    stat = reports / "synth_stat.txt"
    if not stat.is_file():
        raise ReportError(f"{stat}: report is missing")
    cells = [int(match.group(1)) for match in map(SYNTH_CELLS.match, stat.read_text().splitlines()) if match]
    if not cells:
        raise ReportError(f"{stat}: no cell count")
    netlist = results / "1_2_yosys.v"
    if not netlist.is_file():
        netlist = results / "1_synth.v"
    problems = []
    print(f"{target} ({design}, synthesis)")
    print(f"  cells {cells[-1]} (limit {SYNTH_CELL_LIMIT})")
    if cells[-1] > SYNTH_CELL_LIMIT:
        problems.append(f"{cells[-1]} cells after synthesis, above {SYNTH_CELL_LIMIT}")
    problems.extend(check_ports(netlist, target, flow_home))
    for problem in problems:
        print(f"  FAIL: {problem}")
    if not problems:
        print("  PASS")
    return not problems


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
        problems.extend(check_ports(results / "6_final.v", target, flow_home))

    for problem in problems:
        print(f"  FAIL: {problem}")
    if not problems:
        print("  PASS")
    return not problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="flow WORK_HOME")
    parser.add_argument("--flow-home", type=Path, default=os.environ.get("FLOW_HOME"))
    parser.add_argument("--synth", action="store_true",
                        help="check the synthesized netlists of large central blocks only")
    parser.add_argument("blocks", nargs="+", choices=sorted(BLOCKS))
    args = parser.parse_args()
    if args.flow_home is None:
        print("pnr_report: FLOW_HOME is not set")
        return 1

    passed = 0
    failed = 0
    for target in args.blocks:
        print(f"=== {'synthesis' if args.synth else 'pnr'} report: {target}")
        try:
            if args.synth:
                ok = report_synth(args.work, target, args.flow_home)
            else:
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
