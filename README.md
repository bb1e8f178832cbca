# Bloemhof-LBIST

Bloemhof-LBIST is an in-system logic BIST and scan-compression subsystem. It
takes one scan partition at a time out of service, tests it at speed with
PRPG patterns or ATE compressed patterns, and returns it to mission mode
through reset, while the other partitions keep running.

```
            APB4        TAP            safety manager        ATE groups
              |          |                   |                    |
        +-----v----------v----+   +----------v------+             |
        |        Access       |<->|    Scheduler    |             |
        | regs, tables, CRC,  |   | budget, holds,  |             |
        | snapshot, lock      |   | priorities      |             |
        +----------+----------+   +--------+--------+             |
                   |                       |       +-----------+  |
                   |                       |       |   Diag    |  |
                   |                       |       | fail log, |  |
                   |                       |       | reports   |  |
                   |                       |       +-----+-----+  |
        +----------v-----------------------v-------------v--------v---+
        |                      Slice fabric (pipelined)               |
        +-----+----------------------+-----------------------+--------+
              |                      |                       |
        +-----v------+         +-----v------+          +-----v------+
        |  Slice 0   |         |  Slice 1   |   ...    |  Slice P-1 |
        | sequencer, |         |            |          |            |
        | clock ctrl,|         |            |          |            |
        | pattern seq|         |            |          |            |
        | PRPG, XOR, |         |            |          |            |
        | MISR       |         |            |          |            |
        +-----+------+         +-----+------+          +-----+------+
              |                      |                       |
         partition 0            partition 1             partition P-1
```


## Features

| Feature | Large build | Small build |
|---|---|---|
| Partitions | 16 | 4 |
| Chains per partition, maximum length | 256 x 128 | 64 x 64 |
| Clock domains per partition | 4 | 2 |
| ATE channels each way | 32 | 8 |
| Reach stages each way between the fabric and each slice (`FABRIC_STAGES`) | 2 | 1 |

- APB4 register port and an IEEE 1149.1 TAP with a register-access data
  register, sharing one register file. The ID register reads 424C0100h.
- Shadow configuration windows in a one-port window RAM and shadow interval
  tables, a snapshot per run with a CRC-32C check of the table, legality
  checks, a lock and a per-partition update bit.
- Run scheduler with safety-manager, software and timer requests, priorities
  and a shift-activity budget with holds, resumes and a hold limit.
- Partition sequencer with quiesce, clamp, scan entry, exit reset and
  release, a bounded abort path, timeouts on every handshake wait, a
  partition guard that survives a warm reset, and recovery.
- At-speed clock controller with a shift divider of 1 to 8, dead time, one
  to four capture pulses per domain, per-domain stagger and alignment of
  1:2 and 1:4 domains. Scan-enable changes are issued ahead of a scan-enable
  pipeline of 0 to 3 flops inside the partition, set per partition, so the
  scan cells see the specified timing at every depth.
- 64-bit ring-generator PRPG with phase shifter, weighting and low-toggle hold
  fill, continuous-flow decompressor for ATE mode, X-tolerant XOR compactor
  with static and per-pattern masks, and a 64-bit MISR compared at every
  interval.
- Diagnosis reruns with per-pattern signatures, a fail log and fault reports
  to the safety manager.
- One slice module for every position, ready to be hardened once and placed
  as a macro. Its partition index arrives on `top_slice_part_index`, every
  fabric-facing port is registered inside the slice, and each slice has its
  own reset synchronizers. The central units take their power-on reset from
  the one synchronizer in the reset controller.
- Reach stages between the fabric and every slice, `FABRIC_STAGES` each way
  in a small module of their own (`blh_reach_stage`) that the parent places
  along the slice's route. Any count of one or more is legal, and a test
  build sets another with `+define+BLH_FABRIC_STAGES=N`. The fabric block
  registers every slice-facing port, so the round trip between a central
  unit and a slice, `FABRIC_ROUND_TRIP` in `blh_pkg`, is 2 `FABRIC_STAGES` +
  4 cycles (6 small, 8 large), and every window that depends on it is
  derived from it. The guard freeze travels through the same reach stages,
  and the reset controller's lead and thaw follow the count.
- Every central unit registers each input that comes from another central
  unit (`UNIT_PORT_STAGES`), so the large central units can be laid out as
  blocks cut only between flops. The snapshot request is held until Access
  shows it taken, and table reads and fail records cross the fabric against
  credits.
- A warm reset loses no transfer and no report. An APB transfer taken before
  the guard freezes completes, and any other waits and is carried out once
  after the thaw. Every run end reaches `sm_done` exactly once, or never
  where the reset drops the run: an end that the reset clears on its way to
  `sm_done` is kept by the guard and sent once after the thaw, and a fault
  report not yet taken is offered again. An `rst_n` pulse shorter than three
  cycles runs the whole reset sequence.

`doc/interface.rst` specifies the ports, registers and protocols, and
`sw/blh_regs.h` is the register header. `doc/design_review.rst` lists the
review findings and the tests that cover them, `doc/formal.rst` the formal
proofs, `doc/coverage.rst` the coverage flow and `doc/gate_level.rst` the
gate-level run.

## Repository layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, build packages and `.f` file lists |
| `dv/` | Reference model, testbench models, unit, slice and top-level tests, formal harnesses, coverage and mutant tables |
| `doc/` | Interface specification, design review, formal proofs, coverage and the gate-level run |
| `syn/` | OpenROAD flow configurations and constraints, whole design and per block |
| `sw/` | Register header |

