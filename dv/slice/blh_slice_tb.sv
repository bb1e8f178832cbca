// Slice testbench

module blh_slice_tb;

  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_tb_part_pkg::*;
  import blh_slice_tb_pkg::*;

  localparam int unsigned PARTITION = (NUM_PARTITIONS > 4) ? 5 : 2;
  localparam longint TEST_CYCLE_LIMIT = 64'd6_000_000;
  // The fabric's port flop and the reach stages, in front of the slice's boundary flop
  localparam int unsigned PHASE_REF_STAGES = FABRIC_ONE_WAY - 1;

  logic clk;
  logic phase_ref;
  logic [PHASE_REF_STAGES-1:0] phase_ref_stage_q;
  logic [FABRIC_STAGES-1:0] freeze_stage_q;
  logic [63:0] cycle;
  logic [0:0][NUM_DOMAINS-1:0][1:0] ratio;
  logic [0:0][NUM_DOMAINS-1:0] domain_edge;

  blh_slice_if vif (.clk(clk));

  assign ratio[0] = vif.ratio;
  assign vif.domain_edge = domain_edge[0];
  assign vif.cycle = cycle;
  assign vif.phase_ref = phase_ref;

  blh_tb_clock_gen #(
      .NUM_PARTITIONS(1),
      .NUM_DOMAINS   (NUM_DOMAINS)
  ) u_clock_gen (
      .clk        (clk),
      .phase_ref  (phase_ref),
      .cycle      (cycle),
      .ratio      (ratio),
      .domain_edge(domain_edge),
      .domain_clk ()
  );

  // Pass the reference through the fabric's port flop and the reach stages
  always_ff @(posedge clk) begin
    phase_ref_stage_q <= {phase_ref_stage_q, phase_ref};
  end

  // Pass the reset controller's freeze through the reach stages, which power up frozen
  always_ff @(posedge clk or negedge vif.por_n) begin
    if (!vif.por_n) begin
      freeze_stage_q <= '1;
    end else begin
      freeze_stage_q <= {freeze_stage_q, vif.guard_freeze};
    end
  end

  blh_slice dut (
      .clk                     (clk),
      .rst_n                   (vif.rst_n),
      .por_n                   (vif.por_n),
      .top_slice_part_index    (PART_W'(PARTITION)),
      .reset_slice_guard_freeze(freeze_stage_q[FABRIC_STAGES-1]),
      .fabric_slice_phase_ref  (phase_ref_stage_q[PHASE_REF_STAGES-1]),
      .fabric_slice_snap_word  (vif.snap_word),
      .fabric_slice_glb_cfg    (vif.glb_cfg),
      .fabric_slice_down       (vif.down),
      .slice_fabric_up         (vif.up),
      .part_scan_in            (vif.scan_in),
      .part_scan_out           (vif.scan_out),
      .part_scan_en            (vif.scan_en),
      .part_tp_en              (vif.tp_en),
      .part_cg_en              (vif.cg_en),
      .part_clamp              (vif.clamp),
      .part_reset_req          (vif.reset_req),
      .part_reset_done         (vif.reset_done),
      .part_quiesce_req        (vif.quiesce_req),
      .part_quiesce_ack        (vif.quiesce_ack)
  );

  // The guard freezes from the slice's boundary flop
  assign vif.guard_frozen = dut.guard_freeze_q;

  blh_tb_partition #(
      .KIND(KIND_GENERIC),
      .NAME("partition")
  ) u_partition (
      .clk             (clk),
      .por_n           (vif.por_n),
      .cycle           (cycle),
      .domain_edge     (domain_edge[0]),
      .scan_in         (vif.scan_in),
      .scan_out        (vif.scan_out),
      .scan_en         (vif.scan_en),
      .tp_en           (vif.tp_en),
      .cg_en           (vif.cg_en),
      .clamp           (vif.clamp),
      .reset_req       (vif.reset_req),
      .reset_done      (vif.reset_done),
      .quiesce_req     (vif.quiesce_req),
      .quiesce_ack     (vif.quiesce_ack),
      .knobs           (vif.knobs),
      .in_service      (vif.in_service),
      .quiesced        (vif.quiesced),
      .domain_reset    (vif.domain_reset),
      .cell_scan_en    (vif.cell_scan_en),
      .edge_strobe     (vif.edge_strobe),
      .shift_pulse     (vif.shift_pulse),
      .capture_edge    (vif.capture_edge),
      .window          (vif.window),
      .mission_errors  (vif.mission_errors),
      .neighbour_errors(vif.neighbour_errors),
      .protocol_errors (vif.protocol_errors),
      .gap_valid       (),
      .gap_last_shift  (),
      .gap_first_shift (),
      .gap_captured    (),
      .dump_valid      (),
      .dump_window     (),
      .dump_loaded     (),
      .dump_captured   ()
  );

  blh_tb_invariant_chk #(
      .NAME("partition")
  ) u_invariant_chk (
      .clk              (clk),
      .por_n            (vif.por_n),
      .phase_ref        (phase_ref),
      .cycle            (cycle),
      .domain_edge      (domain_edge[0]),
      .scan_in          (vif.scan_in),
      .scan_en          (vif.scan_en),
      .cell_scan_en     (vif.cell_scan_en),
      .se_depth         (vif.knobs.se_depth),
      .tp_en            (vif.tp_en),
      .cg_en            (vif.cg_en),
      .clamp            (vif.clamp),
      .reset_req        (vif.reset_req),
      .reset_done       (vif.reset_done),
      .quiesce_req      (vif.quiesce_req),
      .quiesce_ack      (vif.quiesce_ack),
      .cfg_active       (vif.cfg_active),
      .cfg_strict       (vif.cfg_strict),
      .cfg_stop         (vif.cfg_stop),
      .cfg              (vif.timing_cfg),
      .selected         (vif.selected),
      .dirty            (vif.dirty),
      .select_errors    (vif.select_errors),
      .reentry_errors   (vif.reentry_errors),
      .timing_errors    (vif.timing_errors),
      .overhead_valid   (vif.overhead_valid),
      .overhead         (vif.overhead),
      .expected_overhead(vif.expected_overhead)
  );

  // Run the test named by +TEST under a cycle watchdog
  initial begin
    blh_slice_env env;
    blh_slice_tests tests;
    string name;
    bit known;
    bit finished;
    if (!$value$plusargs("TEST=%s", name)) name = "bist_runs";
    env = new(vif, PARTITION);
    env.cycle_limit = TEST_CYCLE_LIMIT;
    tests = new(env);
    blh_slice_log::context_name = name;
    $display("slice test %s: %0d partitions, %0d chains, %0d domains, partition %0d", name,
             NUM_PARTITIONS, NUM_CHAINS, NUM_DOMAINS, PARTITION);
    finished = 0;
    fork
      env.run_clock();
    join_none
    fork
      begin
        env.power_on();
        tests.run(name, known);
        if (!known) blh_slice_log::error($sformatf("no test named %s", name));
        finished = 1;
      end
      begin
        // A test may raise the limit for a run that must stall that long
        while (cycle < env.cycle_limit) @(posedge clk);
        blh_slice_log::error($sformatf("watchdog: test still running after %0d cycles", cycle));
      end
    join_any
    blh_slice_log::context_name = name;
    if (env.total_errors() == 0 && finished) begin
      $display("PASS %s (%0d cycles)", name, cycle);
      $finish;
    end else begin
      $display(
          "FAIL %s: %0d errors (mission %0d, neighbour %0d, protocol %0d, select %0d, reentry %0d, timing %0d)",
          name, env.total_errors(), vif.mission_errors, vif.neighbour_errors, vif.protocol_errors,
          vif.select_errors, vif.reentry_errors, vif.timing_errors);
      $fatal(1, "test %s failed", name);
    end
  end

endmodule
