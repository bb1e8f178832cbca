// Transaction-level reference model

package blh_model_pkg;

  // Bit vectors across the chains and the compactor lanes
  typedef bit [blh_build_pkg::NUM_CHAINS-1:0] blh_chain_bits_t;
  typedef bit [blh_build_pkg::NUM_CHANNELS-1:0] blh_lane_bits_t;
  typedef bit [blh_build_pkg::NUM_CHANNELS-1:0] blh_ate_word_t;
  typedef bit [63:0] blh_signature_t;

  // Result codes as the specification numbers them
  typedef enum bit [3:0] {
    MODEL_PASS = 4'd0,
    MODEL_FAIL = 4'd1,
    MODEL_ABORTED = 4'd2,
    MODEL_BUDGET = 4'd3,
    MODEL_CRC = 4'd4,
    MODEL_CONFIG = 4'd5,
    MODEL_QUIESCE_TIMEOUT = 4'd6,
    MODEL_RESET_TIMEOUT = 4'd7,
    MODEL_RECOVERED = 4'd8,
    MODEL_ACK_STUCK = 4'd9,
    MODEL_NONE = 4'd15
  } blh_model_result_e;

  // Where a shift of the run belongs
  typedef enum bit [1:0] {
    PASS_NORMAL = 2'd0,
    PASS_FLUSH = 2'd1,
    PASS_RERUN = 2'd2,
    PASS_RERUN_FLUSH = 2'd3
  } blh_model_pass_e;

  // One shift pulse of a run as the partition sees it; flush shifts carry
  // the interval's pattern count as their pattern
  typedef struct {
    blh_model_pass_e pass;
    int unsigned interval;
    int unsigned pattern;
    int unsigned shift;
    bit [7:0] tp_en;
    blh_chain_bits_t scan_in;
  } blh_model_shift_t;

  // One capture window, handed to the partition model
  typedef struct {
    bit rerun;
    int unsigned window;
    int unsigned interval;
    int unsigned pattern;
  } blh_capture_ctx_t;

  // Fail-log record, kind 0 interval and kind 1 pattern
  typedef struct {
    bit kind;
    int unsigned partition;
    int unsigned interval;
    int unsigned pattern;
    blh_signature_t expected;
    blh_signature_t actual;
    blh_signature_t actual_unknown;
  } blh_model_record_t;

  // One expected ATE output word
  typedef struct {
    int unsigned   pattern;
    int unsigned   shift;
    blh_ate_word_t word;
    blh_ate_word_t unknown;
  } blh_model_ate_out_t;

  `include "blh_run_config.svh"
  `include "blh_crc32c_model.svh"
  `include "blh_prpg_model.svh"
  `include "blh_compactor_model.svh"
  `include "blh_misr_model.svh"
  `include "blh_scan_state.svh"
  `include "blh_part_capture_model.svh"
  `include "blh_generic_part_model.svh"
  `include "blh_timing_model.svh"
  `include "blh_run_model.svh"
  `include "blh_sched_model.svh"
  `include "blh_kept_end_model.svh"

endpackage
