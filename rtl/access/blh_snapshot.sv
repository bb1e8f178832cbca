// Snapshot engine and active table

module blh_snapshot
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic guard_freeze,

    // Scheduler
    input  blh_snap_req_t sched_access_snap_req,
    input  logic          window_port_idle,
    output logic          access_sched_snap_ready,
    output blh_snap_rsp_t access_sched_snap_rsp,

    // Run registers of the slices
    output blh_snap_word_t access_fabric_snap_word,

    // Shadow window reads
    output logic                            window_enable,
    output logic           [ WIN_IDX_W-1:0] window_index,
    input  logic           [    DATA_W-1:0] window_read_data,
    input  blh_ate_owner_t [NUM_GROUPS-1:0] cfg_ate_owner,

    // Hold-off of the register ports
    output logic              snap_busy,
    output logic [PART_W-1:0] snap_partition,

    // Shadow table reads
    output logic                                shadow_enable,
    output logic             [TABLE_ADDR_W-1:0] shadow_addr,
    input  blh_table_entry_t                    shadow_read_data,

    // Prefetch port
    input  blh_table_req_t fabric_access_table_req,
    output logic           access_fabric_table_ready,
    output blh_table_rsp_t access_fabric_table_rsp
);

  localparam int unsigned MAX_GROUP_COUNT = 4;
  localparam int unsigned LAST_WINDOW_WORD = WIN_WORDS - 1;
  localparam int unsigned TAIL_SHIFT = DATA_W - RUN_CARRY_W;
  localparam logic [RUN_CFG_IDX_W-1:0] CARRY_WORD_INDEX = RUN_CFG_IDX_W'(RUN_CFG_WORDS - 1);

  if (RUN_CARRY_W == 0 || RUN_CFG_WORDS != RUN_HEADER_WORDS + MASK_WORDS + WEIGHT_WORDS + 1)
  begin : g_layout_check
    $error("blh_snapshot: run words do not end in a partial word");
  end

  typedef enum logic [2:0] {
    SNAP_IDLE,
    SNAP_CAPTURE,
    SNAP_COPY,
    SNAP_DRAIN,
    SNAP_CHECK,
    SNAP_RESPOND
  } snap_state_e;

  snap_state_e state_q;
  logic [PART_W-1:0] partition_q;
  logic [RUN_HEADER_W-1:0] header_q;
  blh_run_cfg_t cfg_q;
  logic intervals_known_q;
  logic [DATA_W-1:0] expected_q;
  logic [ATE_BASE_W-1:0] ate_base_q;
  logic [RUN_CARRY_W-1:0] carry_q;
  logic [INTERVAL_W-1:0] read_entry_q;
  logic reads_done_q;
  logic [WIN_IDX_W-1:0] word_index_q;
  logic words_done_q;
  logic word_valid_q1;
  logic [WIN_IDX_W-1:0] word_index_q1;
  logic tail_done_q;
  logic [RUN_CFG_IDX_W-1:0] trailer_index_q;
  logic trailer_active_q;
  logic read_issue;
  logic word_issue;
  blh_snap_word_t snap_word_d;
  logic copy_valid_q1;
  logic [INTERVAL_W-1:0] copy_entry_q1;
  logic copy_valid_q2;
  logic [INTERVAL_W-1:0] copy_entry_q2;
  blh_table_entry_t copy_data_q2;
  logic crc_busy;
  logic [31:0] crc_value;
  logic crc_match_q;
  logic config_error;
  logic config_error_q;
  blh_snap_word_t snap_word_q;
  blh_snap_rsp_t snap_rsp_q;

  logic table_accept;
  logic active_enable;
  logic active_write;
  logic [TABLE_ADDR_W-1:0] active_addr;
  blh_table_entry_t active_write_data;
  blh_table_entry_t active_read_data;
  logic prefetch_valid_q1;
  logic [PART_W-1:0] prefetch_partition_q1;
  logic [INTERVAL_W-1:0] prefetch_entry_q1;
  blh_table_rsp_t table_rsp_q;

  assign access_sched_snap_ready = (state_q == SNAP_IDLE) && window_port_idle;
  assign snap_busy = (state_q != SNAP_IDLE);
  assign snap_partition = partition_q;

  // Issue shadow reads once the interval count is known, and window reads
  // one word a cycle. The window port takes nothing new from the freeze on.
  assign read_issue = (state_q == SNAP_COPY) && intervals_known_q && !reads_done_q;
  assign word_issue = (state_q == SNAP_COPY) && !words_done_q && !guard_freeze;

  // Sequence the snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SNAP_IDLE;
      partition_q <= '0;
      read_entry_q <= '0;
      reads_done_q <= 1'b0;
      word_index_q <= '0;
      words_done_q <= 1'b0;
    end else begin
      case (state_q)
        SNAP_IDLE: begin
          if (sched_access_snap_req.valid && access_sched_snap_ready) begin
            partition_q <= sched_access_snap_req.partition;
            state_q <= SNAP_CAPTURE;
          end
        end
        SNAP_CAPTURE: begin
          read_entry_q <= '0;
          reads_done_q <= 1'b0;
          word_index_q <= '0;
          words_done_q <= 1'b0;
          state_q <= SNAP_COPY;
        end
        SNAP_COPY: begin
          if (read_issue) begin
            read_entry_q <= read_entry_q + 1'b1;
            reads_done_q <= (read_entry_q == cfg_q.num_intervals_m1);
          end
          if (word_issue) begin
            word_index_q <= word_index_q + 1'b1;
            words_done_q <= (word_index_q == WIN_IDX_W'(LAST_WINDOW_WORD));
          end
          if (reads_done_q && words_done_q) begin
            state_q <= SNAP_DRAIN;
          end
        end
        SNAP_DRAIN: begin
          if (!copy_valid_q1 && !copy_valid_q2 && !crc_busy && !word_valid_q1 && !tail_done_q &&
              !trailer_active_q) begin
            state_q <= SNAP_CHECK;
          end
        end
        SNAP_CHECK: begin
          state_q <= SNAP_RESPOND;
        end
        default: begin
          state_q <= SNAP_IDLE;
        end
      endcase
    end
  end

  // Window words arrive a cycle after their read
  assign window_enable = word_issue;
  assign window_index  = word_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q1 <= 1'b0;
      word_index_q1 <= '0;
    end else begin
      word_valid_q1 <= word_issue;
      if (word_issue) begin
        word_index_q1 <= word_index_q;
      end
    end
  end

  // Keep the run fields and the expected CRC. The interval count is known
  // once the first word has arrived.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intervals_known_q <= 1'b0;
    end else if (state_q == SNAP_CAPTURE) begin
      intervals_known_q <= 1'b0;
    end else if (word_valid_q1 && word_index_q1 == WIN_IDX_W'(WIN_RUN_CTRL)) begin
      intervals_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q1 && int'(word_index_q1) < WIN_EXPECTED_CRC) begin
      header_q <= run_header_update(header_q, word_index_q1, window_read_data);
    end
    if (word_valid_q1 && word_index_q1 == WIN_IDX_W'(WIN_ATE)) begin
      ate_base_q <= window_read_data[ATE_BASE_W-1:0];
    end
    if (word_valid_q1 && word_index_q1 == WIN_IDX_W'(WIN_EXPECTED_CRC)) begin
      expected_q <= window_read_data;
    end
  end

  assign cfg_q = blh_run_cfg_t'(RUN_CFG_W'(header_q));

  // Carry the bits that spill into the next run word
  always_ff @(posedge clk) begin
    if (word_valid_q1 && word_index_q1 == WIN_IDX_W'(WIN_EXPECTED_CRC)) begin
      carry_q <= header_q[RUN_HEADER_W-1-:RUN_CARRY_W];
    end else if (word_valid_q1 && int'(word_index_q1) >= WIN_CHAIN_MASK) begin
      carry_q <= window_read_data[DATA_W-1-:RUN_CARRY_W];
    end
  end

  // After the last window word send the carried bits, then the run words
  // of the fields that the expected CRC's slot had no room for
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_done_q <= 1'b0;
      trailer_active_q <= 1'b0;
      trailer_index_q <= '0;
    end else begin
      tail_done_q <= word_valid_q1 && word_index_q1 == WIN_IDX_W'(LAST_WINDOW_WORD);
      if (tail_done_q) begin
        trailer_active_q <= (RUN_HEADER_WORDS > 1);
        trailer_index_q  <= RUN_CFG_IDX_W'(1);
      end else if (trailer_active_q) begin
        trailer_active_q <= (int'(trailer_index_q) + 1 < RUN_HEADER_WORDS);
        trailer_index_q  <= trailer_index_q + 1'b1;
      end
    end
  end

  // Run words, one per cycle in any order, as the slice writes each by its index
  always_comb begin
    snap_word_d = '0;
    snap_word_d.partition = partition_q;
    if (word_valid_q1 && word_index_q1 == WIN_IDX_W'(WIN_EXPECTED_CRC)) begin
      snap_word_d.valid = 1'b1;
      snap_word_d.index = '0;
      snap_word_d.data  = header_q[DATA_W-1:0];
    end else if (word_valid_q1 && int'(word_index_q1) >= WIN_CHAIN_MASK) begin
      snap_word_d.valid = 1'b1;
      snap_word_d.index = RUN_CFG_IDX_W'(int'(word_index_q1) - WIN_CHAIN_MASK + RUN_HEADER_WORDS);
      snap_word_d.data  = {window_read_data[TAIL_SHIFT-1:0], carry_q};
    end else if (tail_done_q) begin
      snap_word_d.valid = 1'b1;
      snap_word_d.index = CARRY_WORD_INDEX;
      snap_word_d.data  = DATA_W'(carry_q);
    end else if (trailer_active_q) begin
      snap_word_d.valid = 1'b1;
      snap_word_d.index = trailer_index_q;
      snap_word_d.data  = header_q[DATA_W*trailer_index_q+:DATA_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_word_q <= '0;
    end else begin
      snap_word_q.valid <= snap_word_d.valid;
      if (snap_word_d.valid) begin
        snap_word_q.partition <= snap_word_d.partition;
        snap_word_q.index <= snap_word_d.index;
        snap_word_q.data <= snap_word_d.data;
      end
    end
  end

  assign access_fabric_snap_word = snap_word_q;

  // Copy pipeline, shadow read then active write
  assign shadow_enable = read_issue;
  assign shadow_addr = {partition_q, read_entry_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q1 <= 1'b0;
      copy_valid_q2 <= 1'b0;
    end else begin
      copy_valid_q1 <= read_issue;
      copy_valid_q2 <= copy_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      copy_entry_q1 <= read_entry_q;
    end
    if (copy_valid_q1) begin
      copy_entry_q2 <= copy_entry_q1;
      copy_data_q2  <= shadow_read_data;
    end
  end

  // CRC over the copied entries
  blh_crc32c #(
      .DATA_BITS(TABLE_ENTRY_W)
  ) u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state_q == SNAP_CAPTURE),
      .data_valid(copy_valid_q2),
      .data      (copy_data_q2),
      .busy      (crc_busy),
      .crc       (crc_value)
  );

  // Legality of the captured configuration
  always_comb begin
    logic ratio_two;
    logic ratio_four;
    logic [MAX_GROUP_COUNT-1:0] group_owned;
    int unsigned group;

    config_error = 1'b0;
    group = 0;
    ratio_two = 1'b0;
    ratio_four = 1'b0;
    for (int unsigned domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (cfg_q.ratio[domain] == RATIO_BAD || cfg_q.pulses[domain] > 3'd4) begin
        config_error = 1'b1;
      end
      ratio_two  = ratio_two || (cfg_q.ratio[domain] == RATIO_2);
      ratio_four = ratio_four || (cfg_q.ratio[domain] == RATIO_4);
    end

    // Divider must be a multiple of the largest ratio
    if (ratio_four && cfg_q.divider_m1[1:0] != 2'b11) begin
      config_error = 1'b1;
    end
    if (ratio_two && !cfg_q.divider_m1[0]) begin
      config_error = 1'b1;
    end

    // Owned ATE groups
    group_owned = '0;
    if (cfg_q.mode == MODE_ATE) begin
      if ((MAX_GROUP_COUNT'(1) << cfg_q.ate_group_count_log2) > MAX_GROUP_COUNT'(NUM_GROUPS) ||
          cfg_q.ate_group_count_log2 == 2'd3) begin
        config_error = 1'b1;
      end
      if ((int'(ate_base_q) & ((1 << cfg_q.ate_group_count_log2) - 1)) != 0) begin
        config_error = 1'b1;
      end
      for (int unsigned index = 0; index < MAX_GROUP_COUNT; index++) begin
        group_owned[index] = (index < (1 << cfg_q.ate_group_count_log2));
        group = int'(ate_base_q) + index;
        if (group_owned[index]) begin
          if (group >= NUM_GROUPS) begin
            config_error = 1'b1;
          end else if (!cfg_ate_owner[group].enable ||
                       cfg_ate_owner[group].partition != partition_q) begin
            config_error = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_error_q <= 1'b0;
      crc_match_q <= 1'b0;
    end else begin
      config_error_q <= config_error;
      if (state_q == SNAP_CHECK) begin
        crc_match_q <= (crc_value == expected_q);
      end
    end
  end

  // Respond after the last word and the CRC, configuration error first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rsp_q <= '0;
    end else begin
      snap_rsp_q.valid <= (state_q == SNAP_RESPOND);
      if (state_q == SNAP_RESPOND) begin
        snap_rsp_q.partition <= partition_q;
        if (config_error_q) begin
          snap_rsp_q.status <= SNAP_CONFIG;
        end else if (!crc_match_q) begin
          snap_rsp_q.status <= SNAP_CRC;
        end else begin
          snap_rsp_q.status <= SNAP_OK;
        end
      end
    end
  end

  assign access_sched_snap_rsp = snap_rsp_q;

  // Prefetch reads wait only while a snapshot copies
  assign access_fabric_table_ready = (state_q != SNAP_COPY) && (state_q != SNAP_DRAIN);
  assign table_accept = fabric_access_table_req.valid && access_fabric_table_ready;

  assign active_write = copy_valid_q2;
  assign active_enable = copy_valid_q2 || table_accept;
  assign active_addr = copy_valid_q2 ? {partition_q, copy_entry_q2} :
      {fabric_access_table_req.partition, fabric_access_table_req.entry};

  // Gate the write data with the write. The copy flops would otherwise drive
  // the macro with no logic between, which misses its 50 ps hold time at the
  // fast corner before the clock tree is built.
  assign active_write_data = active_write ? copy_data_q2 : '0;

  blh_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(TABLE_ENTRY_W)
  ) u_active_ram (
      .clk       (clk),
      .enable    (active_enable),
      .write_en  (active_write),
      .addr      (active_addr),
      .write_data(active_write_data),
      .read_data (active_read_data)
  );

  // Prefetch reply, two cycles after acceptance
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid_q1 <= 1'b0;
      prefetch_partition_q1 <= '0;
      prefetch_entry_q1 <= '0;
      table_rsp_q <= '0;
    end else begin
      prefetch_valid_q1 <= table_accept;
      if (table_accept) begin
        prefetch_partition_q1 <= fabric_access_table_req.partition;
        prefetch_entry_q1 <= fabric_access_table_req.entry;
      end
      table_rsp_q.valid <= prefetch_valid_q1;
      if (prefetch_valid_q1) begin
        table_rsp_q.partition <= prefetch_partition_q1;
        table_rsp_q.entry <= prefetch_entry_q1;
        table_rsp_q.data <= active_read_data;
      end
    end
  end

  assign access_fabric_table_rsp = table_rsp_q;

endmodule
