// Fail record collection into Diag

module blh_fabric_record
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  blh_record_msg_t [NUM_PARTITIONS-1:0] slice_fabric_record,
    output blh_record_msg_t                      fabric_diag_record,
    input  logic                                 diag_fabric_record_ready,
    output logic            [NUM_PARTITIONS-1:0] fabric_slice_record_credit
);

  logic [NUM_PARTITIONS-1:0] hold_valid_q;
  blh_fail_record_t [NUM_PARTITIONS-1:0] hold_record_q;
  logic [NUM_PARTITIONS-1:0] hold_grant;
  logic [NUM_PARTITIONS-1:0] hold_take;
  blh_fail_record_t grant_record;
  logic [PART_W-1:0] grant_partition;

  logic out_valid_q;
  blh_fail_record_t out_record_q;
  logic [PART_W-1:0] out_partition_q;
  logic out_fire;
  logic out_load;

  // Hold one record per slice. The slice sends only with its single
  // credit, so a holding register is always empty when a record arrives.
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid_q[p] <= 1'b0;
      end else if (slice_fabric_record[p].valid || hold_take[p]) begin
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
      .request(hold_valid_q),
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

  // Offer to Diag from a register, so the record holds until taken
  assign out_fire  = out_valid_q && diag_fabric_record_ready;
  assign out_load  = (!out_valid_q || diag_fabric_record_ready) && (hold_valid_q != '0);
  assign hold_take = out_load ? hold_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load || out_fire) begin
      out_valid_q <= out_load;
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

  // Return the credit once Diag has the record
  always_comb begin
    fabric_slice_record_credit = '0;
    if (out_fire) begin
      fabric_slice_record_credit[out_partition_q] = 1'b1;
    end
  end

endmodule