## Running

The test command is:

```
make lint elab test formal mutants coverage
```

`.ci/run` installs galois and kyupy into a virtual environment under `build/`,
installs OpenOCD, Icarus Verilog, ccache and other Debian packages that are
missing, and starts every target of that command at once, in lanes that
share the cores: `mutants`, `test` followed by `coverage`, `formal`, `elab`
and `lint`. `make test` collects the code coverage that `make coverage`
checks. At the end `.ci/run` prints the processor time of all targets in
minutes and the wall time. Every target ends with a line `N passed, N failed`.

The last whole `.ci/run`, on a fresh clone with an empty HOME and eight
cores with nothing else running, ended with 202 passed and 0 failed and took
21 minutes 13 seconds of wall time and 153.4 minutes of processor time.

| Target | Wall time | Processor time |
|---|---|---|
| `lint` | 240 s | 0.3 min |
| `elab` | 777 s | 1.8 min |
| `formal` | 442 s | 13.6 min |
| `mutants` | 730 s | 70.8 min |
| `test` | 1,226 s | 66.1 min |
| `coverage` | 29 s | 0.5 min |

Within `make test`, `test-top` took 32.2 processor minutes, `test-slice`
8.1, `test-slice-units` 6.4, `test-top-stages` 5.1 and `test-sched` 3.7.

