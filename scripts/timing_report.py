#!/usr/bin/env python3
"""Timing summary of the OpenSTA runs."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("WC", "BC")
SECTIONS = ("worst", "setup_failing", "hold_failing", "cells", "end")
PATH_LINE = re.compile(r"^(-?\d+(?:\.\d+)?) (\S+) (\S+)$")
CELL_LINE = re.compile(r"^(\S+) (\d+)$")
WORST_LINE = re.compile(r"^(setup|hold) (-?\d+(?:\.\d+)?|INF|-INF)$")


class ReportError(Exception):
    pass


def split_hierarchy(name):
    """Split a pin or instance name on unescaped slashes."""
    parts = re.split(r"(?<!\\)/", name)
    return [part.replace("\\", "") for part in parts]


def unit_of(pin):
    """Name the unit under the top level, as the cell counts do."""
    parts = split_hierarchy(pin)
    if len(parts) < 2:
        return "(port)"
    top = parts[0].split(".")
    if len(parts) == 2 and len(top) < 2 or parts[0][0] in "$_":
        return "(top)"
    if top[0].startswith("g_") and len(top) > 1:
        return ".".join(top[:2])
    return top[0]


def sub_unit_of(pin):
    """Name the module instance that holds the pin's cell."""
    parts = split_hierarchy(pin)
    if len(parts) > 2:
        return "/".join(parts[:-2])
    return unit_of(pin)


def parse_summary(path):
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    lines = path.read_text().splitlines()
    if len(lines) < 2 or not lines[0].startswith("build ") or not lines[1].startswith("corner "):
        raise ReportError(f"{path}: header lines are missing")
    report = {
        "build": lines[0].split()[1],
        "corner": lines[1].split()[1],
        "worst": {},
        "setup_failing": [],
        "hold_failing": [],
        "cells": {},
    }
    seen = []
    section = None
    for number, line in enumerate(lines[2:], start=3):
        header = re.match(r"^\[(\w+)\]$", line)
        if header:
            section = header.group(1)
            if section not in SECTIONS:
                raise ReportError(f"{path}:{number}: unknown section {section}")
            seen.append(section)
            continue
        if section == "worst":
            match = WORST_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            report["worst"][match.group(1)] = float(match.group(2).replace("INF", "inf"))
        elif section in ("setup_failing", "hold_failing"):
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            report[section].append((float(match.group(1)), match.group(2), match.group(3)))
        elif section == "cells":
            match = CELL_LINE.match(line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            report["cells"][match.group(1)] = int(match.group(2))
        else:
            raise ReportError(f"{path}:{number}: line outside a section '{line}'")
    if tuple(seen) != SECTIONS:
        missing = [name for name in SECTIONS if name not in seen]
        raise ReportError(f"{path}: sections missing or out of order: {missing or seen}")
    if set(report["worst"]) != {"setup", "hold"}:
        raise ReportError(f"{path}: worst setup or hold slack is missing")
    if not report["cells"]:
        raise ReportError(f"{path}: no cells counted")
    return report


def print_failing(kind, paths):
    if not paths:
        print(f"    {kind}: no failing endpoints")
        return
    print(f"    {kind}: {len(paths)} failing endpoints")
    groups = defaultdict(list)
    for slack, start, end in paths:
        groups[sub_unit_of(end)].append((slack, start, end))
    for name, members in sorted(groups.items(), key=lambda item: min(p[0] for p in item[1])):
        slack, start, end = min(members)
        print(f"      {name:<36} {len(members):>6}  worst {slack:8.1f}  {start} -> {end}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("builds", nargs="+", help="build:folder holding summary_<corner>.rpt")
    args = parser.parse_args()

    passed = 0
    failed = 0
    errors = 0
    for entry in args.builds:
        build, _, folder = entry.partition(":")
        if not folder:
            print(f"timing: argument '{entry}' is not build:folder")
            return 1
        for corner in CORNERS:
            try:
                report = parse_summary(Path(folder) / f"summary_{corner}.rpt")
            except ReportError as error:
                print(f"timing: {error}")
                errors += 1
                continue
            if report["build"] != build or report["corner"] != corner:
                print(f"timing: {folder} holds {report['build']} {report['corner']}, "
                      f"expected {build} {corner}")
                errors += 1
                continue

            # Report one build and corner
            setup = report["worst"]["setup"]
            hold = report["worst"]["hold"]
            ok = setup >= 0 and hold >= 0
            print(f"=== {build} build, {corner} corner: worst setup {setup:.1f} ps, "
                  f"worst hold {hold:.1f} ps, {'pass' if ok else 'FAIL'}")
            print_failing("setup", report["setup_failing"])
            print_failing("hold", report["hold_failing"])

            # Count cells per unit once per build
            if corner == CORNERS[0]:
                total = sum(report["cells"].values())
                print(f"    cells: {total} in total")
                for unit, count in sorted(report["cells"].items()):
                    print(f"      {unit:<36} {count:>8}")
            if ok:
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed + errors} failed")
    return 0 if failed == 0 and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
