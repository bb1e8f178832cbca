// Table prefetch arbitration into Access

module blh_fabric_prefetch
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  blh_prefetch_req_t [NUM_PARTITIONS-1:0] slice_fabric_prefetch,
    output blh_table_req_t                         fabric_access_table_req,
    input  logic                                   access_fabric_table_credit
);

  localparam int unsigned CREDIT_W = $clog2(TABLE_REQ_DEPTH + 1);

  logic [NUM_PARTITIONS-1:0] pending_q;
  logic [NUM_PARTITIONS-1:0][INTERVAL_W-1:0] pending_entry_q;
  logic [NUM_PARTITIONS-1:0] pending_grant;
  logic [NUM_PARTITIONS-1:0] pending_take;
  logic [INTERVAL_W-1:0] grant_entry;
  logic [PART_W-1:0] grant_partition;

  blh_table_req_t req_q;
  logic req_load;
  logic table_credit_q;
  logic [CREDIT_W-1:0] credits_q;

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

  // Send a request whenever Access has a free slot in its request queue.
  // Access returns one credit for every request it takes from that queue.
  assign req_load = (credits_q != '0) && (pending_q != '0);
  assign pending_take = req_load ? pending_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_credit_q <= 1'b0;
      credits_q <= CREDIT_W'(TABLE_REQ_DEPTH);
    end else begin
      table_credit_q <= access_fabric_table_credit;
      credits_q <= credits_q - CREDIT_W'(req_load) + CREDIT_W'(table_credit_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q.valid <= req_load;
      if (req_load) begin
        req_q.partition <= grant_partition;
        req_q.entry <= grant_entry;
      end
    end
  end

  assign fabric_access_table_req = req_q;

endmodule
