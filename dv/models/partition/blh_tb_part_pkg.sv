// Partition model definitions

package blh_tb_part_pkg;

  import blh_build_pkg::*;

  localparam int unsigned TB_CHAIN_IDX_W = (NUM_CHAINS > 1) ? $clog2(NUM_CHAINS) : 1;
  localparam int unsigned TB_POSITION_W = (MAX_CHAIN_LEN > 1) ? $clog2(MAX_CHAIN_LEN) : 1;
  localparam int unsigned TB_LENGTH_W = $clog2(MAX_CHAIN_LEN + 1);
  localparam int unsigned MISSION_BUS_W = 32;
  localparam int unsigned DEFECT_SLOTS = 4;
  localparam int unsigned SE_STAGES_MAX = 3;
  // Loads of a run: up to 65,536 patterns and the flush
  localparam int unsigned TB_LOAD_W = 17;

  // Partition kinds behind the shell
  localparam int unsigned KIND_GENERIC = 0;
  localparam int unsigned KIND_SAMPLE = 1;

  // Four-phase responder behaviour, used for the fence and the reset controller
  typedef struct packed {
    logic [15:0] rise_latency;
    logic [15:0] fall_latency;
    logic never_rise;
    logic never_fall;
    logic stuck_high;
  } blh_tb_handshake_knobs_t;

  // One inverted capture of flop (chain, position) in one capture window
  typedef struct packed {
    logic enable;
    logic [TB_CHAIN_IDX_W-1:0] chain;
    logic [TB_POSITION_W-1:0] position;
    logic [31:0] window;
  } blh_tb_defect_t;

  // Everything a test can set on one partition
  typedef struct packed {
    blh_tb_handshake_knobs_t fence;
    blh_tb_handshake_knobs_t reset;
    logic [TB_LENGTH_W-1:0] chain_len;
    logic [NUM_CHAINS-1:0] x_chains;
    blh_tb_defect_t [DEFECT_SLOTS-1:0] defect;
    logic [31:0] traffic_seed;
    logic cg_check_off;
    logic [1:0] se_depth;
  } blh_tb_part_knobs_t;

  // Timing fields of a run, as snapshotted when it starts
  typedef struct packed {
    logic [3:0] divider;
    logic [TB_LENGTH_W-1:0] chain_len;
    logic [3:0] dead_pre;
    logic [3:0] dead_post;
    logic [NUM_DOMAINS-1:0][2:0] pulses;
    logic [NUM_DOMAINS-1:0][3:0] stagger;
    logic [NUM_DOMAINS-1:0][1:0] ratio;
    logic [1:0] se_depth;
    // First load, counted from 0, that may start late because an interval
    // record waits for the fail log, 0 when the run sends none
    logic [TB_LOAD_W-1:0] record_load;
  } blh_tb_timing_cfg_t;

  // Handshake responder that answers after two cycles
  localparam blh_tb_handshake_knobs_t HANDSHAKE_DEFAULT = '{
      rise_latency: 16'd2,
      fall_latency: 16'd2,
      never_rise: 1'b0,
      never_fall: 1'b0,
      stuck_high: 1'b0
  };

  // Build the default knobs for a chain length
  function automatic blh_tb_part_knobs_t default_knobs(int unsigned chain_len);
    blh_tb_part_knobs_t knobs;
    knobs = '0;
    knobs.fence = HANDSHAKE_DEFAULT;
    knobs.reset = HANDSHAKE_DEFAULT;
    knobs.chain_len = TB_LENGTH_W'(chain_len);
    knobs.traffic_seed = 32'h1357_9bdf;
    return knobs;
  endfunction

endpackage
