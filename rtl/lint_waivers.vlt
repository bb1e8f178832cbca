// Lint waivers

`verilator_config

// The packages hold constants for every unit in both builds, and a build
// need not use each of them.
lint_off -rule UNUSEDPARAM -file "*rtl/blh_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/build/*/blh_build_pkg.sv"
