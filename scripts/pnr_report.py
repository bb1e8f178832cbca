#!/usr/bin/env python3
"""Layout summary of the OpenROAD flow runs."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
CLOCK_PORTS = ("clk", "tck")
RESET_PORTS = ("rst_n", "por_n")
PORT_CHECK = Path(__file__).with_name("pnr_ports.tcl")

# Flow design name, closing clocks and central-block flag of each make target suffix
BLOCKS = {
    "slice-small": ("blh_lbist_small_blh_slice", ("clk",), False),
    "small": ("blh_lbist_small", ("clk", "tck"), False),
    "slice-large": ("blh_lbist_large_blh_slice", ("clk",), False),
    "central-large-access": ("blh_lbist_large_blh_access", ("clk", "tck"), True),
    "central-large-scheduler": ("blh_lbist_large_blh_scheduler", ("clk",), True),
    "central-large-diag": ("blh_lbist_large_blh_diag", ("clk",), True),
    "central-large-fabric": ("blh_lbist_large_blh_fabric", ("clk",), True),
    "central-small-access": ("blh_lbist_small_blh_access", ("clk", "tck"), True),
    "central-small-scheduler": ("blh_lbist_small_blh_scheduler", ("clk",), True),
    "central-small-diag": ("blh_lbist_small_blh_diag", ("clk",), True),
    "central-small-fabric": ("blh_lbist_small_blh_fabric", ("clk",), True),
}

# Hardened blocks of each assembly, whose abstracts it reads per corner
ASSEMBLY_BLOCKS = {
    "small": ("blh_slice",),
}

# Ports of a large central block that leave the subsystem. They meet the
# SoC, not a neighbouring block, so no budget is shared across a cut there.
# The port budget of the block's SDC times them, so the check lists them
# apart and does not fail on them. The por_n of Access comes from the reset
# controller's synchronizer, which passes the subsystem's por_n straight on
# as it asserts, and Access gates it with trst_n into the TAP reset, so it
# stays with the TAP ports. The por_n of Diag is checked as a reset.
TOP_LEVEL_PORTS = {
    "access": ("por_n", "PSEL", "PENABLE", "PWRITE", "PADDR", "PWDATA", "PSTRB", "PPROT",
               "PRDATA", "PREADY", "PSLVERR", "tms", "tdi", "tdo", "tdo_en", "trst_n"),
    "scheduler": ("sm_test_req", "sm_abort"),
    "diag": ("sm_done", "sm_result", "sm_fault_valid", "sm_fault_ready", "sm_fault_partition",
             "sm_fault_code", "sm_fault_interval", "irq"),
    "fabric": ("phase_ref", "ate_in_valid", "ate_in_ready", "ate_in_data", "ate_out_valid",
               "ate_out_ready", "ate_out_data"),
}

# Largest central block after synthesis: a large one routes in the machine's
# memory, and a small one keeps the small chain within its working time
SYNTH_CELL_LIMIT = {"large": 50000, "small": 25000}

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
SUMMARY_LINE = re.compile(rf"^(design|cells|macros|area|utilization|unrouted) (\S+)$|"
                          rf"^timing (\S+) (\S+) (setup|hold) ({NUMBER}) ({NUMBER}) (\d+)$|"
                          rf"^power (\S+) ({NUMBER})$|^(end)$")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$", re.M)


class ReportError(Exception):
    pass


def parse_summary(path, clocks):
    """Read the flow's 6_blh_summary.rpt, which must be whole and complete."""
    if not path.is_file():
        raise ReportError(f"{path}: report is missing")
    summary = {"timing": {}, "power": {}}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SUMMARY_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        key, value, corner, clock, check, worst, total, ends, power_corner, power, end = match.groups()
        if key:
            summary[key] = value if key == "design" else float(value)
        elif corner:
            summary["timing"][(corner, clock, check)] = (float(worst), float(total), int(ends))
        elif power_corner:
            summary["power"][power_corner] = float(power)
        else:
            summary["end"] = True
    if "end" not in summary:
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
        return sum(line.startswith("violation type:") for line in report.read_text().splitlines())
    log = log_dir / "5_2_route.log"
    if not log.is_file():
        raise ReportError(f"{report} and {log} are missing")
    counts = re.findall(r"Number of violations = (\d+)", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    return int(counts[-1])


def check_ports(netlist, target, flow_home):
    """Run the flop-to-port check of one central block in OpenSTA and print it."""
    if not netlist.is_file():
        raise ReportError(f"{netlist}: netlist is missing")
    lib_dir = flow_home / "platforms" / "asap7" / "lib" / "NLDM"
    libs = sorted(lib_dir.glob("asap7sc7p5t_*_RVT_FF_nldm_*.lib*")) + \
        [lib_dir / f"{ram}.lib" for ram in ("fakeram7_256x256", "fakeram7_256x32", "fakeram7_64x256")]
    for path in libs:
        if not path.is_file():
            raise ReportError(f"{path}: liberty file is missing")
    unit = target.split("-", 2)[2]
    skipped = TOP_LEVEL_PORTS.get(unit, ())
    env = dict(os.environ, BLH_LIBS=" ".join(map(str, libs)), BLH_NETLIST=str(netlist),
               BLH_TOP=f"blh_{unit}", BLH_SKIPPED=" ".join(skipped),
               BLH_CLOCKS=" ".join(CLOCK_PORTS), BLH_RESETS=" ".join(RESET_PORTS))
    result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", str(PORT_CHECK)],
                            env=env, capture_output=True, text=True)
    lines = result.stdout.splitlines()
    if result.returncode != 0 or "ports checked" not in lines:
        tail = "\n".join((result.stdout + result.stderr).splitlines()[-5:])
        raise ReportError(f"OpenSTA did not finish the port check of {netlist}:\n{tail}")

    # Keep the first failure of each port bit and group the bits by port
    failures = {}
    for line in lines:
        if line.startswith("FAIL "):
            failures.setdefault(tuple(line.split()[1:3]), line[5:])
    buses = {}
    for (direction, port), failure in failures.items():
        buses.setdefault((direction, port.split("[")[0]), []).append(failure)
    print(f"  flop-to-port: {'every port between blocks' if not failures else f'{len(failures)} port bits fail'}")
    if skipped:
        print(f"  top-level I/O, not checked: {' '.join(skipped)}")
    for (direction, bus), bits in sorted(buses.items()):
        print(f"    {direction} {bus}: {len(bits)} bits, first: {bits[0]}")
    if failures:
        return [f"{len(failures)} port bits in {len(buses)} ports are not flop-to-port"]
    return []


