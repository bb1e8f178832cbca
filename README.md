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
  1:2 and 1:4 domains. Scan-enable changes are issued ahead of a scan-enable
  pipeline of 0 to 3 flops inside the partition, set per partition, so the
  scan cells see the specified timing at every depth.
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

`.ci/run` installs galois and kyupy into a virtual environment under `build/`,
installs OpenOCD, Icarus Verilog and other Debian packages that are missing,
and runs that command. `make test` runs up to four targets at once. On
eight cores `.ci/run` took about 22 minutes: `lint` 20 s, `test` 708 s,
`elab` 108 s and `mutants` 460 s. Every target ends with a line `N passed, N failed`.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build, with the checkers. Waivers and their reasons are in `rtl/lint_waivers.vlt` |
| `test` | The unit tests, the slice-level tests, the top-level tests on both builds, the galois and kyupy flows and the fault-coverage measurement |
| `elab` | Yosys reads each build and rejects latches, combinational loops, undriven and multiply driven nets |
| `mutants` | The one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the repository and run against its test, or proved equivalent with eqy where its test column names an `eqy` configuration |
| `synth` | The OpenROAD flow on ASAP7 up to synthesis (not part of the test command) |
| `timing` | OpenSTA on the synthesized netlists at the WC and BC corners, summarized per unit by `scripts/timing_report.py` (not part of the test command) |

A single test target runs alone, for example `make test-top TOP_TEST=bist_e2e
TOP_BUILDS=small` or `make -f dv/slice/slice.mk test-slice SLICE_TEST=ate_run`.
The rows of `dv/mutants/mutants.tsv` are deliberate test bugs. They are
applied only to copies under `build/`, never to the RTL.

## Measured results

| Figure | Target | Small build | Large build | Measured by |
|---|---|---|---|---|
| Overhead per BIST pattern beyond shift, divider 2, every domain 1:1 with launch and capture, dead time 1 each side, default stagger, at the scan cells | at most 8 cycles | 4 cycles at scan-enable depths 0 to 3 | 6 cycles at depths 0 to 3 | `make test-slice` (`depth_overhead`), `make test-top` (`overhead`, `depth_overhead`) |
| Abort to `clamp` and `reset_req` at the partition, from the slice's abort input, worst over every sequencer state | within 64 cycles of the abort input | 6 cycles | 7 cycles | `make test-slice` (`abort_states`) |
| Abort between launch and capture, from `sm_abort` to `clamp` and `reset_req` | within 64 cycles | 7 cycles | 8 cycles | `make test-top` (`invariants_random`) |
| The same at scan-enable depth 3 | within 64 cycles | 10 cycles | 11 cycles | `make test-top` (`depth_abort`) |
| Abort to `clamp` and `reset_req` under random traffic, worst seen | within 64 cycles | | 12 cycles (seed 3) | `make test-top` (`random_traffic_s3`) |
| Cycles lost at interval boundaries, sixteen slices with one-pattern and two-pattern intervals while another partition is admitted | none when the entry has arrived and the load is long enough | 0 | 0 | `make test-top` (`dr09_boundaries`) |
| Counted cost above the enforced budget | never | never seen | never seen | `make test-sched`, `make test-top` (assertion every cycle) |
| Stuck-at coverage of the sample partition, 4,096 patterns, test points on | 90% | 98.56% (64 chains of 8) | 98.53% (256 chains of 2) | `make fault-coverage` |
| Transition coverage, launch on capture, same patterns | 75% | 90.07% | 89.15% | `make fault-coverage` |
| PRPG and MISR polynomials primitive | | yes | yes | `make galois-check` |

Fault coverage counts every line of the synthesized netlist as a fault site,
uncollapsed, and the undetected faults are written to a list under
`build/sample/`. With the test points off, transition coverage of the small
sample is 55.45%, so the test points are what meet that target.

Timing was measured on ASAP7 from `make synth` and `make timing`, outside
the test command, with ideal clocks and no wire load, so the slack after
placement will be lower. No layout was run.

| Build | Cells | Worst setup, WC | Worst hold, WC | Worst setup, BC | Worst hold, BC |
|---|---|---|---|---|---|
| Small | 114,378 | +376 ps | +48 ps | +905 ps | -1.6 ps |
| Large | 637,035 | +193 ps | +48 ps | +819 ps | -1.6 ps |

The only negative slack is hold at the write-data pins of the active table
RAM macro, driven straight from a snapshot flop. The closest setup path in
the large build carries the rerun limit from the fabric's last stage, through
a fanout of 46 to every slice, into the pattern sequencer's compare.

## Known issues

- Hold at the fast corner misses by 1.6 ps at the write-data pins of the
  active table RAM macro in both builds (`make timing`), because a snapshot
  flop drives the macro directly and the macro asks for 50 ps of hold. The
  flow's hold repair after clock-tree synthesis is expected to fix it, but no
  layout has been run, so neither that nor the setup margin after placement
  is shown.
- The rerun limit reaches every slice from the fabric's last stage through a
  fanout of 46 and on through three slice units in one cycle (+193 ps before
  placement, the closest setup path of the large build). A register per slice
  would make it safe for a slice-by-slice layout, and none is there yet.
- Row M27 of the mutant table survives and is waived. Its reset value of 1
  on the PRPG's stage-1 step flag only lets the hold register load the ring
  generator in the first cycle after reset, when both still hold 0. eqy
  cannot prove it, because its partition leaves the ring-generator register
  free. Rows whose test column reads `eqy` are proved equivalent
  (`make mutant-proofs`, also run by `make mutants`). The proof of M03 covers
  the small build, which is what its row tests; in the large build with one
  or two groups owned the mutant would inject a channel outside the owned
  width.
- In `dr09_boundaries`, a partition whose intervals are too short to hide a
  table prefetch (7 and 9 cycles) loses up to 20 cycles (small) and 33
  (large) at a boundary while sixteen slices prefetch together. The
  specification sets no limit for loads that short, so the figure is printed
  and not checked. Every slice with longer intervals loses none.
- `random_traffic` has no warm reset, power-on reset or timeout phase. Those
  are covered by the directed reset tests, not under random traffic. It
  allows a shift pulse up to 7 cycles after an abort input, so that an open
  1:4 window can complete.
- No slice-level test starts a run while its hold is already set, which the
  scheduler does for a run held during its snapshot.
- The reference model cannot predict the outcome of an unmasked X. The X tests
  check the design's compare against signatures computed from the responses
  actually seen.
- The APB and TAP same-cycle write is pinned to the same cycle only in the
  Access unit test, which uses an internal probe to time it. The top-level
  `tap_regs` test shows the switch-over from the ports but not the exact
  cycle, and in the large build it skips that sweep to stay within its time.
- `tap_openocd` takes about 10 minutes in the large build, most of it in its
  stopped-`tck` accesses, which makes it the longest single test.
- The clock controller's sample strobes to the compactor are still separate
  signals rather than one struct, because a bound checker names two of them.
- `blh_scheduler.sv` has 614 lines of logic and `blh_clk_ctrl.sv` 600, at the
  600-line split guideline.
- The line and branch coverage and the formal proofs of the later CI stage
  are not built yet.
