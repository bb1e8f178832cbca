Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete
failing case. The table gives the fix now in the design and the test or run
that covers it. A second review of the plan added the cases R-01 to R-04,
the review of the pipelined scan enable added DR-13 and DR-14, the review
of the physical implementation added DR-15 to DR-19, the review of the
shadow window RAM added DR-20 and DR-21, and the review of the hardened
small build added DR-22 to DR-26.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - Unloads overlap the next load, yet interval k was compared right after
       its own last capture. Its last response was charged to interval k+1,
       the run's last response was never checked, and rerun records were one
       pattern late.
     - High
     - Interval k is compared once the unload overlapped with interval k+1's
       first load has reached the MISR, and the last interval after the
       flush. The reseed loads the hold register too. A rerun keeps the MISR
       off for its first unload and ends with its own flush.
     - Slice test ``dr01_defect`` and top-level tests ``dr01_top`` and ``diag_rerun`` in both builds (``make test-slice``, ``make test-top``). ``diag_rerun`` reads every interval and pattern record back, including a defect seen only by the run's last pattern.
   * - DR-02
     - Budget 8, one run of cost 6, software writes 4. The run is held for
       ever and blocks every later admission.
     - High
     - A held run whose cost alone exceeds the budget, or that stays held
       past the hold limit, ends through the abort exit with BUDGET.
     - Directed budget-below-cost and hold-limit cases in ``make test-sched``. Budget written below a running partition's cost, and holds that reach the hold limit, in ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8).
   * - DR-03
     - Budget 10, runs A and B of cost 5 and C of cost 4 pending. Software
       writes 6 and B is held. B stopped counting at once but kept shifting,
       so C was admitted and real activity reached 14.
     - High
     - A held run counts until its slice reports that it has stopped.
       Nothing is admitted or resumed while a decrease is pending.
     - The DR-03 case and random budget writes in ``make test-sched``, with the budget invariant asserted every cycle in the scheduler checker. Random budget writes under concurrent runs, decreases timed onto reseed boundaries, and the shift activity at the partition ports checked against the budget every cycle, in ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8).
   * - DR-04
     - The 8-cycle overhead held only for one 1:1 domain. Four 1:1 domains
       captured in sequence cost 11 cycles.
     - High
     - Per-domain stagger offsets with overlapping pulse trains, each
       domain's first pulse on its own rising edge.
     - ``overhead`` in ``make test-slice`` and ``make test-top``, both builds, failing above 8 cycles.
   * - DR-05
     - A warm reset returned ``scan_en`` and ``cg_en`` to mission values, so a
       partition in mid-shift ran free on scan state. A warm reset during the
       reset handshake raised a request whose acknowledge was still high.
     - High
     - Every partition-facing output sits in the ``por_n`` guard. A warm
       reset freezes it and forces ``cg_en`` off for an out-of-service
       partition whose clamp is high. Recovery resumes the handshakes from the frozen state.
     - ``warm_reset_states`` in ``make test-slice`` (every sequencer state and handshake phase) and the warm-reset sweep of ``make test-part-seq``. At the top level in both builds, ``reset_warm`` asserts ``rst_n`` with partitions in the capture window, mid-shift, the quiesce wait, recovery, a diagnosis rerun and the ``reset_done`` fall, while APB and TAP are busy. ``reset_warm_short``, ``reset_warm_snapshot``, ``reset_por`` and ``reset_trst`` cover a one-cycle ``rst_n``, ``rst_n`` during a snapshot, and each other reset alone. ``reset_warm_done`` asserts ``rst_n`` at every cycle from 20 before to 3 after a run's ``sm_done`` and checks that the run ends exactly once, with its own result or with RECOVERED. ``reset_end_sweep`` in ``make test-slice`` (both builds) asserts the internal reset at every cycle from a round trip before to a round trip plus eight after a run end leaves the sequencer, for every end the slice gives, with a one-cycle and a five-cycle reset, and checks that the end reaches ``sm_done`` exactly once or is dropped as the specification gives. ``reset_end_once`` and ``reset_end_once_faults`` in ``make test-top`` (both builds) do the same at the top level for PASS, FAIL, ABORTED, BUDGET, QUIESCE_TIMEOUT, RESET_TIMEOUT, RECOVERED, CRC and CONFIG ends, with a one-cycle and a twelve-cycle ``rst_n``. They place the internal reset from a port event of a reference run and the latency L from the sequencer to ``sm_done``, and check each end's one outcome, its ``sm_done`` cycle, its fault report and ``RESULT``. ``reset_warm_sm_edges`` in ``make test-top`` (both builds) raises ``sm_abort`` of a partition in mid-shift, and ``sm_test_req`` of an idle one, at each edge from three before to six after the fall and the rise of ``rst_n``, and places a request whose scheduler end falls at the last edge before the internal reset and at the first in it. It checks the one outcome that the specification gives, the fault report and the wait states of an APB access in the first cycle after the reset. It also cancels a request that waits behind a recovery with an abort in the recovery's release wait. ``reset_kept_end_abort`` in ``make test-top`` (both builds) keeps a passing or failing run's end in its release wait with a one-cycle and a twelve-cycle ``rst_n``, and raises ``sm_abort``, or sets up a ``CMD_ABORT`` write, at each edge from the first of the reset until eight after the kept end's ``sm_done``, with and without a request pending behind it. It checks every ``sm_done``, fault report and ``STATUS`` bit 4 against the reference model. In every top-level test the safety-manager agent counts each ``sm_done`` and fault report against the requests and runs open for its partition, and fails on a second end or report, on a run or required report that never comes, and on a result code that the specification does not give. ``random_traffic`` (both builds, seeds 1 to 4 and 8) asserts ``rst_n``, ``por_n`` and ``trst_n`` once each, alone, at a random moment of its traffic, reads over APB and TAP in the first cycle after each release, and follows every partition out of service to its RECOVERED end and report.
   * - DR-06
     - A reset-done timeout left a partition faulted, and a warm reset erased
       that. Recovery waited for ever, nothing reported it, and a new run was
       admitted to the recovering slice.
     - Medium
     - The faulted flag and code sit in the guard, recovery has the
       reset-done timeout, and the scheduler admits no run to a guarded,
       recovering or faulted slice. Recovery ends with a fault report.
     - Faulted partitions across a warm reset, recovery timeouts and recover commands in ``make test-part-seq``. Admission to a recovering or faulted slice is checked in ``make test-sched``. The top-level test ``reset_warm_faulted`` in both builds holds ``reset_done`` low until the reset timeout, asserts ``rst_n``, then requests the partition from the safety manager and checks that it stays faulted and is not admitted until ``CMD_RECOVER``. ``random_traffic`` withholds ``reset_done`` from a partition in mid-traffic, checks that it is held faulted, recovers it with ``CMD_RECOVER`` and runs it again.
   * - DR-07
     - Every ATE run hung at the final flush, which waited for input data,
       and the last unload had no mask.
     - Medium
     - The stream ends with the final mask words only, and the flush waits
       for output room alone.
     - ``ate_run`` in ``make test-slice`` and ``make test-top``, both builds, every output word checked including the final unload. In ``make test-top`` on both builds, ``ate_groups`` runs on 1, 2 and 4 owned groups (one in the small build) with the lanes folded to the owned width, ``ate_random`` adds random valid and ready with long stalls and X sources masked and unmasked, ``ate_abort`` runs the same groups again after an abort with input beats queued, and ``ate_concurrent`` runs two ATE partitions beside BIST runs with refused owner writes and requests.
   * - DR-08
     - With the fault-report stream stalled, a second failure of one
       partition overwrote or dropped the first report.
     - Medium
     - A partition whose previous report has not been taken is neither
       admitted again nor recovered.
     - Fault ready held low over repeated failing runs in ``make test-sched``, which also places a recover command at every cycle around a faulted end kept through a warm reset and checks that no recover goes out before that end's report has been taken. Also in ``make test-diag`` and the top-level test ``diag_multi``, which also holds it low in stretches while every partition fails. ``make test-diag`` also holds it low across a warm reset and checks that every report waiting at the reset arrives once afterwards. Fault ready held low for random stretches while failing, aborted and refused runs end, with every report matched once, in ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8).
   * - DR-09
     - Sixteen slices with short intervals each needed three table reads per
       interval through one port and stalled about 27 cycles per boundary.
     - Medium
     - The active table returns a whole entry per read, a snapshot writes one
       entry per cycle, and each slice prefetches one interval ahead.
     - Prefetch waits behind a snapshot are measured in ``make test-access`` (at most one snapshot). The top-level test ``dr09_boundaries`` runs every slice of each build in short intervals (one or two patterns of length 20, then 24 patterns of length 1 with no dead time) while partition 0 is admitted again and again, and prints the cycles each slice loses at its boundaries. Every slice whose interval outlasts the prefetch bound lost no cycle, as the test requires. Partition 0, whose intervals of 7 (small) and 9 (large) cycles are too short to hide a prefetch, lost at most 22 (small) and 17 (large) cycles.
   * - DR-10
     - A diagnosis rerun logged thousands of records into a small FIFO and
       dropped them after the stall limit, often the failing one.
     - Medium
     - One rerun at a time. A rerun stalls without dropping, up to a rerun
       time limit that ends it with an overflow status.
     - Reruns at the rerun limit in ``make test-diag`` and in the slice unit tests (``make test-slice-units``). At the top level ``diag_log_full`` drains a full log slowly during a rerun, lets a rerun reach the limit and aborts one while it waits, and ``diag_multi`` checks that reruns of several partitions never overlap.
   * - DR-11
     - APB staged the low half of one table word, TAP wrote the high half of
       another, and TAP's commit took APB's staged half.
     - Medium-low
     - Each master has its own staging register tagged with the entry
       address. A mismatched commit is refused.
     - Interleaved and same-cycle part writes from both masters and a refused mismatched commit in ``make test-access``. At the top level ``tap_regs`` sweeps the APB part writes against the TAP's in both builds.
   * - DR-12
     - The abort bound was stated for every out-of-service state, but after
       ``reset_req`` fell it could not be raised again until the partition
       lowered ``reset_done``.
     - Low
     - The 64-cycle bound runs from the quiesce acknowledge until
       ``reset_done`` rises. Before it an abort withdraws ``quiesce_req``.
       After it the release completes.
     - ``abort_states`` in ``make test-slice`` (every state, including between launch and capture, cycles measured) and the abort sweep of ``make test-part-seq``. Aborts from both sources while pending, in the request cycle, in the quiesce wait, in shift, after a capture pulse, in the reset handshake and in release, with the bound measured from shift and capture, in ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8).
   * - R-01
     - ``rst_n`` falls just before a ``clk`` edge. The sequencers clear
       asynchronously while the guard samples them, so a clamp can drop on
       scan state or a neighbour's ``cg_en`` can go metastable.
     - High
     - The assertion of ``rst_n`` is synchronized, the guard freezes first,
       and the internal warm reset asserts two cycles later from a flop. The
       guard thaws four cycles after the internal reset lifts.
     - ``blh_reset_ctrl_tb`` in ``make test-common`` (``rst_n`` at random phases) and the warm-reset sweep of ``make test-part-seq``, which uses the real reset sequencer.
   * - R-02
     - ``por_n`` alone returns a partition in mid-shift to mission values
       with scan state and no reset.
     - High
     - Integration rule in the specification: ``por_n`` also resets every
       partition while asserted. The testbench partitions follow it.
     - A power-on reset in mid-run in ``make test-part-seq``. The testbench partitions reset while ``por_n`` is low.
   * - R-03
     - The timer admits a partition while software is half-way through
       rewriting its chain mask. The run uses a mix of old and new words and
       reports a false failure.
     - Medium
     - ``UPDATE_MASK`` (writable after lock) makes the scheduler pass over a
       partition while software rewrites it. A snapshot that has begun holds
       off the writes until it ends.
     - The update-mask case in ``make test-sched``. Rewrites of running and pending partitions under ``UPDATE_MASK`` with the periodic timer running, and of running partitions without it, each run checked against the version it snapshotted, in ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8).
   * - R-04
     - ``reset_done`` or ``quiesce_ack`` stays high after its request falls.
       The run never ends and its cost stays counted.
     - Medium
     - Every wait of the sequencer has a timeout, including the wait for an
       acknowledge to be low before a request rises. Expiry reports a fault,
       releases the cost and keeps an out-of-service partition clamped.
     - Every row of the timeout table in ``make test-part-seq`` and ``timeouts`` in ``make test-slice``. ``random_traffic`` in ``make test-top`` (both builds, seeds 1 to 4 and 8) withholds ``quiesce_ack`` and ``reset_done`` from one partition at a time under traffic and checks the skip, the faulted hold, the recovery and the run after each.
   * - DR-13
     - Depth 3, a partition in mid-shift. ``rst_n`` clears the run registers,
       so recovery reads a depth of 0, drops ``scan_en`` and raises
       ``reset_req`` two cycles later while the scan cells still see 1. Once
       the exit restores the domain clocks, edges land on a moving scan
       enable.
     - Medium
     - Recovery, and an abort during recovery, always waits the largest
       depth (3 cycles) after its own ``scan_en`` drop before it raises
       ``reset_req``.
     - Slice tests ``depth_warm_reset`` (mid-shift, launch and dead time, and
       an abort in recovery) and top-level test ``depth_warm_reset``, with the
       invariant checker watching the scan cells.
   * - DR-14
     - Depth 3, ``por_n`` alone while a partition shifts. The guard returns
       to mission values at once, and the pipeline still carries ``scan_en``
       = 1 for 3 cycles while every domain clock runs.
     - Low
     - The pipeline flops are reset with the partition, and the integration
       rule makes ``por_n`` reset every partition while it is asserted. The
       testbench partitions follow the rule.
     - Slice test ``depth_por`` and top-level test ``depth_por``, which check
       the scan cells in every cycle of ``por_n`` and run again at depth 3
       afterwards.
   * - DR-15
     - A partition is in mid-shift when ``rst_n`` falls. Inside a hardened
       slice the warm reset and the guard freeze reach the flops through
       separate trees and a new boundary flop, so the guard can sample
       cleared sequencer outputs (``clamp`` 0, ``cg_en`` all ones) before it
       freezes.
     - Medium
     - Each slice synchronizes ``por_n`` and the warm reset itself. The
       freeze lead (2 cycles) and thaw trail (4 cycles) are constants in
       ``blh_pkg`` counted at the slice's flops, after the boundary flop on
       the freeze and the slice's own synchronizer on the release.
     - The bound checker ``blh_slice_reset_chk`` asserts in every test that
       the guard is frozen whenever a slice flop is in warm reset, and both
       margins. Top-level ``reset_warm`` and ``reset_warm_short`` in both
       builds (``make test-top``). The ``part_release`` proof asserts the
       margins at the slice flops and fails with either margin one cycle
       short (``make formal``). The gate-level run of ``reset_warm_short``
       passes on the synthesized small netlist (``make gls-synth-small``)
       on the synthesized small top with its routed slice macros, and on
       the routed small top (``make gls-small``). ``reset_warm_pulses``
       in ``make test-top`` (both builds) gives ``rst_n`` pulses of 1, 2, 3,
       5 and 20 cycles with partitions mid-shift, in a reset wait and in a
       quiesce wait while APB and TAP are busy. It times the thaw by an APB
       read held from the first frozen cycle, and reads over APB with exact
       wait states in the first cycle after the thaw.
   * - DR-16
     - Boundary flops add two cycles to every round trip. After ``rst_n``, a
       safety-manager request in the first cycle after the release reaches a
       recovering partition whose status stages reset to idle, so it is
       admitted and its snapshot lands during the recovery. A budget lowered,
       raised and lowered again within one round trip reads a stale stopped
       flag and admits a run while a held one still shifts.
     - High
     - One round-trip constant, ``FABRIC_ROUND_TRIP`` in ``blh_pkg``, from
       which the phase lead, the settle windows, the credits and the skid
       depths are derived. Guarded and recovering reset to their safe value
       in every fabric and boundary stage.
     - ``dr16_recover_admit`` and ``dr16_budget_spacing`` in
       ``make test-top``, both builds. The first requests a partition in mid-recovery
       from the safety manager in the first cycle after ``rst_n`` rises, for
       one cycle and held over two round trips, and for one cycle at points up
       to a round trip after the internal reset lifts. It reads ``STATUS`` and
       ``RUNNING`` back to back with exact wait states during the recovery, so
       an admission or a snapshot shows, holds the recovery's report back, and
       then checks the run against the model. The second lowers, raises and
       lowers the budget with the writes one to two round trips apart, from a
       settled hold and as one chain, with a request arriving with the last
       write. It checks the shift activity at the partition ports against the
       budget every cycle, and that every ``COUNTED`` read includes each run
       that kept shifting across it. ``reset_warm_pulses`` raises a
       safety-manager request at the last edge before the internal reset
       lifts, which must be lost, and one in the first cycle after the thaw,
       which must end once, for pulses of 1 to 20 cycles.
   * - DR-17
     - Large central blocks are cut by size. A path from the fabric's
       prefetch arbiter into the active table's address mux takes 1.1 ns in
       each block's budget, 2.2 ns joined, while both blocks report clean.
     - Medium
     - Blocks are cut only where both sides of the cut are flops.
     - ``scripts/pnr_report.py`` checks from each large central block's
       netlist that every port between blocks reaches or leaves a flop
       through buffers only (``make synth-central-large`` on the synthesized
       netlists, ``make pnr-report`` on the routed ones). Every unit port
       between central units is now registered on both sides, and the
       synthesized scheduler, Diag, fabric and Access blocks pass. With its
       windows in the shadow window RAM, Access has 18,113 cells, under the
       50,000-cell limit. No large block has been laid out.
   * - DR-18
     - The slice was closed with one external budget and no minimum delay.
       Fabric-to-slice paths of 0.1 ns meet a capture clock delayed by the
       macro's own tree and fail hold at assembly.
     - Medium
     - Every block port has a maximum delay of a third of the period,
       measured from the clock's arrival at a flop of the block, so that it
       follows the block's clock insertion at each corner. The minimum
       delays close each join at zero hold slack on both sides. An output
       changes no earlier than a flop's shortest clock-to-output (30 ps)
       after the block's clock, and an input is taken to change no earlier
       than that less the largest skew between two blocks' trees (10 ps).
       Hold repair adds 20 ps of margin on top (``syn/ports.tcl``).
     - Hold slack at WC and BC of each routed block (``make pnr-report``).
       Both slices and the large scheduler, Access and Diag blocks meet
       hold at both corners with this budget. The large fabric block and
       the small top, which times the joins with the macros, have not been
       routed.
   * - DR-19
     - Only ``clk`` was named as the closing clock. A block whose SDC lacks
       ``tck`` builds no TCK tree, and the TAP shift registers and the
       falling-edge TDO launch are untimed, yet report zero violations.
     - Medium
     - ``clk`` closes at 600 MHz and ``tck`` at 50 MHz in every block that
       holds Access. The TAP stays in one block with the ``clk`` half of its
       handshake, whose bundled data has a one-period maximum delay.
     - ``scripts/pnr_report.py`` fails when a block holding Access reports
       no ``tck`` slack (``make pnr-report``). No block holding Access has
       been laid out yet.
   * - DR-20
     - A partial-strobe write to a chain-mask word, with ``rst_n`` asserting
       during its read-modify-write. Flops cleared the window at reset, but
       the RAM keeps a torn or stale word, and after ``por_n`` random bits.
       The next snapshot sends the word unchecked, because the CRC covers
       only the table, and the run fails with no visible cause.
     - Medium
     - A valid bit per window word in flops, cleared by both resets and set
       by a write, gives every read path (APB, TAP, snapshot and the read of
       a read-modify-write) the word's reset value until it is written. The
       window port takes no new access from the guard freeze on, so no write
       is in progress when the internal reset asserts.
     - Top-level tests ``access_window_warm_reset`` and
       ``access_window_reset_values`` in both builds, with
       ``access_window_same_cycle``, ``access_window_rmw_snapshot``,
       ``access_window_midrun`` and ``access_window_lock_rmw`` for the other
       meetings on the window port. The Access unit test writes with partial
       strobes across both resets and the freeze, and the Access checker
       compares every window read with a mirror of the written words
       (``make test-access``).
   * - DR-21
     - The plan sized central blocks up to 50,000 cells, above the
       requirements' 40,000-cell line for routing a block whole.
     - Low
     - None. The 40,000-cell line decides that the large build is laid out
       unit by unit, and a unit is the finest cut. Each unit block must route
       whole within the machine's memory, which the 50,000-cell limit
       reflects, and the README lists each block with its cell count.
     - ``make synth-central-large`` prints each block's cells against the
       limit.
   * - DR-22
     - A join's whole hold margin was left to the parent. The large assembly
       is never routed, so nothing repairs it there, and in the small
       assembly the flow's hold-buffer limit stops repair near 200 buffers
       against more than 2,000 joins, so BC hold stays violated.
     - High
     - The minimum port delay is the driving flop's clock-to-output at the
       fast corner less a stated skew allowance between two blocks' trees,
       and half of a join's margin is repaired in each block at its ports.
       The assembly repairs only what its own wires add, with a buffer limit
       above its join count.
     - Hold slack at WC and BC of every block at its ports and of every join
       in the routed small assembly (``make pnr-report``). Not yet run: the
       release layouts have not been made from this RTL.
   * - DR-23
     - Block timing abstracts were written at the slow corner only, so the
       assembly's BC hold check and its clock tree balance used WC insertion
       delays, and skew at the joins opened unseen at BC.
     - High
     - Each block's abstract is written at both corners, and the assembly is
       timed, repaired and balanced at each corner with that corner's
       abstract.
     - The assembly's BC report reads the BC abstracts, and ``make
       pnr-report`` names the abstract of each corner. Not yet run.
   * - DR-24
     - Two central blocks routed side by side pass 24 GB, or the whole small
       chain runs past a working day's window, so it never completes.
     - High
     - Blocks run one at a time unless their measured peaks fit together, a
       small central block is at most 25,000 cells, and the run order follows
       measured wall time and peak memory.
     - The README gives each run's wall time and peak memory and the whole
       chain's time. Not yet run.
   * - DR-25
     - The guard freeze reached a distant slice on a plain parent wire into
       one boundary flop. At WC the slice takes the freeze an edge late, the
       core reset has already cleared the sequencer, and the guard loads
       ``clamp`` 0 and every clock gate on onto a partition holding scan
       state.
     - Medium
     - The freeze travels through the same reach stages as the fabric's
       control, every stage resetting to frozen, and the reset controller's
       lead before the core reset and its thaw after release follow the
       stage count. Access takes the freeze through as many stages, so its
       window RAM port has the same lead, and its checker asserts that no
       window access is in flight when the core reset reaches it.
     - The warm-reset tests at the top level in both builds, and
       ``depth_warm_reset``, ``reset_end_once`` and ``dr16_recover_admit`` in
       the small build at three reach stages, with the slice reset checker
       (the guard is frozen whenever a slice flop is in warm reset) and the
       Access window-port assertion on in every top-level test (``make
       test-top``). The mutant table has rows for a freeze stage's reset
       value and a stage dropped from the freeze path (``make mutants``).
   * - DR-26
     - The large fabric was one macro holding every stage, and a slice beside
       a distant partition got a single wire of a third of a period. It
       misses setup in the SoC, and flops added outside the fabric would
       break the round trip from which credits, skid depths, settle windows
       and the phase lead derive.
     - Medium
     - The per-slice stages are reach stages in a small module
       (``blh_reach_stage``) that the parent places along each route, the same
       count for every slice. Any count of one or more is legal, and every
       window is derived from ``FABRIC_ROUND_TRIP``.
     - The top-level group at three reach stages in the small build:
       ``bist_e2e``, ``ate_run``, ``depth_warm_reset``, ``reset_end_once``,
       ``budget_held``, ``dr16_recover_admit`` and ``random_traffic_s1``
       (``make test``).
