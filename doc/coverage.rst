Code and functional coverage
============================

Every simulation that ``make test`` runs is built with Verilator coverage
and writes its own ``coverage.dat`` into its build folder, so coverage needs
no second regression. The unit and slice testbenches record line (each
branch arm is its own bucket), expression and user cover points. The
top-level testbenches record line and user cover points, and the toggles of
the top-level ports come from a monitor in the top-level testbench.
``make coverage`` then merges the data with ``verilator_coverage`` and
checks it per RTL unit. The test builds at another reach-stage count (the
top-level group of ``make test-top-stages`` and any build given
``FABRIC_STAGES``) record no coverage, so only the shipped builds count.

Running it
----------

Run the tests first, then merge and check::

    make test
    make coverage

``.ci/run`` runs ``make coverage`` as soon as ``make test`` has ended, while
the mutants and proofs may still be running. To check one
build only, for example after running only the small-build tests, set
``COVERAGE_BUILDS=small``. The merged data, the annotated sources
(``annotated/``) and the list of every uncovered point (``uncovered.txt``)
are written to ``build/coverage/``. Like every other target, ``make
coverage`` ends with a line ``N passed, N failed``.

``COVERAGE=0`` builds every testbench without coverage. The mutant runs use
it, because they need only the verdict of each test, and they add Verilator
flags of their own through ``SIM_FLAGS``. The flags are set in
``dv/coverage/coverage.mk``, which every ``.mk`` includes, so a testbench
run through its own ``.mk`` (for example ``make -f dv/slice/slice.mk``) is
built the same way as under ``make test``.

=========================== ==================================================
Variable                    Meaning
=========================== ==================================================
``COVERAGE``                1 (default) builds with coverage, 0 without
``COVERAGE_BUILDS``         Builds whose data is merged, ``large small``
``COVERAGE_KNOWN_MISSES``   Units and cover points that are under target
                            today, each listed in the README's known issues
``COVERAGE_EXCLUSIONS``     Exclusion file, ``dv/coverage/exclusions.txt``
``SIM_FLAGS``               Further Verilator flags of every testbench build,
                            empty by default
``SIM_OPT``                 C++ optimization of the unit and sample
                            builds, ``-O0`` (the slice build takes
                            ``SLICE_OPT``, ``-O1``)
=========================== ==================================================

Failing runs
------------

A run that fails still writes its coverage data, and it still fails.
Verilator's own ``vl_fatal``, which ``$stop``, ``$fatal`` and the error
limit of ``+verilator+error+limit`` all end in, exits before the coverage
file is written. The coverage builds therefore compile
``dv/coverage/blh_cov_fatal.cpp`` with ``-DVL_USER_FATAL``. Its
``vl_fatal`` prints the same error, writes the coverage file and exits with
status 1. Note that no ``final`` block runs on this path, so the port
toggle monitor appends to its record while the run goes on instead of
writing it at the end. A run that its time limit (``timeout``) kills writes
no data, and ``make coverage`` fails on the missing file.

What is checked
---------------

A unit is one module file under ``rtl/`` outside ``rtl/chk``. Line and
branch points of all instances, tests and builds are merged per source line,
so a line counts as covered when any run reached it in any instance. The
report prints line, FSM state, FSM arc and expression figures per unit and
fails on the following.

* A unit below 95% line coverage or below 100% FSM state coverage.
* A module of the build's file list that has procedural code but no line
  points in the data. ``blh_lbist`` has none, so it is only printed.
* A run of ``make test`` whose ``coverage.dat`` is missing, for example
  because it was never run, did not build or was killed at its time limit.
* A bit of a top-level port of ``blh_lbist`` that does not toggle both ways
  in the top-level runs of a build, including every scan chain, ATE channel,
  test-point and clock-gate enable.
* A functional cover point that the top-level runs never hit. The
  ``abort_seq`` bins also count from the slice runs (see below).
* An exclusion without a reason, or a ``line`` or ``expr`` exclusion whose
  pattern does not match exactly one place in its file or whose lines hold
  no point in the data.
* An excluded line or expression point that a run reached.

FSM arcs and expressions are printed with every unhit arc listed, but they
have no target. Expression figures come from the unit and slice runs only,
so logic that only the top-level tests reach (``blh_lbist`` itself and
paths of the central units that their unit tests miss) has no expression
figure. Cover points of the bound checkers in ``rtl/chk`` are counted
and listed when unhit, without failing the target.

A unit or cover point named in ``COVERAGE_KNOWN_MISSES`` is reported as
``MISS`` and does not fail the target. Name a unit by its file stem (for
example ``blh_diag``) and a cover point as the report prints it.

FSM coverage
------------

