#!/usr/bin/env python3
"""Code and functional coverage report"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 95.0
STATE_TARGET = 100.0

# FSMs covered through dv/coverage/blh_cov_binds.sv, in the order of their
# ID there: source, enum type, state variable, the variable that the
# next-state logic assigns and, when the enum lives elsewhere, its package
FSMS = [
    ("rtl/slice/blh_part_seq.sv", "seq_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_pat_seq.sv", "pat_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_clk_ctrl.sv", "clk_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_decomp.sv", "phase_e", "phase_q", "phase_q"),
    ("rtl/access/blh_snapshot.sv", "snap_state_e", "state_q", "state_q"),
    ("rtl/sched/blh_sched_admit.sv", "snap_state_e", "snap_state_q", "snap_state_q",
     "rtl/sched/blh_sched_pkg.sv"),
    ("rtl/diag/blh_diag.sv", "rerun_state_e", "rerun_state_q", "rerun_state_q"),
    ("rtl/access/blh_tap_bridge.sv", "core_state_e", "core_state_q", "core_state_q"),
    ("rtl/access/blh_tap_ctrl.sv", "tap_state_e", "state_q", "state_d"),
    ("rtl/common/blh_reset_ctrl.sv", "reset_state_e", "state_q", "state_d"),
]

FUNCTIONAL_FILES = ("dv/coverage/blh_top_cov.sv", "dv/coverage/blh_slice_cov.sv",
                    "dv/coverage/blh_cov_pkg.sv")
FSM_FILE = "dv/coverage/blh_cov_pkg.sv"
TOP_FILE = "rtl/top/blh_lbist.sv"
TOGGLE_FILE = "port_toggles.txt"

# Abort bins that only the slice testbench can reach count from its runs too
SLICE_FUNCTIONAL = ("abort_cg.abort_seq_cp.",)


def relative(path):
    """Path of a source file relative to the repository."""
    text = path.replace("\\", "/")
    for marker in ("/rtl/", "/dv/"):
        index = text.rfind(marker)
        if index >= 0 and not text.startswith(("rtl/", "dv/")):
            return text[index + 1:]
    return text


def read_points(path):
    """Coverage points of one .dat file as dicts with a count."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            key, _, count = line[3:].rpartition("' ")
            fields = {}
            for item in key.split("\x01"):
                if item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            fields["count"] = int(count)
            fields["f"] = relative(fields.get("f", ""))
            points.append(fields)
    return points


def scrub(directory, paths):
    """Copy .dat files, dropping collector bins from files without a live collector."""
    Path(directory).mkdir(parents=True, exist_ok=True)
    for index, path in enumerate(paths):
        lines = Path(path).read_text(encoding="utf-8", errors="replace").splitlines(keepends=True)
        alive = [line for line in lines if "alive_cg.alive_cp.constructed" in line]
        keep = lines
        if not (alive and alive[0].rstrip().endswith("' 1")):
            keep = [line for line in lines if "v_covergroup/" not in line]
            print(f"coverage: no collector in {path}, {len(lines) - len(keep)} covergroup bins dropped",
                  file=sys.stderr)
        target = Path(directory) / f"{index:03d}.dat"
        target.write_text("".join(keep), encoding="utf-8")
        print(target)


def read_exclusions(path):
    """Exclusion rules: kind, pattern and a reason each."""
    rules = []
    errors = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3 or parts[0] not in ("line", "expr", "toggle", "fsm_state", "fsm_arc"):
            errors.append(f"{path}:{number}: needs a kind, a point and a reason")
            continue
        rule = {"kind": parts[0], "pattern": parts[1], "reason": parts[2], "used": 0, "build": None}
        # A build prefix limits a code exclusion to data of that build alone
        prefix, _, rest = parts[1].partition(":")
        if parts[0] != "toggle" and prefix in ("small", "large"):
            rule["build"], rule["pattern"] = prefix, rest
        rules.append(rule)
    return rules, errors


def excluded(rules, kind, name):
    for rule in rules:
        if rule["kind"] == kind and fnmatch.fnmatchcase(name, rule["pattern"]):
            rule["used"] += 1
            return True
    return False


