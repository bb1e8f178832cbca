// Register file with the APB and TAP ports

module blh_regfile
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic guard_freeze,

    // Master requests
    input  blh_reg_req_t    apb_req,
    input  blh_reg_decode_t apb_decode,
    output logic            apb_grant,
    output logic            apb_write_error,
    input  blh_reg_req_t    tap_req,
    output logic            tap_grant,
    output logic            tap_write_error,
    output blh_reg_rsp_t    read_rsp,

    // Snapshot hold-off
    input  logic snap_busy,
    output logic window_port_idle,

    // Shadow table port
    output logic                                table_enable,
    output logic                                table_write,
    output logic             [TABLE_ADDR_W-1:0] table_addr,
    output blh_table_entry_t                    table_write_data,
    input  blh_table_entry_t                    table_read_data,

    // Shadow window port
    output logic                 window_enable,
    output logic                 window_write,
    output logic [   PART_W-1:0] window_partition,
    output logic [WIN_IDX_W-1:0] window_index,
    output logic [   DATA_W-1:0] window_strobe_mask,
    output logic [   DATA_W-1:0] window_write_data,
    input  logic                 window_merge_busy,
    input  logic [   DATA_W-1:0] window_read_data,

    // Live configuration
    output blh_sched_cfg_t                  access_sched_cfg,
    output blh_sw_cmd_t                     access_sched_cmd,
    output blh_glb_cfg_t                    access_fabric_glb_cfg,
    output blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner,
    output blh_irq_t                        access_diag_irq_clear,
    output blh_irq_t                        access_diag_irq_enable,
    output logic                            access_diag_log_pop,

    // Status inputs
    input blh_sched_status_t                      sched_access_status,
    input blh_slice_status_t [NUM_PARTITIONS-1:0] fabric_access_status,
    input blh_log_status_t                        diag_access_log,
    input blh_irq_t                               diag_access_irq,
    input blh_part_result_t  [NUM_PARTITIONS-1:0] diag_access_result
);

  localparam logic [3:0] WINDOW_SPACE = 4'h1;
  localparam logic [DATA_W-1:0] BUILD_WORD = {
    4'h0, 8'(NUM_CHANNELS), 4'(NUM_DOMAINS), 8'(MAX_CHAIN_LEN), 8'(NUM_PARTITIONS)
  };
  localparam logic [DATA_W-1:0] CHAINS_WORD = DATA_W'(NUM_CHAINS);

  blh_reg_decode_t tap_decode;
  logic apb_hold;
  logic tap_hold;
  logic apb_uses_table;
  logic tap_uses_table;
  logic apb_uses_window;
  logic tap_uses_window;
  logic apb_ram_space;
  logic tap_ram_space;
  logic [DATA_W-1:0] apb_strobe_mask;
  logic [DATA_W-1:0] apb_strobed;
  logic [DATA_W-1:0] tap_strobe_mask;
  logic [DATA_W-1:0] tap_strobed;
  logic apb_write;
  logic tap_write;
  logic apb_write_ok;
  logic tap_write_ok;
  logic apb_table_write;
  logic tap_table_write;
  logic apb_commit_match;
  logic tap_commit_match;
  blh_table_entry_t apb_commit_entry;
  blh_table_entry_t tap_commit_entry;
  logic apb_owner_refused;
  logic tap_owner_refused;
  logic [OWNER_PART_W-1:0] apb_owner_new;
  logic [OWNER_PART_W-1:0] tap_owner_new;
  logic [OWNER_PART_W-1:0] tap_owner_old;
  logic lock_q;
  logic apb_lock_set;
  logic tap_lock_set;
  logic tap_locked;
  logic unused_tap_config;

  logic [DATA_W-1:0] global_q[GLB_WORDS];

  blh_sw_cmd_t cmd_q;
  blh_irq_t irq_clear_q;
  logic log_pop_q;
  logic log_pop_extra_q;
  logic apb_log_pop;
  logic tap_log_pop;

  logic read_valid_q1;
  logic read_tap_q1;
  logic read_error_q1;
  blh_read_src_e read_src_q1;
  logic [GLB_IDX_W-1:0] read_global_q1;
  logic [PART_W-1:0] read_partition_q1;
  logic [TABLE_PART_W-1:0] read_part_q1;
  logic [DATA_W-1:0] read_data;
  blh_reg_rsp_t read_rsp_q2;

  // Decode the TAP, the APB slave registers its own decode
  blh_reg_decode u_tap_decode (
      .addr  (tap_req.addr),
      .decode(tap_decode)
  );

  // Window and table space, mapped or not
  assign apb_ram_space = apb_req.addr[15] || apb_req.addr[15:12] == WINDOW_SPACE;
  assign tap_ram_space = tap_req.addr[15] || tap_req.addr[15:12] == WINDOW_SPACE;

  // Hold off what the snapshot owns, and the TAP while a read-modify-write
  // holds the window port
  assign apb_hold = guard_freeze || (snap_busy && apb_ram_space);
  assign tap_hold = guard_freeze || (snap_busy && tap_ram_space) ||
      (window_merge_busy && tap_uses_window);

  // A snapshot starts only on a free window port with no window or table
  // access waiting, so an access waits for one snapshot at most
  assign window_port_idle = !guard_freeze && !window_merge_busy &&
      !(apb_req.valid && apb_ram_space) &&
      !(tap_req.valid && tap_ram_space);

  // Arbitrate the register file, APB first
  assign apb_uses_table = apb_decode.mapped && apb_decode.table_space &&
      (!apb_req.write || apb_decode.table_part == PART_CONTROL);
  assign tap_uses_table = tap_decode.mapped && tap_decode.table_space &&
      (!tap_req.write || tap_decode.table_part == PART_CONTROL);
  assign apb_uses_window = apb_decode.mapped &&
      (apb_req.write ? apb_decode.write_dst == WRITE_WINDOW : apb_decode.read_src == READ_WINDOW);
  assign tap_uses_window = tap_decode.mapped &&
      (tap_req.write ? tap_decode.write_dst == WRITE_WINDOW : tap_decode.read_src == READ_WINDOW);

  assign apb_grant = apb_req.valid && !apb_hold;
  assign tap_grant = tap_req.valid && !tap_hold &&
      (!apb_grant || (apb_req.write && tap_req.write && !(apb_uses_table && tap_uses_table) &&
                      !(apb_uses_window && tap_uses_window)));

  assign apb_write = apb_grant && apb_req.write;
  assign tap_write = tap_grant && tap_req.write;

  // Strobed data of both masters
  always_comb begin
    for (int unsigned lane = 0; lane < DATA_W / 8; lane++) begin
      apb_strobe_mask[8*lane+:8] = {8{apb_req.strb[lane]}};
      tap_strobe_mask[8*lane+:8] = {8{tap_req.strb[lane]}};
    end
  end

  assign apb_strobed = apb_req.wdata & apb_strobe_mask;
  assign tap_strobed = tap_req.wdata & tap_strobe_mask;

  // Table staging per master
  assign apb_table_write = apb_write && apb_decode.mapped && apb_decode.table_space &&
      (apb_req.strb == '1);
  assign tap_table_write = tap_write && tap_decode.mapped && tap_decode.table_space &&
      (tap_req.strb == '1) && !tap_locked;

  blh_table_stage u_apb_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .stage_write (apb_table_write && apb_decode.table_part != PART_CONTROL),
      .stage_commit(apb_table_write && apb_decode.table_part == PART_CONTROL),
      .entry_addr  ({apb_decode.partition, apb_decode.entry}),
      .part        (apb_decode.table_part[1:0]),
      .data        (apb_req.wdata),
      .commit_match(apb_commit_match),
      .commit_entry(apb_commit_entry)
  );

  blh_table_stage u_tap_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .stage_write (tap_table_write && tap_decode.table_part != PART_CONTROL),
      .stage_commit(tap_table_write && tap_decode.table_part == PART_CONTROL),
      .entry_addr  ({tap_decode.partition, tap_decode.entry}),
      .part        (tap_decode.table_part[1:0]),
      .data        (tap_req.wdata),
      .commit_match(tap_commit_match),
      .commit_entry(tap_commit_entry)
  );

  // Owner writes refused while either partition runs
  function automatic logic owner_running(input logic [OWNER_PART_W-1:0] owner);
    return (int'(owner) < NUM_PARTITIONS) && sched_access_status.running[owner[PART_W-1:0]];
  endfunction

  assign apb_owner_new = (global_q[apb_decode.global_index][OWNER_PART_W-1:0] &
                          ~apb_strobe_mask[OWNER_PART_W-1:0]) | apb_strobed[OWNER_PART_W-1:0];
  assign apb_owner_refused = owner_running(
      apb_owner_new
  ) || owner_running(
      global_q[apb_decode.global_index][OWNER_PART_W-1:0]
  );

  assign tap_owner_old = (apb_write_ok && apb_decode.write_dst == WRITE_ATE_OWNER &&
                          apb_decode.global_index == tap_decode.global_index) ?
      apb_owner_new : global_q[tap_decode.global_index][OWNER_PART_W-1:0];
  assign tap_owner_new = (tap_owner_old & ~tap_strobe_mask[OWNER_PART_W-1:0]) |
      tap_strobed[OWNER_PART_W-1:0];
  assign tap_owner_refused = owner_running(tap_owner_new) || owner_running(tap_owner_old);

  // Refuse writes, APB first
  always_comb begin
    apb_write_error = 1'b0;
    if (!apb_decode.mapped || apb_decode.write_dst == WRITE_NONE) begin
      apb_write_error = 1'b1;
    end else if (apb_decode.config_type && lock_q) begin
      apb_write_error = 1'b1;
    end else if (apb_decode.table_space && apb_req.strb != '1) begin
      apb_write_error = 1'b1;
    end else if (apb_decode.table_space && apb_decode.table_part == PART_CONTROL &&
                 !apb_commit_match) begin
      apb_write_error = 1'b1;
    end else if (apb_decode.write_dst == WRITE_ATE_OWNER && apb_owner_refused) begin
      apb_write_error = 1'b1;
    end
  end

  assign apb_write_ok = apb_write && !apb_write_error;
  assign apb_lock_set = apb_write_ok && apb_decode.write_dst == WRITE_LOCK &&
      apb_strobed == LOCK_KEY;
  assign tap_locked = lock_q || apb_lock_set;

  always_comb begin
    tap_write_error = 1'b0;
    if (!tap_decode.mapped || tap_decode.write_dst == WRITE_NONE || tap_locked) begin
      tap_write_error = 1'b1;
    end else if (tap_decode.table_space && tap_req.strb != '1) begin
      tap_write_error = 1'b1;
    end else if (tap_decode.table_space && tap_decode.table_part == PART_CONTROL &&
                 !tap_commit_match) begin
      tap_write_error = 1'b1;
    end else if (tap_decode.write_dst == WRITE_ATE_OWNER && tap_owner_refused) begin
      tap_write_error = 1'b1;
    end
  end

  assign tap_write_ok = tap_write && !tap_write_error;

  // Every TAP write is refused under the lock, configuration or not
  assign unused_tap_config = tap_decode.config_type;
  assign tap_lock_set = tap_write_ok && tap_decode.write_dst == WRITE_LOCK &&
      tap_strobed == LOCK_KEY;

  // Lock until reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
    end else if (apb_lock_set || tap_lock_set) begin
      lock_q <= 1'b1;
    end
  end

  // Stored global words
  for (genvar index = 0; index < GLB_WORDS; index++) begin : g_global
    localparam logic [DATA_W-1:0] MASK = global_mask(index);
    localparam logic [DATA_W-1:0] RESET_VALUE = global_reset(index);
    logic apb_hit;
    logic tap_hit;
    logic [DATA_W-1:0] after_apb;
    logic [DATA_W-1:0] next_value;

    assign apb_hit = apb_write_ok && apb_decode.global_index == GLB_IDX_W'(index) &&
        (apb_decode.write_dst == WRITE_GLOBAL || apb_decode.write_dst == WRITE_ATE_OWNER);
    assign tap_hit = tap_write_ok && tap_decode.global_index == GLB_IDX_W'(index) &&
        (tap_decode.write_dst == WRITE_GLOBAL || tap_decode.write_dst == WRITE_ATE_OWNER);
    assign after_apb = apb_hit ? ((global_q[index] & ~apb_strobe_mask) | apb_strobed) :
        global_q[index];
    assign next_value = tap_hit ? ((after_apb & ~tap_strobe_mask) | tap_strobed) : after_apb;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        global_q[index] <= RESET_VALUE;
      end else if (apb_hit || tap_hit) begin
        global_q[index] <= next_value & MASK;
      end
    end
  end

  // Window port, APB first. A TAP write always carries four strobes.
  always_comb begin
    window_enable = 1'b0;
    window_write = 1'b0;
    window_partition = apb_decode.partition;
    window_index = apb_decode.window_index;
    window_strobe_mask = apb_strobe_mask;
    window_write_data = apb_strobed;
    if (apb_grant && apb_uses_window) begin
      window_enable = !apb_req.write || apb_write_ok;
      window_write  = apb_req.write;
    end else if (tap_grant && tap_uses_window) begin
      window_enable = !tap_req.write || tap_write_ok;
      window_write = tap_req.write;
      window_partition = tap_decode.partition;
      window_index = tap_decode.window_index;
      window_strobe_mask = tap_strobe_mask;
      window_write_data = tap_strobed;
    end
  end

  // Command and clear pulses from both masters
  assign apb_log_pop = apb_write_ok && apb_decode.write_dst == WRITE_LOG_POP && apb_strobed[0];
  assign tap_log_pop = tap_write_ok && tap_decode.write_dst == WRITE_LOG_POP && tap_strobed[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
      irq_clear_q <= '0;
      log_pop_q <= 1'b0;
      log_pop_extra_q <= 1'b0;
    end else begin
      cmd_q.start <=
          ((apb_write_ok && apb_decode.write_dst == WRITE_CMD_START) ?
           apb_strobed[NUM_PARTITIONS-1:0] : '0) |
          ((tap_write_ok && tap_decode.write_dst == WRITE_CMD_START) ?
           tap_strobed[NUM_PARTITIONS-1:0] : '0);
      cmd_q.abort_run <=
          ((apb_write_ok && apb_decode.write_dst == WRITE_CMD_ABORT) ?
           apb_strobed[NUM_PARTITIONS-1:0] : '0) |
          ((tap_write_ok && tap_decode.write_dst == WRITE_CMD_ABORT) ?
           tap_strobed[NUM_PARTITIONS-1:0] : '0);
      cmd_q.recover <=
          ((apb_write_ok && apb_decode.write_dst == WRITE_CMD_RECOVER) ?
           apb_strobed[NUM_PARTITIONS-1:0] : '0) |
          ((tap_write_ok && tap_decode.write_dst == WRITE_CMD_RECOVER) ?
           tap_strobed[NUM_PARTITIONS-1:0] : '0);
      cmd_q.keyon <=
          (apb_write_ok && apb_decode.write_dst == WRITE_CMD_KEYON && apb_strobed[0]) ||
          (tap_write_ok && tap_decode.write_dst == WRITE_CMD_KEYON && tap_strobed[0]);
      irq_clear_q <=
          ((apb_write_ok && apb_decode.write_dst == WRITE_IRQ_CLEAR) ?
           blh_irq_t'(apb_strobed[$bits(
          blh_irq_t
      )-1:0]) : '0) |
          ((tap_write_ok && tap_decode.write_dst == WRITE_IRQ_CLEAR) ? blh_irq_t'(tap_strobed[$bits(
          blh_irq_t
      )-1:0]) : '0);

      // Two pops in one cycle leave as two pulses
      log_pop_q <= apb_log_pop || tap_log_pop || log_pop_extra_q;
      log_pop_extra_q <= apb_log_pop && tap_log_pop;
    end
  end

  // Shadow table port, at most one user per cycle
  always_comb begin
    table_enable = 1'b0;
    table_write = 1'b0;
    table_addr = {apb_decode.partition, apb_decode.entry};
    table_write_data = apb_commit_entry;
    if (apb_grant && apb_uses_table) begin
      table_enable = !apb_req.write || apb_write_ok;
      table_write  = apb_req.write;
    end else if (tap_grant && tap_uses_table) begin
      table_enable = !tap_req.write || tap_write_ok;
      table_write = tap_req.write;
      table_addr = {tap_decode.partition, tap_decode.entry};
      table_write_data = tap_commit_entry;
    end
  end

  // Read stage 1, decode registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q1 <= 1'b0;
      read_tap_q1 <= 1'b0;
      read_error_q1 <= 1'b0;
      read_src_q1 <= READ_ZERO;
      read_global_q1 <= '0;
      read_partition_q1 <= '0;
      read_part_q1 <= '0;
    end else begin
      read_valid_q1 <= (apb_grant && !apb_req.write) || (tap_grant && !tap_req.write);
      if (apb_grant && !apb_req.write) begin
        read_tap_q1 <= 1'b0;
        read_error_q1 <= !apb_decode.mapped;
        read_src_q1 <= apb_decode.read_src;
        read_global_q1 <= apb_decode.global_index;
        read_partition_q1 <= apb_decode.partition;
        read_part_q1 <= apb_decode.table_part;
      end else if (tap_grant && !tap_req.write) begin
        read_tap_q1 <= 1'b1;
        read_error_q1 <= !tap_decode.mapped;
        read_src_q1 <= tap_decode.read_src;
        read_global_q1 <= tap_decode.global_index;
        read_partition_q1 <= tap_decode.partition;
        read_part_q1 <= tap_decode.table_part;
      end
    end
  end

  // Read stage 2, data mux
  always_comb begin
    blh_part_result_t result;
    logic [NUM_PARTITIONS-1:0] out_of_service;
    logic [NUM_PARTITIONS-1:0] faulted;

    result = diag_access_result[read_partition_q1];
    for (int unsigned partition = 0; partition < NUM_PARTITIONS; partition++) begin
      out_of_service[partition] = fabric_access_status[partition].out_of_service;
      faulted[partition] = fabric_access_status[partition].faulted;
    end

    read_data = '0;
    case (read_src_q1)
      READ_ID: read_data = BLOCK_ID;
      READ_BUILD: read_data = BUILD_WORD;
      READ_CHAINS: read_data = CHAINS_WORD;
      READ_LOCK: read_data = DATA_W'(lock_q);
      READ_GLOBAL: read_data = global_q[read_global_q1];
      READ_IRQ_STATUS: read_data = DATA_W'(diag_access_irq);
      READ_PENDING: read_data = DATA_W'(sched_access_status.pending);
      READ_RUNNING: read_data = DATA_W'(sched_access_status.running);
      READ_HELD: read_data = DATA_W'(sched_access_status.held);
      READ_COUNTED: read_data = {sched_access_status.enforced, sched_access_status.counted};
      READ_OUT_OF_SERVICE: read_data = DATA_W'(out_of_service);
      READ_FAULTED: read_data = DATA_W'(faulted);
      READ_LOG_STATUS: read_data = {diag_access_log.dropped, 8'h00, diag_access_log.entries};
      READ_LOG_INFO: begin
        read_data[31] = diag_access_log.not_empty;
        read_data[30] = diag_access_log.record.kind;
        read_data[24+:PART_W] = diag_access_log.record.partition;
        read_data[16+:INTERVAL_W] = diag_access_log.record.interval;
        read_data[0+:PATTERN_W] = diag_access_log.record.pattern;
      end
      READ_LOG_EXP_LO: read_data = diag_access_log.record.expected[31:0];
      READ_LOG_EXP_HI: read_data = diag_access_log.record.expected[63:32];
      READ_LOG_ACT_LO: read_data = diag_access_log.record.actual[31:0];
      READ_LOG_ACT_HI: read_data = diag_access_log.record.actual[63:32];
      READ_WINDOW: read_data = window_read_data;
      READ_RESULT: begin
        read_data[3:0] = result.result;
        read_data[4] = result.diag_overflow;
        read_data[31:16] = result.fail_bitmap;
      end
      READ_STATUS: begin
        read_data[0] = sched_access_status.pending[read_partition_q1];
        read_data[1] = sched_access_status.running[read_partition_q1];
        read_data[2] = sched_access_status.held[read_partition_q1];
        read_data[3] = fabric_access_status[read_partition_q1].out_of_service;
        read_data[4] = fabric_access_status[read_partition_q1].guarded;
        read_data[5] = fabric_access_status[read_partition_q1].recovering;
        read_data[6] = fabric_access_status[read_partition_q1].faulted;
      end
      READ_TABLE: begin
        case (read_part_q1)
          PART_SEED_LO: read_data = table_read_data.seed[31:0];
          PART_SEED_HI: read_data = table_read_data.seed[63:32];
          PART_GOLDEN_LO: read_data = table_read_data.golden[31:0];
          PART_GOLDEN_HI: read_data = table_read_data.golden[63:32];
          default: read_data = table_read_data.ctrl;
        endcase
      end
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rsp_q2 <= '0;
    end else begin
      read_rsp_q2.valid <= read_valid_q1;
      if (read_valid_q1) begin
        read_rsp_q2.tap   <= read_tap_q1;
        read_rsp_q2.error <= read_error_q1;
        read_rsp_q2.rdata <= read_error_q1 ? '0 : read_data;
      end
    end
  end

  assign read_rsp = read_rsp_q2;

  // Live settings to the other units
  always_comb begin
    access_sched_cfg = '0;
    for (int unsigned partition = 0; partition < NUM_PARTITIONS; partition++) begin
      access_sched_cfg.cost[partition] = global_q[GLB_PART_COST+partition][COST_W-1:0];
      access_sched_cfg.prio[partition] = global_q[GLB_PART_COST+partition][8+:PRIO_W];
    end
    access_sched_cfg.keyon_mask = global_q[GLB_KEYON_MASK][NUM_PARTITIONS-1:0];
    access_sched_cfg.periodic_mask = global_q[GLB_PERIODIC_MASK][NUM_PARTITIONS-1:0];
    access_sched_cfg.update_mask = global_q[GLB_UPDATE_MASK][NUM_PARTITIONS-1:0];
    access_sched_cfg.timer_period = global_q[GLB_TIMER_PERIOD];
    access_sched_cfg.hold_limit = global_q[GLB_HOLD_LIMIT];
    access_sched_cfg.budget = global_q[GLB_BUDGET][BUDGET_W-1:0];

    access_fabric_glb_cfg.rerun_limit = global_q[GLB_RERUN_LIMIT][RERUN_LIMIT_W-1:0];
    access_fabric_glb_cfg.log_stall_limit = global_q[GLB_LOG_STALL_LIMIT][TIMEOUT_W-1:0];
    access_fabric_glb_cfg.reset_timeout = global_q[GLB_RESET_TIMEOUT][TIMEOUT_W-1:0];
    access_fabric_glb_cfg.quiesce_timeout = global_q[GLB_QUIESCE_TIMEOUT][TIMEOUT_W-1:0];

    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      access_fabric_ate_owner[group].enable = global_q[GLB_ATE_OWNER+group][8] &&
          (int'(global_q[GLB_ATE_OWNER+group][OWNER_PART_W-1:0]) < NUM_PARTITIONS);
      access_fabric_ate_owner[group].partition = global_q[GLB_ATE_OWNER+group][PART_W-1:0];
    end

    access_diag_irq_enable = blh_irq_t'(global_q[GLB_IRQ_ENABLE][$bits(blh_irq_t)-1:0]);
  end

  assign access_sched_cmd = cmd_q;
  assign access_diag_irq_clear = irq_clear_q;
  assign access_diag_log_pop = log_pop_q;

endmodule
