Formal proofs
=============

The partition-safety invariants are proved with SymbiYosys on the same RTL
files that the builds compile, read through Yosys's ``read_slang``. Each
proof is a small harness module under ``dv/formal/<harness>/`` that drives
the unit from free inputs, keeps its own auxiliary state (counters, a copy of
the handshake seen at the ports) and checks immediate assertions. Every
property also exists as a concurrent assertion in a bound checker under
``rtl/chk``, so Verilator checks it in every simulation as well. The drain
property is the exception. Its checker is bound in the slice testbench only.

Formal build
------------

The harnesses compile ``dv/formal/blh_build_pkg_formal.sv`` in place of a
build package. It keeps the structure of the small build at the smallest
sizes that every unit accepts.

======================== ======= ============================================
Parameter                Value   Reason
======================== ======= ============================================
``NUM_PARTITIONS``       2       One partition under proof and one other
``NUM_CHAINS``           32      Access needs one whole chain-mask word
``MAX_CHAIN_LEN``        4       Below 4, Verilator lint reports an unused
                                 bit in the decompressor
``NUM_DOMAINS``          2       Ratioed domains and stagger stay exercised
``NUM_CHANNELS``         8       One ATE channel group
``FABRIC_STAGES``        1       As in the small build
======================== ======= ============================================

The slice alone also elaborates with 8 chains, but one package serves every
harness. The ``pat_drain`` harness also has a ``prove_small`` task that
reads the small build's package instead, and the ``part_release`` harness
``prove_s2`` and ``prove_s3`` tasks that set 2 and 3 reach stages through
``BLH_FABRIC_STAGES``, as the build packages allow. The slice is instantiated only in
``dv/formal/blh_formal_slice.sv``, which connects it as ``blh_lbist`` does.
The warm reset sequencer ``blh_reset_ctrl`` takes its freeze lead and trail
from ``blh_pkg`` and drives the slice's ``rst_n`` directly. Its freeze
reaches the slice through one ``blh_reach_stage``, whose freeze stages reset
on the central units' ``core_por_n`` as at the top level. ``phase_ref``
passes the fabric's port flop (``blh_pipe``, reset with the central units)
and the same reach stage, so the slice counts its phase from a reference
that is ``FABRIC_ONE_WAY`` cycles late, as in the builds. The slice takes
the other fabric buses as free inputs rather than from the reach stage,
which covers every value their stages could hold. The
harness chooses the partition index on ``top_slice_part_index``. A change to
the slice ports is made there once.

Setup that several harnesses share is kept under ``dv/formal/``. The free
inputs of a harness are its ports, so the slice and Access harnesses include
their common port lists inside their port declarations.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - File
     - Contents
     - Used by
   * - ``blh_formal_slice_inputs.svh``
     - Free inputs of the slice harnesses
     - part_isolation, part_release, abort_slice, pat_drain
   * - ``blh_formal_slice_common.svh``
     - Slice outputs, the partition index and the ``blh_formal_slice``
       instance
     - part_isolation, part_release, abort_slice, pat_drain
   * - ``blh_formal_warm_reset.svh``
     - ``blh_reset_ctrl`` with the top level's freeze margins, driving
       ``core_por_n`` for the reach stage
     - ``blh_formal_slice``, abort_bound
   * - ``blh_formal_power_on.svh``
     - ``por_n`` low in the first cycle
     - Slice harnesses, abort_bound
   * - ``blh_formal_power_held.svh``
     - ``por_n`` high after the first cycle
     - part_release, abort_slice, abort_bound, pat_drain
   * - ``blh_formal_reset_handshake.svh``
     - Partition side of the reset handshake
     - part_release, abort_slice, abort_bound
   * - ``blh_formal_abort_rules.svh``
     - Timeouts and the engine-stop count
     - abort_slice, abort_bound
   * - ``blh_formal_seq_states.svh``
     - Sequencer state codes
     - part_isolation, abort_slice, abort_bound
   * - ``blh_formal_phase_ref.svh``
     - Phase reference, one cycle in four
     - abort_slice, abort_bound, pat_drain
   * - ``blh_formal_access_inputs.svh``
     - Free inputs of the Access harnesses
     - apb, access_snapshot
   * - ``blh_formal_access_common.svh``
     - Access, the APB master rules and the table credits
     - apb, access_snapshot
   * - ``blh_formal_reset_ctrl.svh``
     - ``blh_reset_ctrl`` with the top level's freeze margins, driving
       ``core_por_n`` for the central units, and the freeze to Access
       through ``FABRIC_STAGES`` flops as at the top level
     - apb, access_snapshot, tap_bridge
   * - ``blh_formal_apb_master.sv``
     - APB4 master rules
     - apb, access_snapshot
   * - ``blh_formal_credits.sv``
     - Credit count and the rule to send only with a credit
     - apb, access_snapshot, fail_log, fabric_ate
   * - ``blh_formal_tracker.sv``
     - One entry followed through a queue, with the count ahead of it
     - fifo, fail_log
   * - ``blh_formal_reset_start.svh``
     - ``rst_n`` low in the first cycle
     - fifo, rr_arb, sched_budget, fail_log, fabric_ate
   * - ``blh_formal_watched.svh``
     - ``watched`` held for the whole trace
     - rr_arb, access_snapshot