def report_synth(work, target, flow_home):
    """Check the synthesized netlist of a central block: its size and its cuts."""
    design, _, central = BLOCKS[target]
    if not central:
        raise ReportError(f"{target} is not a central block")
    limit = SYNTH_CELL_LIMIT[target.split("-")[1]]
    stat = work / "reports" / "asap7" / design / "base" / "synth_stat.txt"
    if not stat.is_file():
        raise ReportError(f"{stat}: report is missing")
    cells = SYNTH_CELLS.findall(stat.read_text())
    if not cells:
        raise ReportError(f"{stat}: no cell count")
    results = work / "results" / "asap7" / design / "base"
    netlist = results / "1_2_yosys.v"
    if not netlist.is_file():
        netlist = results / "1_synth.v"
    print(f"{target} ({design}, synthesis)")
    print(f"  cells {cells[-1]} (limit {limit})")
    problems = []
    if int(cells[-1]) > limit:
        problems.append(f"{cells[-1]} cells after synthesis, above {limit}")
    return problems + check_ports(netlist, target, flow_home)


def hold_buffers(log_dir):
    """Count the hold buffers that timing repair inserted in clock tree synthesis and after global routing."""
    counts = []
    for stage in ("4_1_cts", "5_1_grt"):
        log = log_dir / f"{stage}.log"
        if not log.is_file():
            raise ReportError(f"{log} is missing")
        counts.append(sum(int(count) for count in re.findall(r"Inserted (\d+) hold buffers", log.read_text())))
    return counts


def flow_cost(log_dir):
    """Add up the wall time of the flow's steps and find their peak memory."""
    steps = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")
    seconds, peak = 0.0, 0
    for log in sorted(log_dir.glob("*.log")):
        for hours, minutes, secs, memory in steps.findall(log.read_text(errors="replace")):
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    if not seconds:
        raise ReportError(f"{log_dir}: no step times in the flow's logs")
    return seconds, peak / 1024 ** 2


