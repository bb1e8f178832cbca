// Table prefetch arbitration into Access

module blh_fabric_prefetch
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  blh_prefetch_req_t [NUM_PARTITIONS-1:0] slice_fabric_prefetch,
    output blh_table_req_t                         fabric_access_table_req,
    input  logic                                   access_fabric_table_ready
);

  logic [NUM_PARTITIONS-1:0] pending_q;
  logic [NUM_PARTITIONS-1:0][INTERVAL_W-1:0] pending_entry_q;
  logic [NUM_PARTITIONS-1:0] pending_grant;
  logic [NUM_PARTITIONS-1:0] pending_take;
  logic [INTERVAL_W-1:0] grant_entry;
  logic [PART_W-1:0] grant_partition;

  blh_table_req_t req_q;
  logic req_fire;
  logic req_load;

  // Keep each slice's outstanding request
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[p] <= 1'b0;
        pending_entry_q[p] <= '0;
      end else begin
        if (slice_fabric_prefetch[p].valid || pending_take[p]) begin
          pending_q[p] <= slice_fabric_prefetch[p].valid;
        end
        if (slice_fabric_prefetch[p].valid) begin
          pending_entry_q[p] <= slice_fabric_prefetch[p].entry;
        end
      end
    end
  end

  // Pick a slice round-robin
  blh_rr_arb #(
      .N(NUM_PARTITIONS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(pending_q),
      .advance(req_load),
      .grant  (pending_grant)
  );

  always_comb begin
    grant_entry = '0;
    grant_partition = '0;
    for (int unsigned p = 0; p < NUM_PARTITIONS; p++) begin
      grant_entry = grant_entry | ({INTERVAL_W{pending_grant[p]}} & pending_entry_q[p]);
      grant_partition = grant_partition | ({PART_W{pending_grant[p]}} & PART_W'(p));
    end
  end

  // Hold the request to Access until it is accepted
  assign req_fire = req_q.valid && access_fabric_table_ready;
  assign req_load = (!req_q.valid || access_fabric_table_ready) && (pending_q != '0);
  assign pending_take = req_load ? pending_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (req_load) begin
      req_q <= '{valid: 1'b1, partition: grant_partition, entry: grant_entry};
    end else if (req_fire) begin
      req_q.valid <= 1'b0;
    end
  end

  assign fabric_access_table_req = req_q;

endmodule
