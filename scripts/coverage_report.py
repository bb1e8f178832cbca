#!/usr/bin/env python3
# Code and functional coverage report

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_TARGET = 95.0
STATE_TARGET = 100.0

# FSMs in the order of their number in dv/coverage/blh_cov_binds.sv: source,
# enum, state variable, the variable the next-state logic assigns and the
# package of an enum declared elsewhere
FSMS = [
    ("rtl/slice/blh_part_seq.sv", "seq_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_pat_seq.sv", "pat_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_clk_ctrl.sv", "clk_state_e", "state_q", "state_d"),
    ("rtl/slice/blh_decomp.sv", "phase_e", "phase_q", "phase_q"),
    ("rtl/access/blh_snapshot.sv", "snap_state_e", "state_q", "state_q"),
    ("rtl/sched/blh_sched_admit.sv", "snap_state_e", "snap_state_q", "snap_state_q", "rtl/sched/blh_sched_pkg.sv"),
    ("rtl/diag/blh_diag.sv", "rerun_state_e", "rerun_state_q", "rerun_state_q"),
    ("rtl/access/blh_tap_bridge.sv", "core_state_e", "core_state_q", "core_state_q"),
    ("rtl/access/blh_tap_ctrl.sv", "tap_state_e", "state_q", "state_d"),
    ("rtl/common/blh_reset_ctrl.sv", "reset_state_e", "state_q", "state_d")]
FUNCTIONAL_FILES = ("dv/coverage/blh_top_cov.sv", "dv/coverage/blh_slice_cov.sv", "dv/coverage/blh_cov_pkg.sv")
FSM_FILE = "dv/coverage/blh_cov_pkg.sv"
TOP_FILE = "rtl/top/blh_lbist.sv"
STATE_NAME = r"\b[A-Z][A-Z0-9_]*\b"


def read_points(path):
    """Points of a verilator_coverage .dat file, each a dict of its fields and count."""
    points = []
    for line in Path(path).read_text(encoding="utf-8", errors="replace").splitlines() if Path(path).is_file() else []:
        if line.startswith("C '"):
            key, _, count = line[3:].rpartition("' ")
            fields = dict(item.partition("\x02")[::2] for item in key.split("\x01") if item)
            source = fields.get("f", "").replace("\\", "/")
            if not source.startswith(("rtl/", "dv/")):
                marker = next((marker for marker in ("/rtl/", "/dv/") if marker in source), None)
                source = source[source.rfind(marker) + 1:] if marker else source
            points.append(dict(fields, count=int(count), f=source))
    return points


def scrub(folder, paths):
    """Copy .dat files, dropping the covergroup bins of files without a live collector."""
    Path(folder).mkdir(parents=True, exist_ok=True)
    for index, path in enumerate(paths):
        lines = Path(path).read_text(encoding="utf-8", errors="replace").splitlines(keepends=True)
        alive = [line for line in lines if "alive_cg.alive_cp.constructed" in line]
        if not (alive and alive[0].rstrip().endswith("' 1")):
            kept = [line for line in lines if "v_covergroup/" not in line]
            print(f"coverage: no collector in {path}, {len(lines) - len(kept)} covergroup bins dropped", file=sys.stderr)
            lines = kept
        (Path(folder) / f"{index:03d}.dat").write_text("".join(lines), encoding="utf-8")
        print(Path(folder) / f"{index:03d}.dat")