def parse_fsm(source, enum_name, state_var, next_var, enum_source=None):
    """Named states and the arcs the next-state logic can take."""
    text = Path(source).read_text()
    text = re.sub(r"//.*", "", text)
    enum_text = re.sub(r"//.*", "", Path(enum_source).read_text()) if enum_source else text
    match = re.search(r"typedef\s+enum[^{]*\{(.*?)\}\s*" + enum_name + r"\s*;", enum_text, re.S)
    if not match:
        raise ValueError(f"{source}: no enum {enum_name}")
    states = {}
    value = 0
    for item in match.group(1).split(","):
        item = item.strip()
        if not item:
            continue
        name, _, encoding = item.partition("=")
        encoding = encoding.strip()
        if encoding:
            digits = encoding.split("'")[-1]
            base = 10
            if digits[:1] in "bdh" and "'" in encoding:
                base = {"b": 2, "d": 10, "h": 16}[digits[0]]
                digits = digits[1:]
            value = int(digits.replace("_", ""), base)
        states[name.strip()] = value
        value += 1
    names = set(states)

    # Walk the case on the state variable and collect the arm targets
    arcs = set()
    lines = text.splitlines()
    assign = re.compile(r"\b" + re.escape(next_var) + r"\s*(<=|=)\s*([^;]*);")
    index = 0
    while index < len(lines):
        if not re.search(r"\bcase\s*\(\s*" + re.escape(state_var) + r"\s*\)", lines[index]):
            index += 1
            continue

        # Assignments ahead of the case in the same block apply from any state
        start = index
        while start > 0 and not re.search(r"\balways_(comb|ff)\b", lines[start]):
            start -= 1
        for line in lines[start:index]:
            for found in assign.finditer(line):
                for target in set(re.findall(r"\b[A-Z][A-Z0-9_]*\b", found.group(2))) & names:
                    arcs.update((source_state, target) for source_state in names)

        depth = 0
        current = []
        index += 1
        while index < len(lines):
            line = lines[index]
            if re.search(r"\bendcase\b", line) and depth == 0:
                break
            label = re.match(r"\s*([A-Z][A-Z0-9_]*(\s*,\s*[A-Z][A-Z0-9_]*)*)\s*:(?!:)", line)
            if depth == 0 and label:
                current = [name.strip() for name in label.group(1).split(",")]
                current = [name for name in current if name in names]
            elif depth == 0 and re.match(r"\s*default\s*:", line):
                current = []
            for found in assign.finditer(line):
                for target in set(re.findall(r"\b[A-Z][A-Z0-9_]*\b", found.group(2))) & names:
                    arcs.update((source_state, target) for source_state in current)
            depth += len(re.findall(r"\bbegin\b", line)) + len(re.findall(r"\bcase\s*\(", line))
            depth -= len(re.findall(r"\bend\b", line)) + len(re.findall(r"\bendcase\b", line))
            index += 1
        index += 1

    # An FSM written as an if chain may go to any state it assigns
    if not arcs:
        for found in assign.finditer(text):
            for target in set(re.findall(r"\b[A-Z][A-Z0-9_]*\b", found.group(2))) & names:
                arcs.update((source_state, target) for source_state in names)
    arcs = {(origin, target) for origin, target in arcs if origin != target}
    return states, arcs


