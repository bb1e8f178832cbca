// Slice testbench classes

package blh_slice_tb_pkg;

  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_tb_part_pkg::*;
  import blh_model_pkg::*;

  `include "blh_slice_log.svh"
  `include "blh_slice_run.svh"
  `include "blh_slice_fabric.svh"
  `include "blh_slice_monitor.svh"
  `include "blh_slice_env.svh"
  `include "blh_slice_tests.svh"

endpackage
