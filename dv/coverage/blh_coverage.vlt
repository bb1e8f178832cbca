`verilator_config

// Count code coverage of the RTL only. Cover points in the testbench and in
// dv/coverage still count, because coverage_off leaves user coverage alone.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "rtl/chk/*"
coverage_off -file "*/rtl/chk/*"
