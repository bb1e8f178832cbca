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