def cover_name(hier):
    """Short name of a cover property or covergroup bin."""
    if "_cp." in hier:
        _, point, bin_name = hier.split(".", 2)
        return f"{point[:-3]}.{bin_name}"
    return re.sub(r"^cover_", "", hier.split(".")[-1])


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if not total:
        return "-"
    return f"{hit}/{total} {percent(hit, total):.1f}%"


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--scrub":
        scrub(sys.argv[2], sys.argv[3:])
        return 0
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="coverage folder with <build>.dat files")
    parser.add_argument("--builds", required=True, help="builds whose data was merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", default="", help="units and cover points known to miss")
    args = parser.parse_args()

    out = Path(args.out)
    builds = args.builds.split()
    known = set(args.known.split())
    passed = 0
    failed = 0
    uncovered = []

    def verdict(ok, text, name=None):
        nonlocal passed, failed
        if ok:
            passed += 1
            print(f"PASS {text}")
        elif name and name in known:
            passed += 1
            print(f"MISS {text} (known)")
        else:
            failed += 1
            print(f"FAIL {text}")

    rules, errors = read_exclusions(args.exclusions)
    for error in errors:
        verdict(False, error)
    applied = [rule for rule in rules if rule["build"] is None or builds == [rule["build"]]]
    print(f"coverage: {len(rules)} exclusions in {args.exclusions}, {len(applied)} apply to "
          f"the {' and '.join(builds)} build data")
    rules = applied

    # Check that every run of make test left its data
    points_by_build = {}
    functional = defaultdict(int)
    for build in builds:
        expected = (out / f"expected_{build}.txt").read_text().split()
        missing = [path for path in expected if not Path(path).is_file()]
        for path in missing:
            print(f"coverage: missing {path}")
        verdict(not missing, f"{build} build: {len(expected) - len(missing)} of {len(expected)} "
                "runs wrote coverage data")
        merged = out / f"{build}.dat"
        points_by_build[build] = read_points(merged) if merged.is_file() else []
        print(f"coverage: {build} build, {len(points_by_build[build])} points from {merged}")
        top = out / f"{build}_top.dat"
        for point in read_points(top) if top.is_file() else []:
            if point.get("t") in ("user", "covergroup") and point["f"].startswith(FUNCTIONAL_FILES) \
                    and "fsm_cg." not in point.get("h", ""):
                functional[(point["f"], point.get("h", ""))] += point["count"]
        slice_data = out / f"{build}_slice.dat"
        for point in read_points(slice_data) if slice_data.is_file() else []:
            if point.get("t") in ("user", "covergroup") and point["f"] == FSM_FILE \
                    and any(name in point.get("h", "") for name in SLICE_FUNCTIONAL):
                functional[(point["f"], point.get("h", ""))] += point["count"]

    # Merge the builds per source point, ignoring the instance
    merged = defaultdict(int)
    info = {}
    user = defaultdict(int)
    for build, points in points_by_build.items():
        for point in points:
            kind = point.get("t", "")
            if kind in ("line", "branch", "expr"):
                key = (kind, point["f"], int(point.get("l", 0)), point.get("n", ""), point.get("o", ""))
                merged[key] += point["count"]
                info[key] = point
            elif kind in ("user", "covergroup"):
                user[(point["f"], point.get("h", ""))] += point["count"]

    # Line and expression figures per RTL unit
    units = defaultdict(lambda: {"line": [0, 0], "expr": [0, 0]})
    for key, count in merged.items():
        kind, source, line, _, comment = key
        if not source.startswith("rtl/") or source.startswith("rtl/chk/"):
            continue
        group = "expr" if kind == "expr" else "line"
        if excluded(rules, group, f"{source}:{line}"):
            continue
        units[source][group][1] += 1
        if count:
            units[source][group][0] += 1
        else:
            uncovered.append(f"{source}:{line}: {kind} {comment}")

    # FSM figures from the state and arc cover points
    fsm_results = {}
    fsm_hits = defaultdict(int)
    for (point_file, hier), count in user.items():
        found = re.fullmatch(r"(?:__vlAnonCG_)?fsm_cg\.(state|arc)(\d*)_cp\.(state|arc)\[(\d+)\]",
                             hier)
        if point_file == FSM_FILE and found:
            base = 256 * int(found.group(2) or 0)
            fsm_hits[(found.group(1), base + int(found.group(4)))] += count
    for fsm_id, (source, enum_name, state_var, next_var, *enum_source) in enumerate(FSMS):
        states, arcs = parse_fsm(source, enum_name, state_var, next_var, *enum_source)
        state_hits = {name: fsm_hits[("state", fsm_id * 16 + value)] for name, value in states.items()}
        arc_hits = {}
        for origin, origin_value in states.items():
            for target, target_value in states.items():
                code = fsm_id * 256 + origin_value * 16 + target_value
                arc_hits[(origin, target)] = fsm_hits[("arc", code)]
        seen_outside = {arc for arc, count in arc_hits.items() if count and arc not in arcs}
        all_arcs = arcs | seen_outside
        state_list = [name for name in states if not excluded(rules, "fsm_state", f"{source}:{name}")]
        arc_list = sorted(arc for arc in all_arcs
                          if not excluded(rules, "fsm_arc", f"{source}:{arc[0]}->{arc[1]}"))
        fsm_results[source] = (state_list, state_hits, arc_list, arc_hits, seen_outside)

    # Print the unit table and check the targets
    print()
    print("coverage: expression points come from the unit and slice runs, whose builds record them")
    print(f"{'unit':32} {'line':>18} {'fsm state':>14} {'fsm arc':>16} {'expression':>18}")
    for source in sorted(set(units) | set(fsm_results)):
        line_hit, line_total = units[source]["line"]
        expr_hit, expr_total = units[source]["expr"]
        state_text = arc_text = "-"
        state_ok = True
        if source in fsm_results:
            state_list, state_hits, arc_list, arc_hits, _ = fsm_results[source]
            state_hit = sum(1 for name in state_list if state_hits[name])
            arc_hit = sum(1 for arc in arc_list if arc_hits[arc])
            state_text = figure(state_hit, len(state_list))
            arc_text = figure(arc_hit, len(arc_list))
            state_ok = percent(state_hit, len(state_list)) >= STATE_TARGET
        print(f"{source[4:-3]:32} {figure(line_hit, line_total):>18} {state_text:>14} "
              f"{arc_text:>16} {figure(expr_hit, expr_total):>18}")
    print()

    # Every module of the shipped file lists with procedural code must have line data
    listed = set()
    for build in builds:
        for entry in Path(f"rtl/blh_lbist_{build}.f").read_text().split():
            if entry.startswith("rtl/") and not entry.endswith("_pkg.sv"):
                listed.add(entry)
    for source in sorted(listed - set(units)):
        text = re.sub(r"//.*", "", Path(source).read_text())
        if re.search(r"\b(always\w*|assign|function|initial)\b", text):
            verdict(False, f"{Path(source).stem}: no line points in the data")
            uncovered.append(f"{source}: no line points")
        else:
            print(f"coverage: {Path(source).stem} has no procedural code and no line points")

    for source in sorted(set(units) | set(fsm_results)):
        unit = Path(source).stem
        line_hit, line_total = units[source]["line"]
        line_ok = line_total > 0 and percent(line_hit, line_total) >= LINE_TARGET
        verdict(line_ok, f"{unit}: line {figure(line_hit, line_total)}, target {LINE_TARGET:.0f}%",
                unit)
        if source in fsm_results:
            state_list, state_hits, arc_list, arc_hits, seen_outside = fsm_results[source]
            unhit = [name for name in state_list if not state_hits[name]]
            state_hit = len(state_list) - len(unhit)
            verdict(not unhit, f"{unit}: FSM state {figure(state_hit, len(state_list))}"
                    + (f", unhit {' '.join(unhit)}" if unhit else ""), unit)
            for name in unhit:
                uncovered.append(f"{source}: fsm_state {name}")
            for origin, target in arc_list:
                if not arc_hits[(origin, target)]:
                    print(f"  unhit arc {unit}: {origin} -> {target}")
                    uncovered.append(f"{source}: fsm_arc {origin} -> {target}")
            for origin, target in sorted(seen_outside):
                print(f"  arc {unit}: {origin} -> {target} taken outside the parsed next-state case")

    # Toggle of every top-level port bit in each build, from the port monitor's records
    ports = re.findall(r"^\s*(?:input|output)\s+[^;()]*?\b(\w+)\s*,?\s*$",
                       Path(TOP_FILE).read_text(), re.M)
    for build in builds:
        toggled = defaultdict(int)
        unread = []
        for path in (out / f"expected_{build}_top.txt").read_text().split():
            record = Path(path).parent / TOGGLE_FILE
            if not record.is_file():
                unread.append(str(record))
                continue
            for number, line in enumerate(record.read_text().splitlines(), 1):
                found = re.fullmatch(r"(\w+\[\d+\]) (rise|fall) ([01])", line.strip())
                if not found:
                    unread.append(f"{record}:{number}")
                    continue
                toggled[(found.group(1), found.group(2))] += int(found.group(3))
        for name in unread:
            print(f"coverage: port toggles not read from {name}")
        seen = {bit.split("[")[0] for bit, _ in toggled}
        missing = []
        total = 0
        for (bit, direction), count in sorted(toggled.items()):
            if excluded(rules, "toggle", f"{build}:{bit}:{direction}"):
                continue
            total += 1
            if not count:
                missing.append(f"{bit} {direction}")
        absent = [port for port in ports if port not in seen]
        for name in missing:
            uncovered.append(f"{TOP_FILE}: toggle {build} {name}")
        for name in missing[:40]:
            print(f"  no toggle {build}: {name}")
        if len(missing) > 40:
            print(f"  ... {len(missing) - 40} more in {out / 'uncovered.txt'}")
        verdict(not missing and not absent and not unread and total > 0,
                f"{build} build: {total - len(missing)} of {total} port toggles on {len(seen)} ports"
                + (f", no data for {' '.join(absent)}" if absent else "")
                + (f", {len(unread)} records missing or unread" if unread else ""))

    # Functional cover points of the top-level runs, merged over instances
    bins = defaultdict(int)
    for (source, hier), count in functional.items():
        bins[(source, cover_name(hier))] += count
    checker = defaultdict(int)
    for (source, hier), count in user.items():
        if source.startswith("rtl/chk/"):
            checker[(source, hier.split(".")[-1])] += count
    unhit = sorted(key for key, count in bins.items() if not count)
    print(f"coverage: {len(bins)} functional cover points in the top-level runs (abort_seq also "
          f"in the slice runs), {len(unhit)} unhit")
    for source, name in unhit:
        verdict(False, f"cover point {name} not hit", name)
        uncovered.append(f"{source}: cover {name}")
    functional = bins
    if functional and not unhit:
        verdict(True, f"{len(functional)} functional cover points hit")
    if not functional:
        verdict(False, "no functional cover points in the data")
    checker_unhit = sorted(key for key, count in checker.items() if not count)
    print(f"coverage: {len(checker)} checker cover points, {len(checker_unhit)} unhit (reported only)")
    for source, name in checker_unhit:
        print(f"  unhit checker cover {name} in {source}")

    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion {rule['kind']} {rule['pattern']} matched nothing")
    (out / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print(f"coverage: {len(uncovered)} uncovered points listed in {out / 'uncovered.txt'}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
