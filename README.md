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

`.ci/run` installs the Python packages it needs and runs that command.

## Measured results

## Known issues