def power_grid(log_dir):
    """Check the flow's power-grid analysis in the final report."""
    log = log_dir / "6_report.log"
    if not log.is_file():
        raise ReportError(f"{log} is missing")
    text = log.read_text(errors="replace")
    problems = [f"power grid: {line.strip()}" for line in text.splitlines() if "[ERROR PSM" in line]
    for net in ("VDD", "VSS"):
        if f"All shapes on net {net} are connected" not in text:
            problems.append(f"power grid: no connectivity result for {net} in {log.name}")
    drops = re.findall(r"Worstcase IR drop: (\S+) V", text)
    return problems, drops


def abstracts(log_dir, blocks):
    """Name the abstract of each block that each corner read, and check its corner."""
    log = log_dir / "6_report.log"
    read = re.findall(r"read_liberty -corner (\S+) (\S+)", log.read_text(errors="replace"))
    problems = []
    for corner in CORNERS:
        names = []
        for block in blocks:
            views = [Path(path) for scene, path in read if scene == corner and Path(path).name.startswith(f"{block}_")]
            if len(views) != 1:
                problems.append(f"{corner} read {len(views)} abstracts of {block}")
                continue
            written = views[0].resolve().name if views[0].exists() else views[0].name
            names.append(f"{views[0].name} ({written})")
            if written != f"{block}_{corner}.lib":
                problems.append(f"{corner} read {written} for {block}")
        print(f"  abstracts at {corner}: {', '.join(names)}")
    return problems


def report_block(work, target, flow_home):
    """Print the summary of one routed block and check its timing, DRC and routing."""
    design, clocks, central = BLOCKS[target]
    base = lambda kind: work / kind / "asap7" / design / "base"
    summary = parse_summary(base("reports") / "6_blh_summary.rpt", clocks)
    drc = drc_count(base("reports"), base("logs"))
    problems = []
    print(f"{target} ({summary['design']}, make pnr-{target})")
    print(f"  cells {int(summary['cells'])} (macros {int(summary['macros'])}), "
          f"area {summary['area']:.1f} um2, utilization {summary['utilization']:.1f}%, "
          f"DRC {drc}, unrouted {int(summary['unrouted'])}")
    cts_buffers, grt_buffers = hold_buffers(base("logs"))
    seconds, peak = flow_cost(base("logs"))
    grid, drops = power_grid(base("logs"))
    print(f"  hold buffers {cts_buffers} in CTS, {grt_buffers} after global routing")
    print(f"  flow wall time {seconds / 60:.1f} min, peak memory {peak:.1f} GB")
    print(f"  power grid {'connected' if not grid else 'FAILED'}, worst IR drop {', '.join(drops) or 'not reported'} V")
    problems += grid
    if target in ASSEMBLY_BLOCKS:
        problems += abstracts(base("logs"), ASSEMBLY_BLOCKS[target])
    print(f"  {'corner':6} {'clock':5} {'setup WNS':>10} {'setup TNS':>10} {'hold WNS':>10} {'hold TNS':>10}")
    for corner in CORNERS:
        for clock in sorted({key[1] for key in summary["timing"] if key[0] == corner}):
            slacks = [summary["timing"].get((corner, clock, check), (float("nan"), 0.0, 0))
                      for check in CHECKS]
            print(f"  {corner:6} {clock:5} " + " ".join(f"{slack[0]:10.1f} {slack[1]:10.1f}" for slack in slacks))
            if clock not in clocks:
                problems.append(f"unexpected clock {clock} at {corner}")
            problems += [f"{check} slack of {clock} at {corner} is {slack[0]:.1f} ps"
                         for check, slack in zip(CHECKS, slacks) if slack[0] < 0]
        print(f"  {corner:6} power {summary['power'][corner] * 1e3:.3f} mW")
    if drc:
        problems.append(f"{drc} router DRC violations")
    if summary["unrouted"]:
        problems.append(f"{int(summary['unrouted'])} unrouted nets")
    if central:
        problems += check_ports(base("results") / "6_final.v", target, flow_home)
    return problems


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

    passed = failed = 0
    for target in args.blocks:
        print(f"=== {'synthesis' if args.synth else 'pnr'} report: {target}")
        try:
            report = report_synth if args.synth else report_block
            problems = report(args.work, target, args.flow_home)
        except ReportError as error:
            problems = [str(error)]
        for problem in problems:
            print(f"  FAIL: {problem}")
        if not problems:
            print("  PASS")
        passed += not problems
        failed += bool(problems)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