def parse_fsm(source, enum_name, state_var, next_var, enum_source=None):
    """Named states and the arcs that the next-state logic can take."""
    text = re.sub(r"//.*", "", Path(source).read_text())
    enum_text = re.sub(r"//.*", "", Path(enum_source).read_text()) if enum_source else text
    match = re.search(r"typedef\s+enum[^{]*\{(.*?)\}\s*" + enum_name + r"\s*;", enum_text, re.S)
    if not match:
        raise ValueError(f"{source}: no enum {enum_name}")
    states, value = {}, 0
    for item in filter(None, (item.strip() for item in match.group(1).split(","))):
        name, _, encoding = item.partition("=")
        digits = encoding.strip().split("'")[-1]
        if "'" in encoding and digits[:1] in ("b", "d", "h"):
            value = int(digits[1:].replace("_", ""), {"b": 2, "d": 10, "h": 16}[digits[0]])
        elif digits:
            value = int(digits.replace("_", ""))
        states[name.strip()] = value
        value += 1
    assign = re.compile(r"\b" + re.escape(next_var) + r"\s*(<=|=)\s*([^;]*);")
    targets = lambda line: {target for found in assign.finditer(line)
                            for target in re.findall(STATE_NAME, found.group(2)) if target in states}

    # Walk each case on the state variable and take the arm targets. An
    # assignment ahead of the case in its block applies from every state.
    arcs, lines, index = set(), text.splitlines(), 0
    while index < len(lines):
        if not re.search(r"\bcase\s*\(\s*" + re.escape(state_var) + r"\s*\)", lines[index]):
            index += 1
            continue
        start = index
        while start > 0 and not re.search(r"\balways_(comb|ff)\b", lines[start]):
            start -= 1
        arcs |= {(origin, target) for line in lines[start:index] for target in targets(line) for origin in states}
        depth, current, index = 0, [], index + 1
        while index < len(lines) and not (depth == 0 and re.search(r"\bendcase\b", lines[index])):
            label = re.match(r"\s*([A-Z][A-Z0-9_]*(\s*,\s*[A-Z][A-Z0-9_]*)*)\s*:(?!:)", lines[index])
            if depth == 0 and label:
                current = [name.strip() for name in label.group(1).split(",") if name.strip() in states]
            elif depth == 0 and re.match(r"\s*default\s*:", lines[index]):
                current = []
            arcs |= {(origin, target) for target in targets(lines[index]) for origin in current}
            depth += len(re.findall(r"\bbegin\b|\bcase\s*\(", lines[index]))
            depth -= len(re.findall(r"\bend\b|\bendcase\b", lines[index]))
            index += 1
        index += 1

    # Let an FSM written as an if chain go to any state it assigns
    arcs = arcs or {(origin, target) for target in targets(text) for origin in states}
    return states, {(origin, target) for origin, target in arcs if origin != target}


