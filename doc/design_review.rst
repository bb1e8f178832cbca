Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete
failing case. The table gives the fix now in the design and the test or run
that covers it. A second review of the plan added the cases R-01 to R-04.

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
     - Slice test ``dr01_defect`` and top-level test ``dr01_top`` in both builds (``make test-slice``, ``make test-top``).
   * - DR-02
     - Budget 8, one run of cost 6, software writes 4. The run is held for
       ever and blocks every later admission.
     - High
     - A held run whose cost alone exceeds the budget, or that stays held
       past the hold limit, ends through the abort exit with BUDGET.
     - Directed budget-below-cost and hold-limit cases in ``make test-sched``.
   * - DR-03
     - Budget 10, runs A and B of cost 5 and C of cost 4 pending. Software
       writes 6 and B is held. B stopped counting at once but kept shifting,
       so C was admitted and real activity reached 14.
     - High
     - A held run counts until its slice reports that it has stopped.
       Nothing is admitted or resumed while a decrease is pending.
     - The DR-03 case and random budget writes in ``make test-sched``, with the budget invariant asserted every cycle in the scheduler checker.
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
       partition. Recovery resumes the handshakes from the frozen state.
     - ``warm_reset_states`` in ``make test-slice`` (every sequencer state and handshake phase) and the warm-reset sweep of ``make test-part-seq``.
   * - DR-06
     - A reset-done timeout left a partition faulted, and a warm reset erased
       that. Recovery waited for ever, nothing reported it, and a new run was
       admitted to the recovering slice.
     - Medium
     - The faulted flag and code sit in the guard, recovery has the
       reset-done timeout, and the scheduler admits no run to a guarded,
       recovering or faulted slice. Recovery ends with a fault report.
     - Faulted partitions across a warm reset, recovery timeouts and recover commands in ``make test-part-seq``. Admission to a recovering or faulted slice is checked in ``make test-sched``.
   * - DR-07
     - Every ATE run hung at the final flush, which waited for input data,
       and the last unload had no mask.
     - Medium
     - The stream ends with the final mask words only, and the flush waits
       for output room alone.
     - ``ate_run`` in ``make test-slice`` and ``make test-top``, both builds, every output word checked including the final unload.
   * - DR-08
     - With the fault-report stream stalled, a second failure of one
       partition overwrote or dropped the first report.
     - Medium
     - A partition whose previous report has not been taken is not admitted
       again.
     - Fault ready held low over repeated failing runs in ``make test-sched`` and ``make test-diag``.
   * - DR-09
     - Sixteen slices with short intervals each needed three table reads per
       interval through one port and stalled about 27 cycles per boundary.
     - Medium
     - The active table returns a whole entry per read, a snapshot writes one
       entry per cycle, and each slice prefetches one interval ahead.
     - Prefetch waits behind a snapshot are measured in ``make test-access`` (at most one snapshot). The sixteen-slice boundary measurement is not run yet.
   * - DR-10
     - A diagnosis rerun logged thousands of records into a small FIFO and
       dropped them after the stall limit, often the failing one.
     - Medium
     - One rerun at a time. A rerun stalls without dropping, up to a rerun
       time limit that ends it with an overflow status.
     - Reruns at the rerun limit in ``make test-diag`` and in the slice unit tests (``make test-slice-units``).
   * - DR-11
     - APB staged the low half of one table word, TAP wrote the high half of
       another, and TAP's commit took APB's staged half.
     - Medium-low
     - Each master has its own staging register tagged with the entry
       address. A mismatched commit is refused.
     - Interleaved and same-cycle part writes from both masters and a refused mismatched commit in ``make test-access``.
   * - DR-12
     - The abort bound was stated for every out-of-service state, but after
       ``reset_req`` fell it could not be raised again until the partition
       lowered ``reset_done``.
     - Low
     - The 64-cycle bound runs from the quiesce acknowledge until
       ``reset_done`` rises. Before it an abort withdraws ``quiesce_req``.
       After it the release completes.
     - ``abort_states`` in ``make test-slice`` (every state, including between launch and capture, cycles measured) and the abort sweep of ``make test-part-seq``.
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
     - The update-mask case in ``make test-sched``.
   * - R-04
     - ``reset_done`` or ``quiesce_ack`` stays high after its request falls.
       The run never ends and its cost stays counted.
     - Medium
     - Every wait of the sequencer has a timeout, including the wait for an
       acknowledge to be low before a request rises. Expiry reports a fault,
       releases the cost and keeps an out-of-service partition clamped.
     - Every row of the timeout table in ``make test-part-seq`` and ``timeouts`` in ``make test-slice``.
