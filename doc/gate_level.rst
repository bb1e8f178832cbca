Gate-level simulation
=====================

The gate-level run simulates a netlist of the small build in Icarus Verilog
with the ASAP7 cell models. Nothing in the netlist or the cell models has an
initial value, and ``por_n``, ``rst_n`` and ``trst_n`` are low from time 0,
so every flop starts unknown until reset reaches it. The run has two parts.
Two tests, ``bist_e2e`` and ``reset_warm_short``, check the netlist against
the reference model, and a checker requires every control output to be known
in every cycle after ``por_n`` releases.

The class-based top-level testbench does not compile in Icarus 13, which
rejects the unpacked array parameters of ``blh_pkg`` and the testbench
classes. The gate-level run therefore has its own testbench,
``dv/gls/blh_gls_tb.v``, a plain module with tasks. It carries out the same
steps as the two top-level tests of the same names and takes its expected
values from a case file that the reference model writes.

Running it
----------

Set ``FLOW_HOME`` to the flow's ``flow`` folder, which holds the cell models.

================================ ==============================================
Target                           Netlist
================================ ==============================================
``make gls-small``               The routed small build, the top's
                                 ``6_final.v`` with the slice macro's
                                 ``6_final.v``, from the layout results under
                                 ``PNR_OUT`` (``build/pnr`` by default)
``make gls-synth-small``         The whole small build after
                                 ``make synth-small`` (``1_2_yosys.v``)
``make gls-rtl-small``           The RTL, with the same testbench in Verilator
                                 and the bound checkers on
``make gls-cases``               Writes the case file from the reference model
================================ ==============================================

``make gls-small`` reads ``results/asap7/blh_lbist_small/base/6_final.v``
and ``results/asap7/blh_lbist_small_blh_slice/base/6_final.v`` under
``PNR_OUT``. To run it on a layout made in another clone, point ``PNR_OUT``
at that clone's ``build/pnr`` folder::

   make gls-small FLOW_HOME=/opt/orfs/flow PNR_OUT=/path/to/clone/build/pnr

The run only reads that folder, and its logs stay in your own ``build/gls``.
Note that the layout targets take ``PNR_OUT`` relative to your work folder,
so give it an absolute path only for the gate-level run.

To simulate other netlists, set ``GLS_NETLISTS`` to their files and
``GLS_OUT`` to a folder of their own, to keep their logs apart. The small top
synthesized around its slice macros, with the routed slice at every slice
position, is run this way. ``make synth-top-small`` writes that top as the
first step of ``make pnr-small`` does, and it needs the slice's abstract from
``make pnr-slice-small`` in ``build/pnr``::

   make synth-top-small FLOW_HOME=/opt/orfs/flow
   make gls-small FLOW_HOME=/opt/orfs/flow GLS_OUT=build/gls/top-synth \
     GLS_NETLISTS="build/pnr/results/asap7/blh_lbist_small/base/1_2_yosys.v \
     build/pnr/results/asap7/blh_lbist_small_blh_slice/base/6_final.v"

Before the top is routed, you can run its netlist after clock tree synthesis
the same way. Write it from ``4_cts.odb`` with OpenROAD (``read_db``, then
``write_verilog``) and set ``GLS_NETLISTS`` to it and the slice's
``6_final.v``. That netlist still contains the tap cells, which the cell
models define as empty modules.

A missing netlist, cell-model folder or flop model fails the target.
``GLS_TESTS`` selects the tests and ``GLS_TIMEOUT`` (7,200 s) limits each.
Logs go to ``<target>/<test>.log`` under ``GLS_OUT`` (``build/gls`` by
default), where the target is ``small``, ``synth-small`` or ``rtl-small``.
A test passes when its log has a line ``PASS <test>`` and a line
``GLS: PASS``. ``GLS_PLUSARGS`` passes plusargs to the simulation. With
``GLS_PLUSARGS=+TRACE`` the testbench prints every change at the tested
partition's control ports, so you can compare a gate-level run with the RTL
run cycle by cycle.

Testbench
---------

The testbench drives every port of ``blh_lbist``. The APB master keeps the
APB4 timing of the top-level agent, and in ``bist_e2e`` it checks that every
write takes 1 wait state and every read 2. The safety-manager
port pulses ``sm_test_req`` for one cycle and holds ``sm_fault_ready`` high.
The TAP stays in Test-Logic-Reset with ``tms`` high and ``tck`` running at
50 MHz. The ATE groups are idle.

Each partition is a model in ``dv/gls/blh_gls_part.v`` with 64 chains of the
run's length, chain c in domain c mod 2, and the capture rule of the
reference model's generic partition. Its fence and reset controller answer
each request edge after two cycles. Its scan-enable pipeline depth is 0.
Every partition checks in every cycle that it sees the mission values while
it is in service (``scan_in`` included), and that no request rises while its
acknowledge is high.

The clock generator is that of the top-level testbench. ``phase_ref`` marks
one cycle in four, and the domain edges follow each domain's ratio code.

Expected values
---------------

``dv/gls/blh_gls_case_gen.sv`` builds four runs with the reference model
(``dv/model``) and writes ``dv/tests/cases/blh_gls_small.txt``. Its random
draws come from its own generator with a fixed seed, so the file does not
depend on the simulator. For each run the file gives the partition, the
configuration and table writes with the golden signatures and
``EXPECTED_CRC``, the ``scan_in`` word of every shift pulse, the result
code, the failing-interval bitmap and the fail records with their expected
and actual signatures. Every one of these values comes from the model.