Verilator 5.052 accepts ``--coverage-fsm`` but instruments none of the state
machines of this design, so FSM coverage comes from covergroups instead.
``dv/coverage/blh_cov_binds.sv`` binds ``blh_fsm_cov`` to the state
register of every FSM, with a number per FSM. The module samples each state
it enters and each change from one state to another, coded as the FSM
number followed by the state encodings, into one covergroup in
``blh_cov_pkg``. Every covergroup of the testbench has exactly one instance
in that package, because Verilator writes the bins of only the first
instance of a covergroup to the coverage file. A testbench that binds no
cover module never builds the collector, and Verilator then writes its bins
with random counts. The collector therefore samples one sentinel bin when it
is built, and ``make coverage`` drops the covergroup bins of every file in
which that bin does not read exactly 1. Arc coverpoints hold 256 bins each,
one per FSM, because larger bin arrays count wrongly in Verilator 5.052. ``scripts/coverage_report.py`` reads
the state names and encodings from the enum in the RTL and the arcs from the
``case`` on the state register in the next-state logic. An assignment ahead
of that ``case`` counts as an arc from every state. An arc that was taken but
is not found in the ``case`` is added and printed, so you can see where the
parse falls short.

=================== ============================== ==========================
FSM number          Unit                           State register
=================== ============================== ==========================
0                   ``blh_part_seq``               ``state_q``
1                   ``blh_pat_seq``                ``state_q``
2                   ``blh_clk_ctrl``               ``state_q``
3                   ``blh_decomp``                 ``phase_q``
4                   ``blh_snapshot``               ``state_q``
5                   ``blh_sched_admit``            ``snap_state_q``
6                   ``blh_diag``                   ``rerun_state_q``
7                   ``blh_tap_bridge``             ``core_state_q``
8                   ``blh_tap_ctrl``               ``state_q``
9                   ``blh_reset_ctrl``             ``state_q``
=================== ============================== ==========================

Functional cover points
-----------------------

The functional cover points sit in two bind modules. ``blh_slice_cov`` is
bound into every slice and ``blh_top_cov`` into the top-level testbench.
Every point is counted from the top-level runs, and the ``abort_seq`` bins
are counted from the slice runs as well. The scheduler forwards an abort
only for a pending or admitted run, so from the ports an abort never reaches
a slice whose sequencer is in ``start``, ``faulted`` or ``recovery``. The
slice testbench drives the abort input directly, so a slice test can abort
the sequencer in these states. No other point counts from the
slice runs, because the slice testbench sets configurations that the
registers cannot. Their cover properties merge
over all instances, and they sample the covergroups of ``blh_cov_pkg``, so a
slice point is hit when any slice hits it.

======================================= ======================================
Point                                   Hit when
======================================= ======================================
``abort_seq.<state>``                   A new abort reaches a slice whose
                                        partition sequencer is in that state
``abort_clk.<state>``                   The same for the clock-controller
                                        state
``abort_launch_capture``                An abort arrives inside a capture
                                        window after its first pulse
``abort_rerun``                         An abort arrives during a diagnosis
                                        rerun
``pulses_ratio.pN_rM``                  A run starts with a domain of ``N``
                                        capture pulses at ratio 1:``M``
``divider.divider_m1[d]``               A run starts at shift divider ``d+1``
``dead_pre``, ``dead_post``             A run starts with dead time 0 or 15
``se_depth.depth[d]``                   A run starts at scan-enable depth ``d``
``weight_on``, ``weight_off``           A BIST shift with weighting on or off
``hold_fill_on``, ``hold_fill_off``     A BIST shift with a hold threshold
                                        other than 0, or 0
``hold_reseed``                         A budget hold is set while the PRPG
                                        reseeds at an interval boundary
``ate_one_group`` (two, four: large)    An ATE run starts owning 1, 2 or 4
                                        groups
``ate_fifo_full``, ``ate_fifo_empty``   The decompressor input FIFO of an ATE
                                        run is full or empty
``rerun_limit``                         A run ends with the rerun overflow
``done_result.<code>``                  ``sm_done`` with that result code
``fault_code.<code>``                   A fault report with that code is taken
``fault_ready_wait``                    A report is taken after
                                        ``sm_fault_ready`` was low at least 8
                                        cycles
``table_write_mid_run``                 An APB table write to a running
                                        partition
``unmasked_x``                          A partition with an X source on an
                                        unmasked chain shifts
``apb_tap_same_write``                  APB and TAP write one register in one
                                        cycle
``two_ate_runs`` (large)                Two slices run in ATE mode at once
``log_full_drop``                       A fail record is dropped
``source_priority.<class>_p<n>``        A partition is admitted for a safety,
                                        software or timer request at
                                        priority ``n``
