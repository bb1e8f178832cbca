// Slice fabric

module blh_fabric
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                phase_ref,
    input  blh_slice_ctrl_t   [NUM_PARTITIONS-1:0]              sched_fabric_ctrl,
    input  logic              [NUM_PARTITIONS-1:0]              diag_fabric_rerun_grant,
    input  blh_snap_word_t                                      access_fabric_snap_word,
    input  blh_glb_cfg_t                                        access_fabric_glb_cfg,
    input  blh_ate_owner_t    [    NUM_GROUPS-1:0]              access_fabric_ate_owner,
    output blh_table_req_t                                      fabric_access_table_req,
    input  logic                                                access_fabric_table_credit,
    input  blh_table_rsp_t                                      access_fabric_table_rsp,
    output blh_slice_status_t [NUM_PARTITIONS-1:0]              fabric_central_status,
    output blh_record_msg_t                                     fabric_diag_record,
    input  logic                                                diag_fabric_record_credit,
    input  logic              [    NUM_GROUPS-1:0]              ate_in_valid,
    output logic              [    NUM_GROUPS-1:0]              ate_in_ready,
    input  logic              [    NUM_GROUPS-1:0][GROUP_W-1:0] ate_in_data,
    output logic              [    NUM_GROUPS-1:0]              ate_out_valid,
    input  logic              [    NUM_GROUPS-1:0]              ate_out_ready,
    output logic              [    NUM_GROUPS-1:0][GROUP_W-1:0] ate_out_data,
    output blh_slice_down_t   [NUM_PARTITIONS-1:0]              fabric_slice_down,
    input  blh_slice_up_t     [NUM_PARTITIONS-1:0]              slice_fabric_up,
    output blh_snap_word_t                                      fabric_slice_snap_word,
    output blh_glb_cfg_t                                        fabric_slice_glb_cfg,
    output logic                                                fabric_slice_phase_ref
);

  blh_slice_up_t [NUM_PARTITIONS-1:0] up_q;
  blh_slice_down_t [NUM_PARTITIONS-1:0] down_d;

  blh_slice_status_t [NUM_PARTITIONS-1:0] up_status;
  blh_record_msg_t [NUM_PARTITIONS-1:0] up_record;
  blh_prefetch_req_t [NUM_PARTITIONS-1:0] up_prefetch;
  blh_ate_beat_t [NUM_PARTITIONS-1:0] up_ate_out;
  logic [NUM_PARTITIONS-1:0] up_ate_in_credit;

  logic [NUM_PARTITIONS-1:0] record_credit;
  logic [NUM_PARTITIONS-1:0] record_dropped;
  blh_ate_beat_t [NUM_PARTITIONS-1:0] ate_in_word;
  logic [NUM_PARTITIONS-1:0] ate_out_credit;

  blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner_q;
  blh_table_rsp_t access_fabric_table_rsp_q;

  // Register the owner settings and table replies from Access before any
  // logic. The snapshot words and global settings go straight into their
  // output flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_fabric_ate_owner_q <= '0;
      access_fabric_table_rsp_q <= '0;
    end else begin
      access_fabric_ate_owner_q <= access_fabric_ate_owner;
      access_fabric_table_rsp_q <= access_fabric_table_rsp;
    end
  end

  // Register every slice bus at the port, one flop each way. The up flops
  // reset to guarded and recovering, so the scheduler sees no slice as free
  // until the slice's own status has come through the reach stages.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_slice_pipe
    blh_pipe #(
        .STAGES     (FABRIC_PORT_STAGES),
        .data_t     (blh_slice_up_t),
        .RESET_VALUE(SLICE_UP_RESET)
    ) u_up_pipe (
        .clk     (clk),
        .rst_n   (rst_n),
        .pipe_in (slice_fabric_up[p]),
        .pipe_out(up_q[p])
    );

    blh_pipe #(
        .STAGES(FABRIC_PORT_STAGES),
        .data_t(blh_slice_down_t)
    ) u_down_pipe (
        .clk     (clk),
        .rst_n   (rst_n),
        .pipe_in (down_d[p]),
        .pipe_out(fabric_slice_down[p])
    );

    assign up_status[p] = up_q[p].status;
    assign up_record[p] = up_q[p].record;
    assign up_prefetch[p] = up_q[p].prefetch;
    assign up_ate_out[p] = up_q[p].ate_out;
    assign up_ate_in_credit[p] = up_q[p].ate_in_credit;
  end

  // Broadcast the snapshot stream and the global settings. The snapshot
  // words take as many flops as the controls, so they reach a slice ahead
  // of the start that follows them.
  blh_pipe #(
      .STAGES(FABRIC_PORT_STAGES),
      .data_t(blh_snap_word_t)
  ) u_snap_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_fabric_snap_word),
      .pipe_out(fabric_slice_snap_word)
  );

  blh_pipe #(
      .STAGES(FABRIC_PORT_STAGES),
      .data_t(blh_glb_cfg_t)
  ) u_glb_cfg_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (access_fabric_glb_cfg),
      .pipe_out(fabric_slice_glb_cfg)
  );

  // Carry the phase reference with the controls, so every slice sees it
  // with the same latency as its controls
  blh_pipe #(
      .STAGES(FABRIC_PORT_STAGES),
      .data_t(logic)
  ) u_phase_ref_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .pipe_in (phase_ref),
      .pipe_out(fabric_slice_phase_ref)
  );

  // Status fan-in, one registered copy. A drop from a slice counts only if
  // the record path still held that record.
  always_comb begin
    fabric_central_status = up_status;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      fabric_central_status[p].record_dropped = record_dropped[p];
    end
  end

  // Fail records into Diag
  blh_fabric_record u_record (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slice_fabric_record       (up_record),
      .slice_fabric_status       (up_status),
      .fabric_diag_record        (fabric_diag_record),
      .diag_fabric_record_credit (diag_fabric_record_credit),
      .fabric_slice_record_credit(record_credit),
      .fabric_diag_record_dropped(record_dropped)
  );

  // Table prefetch into Access
  blh_fabric_prefetch u_prefetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slice_fabric_prefetch     (up_prefetch),
      .fabric_access_table_req   (fabric_access_table_req),
      .access_fabric_table_credit(access_fabric_table_credit)
  );

  // ATE channel groups
  blh_fabric_ate u_ate (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .access_fabric_ate_owner    (access_fabric_ate_owner_q),
      .slice_fabric_status        (up_status),
      .slice_fabric_ate_out       (up_ate_out),
      .slice_fabric_ate_in_credit (up_ate_in_credit),
      .fabric_slice_ate_in        (ate_in_word),
      .fabric_slice_ate_out_credit(ate_out_credit),
      .ate_in_valid               (ate_in_valid),
      .ate_in_ready               (ate_in_ready),
      .ate_in_data                (ate_in_data),
      .ate_out_valid              (ate_out_valid),
      .ate_out_ready              (ate_out_ready),
      .ate_out_data               (ate_out_data)
  );

  // Assemble each slice's down bus
  always_comb begin
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      down_d[p].ctrl = sched_fabric_ctrl[p];
      down_d[p].ctrl.rerun_grant = diag_fabric_rerun_grant[p];
      down_d[p].ctrl.record_credit = record_credit[p];
      down_d[p].table_rsp = access_fabric_table_rsp_q;
      down_d[p].table_rsp.valid = access_fabric_table_rsp_q.valid &&
          (access_fabric_table_rsp_q.partition == PART_W'(p));
      down_d[p].ate_in = ate_in_word[p];
      down_d[p].ate_out_credit = ate_out_credit[p];
    end
  end

endmodule