The remaining expected values come from the specification: the ID, BUILD and
CHAINS registers, the register reset values, the APB error responses and
wait states, the RECOVERED result and fault report after a warm reset, the
order of ``scan_en``, ``cg_en`` and ``reset_req`` in recovery, and the
mission values.

The wait states of the second read in ``reset_warm_short`` follow from the
release steps of the warm reset. The read is taken as the slices' guard
thaws and answers two cycles later. With a one-cycle ``rst_n`` the internal
reset lasts one or two cycles, the slices leave it two cycles after the
central units, and the guard thaws four cycles after that, so ``PREADY``
comes 9 or 10 cycles after the setup cycle. The thaw then comes 10 or 11
cycles after ``rst_n`` rises, because a pulse shorter than three cycles runs
the whole sequence of a three-cycle one, as the specification gives.

Tests
-----

================= ============================================================
Test              What it checks
================= ============================================================
bist_e2e          The identification registers and the APB error responses.
                  A run of 3 intervals (chains of 8, divider 2, domain 1 at
                  1:2, random weights, masks and test points) from the safety
                  manager, then the same run from ``CMD_START``. Each run
                  checks every shift pulse's ``scan_in``, the number of shift
                  pulses, ``sm_result``, RESULT, the absence of a fault report
                  and an empty fail log. The done interrupt and its W1C
                  clear. A third run with one flipped golden must end FAIL in
                  interval 1 with a fault report, and its fail record must
                  carry the model's expected and actual signatures.
reset_warm_short  A cancelled request raises ``irq``. A run of 2 intervals of
                  12 patterns is cut by ``rst_n`` low for one cycle after 40
                  shift pulses. From 4 cycles after ``rst_n`` falls until 5
                  cycles after it rises, the partition must hold its frozen
                  outputs with every ``cg_en`` low. From the internal reset
                  cycle, 5 cycles after ``rst_n`` falls, until 5 cycles after
                  it rises, ``PREADY`` must stay low, and while the core is in
                  reset, ``sm_done``, ``sm_fault_valid``, ``irq`` and the ATE
                  valid and ready outputs must be low. The APB read set up in
                  the first cycle after the release comes before the freeze,
                  so it must return the BUDGET value written before the reset
                  with 2 wait states. A second read, set up in the internal
                  reset cycle, must wait for the thaw and return the BUDGET
                  reset value with 8 or 9 wait states. Recovery must keep
                  every ``cg_en`` low until ``reset_req`` rises, raise
                  ``reset_req`` at least 5 cycles after ``scan_en`` falls with
                  ``tp_en`` low, end with RECOVERED and its fault report, and
                  leave every register at its reset value. A new run on that
                  partition must then pass as the model predicts.
================= ============================================================

``syn/gls/blh_gls_known_chk.v`` checks, on every ``clk`` edge from the first
one after ``por_n`` releases, that these outputs have no unknown bit:
``part_scan_en``, ``part_tp_en``, ``part_cg_en``, ``part_clamp``,
``part_reset_req``, ``part_quiesce_req``, ``sm_done``, ``sm_result``,
``sm_fault_valid``, ``sm_fault_partition``, ``sm_fault_code``,
``sm_fault_interval``, ``irq``, ``PREADY``, ``PSLVERR``, ``ate_in_ready``,
``ate_out_valid`` and ``tdo_en``. The check continues through the one-cycle
warm reset.

Cell models
-----------

The run compiles the RVT models of the flow's
``platforms/asap7/verilog/stdcell`` folder with its ``empty.v``, which
defines the tap, filler and decap cells. The flow leaves those physical-only
cells out of ``6_final.v`` in any case, and the hold buffers it inserts are
``BUFx2`` cells, so a routed netlist needs no other model. A cell without a
model fails the compile.

Every cell model has zero delay, and in a routed netlist the clock reaches
the flops through a tree of buffers. Each buffer costs Icarus an event, so a
flop whose clock passes more buffers than that of the flop driving it can
take the driver's new value in the same time step. Four buffers are enough
on a path through one inverter. The routed slice has every flop four buffers
behind its ``clk`` pin, while the top's flops after synthesis sit on ``clk``
itself. The target therefore copies the flop models to ``build/gls/cells/``
with a 10 ps delay on every flop and latch output, so every flop samples its
input before any flop output changes. The combinational cells keep zero
delay.

The flow gives the table RAM macro ``fakeram7_64x256`` only as a blackbox
module, so ``syn/gls/fakeram7_64x256.v`` provides a model. Its read data
turn unknown after every cycle without a read, and a write with an unknown
enable or address spoils the rows it may have hit, so the wrapper's
read-hold register must not depend on the macro keeping its output. The
model is used for the synthesized and the routed netlists alike, because the
flow writes no netlist for the macro.

Limits
------

Apart from the 10 ps at the flop outputs the run has no delay. The cell
models' timing checks do not run (Icarus does not support their
edge-sensitive paths with ``ifnone``), and no SDF is annotated, so the run
checks function and reset behaviour, not timing. The TAP register access
that the top-level ``reset_warm_short`` sends across the warm reset is left
out. Only partition 1 runs, the other three stay in service and are checked
for mission values. The testbench has no mission traffic behind the fences,
no X sources, no 1:4 domain, no scan-enable pipeline and no ATE mode.
