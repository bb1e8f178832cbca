// Lint waivers

`verilator_config

// The packages hold constants for every unit in both builds, and a build
// need not use each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/blh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/build/*/blh_build_pkg.sv"

// The internal warm reset is a bit of the reset sequencer's own state
// register, so that it asserts from a flop in step with clk. The same bit
// also feeds that register's next-state logic.
lint_off -rule SYNCASYNCNET -file "*rtl/common/blh_reset_ctrl.sv"

// The snapshot engine keeps only the run fields below the chain mask and
// views them through the run configuration struct, whose mask and weight
// fields stay unread. It also reads only the fields its checks need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/access/blh_access_pkg.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/access/blh_snapshot.sv" -match "*'cfg_q'*"
