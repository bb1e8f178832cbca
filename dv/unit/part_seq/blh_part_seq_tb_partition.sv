// Partition model for the sequencer testbench

module blh_part_seq_tb_partition
  import blh_pkg::*;
(
    input  logic           clk,
    input  blh_part_ctrl_t part_ctrl,
    output logic           part_quiesce_ack,
    output logic           part_reset_done
);

  // Latencies in cycles, and faults, set by the test
  int unsigned quiesce_rise_latency = 5;
  int unsigned quiesce_fall_latency = 4;
  int unsigned reset_rise_latency = 7;
  int unsigned reset_fall_latency = 6;
  bit quiesce_never_rises = 0;
  bit quiesce_never_falls = 0;
  bit reset_never_rises = 0;
  bit reset_never_falls = 0;
  bit quiesce_forced_high = 0;
  bit reset_forced_high = 0;

  int unsigned quiesce_count;
  int unsigned reset_count;
  int protocol_errors = 0;
  logic quiesce_state = 1'b0;
  logic reset_state = 1'b0;
  blh_part_ctrl_t last_ctrl;

  initial begin
    quiesce_count = 0;
    reset_count = 0;
    last_ctrl = PART_CTRL_MISSION;
  end

  // Answer the handshakes half a cycle after each edge
  always @(negedge clk) begin
    // Check the requests against the acknowledges they see
    if (part_ctrl.quiesce_req && !last_ctrl.quiesce_req && part_quiesce_ack) begin
      $display("ERROR partition: quiesce_req rose while quiesce_ack was high");
      protocol_errors++;
    end
    if (part_ctrl.reset_req && !last_ctrl.reset_req && part_reset_done) begin
      $display("ERROR partition: reset_req rose while reset_done was high");
      protocol_errors++;
    end
    if (part_ctrl.reset_req && !last_ctrl.reset_req && part_ctrl.cg_en != '0) begin
      $display("ERROR partition: reset_req rose with a domain clock enabled");
      protocol_errors++;
    end
    last_ctrl = part_ctrl;

    // Step the quiesce fence
    if (part_ctrl.quiesce_req != quiesce_state) begin
      quiesce_count++;
      if (part_ctrl.quiesce_req && !quiesce_never_rises &&
          quiesce_count >= quiesce_rise_latency) begin
        quiesce_state = 1'b1;
        quiesce_count = 0;
      end else if (!part_ctrl.quiesce_req && !quiesce_never_falls &&
                   quiesce_count >= quiesce_fall_latency) begin
        quiesce_state = 1'b0;
        quiesce_count = 0;
      end
    end else begin
      quiesce_count = 0;
    end

    // Step the reset controller
    if (part_ctrl.reset_req != reset_state) begin
      reset_count++;
      if (part_ctrl.reset_req && !reset_never_rises && reset_count >= reset_rise_latency) begin
        reset_state = 1'b1;
        reset_count = 0;
      end else if (!part_ctrl.reset_req && !reset_never_falls &&
                   reset_count >= reset_fall_latency) begin
        reset_state = 1'b0;
        reset_count = 0;
      end
    end else begin
      reset_count = 0;
    end

    part_quiesce_ack = quiesce_state || quiesce_forced_high;
    part_reset_done  = reset_state || reset_forced_high;
  end

  initial begin
    part_quiesce_ack = 1'b0;
    part_reset_done  = 1'b0;
  end

endmodule
