// Fail record collection into Diag

module blh_fabric_record
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  blh_record_msg_t   [NUM_PARTITIONS-1:0] slice_fabric_record,
    input  blh_slice_status_t [NUM_PARTITIONS-1:0] slice_fabric_status,
    output blh_record_msg_t                        fabric_diag_record,
    input  logic                                   diag_fabric_record_credit,
    output logic              [NUM_PARTITIONS-1:0] fabric_slice_record_credit,
    output logic              [NUM_PARTITIONS-1:0] fabric_diag_record_dropped
);

  localparam int unsigned CREDIT_W = $clog2(LOG_DEPTH + 1);

  logic [NUM_PARTITIONS-1:0] hold_valid_q;
  blh_fail_record_t [NUM_PARTITIONS-1:0] hold_record_q;
  logic [NUM_PARTITIONS-1:0] hold_grant;
  logic [NUM_PARTITIONS-1:0] hold_take;
  logic [NUM_PARTITIONS-1:0] hold_flush;
  logic [NUM_PARTITIONS-1:0] hold_request;
  blh_fail_record_t grant_record;
  logic [PART_W-1:0] grant_partition;

  logic out_valid_q;
  blh_fail_record_t out_record_q;
  logic [PART_W-1:0] out_partition_q;
  logic out_load;
  logic log_credit_q;
  logic [CREDIT_W-1:0] log_credits_q;
  logic [NUM_PARTITIONS-1:0] dropped_q;

  // Hold one record per slice. The slice sends only with its single
  // credit, so a holding register is always empty when a record arrives.
  // A drop or a discard from the slice removes a record that is still held,
  // and only a drop that removed one is counted.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_hold
    assign hold_flush[p] = hold_valid_q[p] && (slice_fabric_status[p].record_dropped
        || slice_fabric_status[p].record_discard);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[p] <= 1'b0;
      end else if (slice_fabric_record[p].valid || hold_take[p] || hold_flush[p]) begin
        hold_valid_q[p] <= slice_fabric_record[p].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (slice_fabric_record[p].valid) begin
        hold_record_q[p] <= slice_fabric_record[p].record;
      end
    end
  end

  // Pick a holding register round-robin
  blh_rr_arb #(
      .N(NUM_PARTITIONS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(hold_request),
      .advance(out_load),
      .grant  (hold_grant)
  );

  // Select the granted record with a one-hot AND-OR tree
  always_comb begin
    grant_record = '0;
    grant_partition = '0;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      grant_record = grant_record | ({$bits(blh_fail_record_t) {hold_grant[p]}} & hold_record_q[p]);
      grant_partition = grant_partition | ({PART_W{hold_grant[p]}} & PART_W'(p));
    end
  end

  // Send a record whenever the log has a free entry. Diag returns one credit
  // for every record that leaves its log, so a record sent is always taken
  // and never waits past the point where its slice could still remove it.
  assign hold_request = hold_valid_q & ~hold_flush;
  assign out_load = (log_credits_q != '0) && (hold_request != '0);
  assign hold_take = out_load ? hold_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_credit_q  <= 1'b0;
      log_credits_q <= CREDIT_W'(LOG_DEPTH);
      out_valid_q   <= 1'b0;
    end else begin
      log_credit_q  <= diag_fabric_record_credit;
      log_credits_q <= log_credits_q - CREDIT_W'(out_load) + CREDIT_W'(log_credit_q);
      out_valid_q   <= out_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_partition_q <= '0;
    end else if (out_load) begin
      out_partition_q <= grant_partition;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_record_q <= grant_record;
    end
  end

  assign fabric_diag_record = '{valid: out_valid_q, record: out_record_q};

  // Return the credit once Diag has the record or the record was removed
  always_comb begin
    fabric_slice_record_credit = hold_flush;
    if (out_valid_q) begin
      fabric_slice_record_credit[out_partition_q] = 1'b1;
    end
  end

  // Count a drop only if it removed a held record, and report it from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
        dropped_q[p] <= hold_valid_q[p] && slice_fabric_status[p].record_dropped;
      end
    end
  end

  assign fabric_diag_record_dropped = dropped_q;

endmodule