Running the proofs
------------------

``make formal`` runs every task of every ``dv/formal/*/*.sby``, four at a
time, each in its own folder ``build/formal/<harness>/<task>``. It prints a
line as each task starts and ends, then one row per task with harness, mode,
depth, result and seconds, and a closing line ``N passed, N failed``.

======================== ============================================ ========
Variable                 Meaning                                      Default
======================== ============================================ ========
``FORMAL_HARNESS``       Folder name pattern of the harnesses to run  ``*``
``FORMAL_JOBS``          Tasks run at once                            4
``FORMAL_TIMEOUT``       Wall-clock limit per task, in seconds        900
``FORMAL_OUT``           Output folder                                ``build/formal``
======================== ============================================ ========

For example, ``make formal FORMAL_HARNESS=abort_bound`` runs one harness.
``scripts/formal.py`` judges each task from the ``status`` file that
SymbiYosys writes. Only PASS counts. FAIL, UNKNOWN, ERROR, TIMEOUT, a missing
or unparsed status and a run past the time limit fail the task. A cover task
passes only when its log reports every cover statement reached, and a
harness without a cover task fails. The depth column shows the induction
length of a k-induction proof and the trace length of a cover task. A PDR
proof has no depth and shows ``-``.

To add a harness, create ``dv/formal/<harness>/<harness>.sby`` with a
``prove`` (or ``bmc``) task and a ``cover`` task. List the files in its
``[files]`` section by their paths from the repository root, because
``make formal`` starts SymbiYosys there, and list the include files it uses
there too. A bounded task must give its depth in the ``.sby`` file and the
table below.

Results
-------

Every task passed in the last full run of ``make formal FORMAL_JOBS=2``
but ``abort_slice prove``. That run took 535 s of wall time and 16.2 minutes
of processor time while other jobs loaded the machine. ``abort_slice`` was
then run again alone with ``FORMAL_HARNESS=abort_slice``, after its kept-end
property was made to count a run started after the end left as a run of its
own, and passed. Its times below are from that run. The ``tap_bridge``
status properties were added after the full run, and both of its tasks
passed again alone (``FORMAL_HARNESS=tap_bridge``), the proof at depth 24 in
2 s and the cover task with all 4 covers reached in 5 s. The ``fabric_ate``
harness was added after the full run, and its four tasks passed in a run of
``make formal FORMAL_HARNESS=fabric_ate FORMAL_JOBS=2`` that took 69 s of
wall time.

================ =========== ===== ====== ========
Harness          Task        Depth Result Time
================ =========== ===== ====== ========
abort_bound      prove       -     PASS   13 s
abort_bound      cover       40    PASS   8 s
abort_slice      prove       -     PASS   61 s
abort_slice      cover       40    PASS   38 s
access_snapshot  prove       4     PASS   22 s
access_snapshot  cover       30    PASS   196 s
apb              prove       6     PASS   14 s
apb              cover       30    PASS   21 s
fabric_ate       prove       2     PASS   1 s
fabric_ate       prove_large 2     PASS   29 s
fabric_ate       cover       30    PASS   2 s
fabric_ate       cover_large 30    PASS   64 s
fail_log         prove       4     PASS   3 s
fail_log         cover       40    PASS   3 s
fifo             prove       3     PASS   1 s
fifo             cover       40    PASS   1 s
part_isolation   prove       20    PASS   8 s
part_isolation   cover       30    PASS   14 s
part_release     prove       -     PASS   9 s
part_release     prove_s2    -     PASS   10 s
part_release     prove_s3    -     PASS   10 s
part_release     cover       50    PASS   202 s
pat_drain        prove       -     PASS   12 s
pat_drain        prove_small -     PASS   10 s
pat_drain        cover       50    PASS   262 s
rr_arb           prove       2     PASS   1 s
rr_arb           cover       24    PASS   2 s
sched_budget     prove       6     PASS   58 s
sched_budget     cover       30    PASS   47 s
tap_bridge       prove       24    PASS   5 s
tap_bridge       cover       80    PASS   10 s
================ =========== ===== ====== ========

The properties of the partition harnesses are listed below. The central-unit
proofs follow in their own section.

.. list-table::
   :header-rows: 1
   :widths: 25 31 26 18

   * - Property
     - Unit and parameterization
     - Mode
     - Make target
   * - Partition isolation
     - ``blh_slice`` with ``blh_reset_ctrl`` and ``blh_reach_stage``, any
       constant partition index (one task), formal build
     - Proved, k-induction of length 20
     - ``make formal FORMAL_HARNESS=part_isolation``
   * - Return to mission mode, freeze margins at the slice flops
     - ``blh_slice`` with ``blh_reset_ctrl`` and ``blh_reach_stage``, any
       partition index, formal build with 1 reach stage (``prove``), 2
       (``prove_s2``) and 3 (``prove_s3``)
     - Proved, PDR
     - ``make formal FORMAL_HARNESS=part_release``
   * - Bounded abort, 55 cycles at the sequencer
     - ``blh_part_seq``, ``blh_part_guard``, ``blh_reset_ctrl``,
       ``blh_reach_stage`` and the slice's reset synchronizers and freeze
       flop, engine free within the engine-stop lemma, formal build
     - Proved, PDR
     - ``make formal FORMAL_HARNESS=abort_bound``
   * - Engine stop, waits within their timeouts, run end reported, also a
       run end kept through a warm reset, and a kept end sent again exactly
       when the reset cleared its first copy
     - ``blh_slice`` with ``blh_reset_ctrl`` and ``blh_reach_stage``,
       timeouts 0 to 5, any partition index, formal build
     - Proved, PDR
     - ``make formal FORMAL_HARNESS=abort_slice``
   * - No MISR result left when the drain condition holds
     - ``blh_slice`` with ``blh_reset_ctrl`` and ``blh_reach_stage``, any
       partition index, formal build (``prove``) and small build
       (``prove_small``)
     - Proved, PDR
     - ``make formal FORMAL_HARNESS=pat_drain``

Every harness has a cover task, and each reached all of its covers.

=============== ===== =======================
Cover task      Depth Deepest cover reached
=============== ===== =======================
part_isolation  30    step 15
part_release    50    step 46
abort_bound     40    step 28
abort_slice     40    step 25
pat_drain       50    step 49
=============== ===== =======================

The release cover after a warm reset in mid-shift sets the run time of
``make formal`` for these harnesses. Its trace runs through the freeze lead,
the reset controller's trail, the slice's own synchronizer, the recovery's
settle of 4 cycles and both synchronized reset handshakes.

Planted faults
~~~~~~~~~~~~~~

Each fault below was applied to a copy of the repository under ``build/``,
and the proof named was run on the copy. Every one failed with a
counterexample.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Fault
     - Proof
     - Assertion that failed
   * - ``RESET_FREEZE_LEAD`` one cycle short in ``blh_pkg``
     - part_release
     - Freeze lead at the slice flops (step 12)
   * - ``RESET_FREEZE_TRAIL`` one cycle short in ``blh_pkg``
     - part_release
     - Freeze trail at the slice flops (step 9)
   * - The sequencer leaves its reset-high wait without ``reset_done``
     - part_release
     - Clamp released before the handshake completed (step 21)
   * - The sequencer ignores an abort in test
     - abort_bound
     - Abort count above 57 (step 75)
   * - The sequencer starts a run on a hold as well as a start
     - part_isolation
     - Sequencer of a partition never started leaves idle (step 12)
   * - The slice takes every snapshot word, whatever its partition
     - part_isolation
     - Snapshot word against the partition index (step 7)
   * - The quiesce wait never expires
     - abort_slice
     - Wait within its timeout (step 14)
   * - The pattern sequencer's settle wait is 0 cycles and its record
       reservation count stays 0
     - pat_drain
     - Result left when the drain condition holds (step 29)

Properties
----------

Partition isolation
~~~~~~~~~~~~~~~~~~~

The partition index on ``top_slice_part_index`` is a free constant, so one
proof covers every slice position. Once ``por_n`` has been low, a partition
whose slice has never received a start keeps ``scan_en``, ``tp_en``, every
``cg_en``, ``clamp``, ``reset_req``, ``quiesce_req`` and ``scan_in`` at their
mission values in every cycle. Every other slice input is free, including ``por_n`` and
``rst_n`` after the first cycle, the phase reference, abort, recover, hold and
rerun commands, snapshot words for any partition, table replies, ATE beats,
credits and both acknowledges. The induction is strengthened by asserting,
for the same partition, that the sequencer reports neither busy, out of
service, recovering nor faulted, that it is in its start or idle state, and
that the slice's units are not active. The sequencer state is needed because
the guard and the sequencer leave reset on different synchronizers. A
second check compares every snapshot word that reaches the slice with the
chosen index, and the run registers take the word exactly when the two match.
The induction length of 20 lets the base case reach the first cycles after
the slice leaves reset, so a fault there shows as a counterexample. The
covers show a snapshot word taken by the slice, followed by a warm reset and
the thaw, while the partition stays unselected, and a clamp after a start.

Return to mission mode
~~~~~~~~~~~~~~~~~~~~~~

The harness follows the reset handshake at the ports. It restarts whenever
``scan_en`` is high, starts when ``reset_req`` rises while ``reset_done`` is
low, and is complete once ``reset_done`` has been high with ``reset_req``,
``reset_req`` has fallen and ``reset_done`` has fallen. Every fall of
``clamp`` must find the handshake complete and the guard not frozen in the
cycle before. The freeze is taken where the guard sees it, behind the reach
stage and the slice's boundary flop. ``por_n`` is low only in the first cycle, because a power-on
reset drops the clamp by design. The covers show a release after a plain run
and after a warm reset that froze the partition in mid-shift.

The same harness checks the freeze margins at the slice's flops. Whenever the
slice's own warm reset (after its synchronizer) is asserted, the guard's
freeze flop is set. It has been set for ``SLICE_FREEZE_LEAD`` (2) cycles when
that reset asserts, and it stays set for ``SLICE_FREEZE_TRAIL`` (4) cycles
from its release. A power-on reset of the slice is left out, as in the
checker. The ``prove_s2`` and ``prove_s3`` tasks check the same margins
with 2 and 3 reach stages, where the reset controller's lead is 4 and 5
cycles and its trail 3. Mutant rows M117 and M118 run ``prove`` and
``prove_s2`` on a copy with a reach stage fault. A freeze stage that resets
to 0 thaws the guard while the slice is still held in reset after ``por_n``
(step 4), and a freeze taken one stage early ends the freeze trail a cycle
short at 2 stages. At 3 stages the trail that waits for the slices' status
has a cycle to spare, so that task does not see the fault.

Bounded abort
~~~~~~~~~~~~~

An abort that reaches the slice from the quiesce request until
``reset_done`` rises starts a count. The count ends when the ports show
``clamp`` and ``reset_req`` high with ``scan_en`` and ``tp_en`` low, or
``quiesce_req`` withdrawn from a partition that never left mission mode, or
the partition faulted by a reset timeout. It must end within 55 cycles,
which is the checker's ``ABORT_BOUND`` of ``64 - 3 - FABRIC_ROUND_TRIP``: the
64-cycle requirement at the top, less the scheduler's 3 cycles and a fabric
round trip of 6 cycles in the formal build. The count starts at the
sequencer's own input, behind the slice's boundary flop. A warm reset ends
the count. The recovery after it is then
held to the same bound from the cycle the guard thaws, because recovery
ignores the abort and completes the exit by itself. In recovery the count
applies only while the frozen ``clamp`` is high, since a released clamp means
``reset_done`` had already risen.

This bound is proved on the sequencer, guard and warm reset sequencer, with
the freeze passing a ``blh_reach_stage`` and the slice's two reset
synchronizers and its freeze flop copied into the harness around them. The engine outputs are free except for one rule: once
the sequencer has held its abort to the engine for 8 cycles, the engine
reports idle. The ``abort_slice`` harness proves that rule on the whole
slice. The proof fails at a bound of 15 cycles and passes at 16, so the
sequencer needs at most 16 of its 55 cycles.

``abort_slice`` also proves that every sequencer state other than idle, test
and faulted is left in time. The quiesce waits last at most the quiesce
timeout plus one cycle, the reset waits at most the reset timeout plus five
cycles (a reference period for the clock change and the scan-enable
settle), the reference waits at most four cycles, and every other state one
cycle. Every entry into done, or into faulted from a run, gives the
sequencer's done report in the next cycle (the slice's output flop adds one
more before the fabric), so a handshake whose acknowledge never comes
ends in its timeout and the scheduler releases the run's cost. The covers
show an abort in a capture window after the launch pulse was issued and
before the capture pulse, a quiesce timeout and a reset timeout.

``abort_slice`` also follows every run end from the sequencer towards
``sm_done``. An end counts as cleared by a warm reset when the slice's warm
reset asserts within ``RUN_END_LATENCY`` cycles of the end leaving the
sequencer, or when the end is still pending in the release wait at the
freeze. The proof shows that the sequencer sends a kept end again only after
such a reset, always at the first step after the thaw when one was cleared,
and never while it also starts a recovery of the same run. A run that a
start began after the end left, and a recovery that a recover command or an
earlier warm reset started after it, are counted as runs of their own. A
start counts because the slice takes its controls free. With the guard's end
watch of ``RUN_END_WATCH`` (5) cycles, a run started in the cycle after a
resend can reach its clamp before a second warm reset cuts the resent end,
and that run then ends through recovery while the first end is sent once
more. The cover shows a RESET_TIMEOUT end sent again.

Drain of the pattern sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass of the pattern sequencer counts as drained once the clock controller
has reported drained for the 4 settle cycles, the result count equals the
number expected for the pass, the record queue and its reservations are
empty, the record credit is back, and no MISR result is valid. The harness
asserts in every reachable state that the first five terms together leave no
MISR result valid, so the last term never decides the drain. That makes the
mutant row that drops it (M78) equivalent to the design, and its row runs
``prove_small`` on the mutated copy. The run, table, credit and abort inputs
from the fabric are free, snapshot words in mid-run included. The covers
show a normal and a rerun drain completing and a result arriving in a drain
state. The concurrent form is ``drain_after_last_result`` in
``blh_pat_drain_chk``, which is bound to every pattern sequencer.

Constraints
~~~~~~~~~~~

Inputs are constrained only where the specification rules them out.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constraint
     - Harnesses
     - Reason
   * - ``por_n`` low in the first cycle
     - All
     - The proofs start from a power-on reset
   * - ``top_slice_part_index`` constant, any value
     - part_isolation, part_release, abort_slice, pat_drain
     - The top level ties it per slice
   * - ``por_n`` high after the first cycle
     - part_release, abort_slice, abort_bound, pat_drain
     - ``por_n`` resets the partition too and drops the clamp by design
   * - ``reset_done`` rises only after ``reset_req`` was high and falls only
       after it was low
     - part_release, abort_slice, abort_bound
     - The partition side of the four-phase reset handshake. Without it the
       block can raise ``reset_req`` on a ``reset_done`` that rose unasked
       while the synchronizer still showed it low.
   * - ``phase_ref`` high one cycle in four, from any phase
     - abort_slice, abort_bound, pat_drain
     - Clocks and resets in the specification. Without it the reference
       waits never end.
   * - Quiesce and reset timeouts constant, 0 to 5
     - abort_slice, abort_bound
     - Keeps every wait short enough to prove. A ``reset_done`` still high
       from an earlier handshake holds an abort until the reset timeout, so
       the 55-cycle bound is proved for timeouts up to 5 only.

Central-unit proofs
-------------------

The central units, the FIFO and the arbiter have harnesses of their own under
``dv/formal/``. Each has a cover task that reached all of its covers in the
last run of ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Property
     - Unit and parameterization
     - Mode
     - Harness
   * - Counted cost never above the enforced budget, admitted unheld cost
       within it, running sums equal to the per-partition costs, a held
       run's cost released only after a stopped report received a round
       trip after the hold
     - ``blh_scheduler``, small build
     - Proved, k-induction of length 6
     - ``sched_budget``
   * - Active table entries and run words change only by the partition's own
       snapshot outside its run, the copy is the shadow as it stood at the
       start, every run word is the one built from the partition's window
       words as they stood at the start (reset values for words not written
       since the reset), and prefetches return what the snapshot wrote
     - ``blh_access``, small build
     - Proved, k-induction of length 4
     - ``access_snapshot``
   * - ``PREADY`` and ``PSLVERR`` follow APB4, nothing is taken in warm
       reset or while Access is frozen (``FABRIC_STAGES`` + 1 cycles after
       the reset controller, with the partition guards), ``PREADY`` is low in
       warm reset, and each
       transfer reaches the register file once and completes before the reset
       asserts or after it, counted across warm resets. The window RAM port
       takes no new access from the second frozen cycle and none in warm
       reset, and a read-modify-write's second cycle belongs to an APB write
       taken before the freeze and completes with its ``PREADY``
     - ``blh_access`` with ``blh_reset_ctrl``, large build
     - Proved, k-induction of length 6
     - ``apb``
   * - Every TAP update gives exactly one core access with its own
       contents, including one cut by ``trst_n``, and done follows the
       core's access. Core in reset clears in the status by the second
       ``tck`` edge after the TCK view of the core returns, and a refused
       update keeps done and error, with busy clear, until the next start
     - ``blh_tap_bridge`` with ``blh_reset_ctrl``, the freeze staged as
       Access takes it, large build, ``tck`` at most a quarter of ``clk`` or
       stopped
     - Proved, k-induction of length 24
     - ``tap_bridge``
   * - The FIFO loses, duplicates and reorders nothing and never overflows
     - ``blh_fifo``, 16 entries of 149 bits
     - Proved, k-induction of length 3
     - ``fifo``
   * - Grants are one-hot and only to requesters, and a steady requester is
       served within 16 grants
     - ``blh_rr_arb``, 16 requesters
     - Proved, k-induction of length 2
     - ``rr_arb``
   * - The fail log keeps record order and counts every drop once,
       saturating at FFFFh
     - ``blh_diag``, large build
     - Proved, k-induction of length 4
     - ``fail_log``
   * - An ATE output word is pushed only with room, into every group of
       its slice's range, and leaves from there in order. A slice gets a
       credit only for its own words once they have left every group they
       went to, never has more than ``ATE_FIFO_DEPTH`` words outstanding,
       and has every credit back one cycle after the output groups were
       empty with no word sent
     - ``blh_fabric_ate``, formal build (``prove``) and large build with
       three slices driven (``prove_large``)
     - Proved, k-induction of length 2
     - ``fabric_ate``

The snapshot harness stands in for the scheduler. It holds a request until
Access shows it taken and may keep it for one more cycle, because the
scheduler sees the taken flag through its own port register. After that
cycle the request is dropped, or a new one is raised for a partition that is
neither running nor under snapshot. The induction is strengthened with
assertions that tie the harness's copy of the request to the port register
in Access and to the snapshot engine. A request that is still held is never
for a running partition, and a request for the partition under snapshot is
the one the engine took, seen only in its capture cycle or its first two copy
cycles. While the snapshot runs, the window row it reads holds still, and the
run fields, expected CRC and carried bits that the engine keeps match the
window words it has read so far. For the run fields this is written as: applying
a word already read to the kept fields leaves them unchanged. The table read credits held by the fabric, the entries of the request
queue, the port register and the credit flop always add up to
``TABLE_REQ_DEPTH``.

The ATE harness drives ``blh_fabric_ate`` at its inputs, so the fabric's
port flops are not in the loop and the harness's slices see each credit in
the cycle the fabric gives it. The slices are free within these rules:

* ``ATE_OWNER`` of a group changes only in a cycle in which neither the
  partition it names nor the one it replaces is busy,
* ``ate_active`` implies ``busy``, the group base and count hold while
  ``busy`` and change only while idle, and in an ATE run the count is
  legal for the build and the base aligned to it,
* a slice sends an output word only while busy, with a credit, and after
  it has taken an input word since it became busy. A run's words reach the
  fabric ahead of the status that shows it idle, and its first output word
  follows a load shift, which takes an input word,
* a slice returns an input credit only for a word it has received.

The tester's valid, ready and data are free, and so is ``rst_n`` after
the first cycle. The formal build has one channel group, which shows an
owner move between two partitions but not a slice whose groups differ from
those of its queued words. ``blh_fabric_ate`` takes its sizes from the
build package and has no parameter of its own, so ``prove_large`` reads
the large build (four groups, ``ATE_FIFO_DEPTH`` of 16) and drives three of
its slices, holding the other 13 idle. With all 16 slices driven the same
proof passed once in 421 s, too long for CI. The harness keeps the producer
of every queued word in a queue of its own per group, and the induction is
strengthened by tying it to the fabric's producer and group-set registers.
Each producer's uncredited words are queued on, or have left, every group of
its set, at most one of them has left all of them, and a slice that has taken
an input word in its run has its groups to itself. The covers show a slice's
credits used up, an owner move with words queued followed by the new owner's
first word on that group, and, in the large build, a run on other groups
starting while its partition's earlier words were still queued.

The scheduler harness reads the running sums, the hold state and the
snapshot state through signals of ``blh_scheduler``, and the Access harnesses
read the APB slave's and the register file's pipeline registers, so a rename
there needs the same change in the harness. The ATE harness likewise reads
the output queue counts and the producer, group-set and left-word registers
of ``blh_fabric_ate``. The TAP harness runs the two
clocks as free inputs through ``dv/formal/tap_bridge/blh_tap_clocks.v``,
because ``read_slang`` has no global clock.

Concurrent assertions
---------------------

Each property is also written as SVA in its bound checker. The checker
versions reset with the warm reset, so they differ where noted. The APB
checks in ``blh_access_chk`` that a transfer is taken once and completes
with its fixed waits reset with ``por_n`` only, so a transfer cut by a warm
reset fails them.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Property
     - Checker
     - Assertions
   * - Partition isolation
     - ``blh_part_seq_chk``
     - ``mission_in_service``, ``quiesce_rises_in_run`` and
       ``out_of_service_in_run``: mission values unless out of service,
       which begins only in a run that a start opened.
   * - Return to mission mode
     - ``blh_part_seq_chk``
     - ``clamp_release_after_reset`` and ``clamp_release_unfrozen``. The
       handshake copy restarts unknown at a warm reset or when the partition
       breaks the four-phase order, and a release in that state is not
       checked.
   * - Bounded abort
     - ``blh_part_seq_chk``, ``blh_slice_chk``
     - ``abort_reaches_reset``, ``abort_withdraws_quiesce`` and
       ``abort_engine_quiet``. The last checks that every enable window has
       closed 8 cycles after the abort reaches the engine, because the
       slice checker does not see the engine's idle flag.
   * - Waits and run end
     - ``blh_part_seq_chk``
     - ``wait_within_timeout``, counting a timeout rewritten during a wait at
       its largest value, and ``run_end_reported``.
   * - Freeze margins
     - ``blh_slice_reset_chk``
     - ``frozen_in_warm_reset``, ``freeze_leads_reset`` and
       ``freeze_trails_release``.
   * - Kept run end
     - ``blh_slice_reset_chk``
     - ``end_resent_only_if_stopped``, ``stopped_end_resent``,
       ``resent_end_unchanged`` (the checker also compares the resent
       contents with the first copy) and ``no_recovery_after_resend``. The
       checker follows the ends across the warm reset on ``por_n``, and
       counts a recovery or a start as a later run, as the proof does.
   * - TAP handshake and status
     - ``blh_access_chk``
     - ``bridge_access_once``, the four-phase rules ``bridge_req_*`` and
       ``bridge_ack_*``, ``bridge_refused_in_core_reset``,
       ``bridge_error_held`` and ``bridge_status_core_reset_live``. Because
       ``tck`` may stop over a reset, the checks on ``tck`` that look back
       to an earlier edge start at the second edge after every TCK reset.
   * - ATE output credits
     - ``blh_fabric_chk``
     - ``ate_out_push_fits``, ``ate_out_push_expected``,
       ``ate_out_word_pushed``, ``ate_out_queue_matches``,
       ``ate_out_credit_after_leave``, ``ate_out_outstanding_bounded`` and
       ``ate_out_credits_return``. The checker keeps its own queue of
       producer tags per output group, ``ATE_FIFO_DEPTH`` entries deep, and
       ``ate_out_tags_fit`` checks that it never overflows.
       ``ate_out_queue_matches`` also compares the queue count and every
       queued tag with the fabric's producer register, as the harness does
       to close its induction. The first five see the words and credits
       where ``blh_fabric_ate`` takes and gives them, behind the fabric's
       port flops, as the harness does. The last two see them at the slice
       side of the port flops, so the return window counts the flops both
       ways and is longer than the harness's one cycle.
       ``ate_out_one_producer`` and ``ate_out_one_group_set`` check the
       two rules that the credit rests on: a group takes no second
       producer's words while it holds words, and a slice with words still
       out sends only to the same group set.
   * - Window RAM port
     - ``blh_access_chk``
     - ``window_idle_in_freeze``, ``window_merge_follows_read``,
       ``window_merge_only_after_read``, ``window_merge_holds_port`` and
       ``snapshot_window_port_own``. ``window_read_returns_last_write``
       compares every window read with a mirror of the written words and
       their reset values.

Limits
------

* The snapshot harness's check of every run word against the window words
  at the start has no concurrent twin. The Access unit test compares the run
  words of every snapshot with its model instead.
* The isolation harness's check of snapshot words against the partition
  index has no concurrent twin, because ``blh_slice_chk`` is not bound to the
  index or the registered snapshot word.
* ``abort_bound`` copies the slice's reset synchronizers and freeze flop
  instead of instantiating the slice. A change to them in ``blh_slice`` needs
  the same change in that harness. The TAP harness likewise copies the flop
  with which Access registers the freeze.
* The slice harnesses take the fabric buses free at the slice, so only the
  freeze and phase reference stages of ``blh_reach_stage`` are under proof
  there. The bus stages are checked in simulation only.
* The harnesses name sequencer and clock controller states by the codes in
  ``blh_part_seq`` and ``blh_clk_ctrl``. Renumbering those states needs the
  same change in the harnesses.
* The covers of ``abort_slice`` use the clock controller's decision stage.
  The launch pulse of the covered abort is cancelled in the pipeline before
  it reaches the port.
* Return to mission mode and the bounded abort use PDR, because k-induction
  on the whole slice does not close without many more invariants.