The unit testbenches build at `-O0` (`SIM_OPT`), the slice, the scheduler
unit test and the top level at `-O1`, and every build goes through ccache,
so the Verilator runtime compiles once per flag set.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build, with the checkers. Waivers and their reasons are in `rtl/lint_waivers.vlt` |
| `elab` | Yosys reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `test` | The unit tests, the slice-level tests, the top-level tests on both builds, the top-level group at three reach stages (`test-top-stages`), the galois and kyupy flows and the fault-coverage measurement |
| `formal` | The SymbiYosys proofs of `dv/formal/*/*.sby`, four tasks at a time (`doc/formal.rst`) |
| `mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the repository and run against its test, or proved equivalent where its test column names an `eqy` configuration or an `sby` task. `make mutants` first checks that every row still finds its line, and runs one row per core |
| `coverage` | Merges the coverage data that `make test` wrote and checks it per RTL unit (`doc/coverage.rst`) |
| `synth`, `timing` | The OpenROAD flow on ASAP7 up to synthesis, and OpenSTA on the result at the WC and BC corners (not part of the test command) |
| `pnr`, `pnr-<block>`, `pnr-report`, `gls-small` | Every block layout with its checks, then the gate-level run of the routed small build, or one of them alone (not part of the test command) |

A single test target runs alone, for example `make test-top TOP_TEST=bist_e2e
TOP_BUILDS=small` or `make -f dv/slice/slice.mk test-slice SLICE_TEST=ate_run`.
A top-level build named `<build>_s<N>` (for example `TOP_BUILDS=small_s3`)
compiles with N reach stages, and `FABRIC_STAGES=N` does the same for every
build in `TOP_BUILDS`, for `make lint` and `make elab`, and for the slice
tests, each in a build folder of its own. These builds record no coverage.
`make test-top-stages` runs `bist_e2e`, `ate_run`, `depth_warm_reset`,
`reset_end_once`, `budget_held`, `dr16_recover_admit` and
`random_traffic_s1` in the small build at three reach stages.
`make sched-equiv-large` and `make sched-equiv-small` prove with eqy that
the scheduler is cycle-equivalent to its sources before the selector's mask
enable (run by hand, 632 s and 297 s here).
`make test` runs the scheduler unit test on seeds 1 and 2 in each build, and
`make test-sched-large SCHED_SEED=5` runs one other seed.
The rows of `dv/mutants/mutants.tsv` are deliberate test bugs. They are
applied only to copies under `build/`, never to the RTL.

## Measured results

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Overhead per BIST pattern beyond shift, divider 2, every domain 1:1 with launch and capture, dead time 1 each side, default stagger, at the scan cells | at most 8 cycles | 4 cycles at scan-enable depths 0 to 3 | 6 cycles at depths 0 to 3 | `make test-slice` (`depth_overhead`), `make test-top` (`overhead`, `depth_overhead`) |
| Abort to `clamp` and `reset_req` at the partition, from the slice's abort input, worst over every sequencer state | within 64 cycles of the abort input | 8 cycles | 7 cycles | `make test-slice` (`abort_states`) |
| Abort between launch and capture, from `sm_abort` to `clamp` and `reset_req` | within 64 cycles | 11 cycles | 11 cycles | `make test-top` (`invariants_random`) |
| The same at scan-enable depth 3 | within 64 cycles | 14 cycles | 14 cycles | `make test-top` (`depth_abort`) |
| Abort to `clamp` and `reset_req` under random traffic with reset and timeout phases, worst of four seeds | within 64 cycles | 12 cycles | 13 cycles | `make test-top` (`random_traffic_s1` to `_s4`) |
| Abort to `clamp` and `reset_req`, every sequencer state, proved | within 64 cycles | at most 16 of the 55 cycles allowed at the sequencer, formal build | | `make formal` (`abort_bound`, `abort_slice`) |
| Cycles lost at interval boundaries, sixteen slices with one-pattern and two-pattern intervals while another partition is admitted | none when the entry has arrived and the load is long enough | 0 | 0 | `make test-top` (`dr09_boundaries`) |
| Counted cost above the enforced budget | never | proved in the small build, never seen in simulation | never seen | `make formal` (`sched_budget`), `make test-sched`, `make test-top` (assertion every cycle) |
| Change at an unselected partition's `scan_en`, `cg_en`, `clamp` or `reset_req` | never | proved, formal build | never seen | `make formal` (`part_isolation`), `make test-top` (checker every cycle) |
| Stuck-at coverage of the sample partition, 4,096 patterns, test points on | 90% | 98.56% (64 chains of 8) | 98.53% (256 chains of 2) | `make fault-coverage` |
| Transition coverage, launch on capture, same patterns | 75% | 90.07% | 89.15% | `make fault-coverage` |
| PRPG and MISR polynomials primitive | | yes | yes | `make galois-check` |

The abort figures from `sm_abort` grew by 1 to 3 cycles when every slice
port gained a boundary flop, and by up to 3 more with the reach stages and
the fabric's port flops. All figures in this table come from the `.ci/run`
of this release. Fault coverage counts every line of the
synthesized netlist as a fault site, uncollapsed, and the undetected faults
are written to a list under `build/sample/`. The target fails when either
figure is below its target. With the test points off (the flow script's
`--tp-en 00`), the small sample reaches 91.27% stuck-at and 57.16%
transition coverage, so the test points are what meet that target.

### Formal proofs

Every proof runs in `make formal`, each with a cover task that reaches all
of its covers. The formal build has two partitions of 32 chains of 4 flops
(`doc/formal.rst`).

| Property | Unit and parameterization | Mode |
|---|---|---|
| Partition isolation | slice with the reset controller, any constant partition index, formal build | proved, k-induction of length 20 |
| Return to mission mode only through a complete reset handshake, freeze margins at the slice flops | slice with the reset controller, formal build | proved, PDR |
| Bounded abort, handshake timeouts release the slot, a kept run end sent again exactly when a warm reset cleared it | sequencer, guard and reset control; whole slice with timeouts of 0 to 5 | proved, PDR |
| No MISR result in flight when the pattern sequencer drains | slice with the reset controller, formal and small builds | proved, PDR |
| Budget, running sums, release after a trusted stopped report | scheduler, small build | proved, k-induction of length 6 |
| Snapshot atomicity | Access, small build | proved, k-induction of length 4 |
| APB4 rules, no access in reset, one landing per transfer across warm resets | Access with reset control, large build | proved, k-induction of length 6 |
| One core access per TAP update, core in reset cleared two `tck` edges after the core returns, a refused update's done and error held | TAP bridge with reset control, large build | proved, k-induction of length 24 |
| ATE output words pushed only with room and in order, each credited to the partition that sent it once it has left every group it went to, every credit back when the queues are empty | fabric ATE routing, formal build and large build with three slices driven | proved, k-induction of length 2 |
| FIFO order and bounds, round-robin fairness, fail-log order and drop count | `blh_fifo` (16 x 149 bits), `blh_rr_arb` (16), Diag (large build) | proved, k-induction of length 3, 2 and 4 |

### Mutants

`dv/mutants/mutants.tsv` has 101 rows, 67 in control logic and 34 in data
paths: Access 28, common blocks 11, Diag 5, fabric and reach stages 12,
packages 2, scheduler 13, slice 28 and top level 2.
The lines of the first 98 rows were drawn per RTL file with `shuf` and a
fixed random source, each fault taken from a fixed list of operators. M116
to M118 were written by hand for the freeze path: the snapshot engine's
window reads during the freeze, a reach stage's freeze reset value, and a
stage dropped from the freeze path.
`scripts/mutants.py draw --file rtl/x.sv --count N` adds N rows to a file or
folder in the same way, skipping lines already in the table, and
`dv/mutants/draws.tsv` records every line drawn and what became of it.
Rows whose line disappeared are kept in `dv/mutants/retired.tsv`, so that
their ids are never reused.
`scripts/mutants.py check` places every row on the current tree, and
`check --update` records moved lines, retires rows whose line is gone and
draws a replacement for each.
Rows in the top-level wiring, M84 and M111 run against a top-level test of
the small build, and the others against the unit or slice test that kills
them fastest. A row whose test column names an `eqy` configuration is proved
equivalent with eqy, and M78's row runs an `sby` proof on the mutated copy.
A row whose test column reads `formal <sby file> <task>` runs that proof
task on the mutated copy and is killed only when the proof fails.

`scripts/mutants.py run` runs each test once unmutated, then every row of
that test on its own copy of the repository. The copies build without
coverage, at each testbench's own optimization level and the top level at
`-O0`, each C++ file alone and
without a precompiled header, and through ccache (cache in `build/ccache`),
so a row compiles only the files that its fault changes. Unmutated runs that
share a build run one after another, so that only the first compiles it, and
rows and proofs start longest first. A run stops at its first failed RTL
assertion, and an Access run at its first failed check (`+stop_at_error`),
because either already fails the test. The script prints the wall and
processor time of every run and of the whole target.

| Verdict (`make mutants` in the `.ci/run` of this release) | Rows |
|---|---|
| Killed | 87 |
| Proved equivalent with eqy (M22, M29, M37, M40, M48, M56, M65, M81, M108, M110, M114) or sby (M78) | 12 |
| Survived, waived (M27, M84) | 2 |
| Build errors | 0 |

The two waived rows, M27 and M84, are named in `KNOWN_SURVIVORS` with their
reasons in the known issues. The mutant runs empty the known-failing test
lists, so a test that fails without the mutant never counts as a pass, and a
testbench's cycle watchdog counts as a kill.

### Code coverage

`make test` builds every testbench with Verilator line, expression and user
coverage (the top-level builds without expression coverage), and
`make coverage` merges the data of both builds and checks it per RTL unit.
Verilator 5.052 records no FSM coverage here, so state and arc coverage come
from covergroups bound to the ten state registers, and the top-level port
toggles come from a testbench monitor (`doc/coverage.rst`). Every exclusion
is a row with its reason in `dv/coverage/exclusions.txt`. A line or
expression exclusion names its source text, not a line number, and `make
coverage` fails when that text is not found exactly once, holds no coverage
point, or was reached by a test.

The figures below are from the `.ci/run` of this release (`make coverage`,
52 checks passed, 0 failed), with the data of both builds merged.

| Figure | Target | Result |
|---|---|---|
| Line coverage per RTL unit | 95% | 100% in every unit except `blh_regfile` 86/87, `blh_sched_budget` 44/45, `blh_clk_ctrl` 173/174 and `blh_pat_seq` 169/170 |
| FSM states | 100% | 100% in all ten FSMs |
| FSM arcs | printed | 116 of 124. Unhit are four arcs from the snapshot engine's states back to idle, two of the TAP bridge and two of the scheduler's admission |
| Expression coverage (unit and slice runs) | printed | lowest `blh_regfile` 75.5%, `blh_rr_arb` 85.0% and `blh_compactor` 88.5%, the rest 88.8% or more |
| Top-level port bits toggling both ways | every bit | 17,578 of 17,578 (large), 1,478 of 1,478 (small) |
| Functional cover points | every bin | 103 of 103 |
| Exclusions | each with a reason | 4, all applying to the merged data of this run |

## Physical design

Both builds are laid out hierarchically with the OpenROAD flow's block
support on ASAP7. The slice (`blh_slice`) is hardened once per build and
placed as a macro at every slice position. The small build is routed whole
as `blh_lbist` around its four slice macros, with the central units as
standard cells. The large build is hardened as its slice block and one block
per central unit (`blh_access`, `blh_scheduler`, `blh_diag`, `blh_fabric`),
and the large assembly is not routed.

The large central blocks are cut only where both sides are flops. Every port
that one central unit drives into another leaves a flop, and the receiving
unit registers it before any logic (`UNIT_PORT_STAGES` in `blh_pkg`), so
each crossing costs one cycle. The scheduler holds its snapshot request until
Access shows it taken, and the fabric sends table reads and fail records
only against credits for free entries in the request queue of Access and
the fail log of Diag. The windows that the extra cycle lengthens are derived
from `CENTRAL_ROUND_TRIP` and `UNIT_ROUND_TRIP`. Both builds have the same
registers.

`make synth-central-large` synthesizes each large central block with the
flow, one at a time, and runs `scripts/pnr_report.py --synth` on the
netlists. A block fails above 50,000 cells, about the most that routes in the
machine's memory, or when a port between blocks is not flop-to-port: an input
must reach only flop data pins, through buffers and inverters, and an output
must come from a flop the same way. The ports that leave the subsystem
(APB, TAP, `por_n`, the safety-manager port with `irq`, the ATE groups and
`phase_ref`) are listed and not checked, because they meet the SoC rather
than a neighbouring block, so no path is shared across a cut there, and the
port budget of the block's SDC times them. OpenSTA traces the cone of every
port bit for the check (`scripts/pnr_ports.tcl`), and a cell that no liberty
file describes fails it. `make pnr-report` repeats the check on the routed
netlists.

Every block has its own `config.mk` and SDC under `syn/<build>/<block>/`,
beside the config of its parent in `syn/<build>/`. The configs share
`syn/flow.mk`. A block's config also includes `syn/block_flow.mk`, which
names the block after its folder and keeps its power grid and routing on M5
and below. The SDCs share `syn/ports.tcl`. `clk` closes at 1667 ps and
`tck` at 20 ns at the slow corner, and both corners are timed. Every block
port has a maximum delay of a third of the period, measured from the
clock's arrival at a flop of the block (one that drives an output), so the
port budget follows the block's own clock insertion at each corner, as the
neighbouring block's flops see theirs. The minimum delays close every join
between blocks at zero hold slack on both sides. An output must change no
earlier than 30 ps after the block's clock (the shortest clock-to-output of
a flop at the fast corner), and an input is taken to change no earlier than
20 ps after it, because the neighbour's tree may be up to 10 ps earlier.
Hold repair aims at 20 ps of margin on top of that budget, for the
parasitics that routing adds. The exceptions and their reasons are in `syn/ports.tcl`:
no timing from `trst_n`, no timing from `por_n` into the `tck` flops, which
it reaches only asynchronously, `tdo_en` timed on `tck`, and a one-period
maximum delay with no hold check on the bundled data between `clk` and
`tck`.

In the small top the four slice macros sit at fixed positions
(`syn/small/macros.tcl`): two rows of two, mirrored so that each slice turns
its fabric pins to a 70 um band for the central units between the rows and
to a 30 um channel between the columns, and its partition pins to the die
edge, 10 um away. The two table RAMs of Access sit at the ends of the band.
The platform's top grid joins the macros' M5 power pins to its M6 stripes,
which reaches the slices but not the RAMs, whose power pins are on M4. The
top's grid (`syn/small/pdn.tcl`) adds the M4 to M5 connection for them.
Clock tree synthesis balances the top's tree against each slice's internal
insertion, which the slice's abstract gives as its clock tree path. The slice
must declare no local parameter in its body, because the synthesis frontend
hands a blackboxed module's local parameters to its instances, and the
macro's cell accepts none.

In the large `blh_access` the four RAM macros stand in two columns at the
sides of the core (`syn/large/blh_access/macros.tcl`), a table RAM below a
window RAM bank in each, with the pins of every macro turned to the standard
cells between the columns. The block pins are kept off the die edges behind
and below the columns, which only M5 crosses. The block's power grid adds a
macro grid that joins the macros' M4 power pins to its M5 stripes
(`syn/large/blh_access/pdn.tcl`).

The large `blh_fabric` has 8,356 pins, which need about 800 um of die edge
at the flow's pin spacing, so its die is sized for the pins rather than for
its cells. It is a 390 by 60 um strip rather than a square, because the
peak memory of detailed routing follows the die area. It is placed without
the flow's routability mode, which on the earlier square die never brought
the placement overflow below 0.45 in 5,700 iterations.

| Target | What it runs |
|---|---|
| `make pnr` | Every block below, then `make gls-small`. It fails on the first block that misses a limit |
| `make pnr-slice-small`, `make pnr-slice-large` | The slice block of one build |
| `make pnr-central-large-<unit>` | One central unit of the large build (`access`, `scheduler`, `diag`, `fabric`) |
| `make pnr-small` | The small build top around its slice macros (hardens the slice first) |
| `make pnr-report` | `scripts/pnr_report.py` over the routed blocks: cells, area, utilization, hold buffers inserted in CTS, setup and hold slack per corner and clock, DRC, unrouted nets and power, and the flop-to-port check of the large central blocks |
| `make synth-central-large` | The flow's synthesis of each large central block, then `scripts/pnr_report.py --synth`: cells against the 50,000 limit and the flop-to-port check |
| `make timing-central-large-<unit>` | OpenSTA on one synthesized large central block at the WC and BC corners, with the block's own SDC and ideal clocks, as `make timing` times a whole build |
| `make synth-top-small` | The flow's synthesis of the small top around the slice macro of `make pnr-slice-small` |
| `make gls-small` | `bist_e2e` and `reset_warm_short` on the routed small netlist in Icarus, from X (`doc/gate_level.rst`) |
| `make gls-synth-small`, `make gls-rtl-small` | The same gate-level testbench on the synthesized small netlist in Icarus, and on the RTL in Verilator |

Each `pnr-` target ends by running `scripts/pnr_report.py` on its block,
which fails the target on a negative setup or hold slack of either clock at
either corner, a router DRC violation, an unrouted net, a power-grid error
in the flow's final report, or a port between large central blocks that is
not flop-to-port. For the small top it also checks that each corner read
its own view of the slice abstract.

Set `FLOW_HOME` to the flow's `flow` folder. Results go to `build/pnr/`.

### Layout results

Every figure below was measured by `make pnr-report` on the named layout,
after detailed routing, with parasitics extracted from the route. Every
block was laid out from the RTL and port budget of this release. The small
slice, the small top, the scheduler and Diag were laid out with the flow
settings of commit 584c617, and passed the checks that `make pnr` runs. The large slice (at
commit 7afccf3) and Access (at 69fba38) were not laid out again, and no
later commit changes their logic or their flow settings. Slack is in ps, so
a positive figure is met, and TNS is the sum of the negative slacks. Wall
time and peak memory are the flow's own, on eight threads with other
layouts or tests running beside most of them.

| Figure | Small slice | Large slice | Large `blh_scheduler` | Large `blh_access` | Large `blh_diag` |
|---|---|---|---|---|---|
| Target | `make pnr-slice-small` | `make pnr-slice-large` | `make pnr-central-large-scheduler` | `make pnr-central-large-access` | `make pnr-central-large-diag` |
| Cells (macros) | 24,788 (0) | 36,646 (0) | 17,816 (0) | 23,681 (4) | 23,654 (0) |
| Cell area, utilization | 3,489 um2, 43.8% | 5,106 um2, 43.3% | 2,310 um2, 45.4% | 9,335 um2, 29.5% | 3,240 um2, 43.8% |
| `clk` setup WNS / TNS, WC | +270.2 / 0 | +103.4 / 0 | +218.4 / 0 | +80.9 / 0 | +567.3 / 0 |
| `clk` setup WNS / TNS, BC | +714.0 / 0 | +623.8 / 0 | +838.2 / 0 | +732.3 / 0 | +830.0 / 0 |
| `clk` hold WNS / TNS, WC | +25.8 / 0 | +19.3 / 0 | +24.3 / 0 | +15.6 / 0 | +15.5 / 0 |
| `clk` hold WNS / TNS, BC | +20.4 / 0 | +15.0 / 0 | +20.5 / 0 | +17.9 / 0 | +13.3 / 0 |
| `tck` setup WNS / TNS, WC and BC | no `tck` | no `tck` | no `tck` | +1191.2 / 0, +1438.9 / 0 | no `tck` |
| `tck` hold WNS / TNS, WC and BC | no `tck` | no `tck` | no `tck` | +68.8 / 0, +30.8 / 0 | no `tck` |
| Router DRC violations | 0 | 0 | 0 | 0 | 0 |
| Unrouted nets | 0 | 0 | 0 | 0 | 0 |
| Power grid, worst IR drop WC | connected, 1.9 mV | connected, 0.8 mV | connected, 0.5 mV | connected, 4.9 mV | connected, 0.8 mV |
| Power, WC and BC | 6.18 mW, 9.90 mW | 9.07 mW, 14.50 mW | 2.94 mW, 4.69 mW | 20.0 mW, 28.7 mW | 10.9 mW, 17.5 mW |
| Hold buffers in CTS, after global routing | 821, 0 | 589, 0 | 981, 0 | 2,037, 529 | 594, 19 |
| Flow wall time, peak memory | 31.8 min, 9.3 GB | 34.1 min, 11.4 GB | 54.1 min, 8.9 GB | 36.2 min, 14.0 GB | 46.8 min, 8.6 GB |
| Ports between blocks flop-to-port | | | every one | every one | every one |

Every block above passes. The hold figures are the margin left of the 20
ps that hold repair aims at, after the parasitics of the route. In the
large `blh_access` the RAM macros sit on the block's grid and the flow's
power-grid check passes.

| Figure | Small top (`make pnr-small`) |
|---|---|
| Cells (macros) | 54,939 (4 slices, 2 RAMs) |
| Cell area with the macros, utilization | 44,814 um2, 69.5% |
| `clk` setup WNS / TNS, WC and BC | +171.2 / 0, +742.1 / 0 |
| `clk` hold WNS / TNS, WC and BC | +20.8 / 0, +0.2 / 0 |
| `tck` setup WNS / TNS, WC and BC | +879.0 / 0, +1284.1 / 0 |
| `tck` hold WNS / TNS, WC and BC | +65.8 / 0, +28.2 / 0 |
| Router DRC violations, unrouted nets | 0, 0 |
| Power grid, worst IR drop WC | connected, 0.8 mV |
| Power, WC and BC | 16.9 mW, 24.8 mW |
| Hold buffers in CTS, after global routing | 84, 111 |
| Flow wall time, peak memory | 87.0 min, 22.2 GB |
| Abstracts read | the slice's WC view at WC and its BC view at BC |

The small top passes. Its `clk` hold at BC keeps 0.2 ps of the 20 ps
repair margin after routing. Its detailed routing needs nearly all of the
machine's memory, so it must run with no other layout beside it.

The large `blh_fabric` (`make pnr-central-large-fabric`) is not routed. It
is laid out as a 390 by 60 um strip, so that its 8,356 pins get about 900 um
of edge on 23,400 um2 (9,312 pin slots). The earlier 220 um square went
past 24 GB in the first pass of detailed routing, which keeps every worker
of a batch in memory until the batch ends, so its peak follows the die
area. At commit 2558b9c the strip passed clock tree synthesis with 7,579
hold buffers and global routing with no overflow at 28.7% of the routing
resources, with 147 more hold buffers after it. Detailed routing fits the
machine's memory, at a peak of 21.5 GB, so it must run with no other
layout beside it. Its first pass left 31,366 violations, nearly all on M2
to M4 (end-of-line keep-out, shorts and spacing), and its second 12,009.
The run was stopped in its third pass, because the time left could not
hold the passes it still needed.

| Large block (`make synth-central-large`) | Cells after synthesis | Port bits between blocks that are not flop-to-port |
|---|---|---|
| `blh_slice` | 30,303 | not checked |
| `blh_access` | 18,269 | 0 |
| `blh_fabric` | 40,540 | 0 |
| `blh_diag` | 20,695 | 0 |
| `blh_scheduler` | 13,967 | 0 |

Every block is from the RTL before the reach stages, synthesized alone with the flow's
`synth` step on its `syn/large/<block>/config.mk`, and the central blocks
are checked with `scripts/pnr_report.py --synth`. `por_n` counts as a reset in that check,
so it must reach only clear and preset pins, as Diag's kept fault reports
need.
`blh_access` holds its partition windows in two 256 x 32 fakeram macros,
beside the two table RAM macros.

Synthesized netlists are timed with ideal clocks and no wire load, so their
hold figures are weak before the clock tree is built. Both builds were
synthesized and timed from the RTL before the reach stages (`make synth-small`,
`make synth-large`, `make timing`). `blh_access` of the large build was
synthesized alone and timed with its block SDC (`make synth-central-large`,
`make timing-central-large-access`).

| Netlist | Cells | Worst setup, WC | Worst hold, WC | Worst setup, BC | Worst hold, BC |
|---|---|---|---|---|---|
| Small build | 139,917 | +130.8 ps | +6.1 ps | +901.2 ps | +13.5 ps |
| Large build | 638,238 | +102.0 ps | +6.1 ps | +875.4 ps | +13.5 ps |
| Large `blh_access` | 18,269 | +503.6 ps | +6.1 ps | +835.7 ps | +13.5 ps |

The worst setup path of both builds is the TAP's bundled data from the
`tck` request register into the window RAM (its flop array in the small
build, its written bits in the large), against its one-period maximum
delay. The worst `clk` path is the slice's rerun timer into the
sequencer's wait counter in the small build (+294.1 ps at WC), and the
scheduler's admission select into its level mask in the large build
(+197.3 ps). The
scheduler's budget sums, which missed by 197.7 ps before, are formed ahead
of the late commit and hold decisions, which only pick one of them. In the
large `blh_access` the worst paths are the TAP's bundled data and the APB
decode into the window RAM's written bits (+503.6 and +510.4 ps). The window
RAM's read-modify-write, from the macro output through the merge to the
macro's write data, has +1025 ps at WC, and the snapshot's first stage
behind the macro output has +1118 ps. The worst hold at both corners is a
port against its minimum delay. The active table RAM's write data leaves the
snapshot's copy flops through a gate with the write, because a flop driving
the macro directly missed its 50 ps hold time by 1.6 ps at BC. Those pins
have +16.5 ps at BC in `blh_access`.

The gate-level testbench replays `bist_e2e` and `reset_warm_short` from X in
Icarus with the ASAP7 cell models, checks the scan-in streams, results and
fail-log signatures against the reference model, and requires every control
output to be known from `por_n` release onward (`doc/gate_level.rst`). It
runs without SDF, with a 10 ps delay on every flop output, so that a flop
whose clock passes more buffers than its driver's cannot take the driver's
new value at the same edge. The routed small build is from the RTL of this
release. The other netlists below are from the RTL before the scheduler's
last timing change and before the reach stages.

| Netlist | `bist_e2e` | `reset_warm_short` | Measured by |
|---|---|---|---|
| RTL, Verilator, bound checkers on | pass, seeds 1 to 4 | pass, seeds 1 to 4 | `make gls-rtl-small SEED=<n>` |
| Synthesized small build, 139,906 cells | pass in 317 s, control outputs known in all 1,827 cycles | pass in 253 s, known in all 1,321 cycles | `make synth-small`, `make gls-synth-small` |
| Small top after synthesis (46,745 cells with its 4 slice and 2 RAM macros), with the routed slice at every slice position | pass in 365 s, known in all 1,827 cycles | pass in 256 s, known in all 1,321 cycles | `make pnr-slice-small`, `make synth-top-small`, `make gls-small` with `GLS_NETLISTS` set to the top's `1_2_yosys.v` and the slice's `6_final.v` |
| Small top after clock tree synthesis, with the routed slice | pass in 380 s, known in all 1,827 cycles | pass in 259 s, known in all 1,321 cycles | `make gls-small` with `GLS_NETLISTS` set to a netlist written from the top's `4_cts.odb` and the slice's `6_final.v` |
| Routed small build (the top's and the slice's `6_final.v`) | pass in 530 s, known in all 1,836 cycles | pass in 690 s, known in all 1,326 cycles | `make pnr-small`, `make gls-small` |

With `+TRACE`, the control-port changes of the tested partition in the
synthesized small build, the small top after synthesis and the small top
after clock tree synthesis matched the RTL run cycle for cycle in both tests.

## Known issues

- `blh_fabric` is not routed, so `make pnr-central-large-fabric` fails,
  and with it `make pnr`, which runs it last of the blocks before the
  gate-level run. On its 390 by 60 um strip it passes clock tree synthesis
  and global routing, and detailed routing fits the machine's memory (21.5
  GB peak). Its first two passes left 31,366 and then 12,009 violations,
  and the run was stopped in the third pass for lack of time (figures
  under Layout results). Whether the router clears them is not known. Every other block
  of both builds is laid out and passes.
- `make pnr` was not run whole from one clean clone. Its blocks were laid
  out one by one.
- The slice test `rerun_limit_full`, which waits out the largest rerun limit
  of 16.8 million cycles, runs in the small build only. It takes about 20
  minutes with coverage in the large build, which the test command cannot
  afford, and the limit's timer has the same width in both builds.
- Mutant rows M27 and M84 are waived. M27 is a reset value of 1 on the PRPG's
  stage-1 step flag, which acts only while both registers it joins hold 0.
  M84 resets the slice's run registers to all ones. No test at the top can
  see it, because every start of a slice follows a snapshot of its partition,
  which writes every run register, and no unit reads them outside a run. It
  is not equivalent at the slice's own ports, where a start without a
  snapshot would run on the reset values, so a proof needs Access, the
  scheduler, the fabric and the slice together, which is beyond eqy here.
- A run that has not had its quiesce acknowledge when the guard freezes for a
  warm reset is dropped without `sm_done`, as a request still pending in the
  scheduler is. The specification says so, and the requester learns of it
  only from the warm reset itself.
- The guard forces a frozen partition's `cg_en` off only while its frozen
  `clamp` is high, not for the whole time it is out of service as the
  architecture words it. A partition caught between the fall of `clamp` and
  the fall of `quiesce_req` has been reset and holds no scan state, and
  stopping its clocks there broke its mission state.
- `trst_n` does not reset the TCK side of the register-access request, so
  that an access cut by a TAP reset is carried out once rather than
  duplicated or completed early. The TAP controller itself still resets on
  `trst_n`. This departs from the reset table of the architecture.
- The abort-bound proof holds the handshake timeouts at 0 to 5 cycles, and
  the slice harnesses and the slice reset checker name sequencer and
  clock-controller states by their codes. The gate-level testbench and the
  mutant proof wrappers repeat the port lists of the units they instantiate.
  The formal harnesses connect each unit once, in shared setup files, except
  the abort-bound harness, which wires the sequencer and guard as the slice
  does.
- In `random_traffic`, the timeout and recovery outcomes are checked against
  the specification's rules in the test itself, not through the scheduler
  model. A frozen partition's clock-gate window check rests during a warm
  reset, because the guard forces `cg_en` off inside an open window there.
- In the small build a window row of the shadow window RAM has 16 words, not
  32, so its flop array is 2,048 bits. The small build implements only 10
  words of a window, so 768 of those bits always hold 0, and both builds
  behave the same at the ports. The valid bits are kept only for the
  implemented words (19 large, 10 small).
- A snapshot waits to start while a window or table access of either master
  is waiting, so it can start a few cycles later than before the window RAM.
  The access waits for at most one snapshot.
- The APB agent accepts any wait up to the snapshot hold-off bound on a
  window or table address, because it cannot see whether a snapshot runs.
  Exact wait counts for those addresses are checked only where a test knows
  that no snapshot runs (the `access_window_*` tests).
- In the large build, `access_window_reset_values` and
  `access_window_warm_reset` read every window word of one partition and one
  chain-mask word of every partition over the TAP, not every word, because a
  TAP read costs about 1,400 cycles. The small build reads them all.
- The run-end count of the safety-manager agent allows more than one end
  where requests cannot be told apart at the ports: `sm_test_req` held
  high, merged requests, TAP commands and periodic-timer requests. A
  duplicate end there shows only where the test itself counts its ends. It
  takes an ABORTED end after a release as the run's own only provisionally,
  because the cancellation of the request behind the run may come first,
  and when a BUDGET end follows it, it accepts the run's report with either
  code. After a warm reset the same holds for a BUDGET end, and a recovery's
  RECOVERED, RESET_TIMEOUT or ACK_STUCK end that follows settles it.
- The top-level run-end sweeps meet PASS, FAIL, ABORTED and BUDGET ends of
  the sequencer only in the release wait, so their recovery and drop
  outcomes are shown by the RESET_TIMEOUT and QUIESCE_TIMEOUT sweeps,
  `reset_warm_pulses` and the slice sweep `reset_end_sweep`.
  `reset_end_once_cancels` sweeps the scheduler's cancels and budget
  refusals and both ACK_STUCK ends. It places its requests and aborts no
  later than edge 6 + `FABRIC_STAGES` of a warm reset, so a request or abort taken just after
  a short pulse is met only by `reset_warm_pulses` and
  `reset_warm_sm_edges`, and its cancels come from `sm_abort` only.
- The scheduler model merges states whose refusal or cancel windows differ
  only in age, keeping the youngest. Its cap of 8,192 states held with a
  peak of 3,216 on the large build's seed 5, measured on seeds 1 to 6 of
  the large build and 1 and 2 of the small, not shown for every seed.
- `scripts/mutants.py` (383 lines, with its `draw` verb) and
  `scripts/coverage_report.py` (318 lines) are still longer than a short
  script that calls the tools.
- In `dr09_boundaries`, a partition whose intervals are too short to hide a
  table prefetch (7 and 9 cycles) loses up to 24 cycles (small) and 26
  (large) at a boundary while sixteen slices prefetch together. The
  specification sets no limit for loads that short, so the figure is printed
  and not checked.
- The reference model cannot predict the outcome of an unmasked X. The X
  tests check the design's compare against signatures computed from the
  responses actually seen.
- The top-level builds record no expression coverage, which was two thirds
  of the coverage cost, so expression figures come from the unit and slice
  tests only.
- `blh_clk_ctrl.sv` is at about 600 lines of logic, the split guideline, and
  `dv/gls/blh_gls_tb.v` is about 1,200 lines in one file.
- Verilator's `unroll_disable` metacomment, placed on the generic partition
  model's domain loops, also kept the RTL's loops rolled in the same build,
  which put the package's functions under line coverage, so it is not used.
  The model's unrolled loops make most of the top level's generated C++.
- The specification gives no load timing at a boundary that follows an
  interval shorter than the table prefetch's arrival bound (27 cycles small,
  41 large), so the top-level tests check a run's exact load timing only up
  to the first such boundary, and after it only that no load starts early.
  `dr01_top` and `fault_intervals`, whose 13-cycle intervals lose 1 to 2
  cycles at each boundary, and many short-table runs of the large build are
  checked that way.
- A budget hold that comes while a load waits for its record stops the
  record stall count, and with a 1:2 or 1:4 domain the count resumes only
  at the next edge common to every domain, so each such hold can add up to
  three cycles to the wait. No test holds a run during a record wait.
- The exit timing of N + 1 cycles after `part_scan_en` falls is checked by
  the tests (`rerun_limit_exit` and `diag_rerun_limit_exit`), not by a checker
  assertion. A rerun stopped at its limit while `scan_en` is already low in
  a capture window has no test of its own.
- No checker asserts that every slice's first status after a warm reset
  reaches Access before the thaw. `reset_warm_faulted` at three reach
  stages and the reset controller's unit test are what show it.
- In `reset_warm_sm_inputs`, a request taken before the internal reset is
  always expected to end without `sm_done`, which holds because its CRC end
  comes later than edge 5 + `FABRIC_STAGES`. The test does not compare that
  end's cycle with the reset edge as the specification's rule would.
- From the RTL of this release, `make synth` passed on both builds, in 52.5
  minutes on a loaded machine, and `make gls-small` on the routed small
  build and `make gls-rtl-small` pass. Whole-build timing (`make timing`)
  was not run on it, so the synthesis and timing figures under Physical
  design are from the RTL before the reach stages.
- The specification says that bit 4 of `STATUS` reads 1 until a kept run
  end has been sent, but gives no cycle by which it reads 0 afterwards.
  `reset_kept_end_abort` checks 1 up to edge H' + 11, that the bit never
  comes back once clear, and 0 after the ends.
- `invariants_random` raises its abort in the cycle after it sees a launch,
  which usually reaches the clock controller after the capture, so it meets
  an abort between launch and capture in few runs (5 of 40 small seeds).
  `random_traffic` sets up no X source and writes no register from APB and
  TAP together. Those corner cases come from `random_traffic`,
  `abort_sweep`, `bist_x_source`, `ate_random` and `apb_tap_same_cycle`.