def figure(hit, total):
    return f"{hit}/{total} {100.0 * hit / total:.1f}%" if total else "-"


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--scrub":
        return scrub(sys.argv[2], sys.argv[3:])
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, help="coverage folder with <build>.dat files")
    parser.add_argument("--builds", required=True, help="builds whose data was merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", default="", help="units and cover points known to miss")
    args = parser.parse_args()
    out, builds, known = Path(args.out), args.builds.split(), set(args.known.split())
    counts, uncovered = [0, 0], []

    def verdict(ok, text, name=None):
        word = "PASS" if ok else "MISS" if name in known else "FAIL"
        counts[word == "FAIL"] += 1
        print(f"{word} {text}" + (" (known)" if word == "MISS" else ""))

    def excluded(kind, name):
        for index, (rule_kind, _, covers) in enumerate(rules):
            if rule_kind == kind and covers(name):
                used.add(index)
                return True
        return False

    # Read the exclusions, each a kind, a point and a reason. A line, expr or
    # fsm point that starts with a build applies to that build's data alone.
    rules, used, total = [], set(), 0
    for number, line in enumerate(Path(args.exclusions).read_text().splitlines(), 1):
        parts = line.split(None, 2)
        if not parts or parts[0].startswith("#"):
            continue
        kind, point, reason = (parts + ["", ""])[:3]
        build, _, rest = point.partition(":")
        source = rest if build in ("small", "large") and kind != "toggle" else point
        found = re.fullmatch(r"/(.+?)/\s+\S.*", reason) if kind in ("line", "expr") else None
        if not reason or kind not in ("line", "expr", "toggle", "fsm_state", "fsm_arc") \
                or (kind in ("line", "expr") and not found):
            verdict(False, f"{args.exclusions}:{number}: needs a kind, a point, a /pattern/ for line and expr, and a reason")
            continue
        total += 1
        covers = lambda name, glob=source: fnmatch.fnmatchcase(name, glob)

        # Find the lines of a line or expr point by their text, which must match one place
        if found:
            text = Path(source).read_text() if Path(source).is_file() else ""
            places = list(re.finditer(found.group(1), text, re.M))
            if len(places) != 1:
                verdict(False, f"{args.exclusions}:{number}: /{found.group(1)}/ matches {len(places)} places in {source}")
                continue
            first = text.count("\n", 0, places[0].start()) + 1
            last = text.count("\n", 0, max(places[0].end() - 1, places[0].start())) + 1
            covers = lambda name, lines={f"{source}:{n}" for n in range(first, last + 1)}: name in lines
            source += f":{first}" + (f"-{last}" if last > first else "")
            print(f"coverage: exclusion {kind} {source} found by its text")
        if kind == "toggle" or build not in ("small", "large") or builds == [build]:
            rules.append((kind, source, covers))
    print(f"coverage: {total} exclusions in {args.exclusions}, {len(rules)} apply to the {' and '.join(builds)} build data")

    # Check that every run of make test left its data, and sum the points of
    # both builds per source point, ignoring the instance
    merged, user, functional = defaultdict(int), defaultdict(int), defaultdict(int)
    for build in builds:
        expected = (out / f"expected_{build}.txt").read_text().split()
        missing = [path for path in expected if not Path(path).is_file()]
        for path in missing:
            print(f"coverage: missing {path}")
        verdict(not missing, f"{build} build: {len(expected) - len(missing)} of {len(expected)} runs wrote coverage data")
        points = read_points(out / f"{build}.dat")
        print(f"coverage: {build} build, {len(points)} points from {out / f'{build}.dat'}")
        for point in points:
            if point.get("t") in ("line", "branch", "expr"):
                merged[point["t"], point["f"], int(point.get("l", 0)), point.get("n", ""), point.get("o", "")] \
                    += point["count"]
            elif point.get("t") in ("user", "covergroup"):
                user[(point["f"], point.get("h", ""))] += point["count"]

        # Count functional points from the top-level runs, and the abort bins
        # that only the slice testbench reaches from the slice runs too
        for point in read_points(out / f"{build}_top.dat"):
            if point.get("t") in ("user", "covergroup") and point["f"].startswith(FUNCTIONAL_FILES) \
                    and "fsm_cg." not in point.get("h", ""):
                functional[(point["f"], point.get("h", ""))] += point["count"]
        for point in read_points(out / f"{build}_slice.dat"):
            if point.get("t") in ("user", "covergroup") and point["f"] == FSM_FILE \
                    and "abort_cg.abort_seq_cp." in point.get("h", ""):
                functional[(point["f"], point.get("h", ""))] += point["count"]

    # Sum line and expression figures per RTL unit, and collect excluded points that were reached
    units, reached = defaultdict(lambda: {"line": [0, 0], "expr": [0, 0]}), set()
    for (kind, source, line, _, comment), count in merged.items():
        group = "expr" if kind == "expr" else "line"
        if not source.startswith("rtl/") or source.startswith("rtl/chk/"):
            continue
        if excluded(group, f"{source}:{line}"):
            reached |= {f"{group} {source}:{line}"} if count else set()
        else:
            units[source][group][0] += bool(count)
            units[source][group][1] += 1
            if not count:
                uncovered.append(f"{source}:{line}: {kind} {comment}")

    # Count FSM states and arcs from their cover points
    fsm_hits, fsms = defaultdict(int), {}
    for (point_file, hier), count in user.items():
        found = re.fullmatch(r"(?:__vlAnonCG_)?fsm_cg\.(state|arc)(\d*)_cp\.(state|arc)\[(\d+)\]", hier)
        if point_file == FSM_FILE and found:
            fsm_hits[(found.group(1), 256 * int(found.group(2) or 0) + int(found.group(4)))] += count
    for fsm_id, (source, *fsm) in enumerate(FSMS):
        states, arcs = parse_fsm(source, *fsm)
        arc_hits = {(origin, target): fsm_hits[("arc", fsm_id * 256 + origin_value * 16 + target_value)]
                    for origin, origin_value in states.items() for target, target_value in states.items()}
        outside = {arc for arc, count in arc_hits.items() if count and arc not in arcs}
        state_list = [name for name in states if not excluded("fsm_state", f"{source}:{name}")]
        arc_list = sorted(arc for arc in arcs | outside if not excluded("fsm_arc", f"{source}:{arc[0]}->{arc[1]}"))
        fsms[source] = (state_list, [name for name in state_list if not fsm_hits[("state", fsm_id * 16 + states[name])]],
                        arc_list, [arc for arc in arc_list if not arc_hits[arc]], outside)

    # Print the unit table
    print("\ncoverage: expression points come from the unit and slice runs, whose builds record them")
    print(f"{'unit':32} {'line':>18} {'fsm state':>14} {'fsm arc':>16} {'expression':>18}")
    for source in sorted(set(units) | set(fsms)):
        state_list, unhit, arc_list, unhit_arcs, _ = fsms.get(source, ([], [], [], [], set()))
        print(f"{source[4:-3]:32} {figure(*units[source]['line']):>18} "
              f"{figure(len(state_list) - len(unhit), len(state_list)):>14} "
              f"{figure(len(arc_list) - len(unhit_arcs), len(arc_list)):>16} {figure(*units[source]['expr']):>18}")
    print()

    # Require line data of every module with procedural code in the shipped file lists
    listed = {entry for build in builds for entry in Path(f"rtl/blh_lbist_{build}.f").read_text().split()
              if entry.startswith("rtl/") and not entry.endswith("_pkg.sv")}
    for source in sorted(listed - set(units)):
        if re.search(r"\b(always\w*|assign|function|initial)\b", re.sub(r"//.*", "", Path(source).read_text())):
            verdict(False, f"{Path(source).stem}: no line points in the data")
            uncovered.append(f"{source}: no line points")
        else:
            print(f"coverage: {Path(source).stem} has no procedural code and no line points")

    # Check the line and FSM state targets per unit
    for source in sorted(set(units) | set(fsms)):
        unit, (line_hit, line_total) = Path(source).stem, units[source]["line"]
        verdict(line_total and 100.0 * line_hit / line_total >= LINE_TARGET,
                f"{unit}: line {figure(line_hit, line_total)}, target {LINE_TARGET:.0f}%", unit)
        if source in fsms:
            state_list, unhit, arc_list, unhit_arcs, outside = fsms[source]
            verdict(not state_list or 100.0 * (len(state_list) - len(unhit)) / len(state_list) >= STATE_TARGET,
                    f"{unit}: FSM state {figure(len(state_list) - len(unhit), len(state_list))}"
                    + (f", unhit {' '.join(unhit)}" if unhit else ""), unit)
            uncovered += [f"{source}: fsm_state {name}" for name in unhit]
            for origin, target in unhit_arcs:
                print(f"  unhit arc {unit}: {origin} -> {target}")
                uncovered.append(f"{source}: fsm_arc {origin} -> {target}")
            for origin, target in sorted(outside):
                print(f"  arc {unit}: {origin} -> {target} taken outside the parsed next-state case")

    # Check that every top-level port bit toggles both ways in each build, from the port monitor's records
    ports = re.findall(r"^\s*(?:input|output)\s+[^;()]*?\b(\w+)\s*,?\s*$", Path(TOP_FILE).read_text(), re.M)
    for build in builds:
        toggled, unread = defaultdict(int), []
        for path in (out / f"expected_{build}_top.txt").read_text().split():
            record = Path(path).parent / "port_toggles.txt"
            if not record.is_file():
                unread.append(str(record))
            for number, line in enumerate(record.read_text().splitlines() if record.is_file() else [], 1):
                found = re.fullmatch(r"(\w+\[\d+\]) (rise|fall) ([01])", line.strip())
                if found:
                    toggled[found.group(1, 2)] += int(found.group(3))
                else:
                    unread.append(f"{record}:{number}")
        for name in unread:
            print(f"coverage: port toggles not read from {name}")
        seen = {bit.split("[")[0] for bit, _ in toggled}
        counted = [(bit, direction, count) for (bit, direction), count in sorted(toggled.items())
                   if not excluded("toggle", f"{build}:{bit}:{direction}")]
        missing = [f"{bit} {direction}" for bit, direction, count in counted if not count]
        absent = [port for port in ports if port not in seen]
        uncovered += [f"{TOP_FILE}: toggle {build} {name}" for name in missing]
        for name in missing[:40]:
            print(f"  no toggle {build}: {name}")
        if len(missing) > 40:
            print(f"  ... {len(missing) - 40} more in {out / 'uncovered.txt'}")
        verdict(not missing and not absent and not unread and counted,
                f"{build} build: {len(counted) - len(missing)} of {len(counted)} port toggles on {len(seen)} ports"
                + (f", no data for {' '.join(absent)}" if absent else "")
                + (f", {len(unread)} records missing or unread" if unread else ""))

    # Check the functional cover points merged over instances, and list the checkers' unhit points
    bins, checker = defaultdict(int), defaultdict(int)
    for (source, hier), count in functional.items():
        if "_cp." in hier:
            _, point, bin_name = hier.split(".", 2)
            bins[(source, f"{point[:-3]}.{bin_name}")] += count
        else:
            bins[(source, re.sub(r"^cover_", "", hier.split(".")[-1]))] += count
    for (source, hier), count in user.items():
        if source.startswith("rtl/chk/"):
            checker[(source, hier.split(".")[-1])] += count
    unhit = sorted(key for key, count in bins.items() if not count)
    print(f"coverage: {len(bins)} functional cover points in the top-level runs (abort_seq also "
          f"in the slice runs), {len(unhit)} unhit")
    for source, name in unhit:
        verdict(False, f"cover point {name} not hit", name)
        uncovered.append(f"{source}: cover {name}")
    if bins and not unhit:
        verdict(True, f"{len(bins)} functional cover points hit")
    if not bins:
        verdict(False, "no functional cover points in the data")
    checker_unhit = sorted(key for key, count in checker.items() if not count)
    print(f"coverage: {len(checker)} checker cover points, {len(checker_unhit)} unhit (reported only)")
    for source, name in checker_unhit:
        print(f"  unhit checker cover {name} in {source}")

    for name in sorted(reached):
        verdict(False, f"excluded point {name} was reached")
    for index, (kind, point, _) in enumerate(rules):
        if index not in used and kind in ("line", "expr"):
            verdict(False, f"exclusion {kind} {point} matched no point")
        elif index not in used:
            print(f"coverage: exclusion {kind} {point} matched nothing")
    (out / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    print(f"coverage: {len(uncovered)} uncovered points listed in {out / 'uncovered.txt'}")
    print(f"{counts[0]} passed, {counts[1]} failed")
    return 1 if counts[1] else 0


if __name__ == "__main__":
    sys.exit(main())
