// Scan partition model for gate-level runs

module blh_gls_part #(
    parameter NUM_CHAINS = 64,
    parameter MAX_LEN = 64,
    parameter NUM_DOMAINS = 2,
    parameter NUM_TP = 8
) (
    input clk,
    input por_n,
    input check_en,
    input [NUM_DOMAINS-1:0] domain_edge,
    input [6:0] length,
    input [NUM_CHAINS-1:0] scan_in,
    output [NUM_CHAINS-1:0] scan_out,
    input scan_en,
    input [NUM_TP-1:0] tp_en,
    input [NUM_DOMAINS-1:0] cg_en,
    input clamp,
    input reset_req,
    output reset_done,
    input quiesce_req,
    output quiesce_ack,
    output shift_pulse,
    output in_service,
    output reg [31:0] errors
);

  localparam IDLE = 2'd0;
  localparam RISING = 2'd1;
  localparam HIGH = 2'd2;
  localparam FALLING = 2'd3;

  reg [MAX_LEN-1:0] flops[0:NUM_CHAINS-1];
  reg [MAX_LEN-1:0] old_flops[0:NUM_CHAINS-1];
  reg [MAX_LEN-1:0] next_value;
  reg [MAX_LEN-1:0] len_mask;
  reg [1:0] fence_state;
  reg [1:0] reset_state;
  reg [1:0] fence_count;
  reg [1:0] reset_count;
  reg [1:0] next_state;
  reg [1:0] next_count;
  reg quiesce_req_q;
  reg reset_req_q;
  wire [NUM_DOMAINS-1:0] edge_strobe;
  wire domain_reset;
  integer c;
  integer len;

  // Pass a domain edge when its clock gate was enabled in the cycle before
  assign edge_strobe  = domain_edge & cg_en;
  assign shift_pulse  = scan_en && (|edge_strobe);

  // Answer both handshakes two cycles after each request edge
  assign quiesce_ack  = (fence_state == HIGH) || (fence_state == FALLING);
  assign reset_done   = (reset_state == HIGH) || (reset_state == FALLING);
  assign domain_reset = !por_n || reset_req || (reset_state != IDLE);
  assign in_service   = !quiesce_ack && !domain_reset;

  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      fence_state <= IDLE;
      reset_state <= IDLE;
      fence_count <= 2'd0;
      reset_count <= 2'd0;
    end else begin
      next_state = fence_state;
      next_count = fence_count;
      step_handshake(quiesce_req, next_state, next_count);
      fence_state <= next_state;
      fence_count <= next_count;
      next_state = reset_state;
      next_count = reset_count;
      step_handshake(reset_req, next_state, next_count);
      reset_state <= next_state;
      reset_count <= next_count;
    end
  end

  task step_handshake(input request, inout [1:0] state, inout [1:0] count);
    begin
      case (state)
        IDLE: begin
          if (request === 1'b1) begin
            state = RISING;
            count = 2'd2;
          end
        end
        RISING: begin
          if (request !== 1'b1) state = IDLE;
          else if (count <= 2'd1) state = HIGH;
          else count = count - 2'd1;
        end
        HIGH: begin
          if (request === 1'b0) begin
            state = FALLING;
            count = 2'd2;
          end
        end
        default: begin
          if (request === 1'b1) state = HIGH;
          else if (count <= 2'd1) state = IDLE;
          else count = count - 2'd1;
        end
      endcase
    end
  endtask

  // Drive position 0 of every chain
  genvar g;
  generate
    for (g = 0; g < NUM_CHAINS; g = g + 1) begin : g_scan_out
      assign scan_out[g] = flops[g][0];
    end
  endgenerate

  // Shift or capture every chain whose domain takes an edge. A capture sets
  // flop (c, j) to old(c, j) ^ old(c, j+1 mod L) ^ old(c+D mod C, j) ^ tp_en[c mod 8].
  always @(posedge clk) begin
    len = (length == 0) ? 1 : length;
    len_mask = (len >= MAX_LEN) ? {MAX_LEN{1'b1}} : (({{(MAX_LEN - 1) {1'b0}}, 1'b1} << len) - 1);
    for (c = 0; c < NUM_CHAINS; c = c + 1) old_flops[c] = flops[c] & len_mask;
    for (c = 0; c < NUM_CHAINS; c = c + 1) begin
      next_value = old_flops[c];
      if (edge_strobe[c%NUM_DOMAINS] !== 1'b0) begin
        if (scan_en) begin
          next_value = (old_flops[c] >> 1) | ({{(MAX_LEN - 1) {1'b0}}, scan_in[c]} << (len - 1));
        end else if (clamp) begin
          next_value = old_flops[c] ^ ((old_flops[c] >> 1) |
                                       ({{(MAX_LEN - 1) {1'b0}}, old_flops[c][0]} << (len - 1)));
          next_value = next_value ^ old_flops[(c+NUM_DOMAINS)%NUM_CHAINS];
          if (tp_en[c%8]) next_value = ~next_value;
          next_value = next_value & len_mask;
        end
        if (edge_strobe[c%NUM_DOMAINS] !== 1'b1 || ^{scan_en, clamp} === 1'bx) begin
          next_value = {MAX_LEN{1'bx}};
        end
      end
      if (domain_reset) next_value = {MAX_LEN{1'b0}};
      flops[c] <= next_value;
    end
  end

  // Check the mission values while in service and the request edges
  always @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      errors <= 0;
      quiesce_req_q <= 1'b0;
      reset_req_q <= 1'b0;
    end else begin
      quiesce_req_q <= quiesce_req;
      reset_req_q   <= reset_req;
      if (check_en && in_service && ({scan_en, tp_en, clamp, reset_req} !== {(NUM_TP + 3) {1'b0}} ||
                                     cg_en !== {NUM_DOMAINS{1'b1}} ||
                                     scan_in !== {NUM_CHAINS{1'b0}})) begin
        errors <= errors + 1;
        if (errors < 5) begin
          $display(
              "%0t ERROR %m: in service with scan_en %b tp_en %h cg_en %b clamp %b reset_req %b",
              $time, scan_en, tp_en, cg_en, clamp, reset_req);
        end
      end
      if (check_en && quiesce_req === 1'b1 && quiesce_req_q === 1'b0 && quiesce_ack) begin
        errors <= errors + 1;
        $display("%0t ERROR %m: quiesce_req rose while quiesce_ack was high", $time);
      end
      if (check_en && reset_req === 1'b1 && reset_req_q === 1'b0 && reset_done) begin
        errors <= errors + 1;
        $display("%0t ERROR %m: reset_req rose while reset_done was high", $time);
      end
    end
  end

endmodule
