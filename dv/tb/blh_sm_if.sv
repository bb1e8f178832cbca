// Safety-manager interface

interface blh_sm_if
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic clk
);

  logic [NUM_PARTITIONS-1:0] test_req;
  logic [NUM_PARTITIONS-1:0] abort;
  logic [NUM_PARTITIONS-1:0] done;
  logic [NUM_PARTITIONS-1:0][3:0] result;
  logic fault_valid;
  logic fault_ready;
  logic [PART_W-1:0] fault_partition;
  logic [3:0] fault_code;
  logic [INTERVAL_W-1:0] fault_interval;
  logic irq;

endinterface
