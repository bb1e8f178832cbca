// Partition ports, knobs and checker hooks of every partition

interface blh_part_if
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_tb_part_pkg::*;
(
    input logic clk
);

  logic [63:0] cycle;
  logic phase_ref;
  logic por_n;
  logic rst_n;

  // Ports
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] scan_in;
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] scan_out;
  logic [NUM_PARTITIONS-1:0] scan_en;
  logic [NUM_PARTITIONS-1:0][NUM_TP-1:0] tp_en;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] cg_en;
  logic [NUM_PARTITIONS-1:0] clamp;
  logic [NUM_PARTITIONS-1:0] reset_req;
  logic [NUM_PARTITIONS-1:0] reset_done;
  logic [NUM_PARTITIONS-1:0] quiesce_req;
  logic [NUM_PARTITIONS-1:0] quiesce_ack;

  // Knobs
  logic sample_built;
  logic sample_select;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0][1:0] ratio;
  blh_tb_part_knobs_t [NUM_PARTITIONS-1:0] knobs;

  // Partition monitors
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] domain_edge;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] edge_strobe;
  logic [NUM_PARTITIONS-1:0] in_service;
  logic [NUM_PARTITIONS-1:0] cell_scan_en;
  logic [NUM_PARTITIONS-1:0] shift_pulse;
  logic [NUM_PARTITIONS-1:0] capture_edge;
  int unsigned mission_errors[NUM_PARTITIONS];
  int unsigned neighbour_errors[NUM_PARTITIONS];
  int unsigned protocol_errors[NUM_PARTITIONS];

  // Capture dump of partition 0
  logic dump_valid;
  logic [31:0] dump_window;
  logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] dump_loaded;
  logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] dump_captured;

  // Invariant checkers and their configuration hook
  logic [NUM_PARTITIONS-1:0] cfg_active;
  logic [NUM_PARTITIONS-1:0] cfg_strict;
  logic [NUM_PARTITIONS-1:0] cfg_stop;
  blh_tb_timing_cfg_t [NUM_PARTITIONS-1:0] timing_cfg;
  logic [NUM_PARTITIONS-1:0] selected;
  int unsigned select_errors[NUM_PARTITIONS];
  int unsigned reentry_errors[NUM_PARTITIONS];
  int unsigned timing_errors[NUM_PARTITIONS];
  logic [NUM_PARTITIONS-1:0] overhead_valid;
  int overhead[NUM_PARTITIONS];
  int expected_overhead[NUM_PARTITIONS];

endinterface
