// Shared definitions

package blh_pkg;

  import blh_build_pkg::*;
  export blh_build_pkg::*;

  // Build-derived sizes
  localparam int unsigned PART_W = (NUM_PARTITIONS > 1) ? $clog2(NUM_PARTITIONS) : 1;
  localparam int unsigned NUM_GROUPS = NUM_CHANNELS / 8;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int unsigned NUM_WEIGHT_GROUPS = NUM_CHAINS / 8;
  localparam int unsigned MASK_WORDS = NUM_CHAINS / 32;
  localparam int unsigned WEIGHT_WORDS = (NUM_WEIGHT_GROUPS * 4 + 31) / 32;
  localparam int unsigned LEN_W = $clog2(MAX_CHAIN_LEN);
  localparam int unsigned DOMAIN_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;

  // The fabric block registers every slice-facing port, one flop each way
  localparam int unsigned FABRIC_PORT_STAGES = 1;

  // Central unit to slice and back: the fabric's port flops and the reach stages both ways, and
  // the slice's two boundary flops
  localparam int unsigned FABRIC_ROUND_TRIP = 2 * (FABRIC_PORT_STAGES + FABRIC_STAGES) + 2;

  // One way from a central flop to the first slice logic
  localparam int unsigned FABRIC_ONE_WAY = FABRIC_ROUND_TRIP / 2;

  // Between two central units the sender drives the port from a flop and the receiver
  // registers it before any logic, so every crossing takes the receiver's input flop
  localparam int unsigned UNIT_PORT_STAGES = 1;

  // A request and its answer across one unit port, each leaving a flop and taking an input flop
  localparam int unsigned UNIT_ROUND_TRIP = 2 * (1 + UNIT_PORT_STAGES);

  // Central unit to slice and back, up to the central unit's logic behind its status input flop
  localparam int unsigned CENTRAL_ROUND_TRIP = FABRIC_ROUND_TRIP + UNIT_PORT_STAGES;

  // Warm reset margins at the slice's flops, and the counts at the reset controller that give
  // them. The freeze reaches the slice through the reach stages and the slice's boundary flop,
  // and the controller's freeze flop leads its count by the boundary flop's cycle. The release
  // reaches the slice flops through the slice's own synchronizer, so the controller can drop
  // the freeze that many cycles early, but never in the cycle of the release.
  localparam int unsigned RESET_SYNC_STAGES = 2;
  localparam int unsigned SLICE_FREEZE_LEAD = 2;
  localparam int unsigned SLICE_FREEZE_TRAIL = 4;
  localparam int unsigned RESET_FREEZE_LEAD = SLICE_FREEZE_LEAD + FABRIC_STAGES;
  localparam int unsigned SLICE_RELEASE_TRAIL =
      (SLICE_FREEZE_TRAIL + RESET_SYNC_STAGES > FABRIC_STAGES + 2) ?
      SLICE_FREEZE_TRAIL + RESET_SYNC_STAGES - 1 - FABRIC_STAGES : 1;

  // Hold the thaw until the first status that a slice sends after its reset has reached
  // Access's input flop, because stage resets clear the faulted and out-of-service bits. That
  // status arrives through the slice's synchronizer and one way up the fabric, while Access
  // thaws one reach count and its own freeze flop after the controller, and a register read
  // takes its data a cycle after the grant.
  localparam int unsigned STATUS_RELEASE_TRAIL =
      RESET_SYNC_STAGES + FABRIC_ONE_WAY + UNIT_PORT_STAGES - FABRIC_STAGES - 2;
  localparam int unsigned RESET_FREEZE_TRAIL =
      (SLICE_RELEASE_TRAIL > STATUS_RELEASE_TRAIL) ? SLICE_RELEASE_TRAIL : STATUS_RELEASE_TRAIL;

  // A run end from the partition sequencer to sm_done: the sequencer's done flop, the slice's
  // output flop and the fabric stages, Diag's input flop and its done flop
  localparam int unsigned RUN_END_LATENCY = 1 + FABRIC_ROUND_TRIP / 2 + UNIT_PORT_STAGES + 1;

  // Cycles after an end leaves the sequencer in which a freeze at the slice lets the warm reset
  // clear the end before sm_done. The guard keeps an end that a freeze meets in this window.
  localparam int unsigned RUN_END_WATCH = RUN_END_LATENCY + 1 - SLICE_FREEZE_LEAD;

  // Fixed sizes
  localparam int unsigned NUM_TP = 8;
  localparam int unsigned MAX_INTERVALS = 16;
  localparam int unsigned INTERVAL_W = 4;
  localparam int unsigned PATTERN_W = 12;
  localparam int unsigned PRPG_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned COST_W = 8;
  localparam int unsigned BUDGET_W = 16;
  localparam int unsigned PRIO_W = 2;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned RERUN_LIMIT_W = 24;
  localparam int unsigned TABLE_ADDR_W = PART_W + INTERVAL_W;
  localparam int unsigned TABLE_DEPTH = NUM_PARTITIONS * MAX_INTERVALS;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 32;
  // ATE skid buffer and credits per slice. A credit comes back one round trip plus a FIFO
  // push and pop after its word left, and the FIFO needs a power-of-two depth.
  localparam int unsigned ATE_FIFO_DEPTH = 2 ** $clog2(FABRIC_ROUND_TRIP + 2);
  localparam int unsigned LOG_DEPTH = 16;
  // Table read requests that the fabric may have in flight to Access. A credit comes back a
  // unit-port round trip plus a queue push and pop after its request left.
  localparam int unsigned TABLE_REQ_DEPTH = 2 ** $clog2(UNIT_ROUND_TRIP + 2);
  localparam int unsigned SE_DEPTH_W = 2;
  localparam int unsigned SE_DEPTH_MAX = 3;

  // Ring generator: ring shift plus four feedback taps
  localparam int unsigned RING_TAPS = 4;
  localparam int unsigned RING_TAP_DST[RING_TAPS] = '{9, 26, 29, 55};
  localparam int unsigned RING_TAP_SRC[RING_TAPS] = '{3, 13, 13, 49};

  // MISR polynomial x^64 + x^4 + x^3 + x + 1, internal-XOR form
  localparam logic [MISR_W-1:0] MISR_POLY = 64'h0000_0000_0000_001B;

  // Register access key, and the ID register as block code "BL" and release 1.0
  localparam logic [31:0] LOCK_KEY = 32'h4C4F_434B;
  localparam logic [15:0] ID_BLOCK_CODE = 16'h424C;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd0;
  localparam logic [31:0] BLOCK_ID = {ID_BLOCK_CODE, ID_MAJOR, ID_MINOR};
  localparam logic [31:0] TAP_IDCODE = 32'h1B1E_0001;

  // Run modes
  typedef enum logic {
    MODE_BIST = 1'b0,
    MODE_ATE  = 1'b1
  } blh_mode_e;

  // Domain ratio codes
  typedef enum logic [1:0] {
    RATIO_1   = 2'd0,
    RATIO_2   = 2'd1,
    RATIO_4   = 2'd2,
    RATIO_BAD = 2'd3
  } blh_ratio_e;

  // Weight codes per group of 8 chains
  typedef enum logic [3:0] {
    WEIGHT_HALF = 4'd0,
    WEIGHT_QUARTER = 4'd1,
    WEIGHT_THREE_QUARTERS = 4'd2,
    WEIGHT_EIGHTH = 4'd3,
    WEIGHT_SEVEN_EIGHTHS = 4'd4
  } blh_weight_e;

  // Run result and fault codes
  typedef enum logic [3:0] {
    RESULT_PASS = 4'd0,
    RESULT_FAIL = 4'd1,
    RESULT_ABORTED = 4'd2,
    RESULT_BUDGET = 4'd3,
    RESULT_CRC = 4'd4,
    RESULT_CONFIG = 4'd5,
    RESULT_QUIESCE_TIMEOUT = 4'd6,
    RESULT_RESET_TIMEOUT = 4'd7,
    RESULT_RECOVERED = 4'd8,
    RESULT_ACK_STUCK = 4'd9,
    RESULT_NONE = 4'd15
  } blh_result_e;

  // Snapshot outcome
  typedef enum logic [1:0] {
    SNAP_OK = 2'd0,
    SNAP_CRC = 2'd1,
    SNAP_CONFIG = 2'd2,
    SNAP_CANCELLED = 2'd3
  } blh_snap_status_e;

  // Fail record kinds
  typedef enum logic {
    RECORD_INTERVAL = 1'b0,
    RECORD_PATTERN  = 1'b1
  } blh_record_kind_e;

  // Interval table control word
  typedef struct packed {
    logic [6:0] reserved;
    logic [3:0] hold_threshold;
    logic weight_en;
    logic [NUM_TP-1:0] tp_en;
    logic [PATTERN_W-1:0] patterns_m1;
  } blh_interval_ctrl_t;

  // Interval table entry, one RAM word
  typedef struct packed {
    blh_interval_ctrl_t ctrl;
    logic [MISR_W-1:0]  golden;
    logic [PRPG_W-1:0]  seed;
  } blh_table_entry_t;

  localparam int unsigned TABLE_ENTRY_W = $bits(blh_table_entry_t);

  // Per-partition run configuration as held in the slice run registers
  typedef struct packed {
    logic [NUM_WEIGHT_GROUPS-1:0][3:0] weight;
    logic [NUM_CHAINS-1:0] chain_mask;
    logic [3:0] ate_init_cycles;
    logic [1:0] ate_group_count_log2;
    logic [GROUP_IDX_W-1:0] ate_group_base;
    logic [NUM_DOMAINS-1:0][1:0] ratio;
    logic [NUM_DOMAINS-1:0][3:0] stagger;
    logic [NUM_DOMAINS-1:0][2:0] pulses;
    logic [SE_DEPTH_W-1:0] se_depth;
    logic [3:0] dead_post;
    logic [3:0] dead_pre;
    logic [LEN_W-1:0] chain_len_m1;
    logic [2:0] divider_m1;
    logic [INTERVAL_W-1:0] num_intervals_m1;
    logic diag_first_only;
    logic diag_en;
    logic mode;
  } blh_run_cfg_t;

  localparam int unsigned RUN_CFG_W = $bits(blh_run_cfg_t);
  localparam int unsigned RUN_CFG_WORDS = (RUN_CFG_W + DATA_W - 1) / DATA_W;
  localparam int unsigned RUN_CFG_IDX_W = $clog2(RUN_CFG_WORDS);

  // Live global settings broadcast to every slice
  typedef struct packed {
    logic [RERUN_LIMIT_W-1:0] rerun_limit;
    logic [TIMEOUT_W-1:0] log_stall_limit;
    logic [TIMEOUT_W-1:0] reset_timeout;
    logic [TIMEOUT_W-1:0] quiesce_timeout;
  } blh_glb_cfg_t;

  // Live scheduler settings from the register file
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0][COST_W-1:0] cost;
    logic [NUM_PARTITIONS-1:0][PRIO_W-1:0] prio;
    logic [NUM_PARTITIONS-1:0] keyon_mask;
    logic [NUM_PARTITIONS-1:0] periodic_mask;
    logic [NUM_PARTITIONS-1:0] update_mask;
    logic [31:0] timer_period;
    logic [31:0] hold_limit;
    logic [BUDGET_W-1:0] budget;
  } blh_sched_cfg_t;

  // Software commands, one-cycle pulses
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0] start;
    logic [NUM_PARTITIONS-1:0] abort_run;
    logic [NUM_PARTITIONS-1:0] recover;
    logic keyon;
  } blh_sw_cmd_t;

  // Scheduler to Access snapshot request
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
  } blh_snap_req_t;

  // Access to scheduler snapshot outcome, one-cycle pulse
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
    blh_snap_status_e status;
  } blh_snap_rsp_t;

  // Snapshot write of one run register word, broadcast to slices
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
    logic [RUN_CFG_IDX_W-1:0] index;
    logic [DATA_W-1:0] data;
  } blh_snap_word_t;

  // Per-slice control from the central units
  typedef struct packed {
    logic start;
    logic abort_run;
    logic abort_budget;
    logic recover;
    logic hold;
    logic rerun_grant;
    logic record_credit;
  } blh_slice_ctrl_t;

  // Run end report from a slice
  typedef struct packed {
    logic valid;
    blh_result_e result;
    logic [MAX_INTERVALS-1:0] fail_bitmap;
    logic diag_overflow;
  } blh_slice_done_t;

  // Per-slice status to the central units
  typedef struct packed {
    logic busy;
    logic out_of_service;
    logic guarded;
    logic recovering;
    logic faulted;
    logic stopped;
    logic rerun_req;
    logic rerun_active;
    logic record_dropped;
    logic record_discard;
    logic ate_active;
    logic [GROUP_IDX_W-1:0] ate_group_base;
    logic [1:0] ate_group_count_log2;
    blh_slice_done_t done;
  } blh_slice_status_t;

  // Table prefetch request from a slice, one-cycle pulse
  typedef struct packed {
    logic valid;
    logic [INTERVAL_W-1:0] entry;
  } blh_prefetch_req_t;

  // Table read request at the Access port
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
    logic [INTERVAL_W-1:0] entry;
  } blh_table_req_t;

  // Table read reply, one-cycle pulse
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
    logic [INTERVAL_W-1:0] entry;
    blh_table_entry_t data;
  } blh_table_rsp_t;

  // Fail record
  typedef struct packed {
    blh_record_kind_e kind;
    logic [PART_W-1:0] partition;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
    logic [MISR_W-1:0] expected;
    logic [MISR_W-1:0] actual;
  } blh_fail_record_t;

  // Fail record from a slice, one-cycle pulse sent only with a credit in hand
  typedef struct packed {
    logic valid;
    blh_fail_record_t record;
  } blh_record_msg_t;

  // ATE group owner register
  typedef struct packed {
    logic enable;
    logic [PART_W-1:0] partition;
  } blh_ate_owner_t;

  // Scheduler state shown in the register file
  typedef struct packed {
    logic [NUM_PARTITIONS-1:0] pending;
    logic [NUM_PARTITIONS-1:0] running;
    logic [NUM_PARTITIONS-1:0] held;
    logic [BUDGET_W-1:0] counted;
    logic [BUDGET_W-1:0] enforced;
  } blh_sched_status_t;

  // Last result of one partition
  typedef struct packed {
    blh_result_e result;
    logic diag_overflow;
    logic [MAX_INTERVALS-1:0] fail_bitmap;
  } blh_part_result_t;

  // Fail log head and counters
  typedef struct packed {
    logic not_empty;
    blh_fail_record_t record;
    logic [7:0] entries;
    logic [15:0] dropped;
  } blh_log_status_t;

  // Interrupt status bits
  typedef struct packed {
    logic rerun_overflow;
    logic log_drop;
    logic log;
    logic fault;
    logic done;
  } blh_irq_t;

  // Run end event seen by Diag
  typedef struct packed {
    logic valid;
    logic [PART_W-1:0] partition;
    blh_result_e result;
    logic [MAX_INTERVALS-1:0] fail_bitmap;
    logic diag_overflow;
    logic admitted;
  } blh_run_end_t;

  // ATE word between the fabric and a slice, owned width in the low bits
  typedef struct packed {
    logic valid;
    logic [NUM_CHANNELS-1:0] data;
  } blh_ate_beat_t;

  // Reset value of every stage that carries slice status. Guarded and recovering reset to
  // set, so a stage cleared by a warm reset never shows a recovering slice as free.
  function automatic blh_slice_status_t slice_status_reset();
    blh_slice_status_t status;
    status = '0;
    status.guarded = 1'b1;
    status.recovering = 1'b1;
    return status;
  endfunction

  localparam blh_slice_status_t SLICE_STATUS_RESET = slice_status_reset();

  // Everything a slice sends up through the fabric
  typedef struct packed {
    blh_slice_status_t status;
    blh_prefetch_req_t prefetch;
    blh_record_msg_t record;
    blh_ate_beat_t ate_out;
    logic ate_in_credit;
  } blh_slice_up_t;

  function automatic blh_slice_up_t slice_up_reset();
    blh_slice_up_t up;
    up = '0;
    up.status = SLICE_STATUS_RESET;
    return up;
  endfunction

  localparam blh_slice_up_t SLICE_UP_RESET = slice_up_reset();

  // Everything the fabric sends down to one slice
  typedef struct packed {
    blh_slice_ctrl_t ctrl;
    blh_table_rsp_t table_rsp;
    blh_ate_beat_t ate_in;
    logic ate_out_credit;
  } blh_slice_down_t;

  // Partition-facing control outputs of one slice
  typedef struct packed {
    logic scan_en;
    logic [NUM_TP-1:0] tp_en;
    logic [NUM_DOMAINS-1:0] cg_en;
    logic clamp;
    logic reset_req;
    logic quiesce_req;
  } blh_part_ctrl_t;

  localparam blh_part_ctrl_t PART_CTRL_MISSION = '{
      scan_en: 1'b0,
      tp_en: '0,
      cg_en: '1,
      clamp: 1'b0,
      reset_req: 1'b0,
      quiesce_req: 1'b0
  };

  // Flags kept in the partition guard
  typedef struct packed {
    logic out_of_service;
    logic faulted;
    blh_result_e fault_code;
  } blh_guard_flags_t;

  // Guard contents as read back by the partition sequencer
  typedef struct packed {
    blh_guard_flags_t flags;
    blh_part_ctrl_t   ctrl;
  } blh_guard_state_t;

  // Partition sequencer part of the slice status
  typedef struct packed {
    logic busy;
    logic out_of_service;
    logic guarded;
    logic recovering;
    logic faulted;
    blh_slice_done_t done;
  } blh_seq_status_t;

  // Run control from the pattern sequencer to the clock controller
  typedef struct packed {
    logic run;
    logic stop;
    logic hold;
    logic record_block;
    logic record_room;
  } blh_clk_run_ctrl_t;

  // Clock controller state seen by the pattern sequencer
  typedef struct packed {
    logic idle;
    logic stopped;
    logic drained;
    logic load_ready;
    logic sig_reserve;
  } blh_clk_run_status_t;

  // Pattern command from the pattern sequencer to the clock controller
  typedef struct packed {
    logic flush;
    logic reseed;
    logic [PRPG_W-1:0] seed;
    logic [3:0] threshold;
    logic weight_en;
    logic [NUM_TP-1:0] tp_en;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
    logic sig_end;
    logic rerun;
    logic pass_start;
  } blh_pat_cmd_t;

  // Pattern command with its valid, taken with the clock controller's ready
  typedef struct packed {
    logic valid;
    blh_pat_cmd_t cmd;
  } blh_pat_cmd_msg_t;

  // Sample strobes with the tag of the response being unloaded, clock controller to compactor
  typedef struct packed {
    logic sample;
    logic misr_en;
    logic sig_end;
    logic ate_out;
    logic first;
    logic rerun;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
  } blh_comp_strobe_t;

  // Compacted lanes of one unload shift, compactor to MISR
  typedef struct packed {
    logic valid;
    logic misr_en;
    logic sig_end;
    logic rerun;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
    logic [NUM_CHANNELS-1:0] lanes;
  } blh_comp_lanes_t;

  // Signature result, MISR to pattern sequencer, valid with its own strobe
  typedef struct packed {
    logic rerun;
    logic mismatch;
    logic [INTERVAL_W-1:0] interval;
    logic [PATTERN_W-1:0] pattern;
    logic [MISR_W-1:0] signature;
    logic [MISR_W-1:0] expected;
  } blh_sig_result_t;

  // Ring generator next state without injection
  function automatic logic [PRPG_W-1:0] ring_step(input logic [PRPG_W-1:0] state);
    logic [PRPG_W-1:0] next;
    next = {state[PRPG_W-2:0], state[PRPG_W-1]};
    for (int unsigned tap = 0; tap < RING_TAPS; tap++) begin
      next[RING_TAP_DST[tap]] = next[RING_TAP_DST[tap]] ^ state[RING_TAP_SRC[tap]];
    end
    return next;
  endfunction

  // Ring position of ATE channel injection
  function automatic int unsigned injector_position(input int unsigned channel);
    return (2 * channel + 1) % PRPG_W;
  endfunction

  // Phase shifter ring bits for one chain
  function automatic int unsigned phase_tap(input int unsigned chain, input int unsigned index);
    int unsigned block;
    block = chain / PRPG_W;
    case (index)
      0: return chain % PRPG_W;
      1: return (chain + 21 + 2 * block) % PRPG_W;
      default: return (chain + 43 + 5 * block) % PRPG_W;
    endcase
  endfunction

  // Compactor lanes for one chain, distinct modulo 8
  function automatic int unsigned compactor_lane(input int unsigned chain,
                                                 input int unsigned index);
    int unsigned residue;
    int unsigned group;
    int unsigned pair;
    int unsigned offset;
    int unsigned first;
    int unsigned count;
    residue = chain % 8;
    group = chain / 8;
    pair = group % 21;
    first = 1;
    count = 6;
    while (pair >= count) begin
      pair  = pair - count;
      first = first + 1;
      count = count - 1;
    end
    case (index)
      0: offset = 0;
      1: offset = first;
      default: offset = first + 1 + pair;
    endcase
    return 8 * ((group + index) % NUM_GROUPS) + (residue + offset) % 8;
  endfunction

  // MISR bit that takes one compactor lane
  function automatic int unsigned misr_position(input int unsigned lane);
    return lane * (MISR_W / NUM_CHANNELS);
  endfunction

endpackage
