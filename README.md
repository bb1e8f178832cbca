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

- APB4 register port and an IEEE 1149.1 TAP with a register-access data
  register, sharing one register file.
- Shadow configuration bank and interval tables, a snapshot per run with a
  CRC-32C check of the table, legality checks, a lock and a per-partition
  update bit.
- Run scheduler with safety-manager, software and timer requests, priorities
  and a shift-activity budget with holds, resumes and a hold limit.
- Partition sequencer with quiesce, clamp, scan entry, exit reset and
  release, a bounded abort path, timeouts on every handshake wait, a
  partition guard that survives a warm reset, and recovery.
- At-speed clock controller with a shift divider of 1 to 8, dead time, one
  to four capture pulses per domain, per-domain stagger and alignment of
  1:2 and 1:4 domains.
- 64-bit ring-generator PRPG with phase shifter, weighting and low-toggle hold
  fill, continuous-flow decompressor for ATE mode, X-tolerant XOR compactor
  with static and per-pattern masks, and a 64-bit MISR compared at every
  interval.
- Diagnosis reruns with per-pattern signatures, a fail log and fault reports
  to the safety manager.

`doc/interface.rst` specifies the ports, registers and protocols, and
`sw/blh_regs.h` is the register header. `doc/design_review.rst` lists the
review findings and the tests that cover them.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, build packages and `.f` file lists |
| `dv/` | Reference model, testbench models, unit and top-level tests |
| `doc/` | Interface specification and design review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | Register header |

## Running

The test command is:

```
make lint test elab mutants
```

`.ci/run` installs galois and kyupy into a virtual environment under `build/`
and runs that command. Every target ends with a line `N passed, N failed`.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build, with the checkers. Waivers and their reasons are in `rtl/lint_waivers.vlt` |
| `test` | The unit tests, the slice-level tests, the top-level tests on both builds, the galois and kyupy flows and the fault-coverage measurement |
| `elab` | Yosys reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the repository and run against its test |
| `synth` | The OpenROAD flow on ASAP7 up to synthesis (not part of the test command) |

A single test target runs alone, for example `make test-top TOP_TEST=bist_e2e
TOP_BUILDS=small` or `make -f dv/slice/slice.mk test-slice SLICE_TEST=ate_run`.
The rows of `dv/mutants/mutants.tsv` are deliberate test bugs. They are
applied only to copies under `build/`, never to the RTL.

## Measured results

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Overhead per BIST pattern beyond shift, divider 2, every domain 1:1 with launch and capture, dead time 1 each side, default stagger | at most 8 cycles | 4 cycles | 6 cycles | `make test-slice`, `make test-top` (`overhead`) |
| Abort to `clamp` and `reset_req` at the partition, from the slice's abort input, worst over every sequencer state | within 64 cycles of the abort input | 6 cycles | 7 cycles | `make test-slice` (`abort_states`) |
| Abort between launch and capture, from `sm_abort` to `clamp` and `reset_req` | within 64 cycles | 7 cycles | 8 cycles | `make test-top` (`invariants_random`) |
| Counted cost above the enforced budget | never | never seen | never seen | `make test-sched`, `make test-top` (assertion every cycle) |
| Stuck-at coverage of the sample partition, 4,096 patterns, test points on | 90% | 98.56% (64 chains of 8) | 98.53% (256 chains of 2) | `make fault-coverage` |
| Transition coverage, launch on capture, same patterns | 75% | 90.07% | 89.15% | `make fault-coverage` |
| PRPG and MISR polynomials primitive | | yes | yes | `make galois-check` |

Fault coverage counts every line of the synthesized netlist as a fault site,
uncollapsed, and the undetected faults are written to a list under
`build/sample/`. With the test points off, transition coverage of the small
sample is 55.45%, so the test points are what meet that target.

Timing was measured once on ASAP7 at the slow corner with ideal clocks, from
`make synth-small` and OpenSTA, outside the test command. The worst path then
was the table CRC in Access (-2280 ps against the 1667 ps period). The CRC and
the APB request decode were pipelined after that run, and Access alone in the
large build now shows +306 ps. A large-build slice synthesized alone showed
+804 ps register to register. The whole design has not been re-timed since
the fixes, and no layout was run.

## Known issues

- The fabric keeps ATE input beats that are still queued for a group when an
  ATE run is aborted, where the specification discards them, so the next ATE
  run of that group can start from stale beats. No test covers it.
- Eight rows of the mutant table survive their tests (M03, M12, M22, M23,
  M26, M27, M28, M29). Most change a reset value or a loop bound. None has a
  new test or an equivalence proof yet, so `make mutants` reports them as
  listed known survivors.
- 600 MHz is not shown for the whole design. In the one synthesis of the
  small build, before the Access fixes, the scheduler's running sum missed by
  242 ps in a flat netlist, and in the large build the clock controller,
  pattern sequencer and decompressor missed by 180, 140 and 133 ps. These
  paths passed with hierarchical synthesis in the small build, which the
  configuration now uses, but neither build has been re-timed after the
  fixes, and place and route has not been run.
- The sixteen-slice boundary-stall measurement of the design review (DR-09)
  is not run.
- The scheduler's random test keeps at most four partitions busy at once,
  because the reference model's set of states grows too large with more.
  Sixteen concurrent partitions are exercised only by directed cases and by
  the top-level `invariants_random` test.
- No slice-level test starts a run while its hold is already set, which the
  scheduler does for a run held during its snapshot.
- The reference model cannot predict the outcome of an unmasked X. The X tests
  check the design's compare against signatures computed from the responses
  actually seen.
- The APB and TAP same-cycle write is pinned to the same cycle only in the
  Access unit test, which uses an internal probe to time it. The top-level
  test can show the switch-over from the ports but not the exact cycle.
- `lint`, `test` and `elab` together take about 23 minutes in `.ci/run`,
  against the 10 minutes aimed at. `make test` takes 20 minutes, of which
  `test-top` takes 6 and `test-slice-units` 5.5, running one target at a
  time.
- `blh_clk_ctrl.sv` has about 640 lines of logic, past the 600-line split
  guideline.
- The line and branch coverage and the formal proofs of the later CI stage
  are not built yet.
