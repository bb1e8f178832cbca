Bloemhof-LBIST interface specification
======================================

Bloemhof-LBIST tests one scan partition at a time per run while the other
partitions keep running. This document specifies everything you can see at
the ports and in the register map, fully enough to build a reference model
and tests without reading the RTL. Where two requests can meet on one address
or resource, the outcome is given, or the order is stated to be free.

Builds
------

One parameterized RTL serves both builds. A build is selected by its file
list (``rtl/blh_lbist_large.f`` or ``rtl/blh_lbist_small.f``), which compiles
its own ``blh_build_pkg``.

================================== ============= ============
Parameter                          Large         Small
================================== ============= ============
Partitions ``P`` (NUM_PARTITIONS)  16            4
Chains per partition ``C``         256           64
Maximum chain length               128           64
Clock domains per partition ``D``  4             2
ATE channels each way              32            8
ATE channel groups ``G`` (8 each)  4             1
Reach stages each way ``S``        2             1
Central unit to slice round trip   8 cycles      6 cycles
Test-point enables                 8             8
Intervals per run                  1 to 16       1 to 16
Patterns per interval              1 to 4,096    1 to 4,096
PRPG and MISR width                64            64
================================== ============= ============

Clocks and resets
-----------------

``clk`` runs everything except the TAP. ``tck`` runs the TAP controller and
the TCK half of the register-access handshake, and may stop between accesses.
Every tested domain of a partition is a 1:1, 1:2 or 1:4 synchronous
derivative of ``clk``.

``phase_ref`` is high for one ``clk`` cycle in every four, in the cycle that
ends at a rising edge common to every derived clock. Call such a cycle a
reference cycle. A 1:r domain has a rising edge at the end of every cycle
``t`` with ``(t - t_ref) mod r = 0``, where ``t_ref`` is any reference cycle.

======== =============================================================
Reset    Effect
======== =============================================================
por_n    Resets the whole block, including the partition guard. All
         partition outputs take mission values while it is low. The
         integration rule is that ``por_n`` also resets every partition
         for as long as it is asserted, so no partition leaves a power-on
         reset holding scan state.
rst_n    Warm reset of everything in the ``clk`` domain except the
         partition guard, the waiting fault reports and the ``clk`` half
         of the TAP handshake. See `Warm reset`_.
trst_n   Resets the TAP controller and the TAP status only. An access
         in flight is still carried out. See `TAP`_.
======== =============================================================

Warm reset
~~~~~~~~~~

``rst_n`` may fall at any time relative to ``clk``, and ``clk`` must keep
running while it is low. Both of its edges are synchronized to ``clk``.
Number the rising edges of ``clk`` from edge 1, the first at which ``rst_n``
is sampled low, and let edge H be the first at which it is sampled high again
(a pulse of w cycles has H = w + 1). The freeze reaches every slice through
its ``S`` reach stages (see `Slices and the round trip`_), so the sequence
depends on ``S``. With H' the larger of H and 4 + ``S``, the steps are:

=================================================== ============= ========= =========
Step                                                After edge    Large     Small
=================================================== ============= ========= =========
The guard freezes every partition-facing output     3 + S         5         4
The internal warm reset asserts in every unit       5 + S         7         6
and slice
The internal reset of the central units lifts       H' + 2        H' + 2    H' + 2
Each slice's own reset synchronizer releases the    H' + 4        H' + 4    H' + 4
slice
The guard thaws                                     H' + T        H' + 8    H' + 8
=================================================== ============= ========= =========

T is the larger of 8 and 6 + ``S``, so it is 8 up to two reach stages. The
thaw waits at least 4 cycles after each slice's release, and until the
first status that every slice sends after its reset has reached Access, so
a register read taken in the first thawed cycle returns that status. For a
pulse of 3 + ``S`` cycles or more, H' is H, so the guard thaws at most
T + 1 cycles after ``rst_n`` rises (9 in both builds). A shorter pulse is
never lost. It runs the whole sequence as if ``rst_n`` had been low at
edges 1 to 3 + ``S``, so the internal reset asserts after ``rst_n`` has
risen, lasts one cycle at the central units, and the guard thaws after edge
4 + ``S`` + T, which is 3 + ``S`` + T cycles after the rise for a one-cycle
pulse and 2 + ``S`` + T for a two-cycle pulse (edge 13, 12 cycles and 11
cycles in the small build, edge 14, 13 and 12 in the large). A pulse that
no edge samples low may be missed, or taken as a one-cycle pulse.

A pulse whose edge 1 is no later than edge H' + T - ``S`` - 2 of an earlier
one keeps the guard frozen. A later one may let it thaw first and then runs
as a pulse of its own, so a transfer taken in that thaw is carried out
before the new reset. The internal reset is asserted in at least one cycle
between the new pulse's edges 1 and 6 + ``S``, counted as above, and the guard
thaws no later than the table gives for the new pulse on its own.

After ``por_n`` the guard stays frozen, and the internal reset asserted,
until ``rst_n`` is high and the release steps above have run. Edge H is
then the first edge at which ``por_n`` and ``rst_n`` are both sampled high,
and H' is H. During the whole frozen period:

* a partition that is not out of service keeps its mission values,
* an out-of-service partition keeps ``clamp``, ``reset_req``,
  ``quiesce_req``, ``scan_en`` and ``tp_en`` at their frozen values and, while
  its ``clamp`` is high, has every ``cg_en`` bit forced to 0, so no domain
  clock runs on scan state,
* an out-of-service partition whose ``clamp`` has already fallen at release
  has completed its reset and holds mission state only, so it keeps its
  ``cg_en`` all ones,
* an APB transfer that the register file has not taken waits with
  ``PREADY`` low, and the TAP reports core in reset (see `Register
  access`_).

While the internal warm reset is asserted, ``sm_done``, ``sm_fault_valid``,
``irq``, every ``ate_out_valid`` and every ``ate_in_ready`` are 0. An ATE
beat in the frozen cycles before the internal reset is the last one of that
run. A fault report that has not been taken is kept through the reset and
offered again after it (see `Fault reports`_).
``sm_test_req`` and ``sm_abort`` are not sampled while the internal warm
reset is asserted. A request or abort taken at edges 1 to 5 + ``S`` acts as
usual until the internal reset asserts, and is then cleared with the
scheduler state. An end that it causes in the scheduler (a cancel, a budget
refusal or an ABORTED end) therefore shows when its ``sm_done`` comes at
edge 5 + ``S`` or earlier, as `Run ends across a warm reset`_ gives, and is
dropped otherwise, and a run that it starts is dropped as that section
gives. A request that is high only at edges 1 to H' + 2 therefore never
runs, an abort that is high only then has no effect after the reset, and a
request or abort that is high at edge H' + 3 is taken. For a pulse of
3 + ``S`` cycles or more, this is the fourth edge counting edge H as the
first.

After release, the partition sequencer of every out-of-service partition
starts in recovery. Recovery never raises a request whose acknowledge is
high. It resumes from the frozen values and completes the exit of a normal
run: ``scan_en`` and ``tp_en`` low, ``reset_req`` high (once ``reset_done``
is low, and no earlier than 4 cycles after ``scan_en`` falls), ``cg_en`` all
ones, wait for ``reset_done`` high, ``reset_req`` low, wait for
``reset_done`` low, ``clamp`` low, ``quiesce_req`` low, wait for
``quiesce_ack`` low. Every wait has its timeout (see `Timeouts`_). Recovery
ends with ``sm_done`` and result RECOVERED and a fault report, because the
run it ended has no requester left. An abort during recovery has no effect
on it. A partition whose faulted flag was set before the warm reset stays
faulted. While a partition is recovering or faulted, no run is admitted to
it. Every other register, the scheduler state and the fail log return to
their reset values. The interval tables and the waiting fault reports are
kept.

Run ends across a warm reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run end reaches ``sm_done`` exactly once, or never when a warm reset
drops the run. A fault report goes with its end. It reaches the report port
exactly once when its end reaches ``sm_done``, and never when the end is
dropped. No end or report is ever shown twice.

The scheduler ends a run that never reached its partition: a request
cancelled or refused for budget before admission, and an admitted run whose
snapshot ends with CRC, CONFIG, ABORTED or BUDGET. The partition sequencer
in the slice ends every run it started, and every recovery, with PASS, FAIL,
ABORTED, BUDGET, QUIESCE_TIMEOUT, RESET_TIMEOUT, ACK_STUCK or RECOVERED.

An end leaves the sequencer in cycle t and then passes the sequencer's done
flop, the slice's output flop, the reach stages, the fabric's port flop and
the input flop of Diag, whose output flop drives ``sm_done``. It shows at the
slice's fabric port in cycle t + 2 and on ``sm_done`` in cycle t + L, where
L = ``FABRIC_ROUND_TRIP`` / 2 + ``UNIT_PORT_STAGES`` + 2 = ``S`` + 5. An
end after the release wait leaves the sequencer in the cycle after the
synchronized ``quiesce_ack`` is first low, so ``sm_done`` comes L + 3 or
L + 4 cycles after ``quiesce_ack`` falls. The sequencer takes no step while
the guard is frozen, so the last end that can leave it before a warm reset
leaves in the first frozen cycle, the cycle after edge 3 + ``S``.