``all_busy``                            Every partition is running at once
``budget_raised_held``,                 ``BUDGET`` rises or falls while a run
``budget_lowered_held``                 is held
======================================= ======================================

The APB and TAP write in one cycle is also checked from the ports by the
top-level test ``apb_tap_same_cycle``. It measures the latency from an APB
write of ``IRQ_ENABLE`` to ``irq``, then the cycle in which a TAP write of
``IRQ_ENABLE`` reaches ``irq``, which places the TAP write in ``clk`` cycles
against the APB write without an internal probe. It then writes
``HOLD_LIMIT`` from both ports with the APB write one cycle before, in and
one cycle after the TAP write, and sets the lock from APB against a TAP
write in the same three positions.

Port toggles
------------

``dv/tb/blh_port_toggle_mon.sv`` is bound into ``blh_lbist`` in the
top-level coverage builds. It places one ``blh_port_toggle_bits`` per port,
which keeps a rise and a fall vector for the port and updates both with
whole-vector operations on every change of the port. Recording starts 1 ps
into the run, so the first values driven by the testbench do not count as
toggles. At that point the module writes a line ``port[bit] rise 0`` and
``port[bit] fall 0`` for every bit into ``port_toggles.txt`` in the run's
output folder (``+OUT``), and it appends ``port[bit] rise 1`` or
``port[bit] fall 1`` the first time a bit moves that way. The bit is
numbered across the whole packed port from 0 at the least significant end
(``part_scan_in[p * NUM_CHAINS + c]``). ``make coverage`` adds the lines of
every top-level run listed for a build and fails when a file is missing or a
line cannot be parsed, when a port of ``rtl/top/blh_lbist.sv`` has no
record, or when a bit never toggled one way.

The top-level tests ``fault_intervals`` and ``fault_interval_bits`` report
failing intervals above 3, so the upper bits of ``sm_fault_interval`` rise
and fall. ``fault_interval_bits`` reports intervals 5, 9 and 6 and then a CRC
error with interval 0. ``result_codes`` gives every result code from 2 to 9
on partition 0, whose runs otherwise only pass, and codes 4, 9 and 2 on
every other partition, so every bit of ``sm_result`` rises and falls.

Verilator's own toggle coverage (``--coverage-toggle``) is not used,
because it instruments every signal of the design and made the top-level
runs five to ten times slower.

Exclusions
----------

Only logic that cannot be reached is excluded, such as the default arm of a
``case`` that names every state its register can take. Reachable logic gets
a test instead. ``dv/coverage/exclusions.txt`` holds one exclusion per line,
each with its kind, its point and the reason.

A ``line`` or ``expr`` exclusion names its point by the source text rather
than by a line number. The point is the file and a Python regular expression
between slashes, which ends at the first slash followed by a space. The
expression must match exactly one place in the file, and every line from
the start to the end of that match is excluded. An exclusion therefore
follows its text when lines are added above it, and ``make coverage`` fails
when the text is changed or appears a second time. Take in enough text to
make the match unique, for example the statement under a ``default``
label::

    line rtl/slice/blh_part_seq.sv /default: begin\s+state_d = SEQ_START;/ default arm of the next-state case over all 16 sequencer states

Verilator places the point of a block on its first line (the label of a
``case`` arm, or a ``for`` statement), so the match must take in that line.
The report prints the lines on which it found each such exclusion. It fails
when those lines hold no coverage point, and when a run reached an excluded
point.

The other kinds name their point directly: ``toggle``
(``build:port[bit]:rise`` or ``fall``, with wildcards), ``fsm_state``
(``file:STATE``) and ``fsm_arc`` (``file:FROM->TO``). One of these that
matched no point is printed without failing the target.

A ``line``, ``expr`` or FSM exclusion whose point starts with ``small:`` or
``large:`` applies only when that build's data is checked alone
(``COVERAGE_BUILDS``), for logic that only the other build can reach.

Simulation cost
---------------

Coverage roughly doubles the processor time of a top-level run. The table
gives the processor time of two small-build runs for each kind of
instrumentation, the least of three runs on a shared machine. Expression
coverage is the largest share, which is why the top-level builds leave it
out. The port toggle monitor and the cover points add too little to stand
out from the spread between runs. A short run also pays a fixed cost of
about 0.3 s to register and write its coverage points.

======================================================= ================== ==========
Top-level build (small)                                 random_traffic_s1  bist_e2e
======================================================= ================== ==========
No coverage                                             1.6 s              0.06 s
Line                                                    2.6 s              0.27 s
Line, cover points and port toggles (as built today)    2.8 to 3.1 s       0.36 s
Line and expression                                     3.9 s              0.57 s
Line, expression and cover points, no port toggles      5.4 s              0.64 s
Line, expression, cover points and port toggles         5.1 s              0.63 s
======================================================= ================== ==========
