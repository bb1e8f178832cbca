// Slice unit testbench plumbing

  logic clk;
  logic rst_n;
  logic phase_ref;
  logic guard_freeze;
  logic [3:0] thaw_count;
  blh_snap_word_t snap_word;
  blh_glb_cfg_t glb_cfg;
  blh_slice_down_t down;
  blh_slice_up_t up;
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
  logic [7:0] quiesce_delay;
  logic [7:0] reset_delay;

  blh_run_cfg_t cfg;
  blh_table_entry_t table_entries[MAX_INTERVALS];
  int cycle;

  // Reference model of the stimulus and response paths
  blh_prpg_model prpg_model = new();
  blh_compactor_model compactor_model = new();

  blh_slice dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .por_n                   (rst_n),
      .top_slice_part_index    (PART_W'(PART)),
      .reset_slice_guard_freeze(guard_freeze),
      .fabric_slice_phase_ref  (phase_ref),
      .fabric_slice_snap_word  (snap_word),
      .fabric_slice_glb_cfg    (glb_cfg),
      .fabric_slice_down       (down),
      .slice_fabric_up         (up),
      .part_scan_in            (scan_in),
      .part_scan_out           (scan_out),
      .part_scan_en            (scan_en),
      .part_tp_en              (tp_en),
      .part_cg_en              (cg_en),
      .part_clamp              (clamp),
      .part_reset_req          (reset_req),
      .part_reset_done         (reset_done),
      .part_quiesce_req        (quiesce_req),
      .part_quiesce_ack        (quiesce_ack)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;
  // Delay the reference by the fabric's port flop and the reach stages
  always @(negedge clk) phase_ref <= ((cycle + 4 - int'((FABRIC_ONE_WAY - 1) % 4)) % 4 == 0);

  // Thaw the guard after the reset, with the margin the reset controller
  // keeps at the slice flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thaw_count <= '0;
    end else if (thaw_count != '1) begin
      thaw_count <= thaw_count + 1'b1;
    end
  end

  assign guard_freeze = (thaw_count < 4'(SLICE_FREEZE_TRAIL + RESET_SYNC_STAGES));

  // Answer quiesce after 4 cycles and reset after 6
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_delay <= '0;
      reset_delay <= '0;
      quiesce_ack <= 1'b0;
      reset_done <= 1'b0;
    end else begin
      quiesce_delay <= {quiesce_delay[6:0], quiesce_req};
      reset_delay <= {reset_delay[6:0], reset_req};
      quiesce_ack <= quiesce_delay[2];
      reset_done <= reset_delay[4];
    end
  end

  // Send a table entry to the slice after a number of clock edges
  task automatic reply_table(input int entry, input int latency);
    repeat (latency) @(posedge clk);
    down.table_rsp.valid <= 1'b1;
    down.table_rsp.partition <= PART_W'(PART);
    down.table_rsp.entry <= INTERVAL_W'(entry);
    down.table_rsp.data <= table_entries[entry];
  endtask

  // Answer the prefetch seen at this edge. Call it after the central side
  // clears table_rsp.valid at the same edge, so that a reply with no latency
  // wins.
  task automatic answer_prefetch(input int latency);
    fork
      begin
        automatic int entry = int'(up.prefetch.entry);
        reply_table(entry, latency);
      end
    join_none
  endtask

  // Release the slice from reset and let it settle
  task automatic release_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // Start the run loaded by send_snapshot
  task automatic start_run();
    @(negedge clk);
    down.ctrl.start = 1'b1;
    @(negedge clk);
    down.ctrl.start = 1'b0;
  endtask

  // Send the run configuration as snapshot words
  task automatic send_snapshot();
    logic [RUN_CFG_WORDS*32-1:0] bits;
    bits = '0;
    bits[RUN_CFG_W-1:0] = cfg;
    for (int word = 0; word < RUN_CFG_WORDS; word++) begin
      @(negedge clk);
      snap_word.valid = 1'b1;
      snap_word.partition = PART_W'(PART);
      snap_word.index = RUN_CFG_IDX_W'(word);
      snap_word.data = bits[word*32+:32];
    end
    @(negedge clk);
    snap_word.valid = 1'b0;
  endtask

  // Give the model the weight codes of the run configuration
  function automatic void model_weights();
    bit [3:0] codes[NUM_WEIGHT_GROUPS];
    foreach (codes[group]) codes[group] = cfg.weight[group];
    prpg_model.set_weights(codes);
  endfunction