========================================================= ========== ==========
Figure                                                    Large      Small
========================================================= ========== ==========
L, from the sequencer to ``sm_done``                      7 cycles   6 cycles
From the slice's fabric port to ``sm_done`` (L - 2)       5 cycles   4 cycles
Cycles t in which a leaving end is kept (L - 1)           6          5
Last edge k of a kept end (L + 4 + S)                     13         11
Edge at which a kept end shows (H' + T + L + 2)           H' + 17    H' + 16
========================================================= ========== ==========

Let k be the edge, numbered as in `Warm reset`_, that ends the cycle in
which ``sm_done`` of an end would have been high without the warm reset.
With r the cycle after edge 5 + ``S``, in which the internal reset asserts,
an end from the sequencer meets the reset as follows:

* k of 5 + ``S`` or less (t no later than r - L - 1): ``sm_done`` shows in
  its own cycle, before the internal reset, and its report enters its slot
  at edge k and is kept through the reset. Neither is repeated.
* k from 6 + ``S`` to L + 4 + ``S`` (t from r - L to r - 2): the reset clears
  the end on its way, so the guard keeps it. After the thaw the slice sends
  it once with its result and failing-interval bitmap, and ``sm_done`` is
  high L + 1 cycles after the first cycle in which the guard is no longer
  frozen, in the cycle that ends at edge H' + T + L + 2. Its
  report follows as for any end.
* k above L + 4 + ``S``: the end had not left the sequencer at the freeze,
  and the run's state at the freeze decides, as given below.

A run that is out of service at the freeze ends once through recovery, with
RECOVERED, or with RESET_TIMEOUT if a reset wait of the recovery expires. A
partition is out of service at the freeze when, in the first frozen cycle,
its ``clamp`` is high, or ``clamp`` has fallen in the release and
``quiesce_req`` is still high. The guard holds these values.
A run in its release wait at the freeze (``quiesce_req`` low, waiting for
the synchronized ``quiesce_ack`` to fall) is kept and sent once after the
thaw as above, with the result that it had in the last cycle before the
freeze, so an ACK_STUCK expiry that had not yet happened is skipped. Every
other run is dropped without ``sm_done`` or report: a request pending or
admitted in the scheduler, a run whose snapshot or start is under way, and a
run in its quiesce wait.

An end from the scheduler never passes the guard. It shows, with its
report, when its ``sm_done`` comes at edge 5 + ``S`` or earlier, and is
dropped with the run otherwise.

This gives for each result:

================ =========== ===========================================
Result           From        End not yet left at the freeze
================ =========== ===========================================
PASS, FAIL       Sequencer   Release wait: kept. Out of service:
                             recovery. Earlier: dropped
ABORTED, BUDGET  Sequencer   Release wait: kept. Out of service:
                             recovery. Earlier: dropped
ABORTED, BUDGET  Scheduler   Dropped
QUIESCE_TIMEOUT  Sequencer   Dropped (the run is in its quiesce wait)
ACK_STUCK        Sequencer   Before the request: dropped. After the
                             release: kept with the run's own result
RESET_TIMEOUT    Sequencer   Recovery, which may end with RESET_TIMEOUT
                             again
RECOVERED        Sequencer   Release wait of the recovery: kept.
                             Earlier: a new recovery
CRC, CONFIG      Scheduler   Dropped
================ =========== ===========================================

A kept end is sent also when its partition is faulted, and the partition
stays faulted. A RESET_TIMEOUT end that leaves the sequencer in the first
frozen cycle counts as left, so the partition stays faulted after the reset
and starts no recovery. A second warm reset that meets a kept end before it has been
sent, or that meets its resent copy on the way, keeps it again by the same
rules. ``por_n`` discards a kept end. Until the kept end has been sent, bit
4 of the partition's ``STATUS`` reads 1 and no run is admitted to it.

An abort of the partition before its kept end has been sent, on
``sm_abort[p]`` or through ``CMD_ABORT`` bit ``p``, leaves the kept end
alone. The kept end is still sent once with the run's own result, and its
fault report follows as for any end. A request for the partition that is
pending at that time waits for the kept end, and the abort cancels it as it
cancels any pending request, with ``sm_done`` ABORTED and no fault report.
The cancellation and the kept end can come in either order. Otherwise the
abort has no effect.

Slices and the round trip
~~~~~~~~~~~~~~~~~~~~~~~~~

Each partition has its own slice, which holds the partition's sequencers and
drives the partition ports from its guard. A slice sits beside its
partition, which can be far from the central units, so every signal between
the fabric and a slice passes ``S`` reach stages (``FABRIC_STAGES`` in the
build package) each way. The reach stages are a small module of their own,
one per slice, that the integrator places along the slice's route. Every
slice has the same count, and any count of one or more is legal. The fabric
block registers each of its slice-facing ports, and the slice registers
each of its fabric-facing ports, so one way from a central unit's flop to
the first logic of a slice takes ``S`` + 2 cycles, and the round trip is

    ``FABRIC_ROUND_TRIP`` = 2 (``S`` + 1) + 2 = 2 ``S`` + 4 cycles.

An answer from a slice therefore reaches a central unit no sooner than one
round trip after the request left it. A central unit registers every input
from another central unit, the fabric included, before any logic, so a
central unit acts on slice status one cycle after the round trip.
``phase_ref`` travels with the fabric's control stages through the same
reach stages, so every slice sees it ``S`` + 2 cycles late and counts its
phase from it. Aborts, holds, resumes, table prefetches, fail-record credits
and ATE credits all pay the round trip, and the bounds in this document
include it. Every window that depends on the round trip follows ``S`` and
is given below in terms of it or of ``FABRIC_ROUND_TRIP``:

=============================================== ==========================================
Window                                          Length
=============================================== ==========================================
Clock controller's lead on the phase reference  ``S`` + 2 cycles
Run end from the sequencer to ``sm_done`` (L)   ``S`` + 5 cycles
No admission after the internal reset lifts     ``FABRIC_ROUND_TRIP`` + 3 cycles
Stopped status ignored after a hold change      ``FABRIC_ROUND_TRIP`` + 3 cycles
ATE skid buffer and credits per slice           2 ** ceil(log2(``FABRIC_ROUND_TRIP`` + 2))
                                                words
Abort from ``sm_abort`` to the clock controller ``S`` + 4 cycles
Warm reset freeze and thaw                      See `Warm reset`_
=============================================== ==========================================

The guard freeze travels to each slice through the slice's reach stages
beside its control, and every reach stage of the freeze resets to frozen on
``por_n``. The reset controller leads the internal reset by 2 + ``S``
cycles, so every slice guard is frozen for at least 2 cycles before its
slice's internal reset asserts. It thaws no sooner than 4 cycles after its
slice's reset synchronizer releases, and not before the first status of
every slice after the reset has reached Access, because every reach stage
and port flop clears the faulted and out-of-service bits of the status it
holds. Access takes the freeze through the
same number of stages, so the register file and every slice guard freeze
and thaw in the same cycle, and the shadow window RAM port, which takes no
access from the freeze on, has the same lead.

Each slice synchronizes ``por_n`` and the internal warm reset on its own, so
a slice leaves reset after the central units (see `Warm reset`_). The
guarded and recovering status that the scheduler reads resets to set in
every reach stage, in the fabric's port flop and in the slice's output
flop. After any reset a
partition is therefore not admitted before its slice's own status has
arrived, and for up to one round trip after the internal reset lifts, bits 4
and 5 of the partition's ``STATUS`` register read 1.

Ports
-----

All ports except the TAP are synchronous to ``clk``. Arrays are indexed
``[partition]``, ``[group]``, ``[chain]`` or ``[domain]``.

Clocks, resets and APB
~~~~~~~~~~~~~~~~~~~~~~

============== ===== ======== =================================================
Port           Dir   Width    Meaning
============== ===== ======== =================================================
clk            in    1        Subsystem clock, 600 MHz
por_n          in    1        Power-on reset, active low, asynchronous
rst_n          in    1        Warm reset, active low, asynchronous
phase_ref      in    1        Reference cycle marker
PSEL           in    1        APB4 select
PENABLE        in    1        APB4 enable
PWRITE         in    1        APB4 write
PADDR          in    16       Byte address, bits 1:0 ignored
PWDATA         in    32       Write data
PSTRB          in    4        Write strobes
PPROT          in    3        Protection, ignored
PRDATA         out   32       Read data
PREADY         out   1        Transfer complete
PSLVERR        out   1        Transfer error, valid with PREADY
============== ===== ======== =================================================

TAP and safety manager
~~~~~~~~~~~~~~~~~~~~~~

=================== ===== ======== ===========================================
Port                Dir   Width    Meaning
=================== ===== ======== ===========================================
tck                 in    1        Test clock, 50 MHz
tms                 in    1        Test mode select
tdi                 in    1        Test data in
tdo                 out   1        Test data out, changes on falling tck
tdo_en              out   1        High in Shift-DR and Shift-IR
trst_n              in    1        Test reset, active low, asynchronous
sm_test_req         in    P        Test request, one bit per partition
sm_abort            in    P        Abort, one bit per partition
sm_done             out   P        Run ended, one-cycle pulse
sm_result           out   P x 4    Result code, valid with ``sm_done``
sm_fault_valid      out   1        Fault report valid
sm_fault_ready      in    1        Fault report taken
sm_fault_partition  out   log2 P   Partition of the report
sm_fault_code       out   4        Result code of the report
sm_fault_interval   out   4        Lowest interval of the bitmap that the
                                   end leaves in ``RESULT``, 0 when it is
                                   empty
irq                 out   1        Interrupt, level
=================== ===== ======== ===========================================

ATE
~~~

=============== ===== ======== ===============================================
Port            Dir   Width    Meaning
=============== ===== ======== ===============================================
ate_in_valid    in    G        Input beat valid, per group
ate_in_ready    out   G        Input beat accepted, per group
ate_in_data     in    G x 8    Channel data, per group
ate_out_valid   out   G        Output beat valid, per group
ate_out_ready   in    G        Output beat accepted, per group
ate_out_data    out   G x 8    Channel data, per group
=============== ===== ======== ===============================================

A beat transfers in a cycle in which valid and ready are both high. An output
beat, once valid, holds its data until it transfers. Input and output groups
transfer independently of each other.

Partitions
~~~~~~~~~~

================= ===== ======== ===============================================
Port              Dir   Width    Meaning
================= ===== ======== ===============================================
part_scan_in      out   P x C    Scan input, one bit per chain
part_scan_out     in    P x C    Scan output, one bit per chain
part_scan_en      out   P        Scan enable
part_tp_en        out   P x 8    Test-point enables
part_cg_en        out   P x D    Clock-gate enable, per domain
part_clamp        out   P        Isolation clamp
part_reset_req    out   P        Reset request
part_reset_done   in    P        Reset done
part_quiesce_req  out   P        Quiesce request
part_quiesce_ack  in    P        Quiesce acknowledge
================= ===== ======== ===============================================

``part_reset_done`` and ``part_quiesce_ack`` come from partition logic with
its own reset sequencing and may change at any time. They pass two-flop
synchronizers, so the block sees them two to three cycles late.

Mission values and handshakes
-----------------------------

The mission values are ``scan_en`` = 0, ``tp_en`` = 0, ``cg_en`` = all ones,
``clamp`` = 0, ``reset_req`` = 0 and ``quiesce_req`` = 0, and ``scan_in`` =
0. A partition is out of service from the cycle its sequencer sees
``quiesce_ack`` high until its ``quiesce_req`` falls at release. A partition
that is not out of service sees exactly the mission values in every cycle.
The only exception is ``quiesce_req`` itself, which rises at the start of a
run before the partition is out of service and falls again on a quiesce
timeout or an early abort.

Quiesce and reset are four-phase handshakes. A request rises only while its
acknowledge is low, and falls only after its acknowledge has risen, except
when a timeout or an early abort withdraws it. For reset, the partition
raises ``reset_done`` once reset has taken effect in every domain, the block
lowers ``reset_req``, and the partition lowers ``reset_done`` once it is out
of reset. The partition must keep every domain in reset while ``reset_req``
is high.

As an integration rule, a partition raises ``reset_done`` only while
``reset_req`` is high, never for a reset of its own that the block did not
request. The block cannot check this, and the proof that a partition returns
to mission mode only through a complete reset handshake assumes it. A
``reset_done`` that is already high when the block is about to raise
``reset_req`` makes it wait for ``reset_done`` to fall, and a wait that
expires ends the run with RESET_TIMEOUT and leaves the partition faulted (see
`Timeouts`_). At any other time the outcome of a spontaneous ``reset_done`` is
not specified.

Clock pulses
~~~~~~~~~~~~

A pulse of a 1:r domain is an enable window, ``cg_en`` high for exactly r
consecutive cycles that end at a rising edge of that domain, and the domain's
flops take one edge at the end of the window. For a 1:1 domain a pulse is a
single cycle of ``cg_en`` high. Outside mission mode, ``cg_en`` of a 1:r
domain changes only after a cycle that ends at a rising edge of that domain,
so a window is never cut short or stretched, except that the warm-reset
freeze ends an open window at once, and its domain then takes no edge. The
testbench clock gate passes a domain edge when ``cg_en`` was high in the last
cycle before it. The cycle of a pulse means the last cycle of its window.

A run
-----

1. A request is taken from ``sm_test_req``, from a software command, or from
   the periodic timer. Requests for one partition merge into one pending bit
   with source flags. A request that arrives while that partition's run is in
   progress stays pending and starts a new run afterwards. ``sm_test_req`` is
   sampled every cycle, so holding it high requests again as soon as the
   pending bit clears.
2. The scheduler admits the highest-priority pending partition that fits the
   budget (see `Scheduler`_).
3. The snapshot copies the partition's run configuration and interval table
   and checks them (see `Snapshot`_). A CRC or configuration error ends the
   run, and the partition is never touched.
4. The partition sequencer raises ``quiesce_req``, waits for ``quiesce_ack``,
   raises ``clamp``, drops every ``cg_en``, raises ``scan_en`` and sets
   ``tp_en`` to interval 0's value.
5. The pattern sequencer runs every interval. Each pattern is a load, which
   also unloads the previous response, and a capture window. After the last
   capture an unload-only pass (the flush) takes the final response.
6. The sequencer drops ``scan_en`` and ``tp_en``, raises ``reset_req`` while
   every ``cg_en`` is still 0, then restores ``cg_en`` to all ones, waits for
   ``reset_done`` high, drops ``reset_req``, waits for ``reset_done`` low,
   drops ``clamp``, drops ``quiesce_req``, waits for ``quiesce_ack`` low and
   reports done.

The cost of the run is counted against the budget from admission until done,
except while it is held and stopped.

Shift and capture timing
~~~~~~~~~~~~~~~~~~~~~~~~

All timing below is at the scan cells, which see ``part_scan_en`` through
the partition's scan-enable pipeline (see `Scan-enable pipeline`_), and at
the ports for every other signal. With a depth of 0 the two are the same. The
divider ``S`` (1 to 8) sets
one shift pulse every ``S`` cycles. ``S`` must be a multiple of the largest
ratio among the partition's domains. During shift, every domain takes a pulse
at every shift pulse, and every shift pulse cycle ends at a rising edge of
every domain. ``scan_in`` is stable in the cycle of each shift pulse.

The capture window between two loads runs as follows, with ``t0`` the cycle
of the last shift pulse of a load:

* ``scan_en`` is 0 from cycle ``t0 + 1``.
* ``dead_pre`` (0 to 15) cycles follow with ``scan_en`` = 0 and no pulse, so
  the window starts in cycle ``w = t0 + dead_pre + 1``.
* Domain ``d`` takes ``pulses[d]`` (0 to 4) consecutive pulses of its own
  clock. Its first pulse is in the first cycle at or after ``w +
  stagger[d]`` that ends at one of its rising edges. Pulse trains of
  different domains may overlap.
* With ``tc`` the cycle of the last capture pulse of any domain (``tc = w -
  1`` if no domain pulses), ``scan_en`` is 1 from cycle ``tc + 1``, and
  ``dead_post`` cycles follow with ``scan_en`` = 1 and no pulse.
* The first shift pulse of the next load is in the first cycle at or after
  ``tc + dead_post + 1`` that ends at a rising edge of every domain. It need
  not fall on the grid of the previous load's shift pulses.

For a ratioed domain these rules place the pulse cycle, the last cycle of its
window. The earlier cycles of the window may fall in the dead time.

``tp_en`` takes an interval's value after the capture window of the
previous pattern has ended and before the first shift pulse of the
interval's first load, so every capture of the interval sees it.

One pulse in a domain is a stuck-at capture, and two are launch and capture.
The per-pattern overhead is the number of cycles from ``t0`` to the first
shift pulse of the next load, minus ``S``. With ``S`` = 2, every domain at
1:1 taking two pulses, ``dead_pre`` = ``dead_post`` = 1 and the default
stagger, the overhead is at most 8 cycles in both builds. Interval
boundaries add no cycles when the next table entry has arrived and ``3 * (L -
1) * S + 4 * g >= 11``, where ``L`` is the chain length, ``S`` the divider
and ``g`` the number of cycles from the last shift pulse of a load to the
first of the next. The next entry has arrived once the interval has lasted
``FABRIC_ROUND_TRIP`` + ``P`` + 17 cycles, with ``P`` the partition count
(27 in the small build, 41 in the large), counted as its pattern count
times ``(L - 1) * S + g``, even when every slice prefetches and one snapshot
copies first. Every setting with the default stagger meets this. Shorter loads
lose at most two cycles at a boundary.

Scan-enable pipeline
~~~~~~~~~~~~~~~~~~~~

A large partition spreads its scan enable to the scan cells through 0 to 3
flop stages on the free-running ``clk``, placed inside the partition. The
depth ``N`` is ``TIMING.se_depth`` of that partition, snapshotted with the
rest of the run configuration. The scan cells then see ``part_scan_en`` of
cycle ``t - N`` in cycle ``t``. The block issues every ``scan_en`` change
``N`` cycles early, so the capture-window timing above holds at the scan
cells and the per-pattern overhead is the same at every depth. ``cg_en``,
``tp_en``, ``scan_in`` and ``scan_out`` are not delayed.

Wherever ``scan_en`` changes outside a capture window, the sequencer waits
for the pipeline:

* At scan entry the first shift pulse falls no earlier than the first cycle
  in which the scan cells see 1.
* At the exit of a run, and on an abort that finds ``part_scan_en`` high,
  ``reset_req`` rises exactly ``N + 1`` cycles after ``part_scan_en`` falls
  if ``reset_done`` is low, so the scan cells see 0 before any domain clock
  is restored. On an abort that finds it already low around a capture
  window, and in recovery, ``reset_req`` rises no earlier than ``N + 1``
  cycles after the fall. Its cycle then depends on when the abort arrives and
  on an open enable window, or on the guard's thaw and ``phase_ref``. The
  64-cycle abort bound holds at every depth.
* The depth is lost with a warm reset, so recovery waits as for depth 3.

The pipeline flops are reset with the partition. Because ``por_n`` also
resets every partition, they hold 0 after a power-on reset. During a warm
reset the port holds its frozen ``scan_en``, the pipeline settles to that
value within ``N`` cycles, and every ``cg_en`` of an out-of-service partition
is 0 throughout, so no domain takes an edge on a moving scan enable.

The invariants on mission values hold both at the ports and at the scan
cells.

Pattern generation
------------------

Each slice has a 64-bit ring generator ``R`` and a 64-bit hold register
``H``. A step is one advance of the generator. Steps are counted from the
last reseed, and the ``j``-th load shift (from 0) of pattern ``p`` (from 0)
of an interval with chain length ``L`` uses step ``i = p * L + j + 1``.

Ring generator
~~~~~~~~~~~~~~

``ring_step(R)`` rotates ``R`` up by one bit (bit 63 to bit 0) and then XORs
bit ``src`` of the old state into bit ``dst`` of the new one for four taps:

===== ===== ===== ===== =====
dst   9     26    29    55
src   3     13    13    49
===== ===== ===== ===== =====

Its characteristic polynomial is primitive. ``blh_pkg::ring_step`` is the
same function.

BIST stimulus
~~~~~~~~~~~~~

At a reseed, ``R`` and ``H`` both take the interval's seed. At step ``i``:

* ``R(i) = ring_step(R(i-1))``,
* ``H(i) = R(i)`` if the interval's ``hold_threshold`` is 0 or ``R(i)[3:0]
  >= hold_threshold``, else ``H(i) = H(i-1)``.

Chain ``c`` gets the phase-shifter bit ``PS(c) = H[t0] ^ H[t1] ^ H[t2]`` with
``b = c div 64``, ``t0 = c mod 64``, ``t1 = (c + 21 + 2b) mod 64`` and ``t2 =
(c + 43 + 5b) mod 64``. When the interval's ``weight_en`` is 1, the weight
code of chain group ``c div 8`` gives the bit shifted in, with indices modulo
``C``:

====== ========== =========================================
Code   Weight     Bit
====== ========== =========================================
0      1/2        PS(c)
1      1/4        PS(c) & PS(c+1)
2      3/4        PS(c) | PS(c+1)
3      1/8        PS(c) & PS(c+1) & PS(c+2)
4      7/8        PS(c) | PS(c+1) | PS(c+2)
5-15   1/2        PS(c)
====== ========== =========================================

With ``weight_en`` 0 every chain takes ``PS(c)``. During the flush the
generator does not step and every ``scan_in`` bit is 0.

ATE stimulus
~~~~~~~~~~~~

In ATE mode hold and weighting are off (``H`` follows ``R`` and chains take
``PS(c)``). ``R`` is cleared at the start of every pattern. Every ATE step
then takes one input word ``V`` of the owned width ``W``, and ``R(i) =
ring_step(R(i-1))`` with bit ``k`` of ``V`` XORed into bit ``(2k + 1) mod
64``. The first ``ate_init_cycles`` steps of a pattern fill the generator
without a shift, and the next ``L`` steps are the load shifts.

Chain convention
~~~~~~~~~~~~~~~~

In chain ``c`` of length ``L``, position 0 drives ``scan_out[c]`` and position
``L - 1`` takes ``scan_in[c]``. After a load, position ``j`` holds the bit
shifted in at load shift ``j``. The unload bit of chain ``c`` at a shift
pulse is ``scan_out[c]`` in the cycle of that pulse, so unload shift ``j``
returns position ``j``.

Response compaction
-------------------

At every unload shift, chain ``c`` is dropped if its mask bit is 1 (the
static ``CHAIN_MASK`` in BIST, the current pattern's mask in ATE mode), and
otherwise XORed into three lanes of ``NUM_CHANNELS`` (32 or 8). With ``a = c
mod 8``, ``g = c div 8``, ``G`` the number of channel groups (4 or 1) and
``(d1, d2)`` the pair at position ``g mod 21``, counting from 0, in the list
(1,2), (1,3), ..., (1,7), (2,3), ..., (6,7), the lanes for ``k`` = 0, 1 and 2
are::

  lane_k = 8 * ((g + k) mod G) + (a + e_k) mod 8,  e_0 = 0, e_1 = d1, e_2 = d2

For example, chain 9 has ``a = 1``, ``g = 1`` and the pair (1,3), so it feeds
lanes 9, 18 and 28 in the large build and lanes 1, 2 and 4 in the small build.
The three lanes are distinct modulo 8, so a single failing chain always
changes an odd number of lanes and an X in one chain blinds only its own
three. ``blh_pkg::compactor_lane`` is the same function.

MISR
~~~~

The MISR is 64 bits with polynomial x^64 + x^4 + x^3 + x + 1 in internal-XOR
form. At every counted unload shift, with ``V`` the lane vector placed so that
lane ``l`` is at bit ``l * 64 / NUM_CHANNELS``::

  M = (M << 1) ^ (M[63] ? 64'h1B : 0) ^ V

The signature of a stream of ``T`` vectors from ``M = 0`` is therefore the
remainder of the sum of ``V_t(x) * x^(T-1-t)`` divided by the polynomial.

Interval compare
~~~~~~~~~~~~~~~~

Unloads overlap the next load, so pattern ``p``'s response is unloaded during
pattern ``p + 1``'s load, and the last pattern of interval ``k`` is unloaded
during the first load of interval ``k + 1``. Interval ``k``'s signature covers
the unloads of the responses of its own patterns, in order. The MISR starts
from 0 for each interval. The unload during the first load of a run carries
mission state and never enters a signature. The last interval's last response
comes out in the flush. After the unload that completes interval ``k``, its
MISR is compared with its golden signature and cleared before the next
unload. A mismatch sets bit ``k`` of the failing-interval bitmap and sends an
interval record to the fail log.

ATE mode
~~~~~~~~

In ATE mode a partition uses the groups it owns, ``ATE.count`` = 1, 2 or 4
groups (1 in the small build) starting at ``ATE.base``, aligned to the count.
The owned width is ``W = 8 * count``. Group ``base + j`` carries word bits
``8j + 7`` to ``8j``. Each input word step takes one beat from every owned
group in the same cycle, and an output word leaves as one beat on every owned
group.

The input stream of a run is, for each pattern in run order:

#. ``Mw = C / W`` mask words for the unload that runs during this pattern's
   load (none for the run's first pattern). Bit ``b`` of mask word ``m``
   masks chain ``m * W + b`` when 1.
#. ``ate_init_cycles`` words that fill the ring generator.
#. ``L`` words, one per load shift.

After the last pattern come the ``Mw`` mask words of the final unload, and
nothing more. Each real unload (every pattern's response, in order) produces
``L`` output words. Output bit ``i`` is the XOR of every compactor lane ``l``
with ``l mod W = i``. A load shift waits until every owned input group has a
beat and every owned output group has room. The first shift of a load or of
the flush also waits until all ``Mw`` mask words of the unload it starts have
arrived. The flush takes no other input, so its later shifts wait for output
room only. A load shift can also wait for credits between the fabric and the
slice, so the shift rate of an ATE load is not specified. The interval table
still sets each interval's pattern count and ``tp_en``, and its seeds, golden
signatures, weights and hold thresholds are unused. The MISR and the golden
compare are off in ATE mode, and a run that completes reports PASS. When an
ATE run ends, whether completed or aborted, input beats still queued for its
groups are discarded, so the next run of those groups starts from an empty
stream. Beats that those groups accept before the run's ``sm_done`` can be
discarded too, so the tester sends the next run's stream only after that
``sm_done``. Output words that an aborted run had produced still leave on its
output groups. A run's input word steps wait while a word of an earlier run
has not yet left every group it went to, when the earlier run belonged to
another partition and sent that word to a group the new run owns, or belonged
to the same partition and used a different set of groups. The owned groups
still accept beats into their queues meanwhile. A pattern takes at least
``L * S`` cycles, with ``S`` the divider, plus the capture window.

Diagnosis
---------

When ``RUN_CTRL.diag_en`` is 1 in BIST mode and the normal pass has failing
intervals, the slice reruns each failing interval in increasing order (only
the lowest one when ``diag_first_only`` is 1) after the normal pass, in the
same run and still out of service. Reruns wait for a grant, and only one
partition reruns at a time. A rerun reseeds from the interval's seed, loads
its patterns again with the MISR off during the first unload, and after every
later unload, and after its own flush, sends a pattern record holding the
signature of that single unload (the MISR starts from 0 for each). Pattern
record ``p`` covers pattern ``p``'s response.

Each rerun asks for its own grant, and the grant goes to one requesting
partition whenever no rerun is active. A rerun that has not finished
``RERUN_LIMIT`` cycles after its grant ends at once with diag overflow set. The run's result and failing-interval bitmap
never depend on the fail log.

Fail log
~~~~~~~~

Records reach a 16-entry FIFO. Interval records (kind 0) hold partition,
interval, expected and actual signature, with pattern 0. Pattern records (kind 1) hold
partition, interval, pattern and actual signature, with expected 0. A slice
has one record in flight at a time and sends the next only after the log has
taken the previous one. A record counts as accepted only once it has entered
the log. In the normal pass, loads that start within one round trip (see
`Builds`_) after the cycle in which a record was sent go ahead, because the
log's answer cannot be back sooner. A load that starts later waits until the
log has taken the record, even when the log has room, for at most
``LOG_STALL_LIMIT`` cycles, after which the record is dropped and counted in
``FAILLOG_STATUS.dropped``. The limit counts only the cycles in which a
load is held for the record, or, at the end of the normal pass, the cycles
after the last load has ended. A cycle in which a load is still shifting, or
in which the load is held for another reason such as a budget hold, does
not count. A rerun waits for the log without dropping,
within its rerun limit. Records from different slices are taken
round-robin. The order of records of one slice is kept. A record still
waiting when its run is aborted, or when its rerun reaches the limit, is
discarded without being counted.

Result codes
------------

==== ================ ======================================================
Code Name             Meaning
==== ================ ======================================================
0    PASS             Every interval compared equal, or an ATE run completed
1    FAIL             One or more intervals mismatched
2    ABORTED          Ended by ``sm_abort`` or ``CMD_ABORT`` that came
                      before the result was fixed (see Aborts)
3    BUDGET           Cost above the budget, or held too long or past its
                      own cost
4    CRC              Table CRC did not match ``EXPECTED_CRC``
5    CONFIG           Illegal run configuration
6    QUIESCE_TIMEOUT  ``quiesce_ack`` did not rise in time
7    RESET_TIMEOUT    ``reset_done`` did not rise, or did not fall, in time
8    RECOVERED        Run ended by a warm reset and recovered
9    ACK_STUCK        ``quiesce_ack`` stayed high before a request or after
                      release (see Timeouts)
15   NONE             No run has ended since reset (``RESULT`` only)
==== ================ ======================================================

Every run end gives one ``sm_done`` pulse for its partition with
``sm_result``, sets ``IRQ_STATUS.done`` and updates the partition's
``RESULT`` register. A read whose first access cycle is the cycle of the
end's ``sm_done`` or later shows the end in ``RESULT`` and ``IRQ_STATUS``.
``RESULT`` holds the failing-interval bitmap and diag overflow of a run whose
patterns and reruns had finished, with every signature compared and the
log's answer to every fail-log record back in the slice, or the record
dropped, before an abort reached the slice, a rerun stopped by
``RERUN_LIMIT`` included, whatever its result. A run whose last record
follows its last compare keeps them for an ``sm_abort`` in or after the cycle
in which the log takes that record, two cycles before ``irq`` rises for it,
and leaves 0 for an earlier one.
Every end of a recover command repeats those of the faulted run it recovers,
unless a warm reset came after that run's admission. Every other end, a
recovery's included, leaves 0 in both. A run that
was admitted (its snapshot was requested) and did not pass also gives one
fault report, as does every recovery. A request cancelled before admission, or
refused for budget before admission, gives ``sm_done`` only. Two ends of one
partition never share a cycle. The scheduler refuses a request pending behind
a run only once the run has ended, so the refusal's ``sm_done`` comes after
the run's own. The order of the run's end and a cancellation of that request
is given under `Aborts`_. A warm reset clears the scheduler's run state, so a
request taken after the reset can be refused or cancelled before the end of a
run that the guard keeps or recovers. Each cycle in which ``sm_done[p]`` is
high carries one end, so two ends in consecutive cycles show as ``sm_done[p]``
high for two cycles.

Fault reports
~~~~~~~~~~~~~

The report stream holds at most one report per partition. A partition whose
report has not yet been taken is not admitted again, so no report is lost or
overwritten. Among waiting reports the order is free, and so is the order of two run
ends of different partitions in one cycle. ``sm_fault_valid``
holds with its fields until ``sm_fault_ready`` is high.

The waiting reports are reset by ``por_n`` only. A report that has not been
taken when the internal warm reset asserts is withdrawn while the reset is
asserted (``sm_fault_valid`` low) and offered again after it with the same
partition, code and interval, so every report is taken exactly once. A
report taken in the last cycle before the reset is not offered again. A
report enters its slot in the cycle after its ``sm_done``, so a report is
kept through the reset exactly when its ``sm_done`` showed before it, and
the end of a run that the reset stopped earlier comes back with its report
as described in `Run ends across a warm reset`_. The partition stays ineligible for admission until its report has been taken,
through the reset as well. A partition with a waiting report is in service
or faulted, and neither starts a recovery after the reset, so a kept report
never meets a RECOVERED report of the same partition.
``IRQ_STATUS.fault`` is cleared by the reset and is not set again by a kept
report. ``por_n`` discards every waiting report.

Scheduler
---------

Requests come from ``sm_test_req`` (class 0, highest), software commands
``CMD_START`` and ``CMD_KEYON`` (class 1), and the periodic timer (class 2). A
pending partition's class is the best class among its merged requests. The
priority key is the class, then ``PART_COST.prio`` (3 highest), then
round-robin among equals.

* A pending partition with ``UPDATE_MASK`` bit set is passed over, without
  blocking others, until the bit clears.
* A partition that is admitted, guarded, recovering or faulted, whose slice
  is still ending an earlier run, or whose previous fault report has not been
  taken, is not eligible and blocks nothing.
* A pending partition whose cost alone exceeds ``BUDGET`` ends with BUDGET
  as soon as no run of it is admitted, even while it is passed over or not
  eligible.
* The best eligible pending partition is admitted if its cost fits the
  enforced budget minus the counted sum. Among equal keys the first in
  round-robin order that fits is admitted. If none of them fits, nothing of
  lower priority is admitted until one does.

A run's cost is ``PART_COST.cost`` as it reads at admission, and a later
write to it changes only later runs. ``PART_COST.prio`` is read live, for
holds and resumes as well as for admissions, from the cycle given under
`Budget`_.

After the internal warm reset releases, the scheduler admits nothing for a
round trip (see `Builds`_) plus three cycles, which is 9 cycles in the small
build and 11 in the large build. Slice status that crossed the fabric before
the reset is never trusted, so a request taken in the first cycle after
release does not reach a guarded or recovering partition. Requests taken
during that time stay pending.

Budget
~~~~~~

The counted sum never exceeds the enforced budget. The scheduler acts on a
request that is high on ``sm_test_req`` in cycle c from cycle c + 2 on. It
acts on a ``BUDGET`` write, and on the priority that a ``PART_COST`` write
sets, from the cycle given below, with w the cycle in which the write
completes (``PREADY`` high).

===================== ==============
Write                 Acted on from
===================== ==============
``BUDGET``            w + 2
``PART_COST.prio``    w + 1
===================== ==============

In both builds, with nothing else pending, a request first high in cycle
w - 4 or earlier meets the old ``BUDGET`` value and one first high in cycle
w - 3 or later meets the new one. A request that is high only in cycles
before the completion of a ``BUDGET`` write can therefore be refused on the
old value, and its ``sm_done`` with BUDGET can come after the write. A new
priority ranks every admission, hold and resume that the scheduler decides
from that cycle on, and every earlier decision uses the old priority.

An increase of ``BUDGET`` is enforced at once. When ``BUDGET`` falls below
the counted sum, runs are held, lowest priority first, until the counted sum
of the rest fits. A held run stops at its next shift cycle outside a capture
window, within one capture window plus one shift period, and its cost leaves
the counted sum once its slice reports it stopped. Only a report sent after
the latest hold or resume of that run counts, so the scheduler ignores the
stopped status for a round trip plus three cycles after each hold change.
Budget writes in quick succession (lowered, raised and lowered again)
therefore never release the cost of a run that is still shifting. The
enforced budget takes the new value once the held runs have stopped. While a
decrease is pending, nothing is admitted or resumed. A held run whose cost
alone exceeds ``BUDGET``, or that stays held ``HOLD_LIMIT`` cycles, ends
through the abort exit with BUDGET. A budget end stops the run as an abort
does, in a cycle that is not specified. Held runs resume in priority order
as budget frees, before any new admission of equal or lower priority. A run
held while its snapshot is still copying is started with its hold already
set, and reports stopped before its first pulse. If it must end for budget
before it starts, it ends with BUDGET without touching the partition. A hold
that lands on an interval boundary reseeds and compares that boundary
exactly once.

Aborts
~~~~~~

``sm_abort[p]`` and ``CMD_ABORT`` bit ``p`` end partition ``p``'s pending
request, its admission, or its run. An abort and a request for one partition
in the same cycle: the abort wins and the request is dropped without an end
of its own. An abort when nothing is pending or running for that partition has
no effect. An abort of a run that also has a new request pending behind it
ends both, the run with its own ``sm_done`` ABORTED through the exit and the
pending request with another ABORTED, in either order. A second abort that
arrives before the first cancellation's ``sm_done`` has gone out merges into
it. A request that arrives after an abort is kept. When an abort meets a
pending request that the scheduler is refusing for budget, the order is free,
and the request ends once with either ABORTED or BUDGET.

============================================== =================================
Partition state when the abort arrives         Outcome
============================================== =================================
Pending, not admitted                          ``sm_done`` ABORTED, no report
Admitted, snapshot running                     Snapshot completes, partition
                                               untouched, ABORTED
Before the quiesce acknowledge is seen         ``quiesce_req`` falls within 64
                                               cycles, nothing else changes
From the acknowledge until ``reset_done``      No new pulse starts (an open
rises                                          window completes), ``scan_en``
                                               and ``tp_en`` low, ``clamp`` and
                                               ``reset_req`` high within 64
                                               cycles, then the normal exit
After ``reset_done`` has risen, in time for    The release completes normally,
the result                                     ABORTED
After the result is fixed                      Ignored by the run, which ends
                                               with its own result
============================================== =================================

Between the quiesce acknowledge and the scan-entry stop of the clocks, which
waits for the next reference cycle, the domain clocks still run as in
mission mode on mission state. The rule on new pulses applies from that stop
on.

The slice fixes a run's result in the cycle before its done report leaves
the slice. An abort that has reached the slice by then gives ABORTED (or
BUDGET for a budget abort), whatever the state of the release. For an abort
after ``reset_done`` has risen, this gives the following rule at the ports.
An abort on ``sm_abort`` in cycle 0 changes the result when the run's
``sm_done`` comes in cycle 2 ``S`` + 9 or later, which is cycle 11 in the
small build and cycle 13 in the large build. The last abort that changes the
result is therefore high 11 (small) or 13 (large) cycles before
``sm_done``. A ``CMD_ABORT`` write acts in the same cycle as ``sm_abort``
would in the cycle of the write's completion, so its completion must come at
least 11 (small) or 13 (large) cycles before ``sm_done``. An abort at this point never changes the timing of the release,
so the rule can be checked against the ``sm_done`` cycle of the same run.

An abort that comes after the result is fixed, up to and including the cycle
of ``sm_done``, is ignored for that run. The safety manager then sees
``sm_done`` with the run's own result (PASS or FAIL) fewer cycles after its
abort than stated above, and a fault report if that result is FAIL, so the
abort is never lost without trace. If a request for that partition is
pending behind the run, the abort cancels it, and the request ends with its
own ``sm_done`` ABORTED and no fault report. The two ends come in either
order. Otherwise the abort has no effect.
A result that is not PASS or FAIL (a timeout, ACK_STUCK or reset-timeout
fault) is kept even when an abort arrives in time.

``scan_in`` is not specified from the abort on. A 1:2 or 1:4 window that was
open at the abort completes in its own domain alone, so the chains of the
domains may differ by one shift.

The 64-cycle bound counts ``clk`` cycles from the first cycle the abort input
is high (or from the ``CMD_ABORT`` write's completion) to the cycle in which
the port shows the stated values. If a warm reset freezes the guard of an
out-of-service partition before then, the bound restarts when the guard
thaws. The run then ends through
recovery with RECOVERED, and recovery raises ``reset_req`` within 64 cycles
of the thaw unless ``reset_done`` is still high from before the reset.
The thaw comes after edge H' + T of the warm reset, at most T + 1 cycles
after ``rst_n`` rises for a pulse of 3 + ``S`` cycles or more and
3 + ``S`` + T cycles for a one-cycle pulse (see `Warm reset`_).

An abort from ``sm_abort`` reaches the slice's clock controller in cycle
``S`` + 4 after the abort input, the 5th in the small build and the 6th in
the large build, counting the input cycle as 0. An enable window that is open at the
partition in that cycle completes, and from the next cycle on no new pulse
starts.

Timeouts
~~~~~~~~

Every wait of the partition sequencer has a timeout. The quiesce waits use
``QUIESCE_TIMEOUT`` and the reset waits use ``RESET_TIMEOUT``, counted in
``clk`` cycles from the start of the wait. A wait starts in the cycle before
its request change shows at the port. A wait for an acknowledge to fall
before its request starts two cycles before the request would show if the
acknowledge were low. The count is 0 in the first cycle of the wait, and a
wait that is still open expires in the cycle in which the count reaches the
timeout value, so a value of 0 expires in the first cycle. An acknowledge
counts from the cycle it leaves the two-flop synchronizer. An acknowledge
seen in the same cycle as the expiry wins, and the sequence goes on. The
expiry of the last wait of a recovery or of a recover command gives
ACK_STUCK, as in a normal run. ``QUIESCE_TIMEOUT``, ``RESET_TIMEOUT``,
``LOG_STALL_LIMIT`` and ``RERUN_LIMIT`` are read live. A write acts on runs
and recoveries in progress within one round trip of its ``PREADY``, and an
open wait expires once its count reaches the new value.

The expiry is registered before its end is formed, so the end leaves the
sequencer in the cycle after the expiry, which is cycle t of `Run ends
across a warm reset`_, and ``sm_done`` shows L cycles later. With s the
first cycle in which the port shows the request change (or would show it,
for a wait before a request) and T the timeout value, ``sm_done`` is high
in cycle s + T + L for a wait that opens with a request change and in
cycle s + T + L - 1 for a wait before a request. The examples are for the
small build (L = 6), and the large build shows each ``sm_done`` one cycle
later.

=============== ====================================== === ====== ===========
Result          Wait, with its port change in cycle s  T   Expiry ``sm_done``
=============== ====================================== === ====== ===========
QUIESCE_TIMEOUT ``quiesce_req`` rises in cycle 100,    64  163    170
                ``quiesce_ack`` never rises
ACK_STUCK       ``quiesce_req`` falls at release in    64  163    170
                cycle 100, ``quiesce_ack`` stays high
ACK_STUCK       ``quiesce_ack`` high before the        64  162    169
                request, which would show in cycle 100
RESET_TIMEOUT   ``reset_req`` rises in cycle 100,      60  159    166
                ``reset_done`` never rises
=============== ====================================== === ====== ===========

Each wait gives its own result on expiry:

=============================== ==================== ===========================
Wait                            Result on expiry     Outputs after expiry
=============================== ==================== ===========================
``quiesce_ack`` low before the  ACK_STUCK            Untouched
request
``quiesce_ack`` high            QUIESCE_TIMEOUT      ``quiesce_req`` withdrawn
``reset_done`` low before the   RESET_TIMEOUT,       Held, faulted
request                         faulted
``reset_done`` high             RESET_TIMEOUT,       Held, faulted
                                faulted
``reset_done`` low after        RESET_TIMEOUT,       Held, faulted
``reset_req`` falls             faulted
``quiesce_ack`` low after       ACK_STUCK            Mission values
release
=============================== ==================== ===========================

"Held" means every partition output keeps its value and the partition stays
out of service. A faulted partition leaves that state
only by ``CMD_RECOVER`` or ``por_n``. ``CMD_RECOVER`` restarts the exit from
the reset handshake, with its timeouts, and ends with ``sm_done``. Its result
is RECOVERED when the exit completes, or RESET_TIMEOUT again. An abort that
meets a reset-done expiry is dropped with the run, which ends with
RESET_TIMEOUT, and it never carries over into a later recover. A recover for
a partition that is not faulted has no effect. A recover waits until the
partition's previous fault report has been taken. That includes the report
of a run end that reaches the scheduler before the recover has gone out, in
the same cycle as well, and of a RESET_TIMEOUT end kept through a warm reset,
for which the recover waits while bit 4 of the partition's ``STATUS`` is
set. Every expiry releases the run's cost.

Snapshot
--------

At admission the snapshot copies the partition's configuration registers into
the slice's run registers and its interval table entries ``0`` to
``num_intervals - 1`` from the shadow table into the active table, one entry
per cycle. It computes a CRC-32C over the copied entries, taken in entry order as one byte stream, and compares it
with ``EXPECTED_CRC``. The CRC is the standard reflected CRC-32C (polynomial
1EDC6F41h, initial value FFFFFFFFh, final XOR FFFFFFFFh) over the bytes of
each entry's five words in the order seed low, seed high, golden low, golden
high, control, each word least significant byte first.

The snapshot ends with a configuration error when any of these holds:

* a domain's ratio code is 3, or the divider is not a multiple of the largest
  ratio among the partition's domains,
* a domain's pulse count is above 4,
* in ATE mode, the group count code is above what the build allows, the base
  is not aligned to the count, or an owned group's ``ATE_OWNER`` does not name
  this partition with its enable set.

A configuration error is reported ahead of a CRC error. While a snapshot
runs, APB and TAP accesses to the window space (1000h to 1FFFh, every
partition, mapped or not) and to the table space (8000h and up, mapped or
not) wait, with ``PREADY`` low on APB and the TAP access pending. Every other
access goes on. A snapshot does not start while such an access is waiting or
a read-modify-write holds the window port (see `Partition windows`_), so an
access waits for one snapshot at most. A write to a partition's window or
table while it is running lands in the shadow copy and reaches its next run.
The slice's run registers and its region of the active table change only
through that partition's own snapshot.

Register access
---------------

Both masters see one register space through one register-file port. The APB
takes exactly two wait states for a read and one for a write (``PREADY`` high
in the third and second access cycle), except while a snapshot holds the
access off, after which the same waits apply. A held read has ``PREADY`` in
access cycle 28 at the latest in the small build and 29 in the large build,
and a held write one cycle earlier.

A warm reset never splits a transfer. The register file takes no transfer
from the cycle the guard freezes until it thaws, and a transfer is either
carried out and completed before the internal reset or carried out once after
it. Counting as the first the first rising edge of ``clk`` at which ``rst_n``
is sampled low, the guard freezes after edge 3 + ``S``. A transfer that
finds the register file free is taken at the end of its first access cycle,
so one whose first access cycle ends at edge 3 + ``S`` or earlier is taken
before the freeze. The two cases are:

* A transfer that the register file took before the freeze completes with
  its normal waits in the frozen cycles before the internal reset asserts.
  Its effect then meets the reset like that of any earlier write. A register
  write is cleared by the reset, and a committed table entry is kept.
* A transfer that it had not taken, or whose setup phase falls in the
  freeze or the reset, waits with ``PREADY`` low until the guard thaws. It
  is taken as the guard thaws and carried out once against the state that
  the reset left, with ``PREADY`` one cycle after it is taken for a write
  and two cycles after for a read. A table commit carried out this way finds
  its master's staging register empty, so it is refused with ``PSLVERR`` and
  the entry keeps its earlier contents.

``PREADY`` is never high from the cycle the internal reset asserts until the
guard thaws. When ``rst_n`` stays low for at least 6 + ``S`` cycles, a transfer whose
``PREADY`` comes while ``rst_n`` is still low was therefore carried out before
the reset, and one whose ``PREADY`` comes after ``rst_n`` rises was carried
out after it.

``PSLVERR`` is 1 for an unmapped address, a write to a read-only register, a
write refused by the lock, a partial-strobe write to a table word, a mismatched table commit, and
a refused ``ATE_OWNER`` write. A refused write changes nothing, except that
a refused table commit still empties its master's staging register (see
`Table words`_). Reads of write-only registers return 0 without error, and an
unmapped read returns 0 with ``PSLVERR``.

For registers, ``PSTRB`` selects the bytes written. When APB and TAP write one
register in the same cycle, the APB write is applied first and the TAP write
second, so both land and the TAP's value remains. For command and W1C
registers both take effect. If the APB write sets the lock in that cycle, the
TAP write is refused. Two table commits (writes to ``CONTROL``) in one cycle
share the one shadow table port, so the TAP commit waits a cycle and lands
after the APB commit. When both commit the same entry, the TAP's entry
remains. Two window writes in one cycle share the window port in the same
way (see `Partition windows`_).

Partition windows
~~~~~~~~~~~~~~~~~

The stored window words (``RUN_CTRL`` to ``EXPECTED_CRC``, ``CHAIN_MASK`` and
``WEIGHT``) of every partition are held in a shadow window RAM with one port,
which the APB, the TAP and the snapshot share. ``RESULT`` and ``STATUS`` are
status and do not use the port. A window read and a window write with all
four strobes take the port for the cycle in which the register file takes
them. A window write with fewer strobes is a read-modify-write. It reads the
word in the cycle it is taken and writes the merged word in the next, so the
bytes it does not strobe keep their value, and it holds the port for both
cycles. It keeps the one wait state of every write, and its ``PSLVERR`` and
lock check are decided in the first cycle. A TAP write always has four
strobes, so only APB writes are read-modify-writes. Window reads keep the two
wait states of every read.

Every window word reads its reset value after ``por_n`` and after ``rst_n``
until it is written, from the first access after the reset and without an
extra wait, and a snapshot copies the reset value of every word not written
since the reset. This holds whatever the RAM held before the reset, because
the RAM is not cleared. The window port takes no new access from the cycle
the guard freezes, so no window write is in progress when the internal reset
asserts.

The outcome of each meeting on the window port:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB and TAP write window words in one cycle, APB with all four strobes
     - The APB write lands in that cycle and the TAP write in the next. When
       both write one word, the TAP's value remains.
   * - APB with fewer strobes and TAP write window words in one cycle
     - The APB read-modify-write holds the port for that cycle and the next,
       and the TAP write lands in the cycle after. When both write one word,
       the word ends with the TAP's value in all four bytes.
   * - A TAP window access arrives during the second cycle of an APB
       read-modify-write
     - The TAP access waits one cycle, then reads or writes the merged word.
   * - APB and TAP read window words in one cycle, or one reads and the
       other writes
     - APB goes first and the TAP access waits one cycle, as for every
       register.
   * - A read-modify-write and a snapshot start meet, for the same partition
       or another
     - A snapshot does not start while an access to the window or table
       space waits or a read-modify-write holds the port. A window write whose
       ``PREADY`` comes before the snapshot's hold-off is complete, both
       cycles of a read-modify-write included, before the snapshot reads the
       first window word, so that snapshot copies it. A write that the
       snapshot holds off lands after it and reaches the next run.
   * - ``rst_n`` asserts during a read-modify-write
     - A read-modify-write taken before the guard freezes writes its merged
       word in the next cycle, before the internal reset asserts, and
       completes with ``PREADY`` as described above. The reset then returns
       the word to its reset value. One that had not been taken is carried
       out once after the thaw and merges into the reset value.
   * - ``rst_n`` asserts during a snapshot's window reads
     - The snapshot reads no further window word from the freeze on, sends
       no response and its run is dropped. After the thaw every window word
       reads its reset value until written, and the next snapshot of the
       partition copies the reset values, with the CRC and legality checks
       as for any snapshot.
   * - The TAP sets the lock between the two cycles of an APB
       read-modify-write, or in the cycle the APB write is taken
     - The read-modify-write was taken before the lock, so it lands. The
       lock refuses only writes taken after it is set. When an APB write of
       a configuration word meets a TAP write of ``LOCK_KEY`` in one cycle,
       the APB write is taken first and lands.

Table words
~~~~~~~~~~~

A table entry is written as five 32-bit parts. Writes to the seed and golden
parts stage them in the writing master's own staging register, tagged with
the entry's address. A staged part for a different entry discards the parts
staged before. A write to the control part commits the entry into the shadow
table when all four other parts are staged for that entry, and is refused
otherwise. Either way the staging register then empties. APB and TAP stage
independently, so their part writes may interleave, even in one cycle. Table
writes need all four strobes. A write to any part with fewer strobes is
refused and leaves the staging register as it was, even on ``CONTROL``.
Reads return the committed shadow contents.

Lock
~~~~

Writing ``LOCK_KEY`` (4C4F434Bh) with all four strobes to ``LOCK`` sets the
lock, and only ``por_n`` or ``rst_n`` clears it. Any other write to ``LOCK``
is accepted and has no effect. Once locked, writes to configuration registers
(marked C in the map) are refused on both ports, and the TAP cannot write at all.
Tables, ``EXPECTED_CRC``, ``UPDATE_MASK``, commands, ``IRQ_STATUS``,
``IRQ_ENABLE`` and ``FAILLOG_POP`` stay writable from APB.

Register map
~~~~~~~~~~~~

Access types are RO (read only), RW, C (configuration, read-write until
locked), W1C and WO (write only, reads 0). Reset values are 0 unless given.
Bits that a register does not list read as 0, and writes to them are ignored.

Global registers:

======= ================ ==== =================================================
Offset  Name             Type Fields
======= ================ ==== =================================================
000h    ID               RO   [31:16] block code 424Ch, [15:8] major
                              release, [7:0] minor release. Reads
                              424C0100h (release 1.0)
004h    BUILD            RO   [7:0] P, [15:8] maximum chain length,
                              [19:16] D, [27:20] NUM_CHANNELS
008h    CHAINS           RO   [15:0] C
010h    LOCK             RW   write LOCK_KEY to lock, read [0] locked
014h    BUDGET           C    [15:0] budget, reset FFFFh
018h    HOLD_LIMIT       C    [31:0] cycles, reset FFFFFFFFh
01Ch    TIMER_PERIOD     C    [31:0] cycles between expiries, 0 is off
020h    KEYON_MASK       C    [P-1:0]
024h    PERIODIC_MASK    C    [P-1:0]
028h    UPDATE_MASK      RW   [P-1:0] partitions passed over by the scheduler
030h    CMD_START        WO   [P-1:0] software request
034h    CMD_ABORT        WO   [P-1:0] abort
038h    CMD_RECOVER      WO   [P-1:0] recover a faulted partition
03Ch    CMD_KEYON        WO   [0] request every partition in KEYON_MASK
040h    QUIESCE_TIMEOUT  C    [15:0] cycles, reset FFFFh
044h    RESET_TIMEOUT    C    [15:0] cycles, reset FFFFh
048h    LOG_STALL_LIMIT  C    [15:0] cycles, reset 0100h
04Ch    RERUN_LIMIT      C    [23:0] cycles, reset FFFFFFh
050h    IRQ_STATUS       W1C  [0] done, [1] fault, [2] log, [3] log drop,
                              [4] rerun overflow
054h    IRQ_ENABLE       RW   same bits as IRQ_STATUS
060h    PENDING          RO   [P-1:0] pending requests
064h    RUNNING          RO   [P-1:0] admitted and not yet done
068h    HELD             RO   [P-1:0] held
06Ch    COUNTED          RO   [15:0] counted sum, [31:16] enforced budget
070h    OUT_OF_SERVICE   RO   [P-1:0]
074h    FAULTED          RO   [P-1:0]
080h    FAILLOG_STATUS   RO   [7:0] entries, [31:16] dropped records
084h    FAILLOG_INFO     RO   [31] not empty, [30] kind, [27:24] partition,
                              [19:16] interval, [11:0] pattern
088h    FAILLOG_EXP_LO   RO   head record expected [31:0]
08Ch    FAILLOG_EXP_HI   RO   head record expected [63:32]
090h    FAILLOG_ACT_LO   RO   head record actual [31:0]
094h    FAILLOG_ACT_HI   RO   head record actual [63:32]
098h    FAILLOG_POP      WO   [0] removes the head record
0A0h+4g ATE_OWNER        C    [3:0] partition, [8] enable, one per group
100h+4p PART_COST        C    [7:0] cost, [9:8] priority, one per partition
======= ================ ==== =================================================

``IRQ_STATUS`` bits are set by their events and cleared by writing 1. A set
and a clear of one bit in the same cycle leave it set. ``irq`` is high while
any bit of ``IRQ_STATUS`` and ``IRQ_ENABLE`` are both 1. It is registered, so
a write to either register reaches ``irq`` in the second cycle after the
write's ``PREADY``. The timer counts
``clk`` cycles and restarts when a write changes ``TIMER_PERIOD``. An ``ATE_OWNER``
write is refused while the partition it names, or the one it replaces, is
running, whether or not its enable bit is set, and an owner that names a
partition beyond the build's count acts as disabled. ``ATE_OWNER`` and
``PART_COST`` are unmapped for a group or partition that the build lacks.
While bit 31 of ``FAILLOG_INFO`` is 0, its other fields and the
``FAILLOG_EXP_LO`` to ``FAILLOG_ACT_HI`` registers are not specified.
``FAILLOG_POP`` on an empty log has no effect, and pops from both masters in
one cycle remove two records. ``FAILLOG_STATUS``
saturates its dropped count at FFFFh.

Partition window at 1000h + 100h × p:

======= ================ ==== =================================================
Offset  Name             Type Fields
======= ================ ==== =================================================
00h     RUN_CTRL         C    [0] mode (0 BIST, 1 ATE), [1] diag_en,
                              [2] diag_first_only, [7:4] intervals − 1,
                              [10:8] divider − 1, [22:16] chain length − 1
04h     TIMING           C    [3:0] dead_pre, [7:4] dead_post,
                              [9:8] se_depth, reset 11h
08h     CAPTURE          C    [3d+2:3d] pulses of domain d, reset 1 each
0Ch     STAGGER          C    [4d+3:4d] offset of domain d, reset d
10h     RATIO            C    [2d+1:2d] domain d: 0 1:1, 1 1:2, 2 1:4
14h     ATE              C    [1:0] base group, [5:4] count code (0 one
                              group, 1 two, 2 four), [11:8] init cycles
18h     EXPECTED_CRC     RW   [31:0]
20h     RESULT           RO   [3:0] last result, [4] diag overflow,
                              [31:16] failing-interval bitmap, reset 0Fh
24h     STATUS           RO   [0] pending, [1] running, [2] held,
                              [3] out of service, [4] guarded,
                              [5] recovering, [6] faulted
40h+4w  CHAIN_MASK       C    chains 32w+31 to 32w, 1 masks, C/32 words
60h+4w  WEIGHT           C    [4i+3:4i] weight code of chain group 8w+i,
                              C/64 words
======= ================ ==== =================================================

Chain length above the build's maximum cannot be written (the field is as
wide as the build needs). Unused high bits read as 0.

Interval table of partition p, entry k, at 8000h + 200h × p + 20h × k:

======= ============ =====================================================
Offset  Part         Fields
======= ============ =====================================================
00h     SEED_LO      seed [31:0]
04h     SEED_HI      seed [63:32]
08h     GOLDEN_LO    golden signature [31:0]
0Ch     GOLDEN_HI    golden signature [63:32]
10h     CONTROL      [11:0] patterns − 1, [19:12] tp_en, [20] weight_en,
                     [24:21] hold_threshold; writing commits the entry
======= ============ =====================================================

Offsets 14h to 1Fh of an entry are unmapped. ``CONTROL`` bits 31 to 25 are
stored, read back and covered by the CRC. The ``ATE.base`` field keeps both
bits in both builds, so a base the build cannot hold is a configuration
error.

TAP
---

The TAP follows the IEEE 1149.1 state machine with a 4-bit instruction
register, captured as 0001b. Test-Logic-Reset selects IDCODE.

=========== ======= =========================================================
Instruction Code    Data register
=========== ======= =========================================================
IDCODE      0001b   32 bits, 1B1E0001h
REGACC      1000b   50-bit register access
BYPASS      1111b   1 bit; every other code also selects BYPASS
=========== ======= =========================================================

REGACC is shifted least significant bit first. Update-DR with a read or write
operation sends one access to the register file across a four-phase
handshake, unless an access is still in flight, in which case the update is
ignored. Capture-DR loads the status of the last access.

=========== ===================================== ===========================
Bits        Shifted in (update)                   Captured (status)
=========== ===================================== ===========================
[1:0]       0 none, 1 read, 2 write, 3 none       [0] done, [1] error
[17:2]      byte address                          [2] core in reset,
                                                  [3] busy, others 0
[49:18]     write data                            read data of the last read
=========== ===================================== ===========================

A TAP write uses all four byte strobes. A TAP access that meets an APB
access in one cycle waits one cycle, except when both are writes, which land
together as described under `Register access`_, unless both are table commits
or both are window writes (see `Partition windows`_). Error is set for the same
cases that give ``PSLVERR`` on APB, and for any TAP write once the lock is set.

Status reports core in reset from one ``clk`` cycle after the guard freezes
until the second ``tck`` edge after the guard's first thawed ``clk`` cycle,
and so throughout the internal warm reset. An update while it does completes
at once with done and error set and busy clear, and has no effect. An update
while an access is in flight is ignored, also while status reports core in
reset. An access that the TAP started before it reported core in reset is
carried out exactly once. If the core granted it before the guard froze, it
takes effect then, and its status can show done while the reset still runs.
Otherwise it is carried out after the reset, against the register state that
the reset left (a table commit whose staged parts the reset cleared is refused
with error). The core half of the handshake is reset by ``por_n`` only, so a
warm reset neither loses nor repeats an access that the core has granted.

``trst_n`` must be released with ``tms`` held high, as IEEE 1149.1
recommends, so no TAP flop leaves its reset value on the release edge. The
timing constraints rely on this. ``trst_n`` in mid-access resets the TAP
controller and the status, but it does not withdraw the access. The core
carries it out exactly once, and status reports busy until the handshake has
returned to idle, so an update before then is ignored. Once the access
completes, status shows its done, error and read data as for any other
access. The request and its acknowledge synchronizer are reset by ``por_n``
only, because a withdrawn request could still be granted by the core, and its
late acknowledge would complete the next access before the core had carried
it out. ``por_n``
puts the TAP in Test-Logic-Reset as ``trst_n`` does. The TAP leaves it two
``clk`` cycles after ``por_n`` rises, whether or not ``tck`` runs, so the first
``tck`` edge afterwards already steps the state machine.
