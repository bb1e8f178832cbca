// Slice testbench interface

interface blh_slice_if
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_tb_part_pkg::*;
(
    input logic clk
);

  // Clocking and resets
  logic [63:0] cycle;
  logic phase_ref;
  logic por_n;
  logic rst_n;
  logic guard_freeze;
  logic guard_frozen;

  // Fabric side
  blh_snap_word_t snap_word;
  blh_glb_cfg_t glb_cfg;
  blh_slice_down_t down;
  blh_slice_up_t up;

  // Partition ports
  logic [NUM_CHAINS-1:0] scan_in;
  logic [NUM_CHAINS-1:0] scan_out;
  logic scan_en;
  logic [NUM_TP-1:0] tp_en;
  logic [NUM_DOMAINS-1:0] cg_en;
  logic clamp;
  logic reset_req;
  logic reset_done;
  logic quiesce_req;
  logic quiesce_ack;

  // Partition knobs and monitors
  logic [NUM_DOMAINS-1:0][1:0] ratio;
  blh_tb_part_knobs_t knobs;
  logic [NUM_DOMAINS-1:0] domain_edge;
  logic [NUM_DOMAINS-1:0] edge_strobe;
  logic in_service;
  logic quiesced;
  logic domain_reset;
  logic cell_scan_en;
  logic shift_pulse;
  logic capture_edge;
  logic [31:0] window;
  int unsigned mission_errors;
  int unsigned neighbour_errors;
  int unsigned protocol_errors;

  // Invariant checker and configuration hook
  logic cfg_active;
  logic cfg_strict;
  logic cfg_stop;
  blh_tb_timing_cfg_t timing_cfg;
  logic selected;
  logic dirty;
  int unsigned select_errors;
  int unsigned reentry_errors;
  int unsigned timing_errors;
  logic overhead_valid;
  int overhead;
  int expected_overhead;

endinterface
