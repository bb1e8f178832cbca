// Testbench partition shell

module blh_tb_partition
  import blh_tb_part_pkg::*;
#(
    parameter int unsigned KIND = KIND_GENERIC,
    parameter int unsigned NUM_CHAINS = blh_build_pkg::NUM_CHAINS,
    parameter int unsigned MAX_LEN = blh_build_pkg::MAX_CHAIN_LEN,
    parameter int unsigned NUM_DOMAINS = blh_build_pkg::NUM_DOMAINS,
    parameter int unsigned NUM_TP = 8,
    parameter int unsigned SAMPLE_CHAIN_LEN = (NUM_CHAINS >= 256) ? 2 : 8,
    parameter int unsigned SEED = 1,
    parameter string NAME = "partition"
) (
    input logic clk,
    input logic por_n,
    input logic [63:0] cycle,
    input logic [NUM_DOMAINS-1:0] domain_edge,

    // Partition ports
    input logic [NUM_CHAINS-1:0] scan_in,
    output logic [NUM_CHAINS-1:0] scan_out,
    input logic scan_en,
    input logic [NUM_TP-1:0] tp_en,
    input logic [NUM_DOMAINS-1:0] cg_en,
    input logic clamp,
    input logic reset_req,
    output logic reset_done,
    input logic quiesce_req,
    output logic quiesce_ack,

    // Knobs and monitors
    input blh_tb_part_knobs_t knobs,
    output logic in_service,
    output logic quiesced,
    output logic domain_reset,
    output logic cell_scan_en,
    output logic [NUM_DOMAINS-1:0] edge_strobe,
    output logic shift_pulse,
    output logic capture_edge,
    output logic [31:0] window,
    output int unsigned mission_errors,
    output int unsigned neighbour_errors,
    output int unsigned protocol_errors,
    output logic gap_valid,
    output logic [63:0] gap_last_shift,
    output logic [63:0] gap_first_shift,
    output logic gap_captured,
    output logic dump_valid,
    output logic [31:0] dump_window,
    output logic [NUM_CHAINS-1:0][MAX_LEN-1:0] dump_loaded,
    output logic [NUM_CHAINS-1:0][MAX_LEN-1:0] dump_captured
);

  typedef logic [MAX_LEN-1:0] chain_t;

  localparam int unsigned SAMPLE_BUS_W = 1 + $bits(
      blh_tb_sample_pkg::sample_cmd_t
  ) + 2 * blh_tb_sample_pkg::DATA_W;
  localparam int unsigned FENCE_W = (KIND == KIND_SAMPLE) ? SAMPLE_BUS_W : MISSION_BUS_W;

  logic [MISSION_BUS_W-1:0] traffic_q;
  logic [FENCE_W-1:0] fence_in;
  logic [FENCE_W-1:0] fence_out;
  logic [NUM_DOMAINS-1:0] gated_clk;
  int unsigned fence_errors;
  int unsigned reset_errors;
  int unsigned window_errors;
  int unsigned shell_errors;
  int unsigned load_errors;
  int unsigned len;
  logic scan_en_q;
  logic [SE_STAGES_MAX-1:0] se_pipe_q;
  logic [NUM_CHAINS-1:0][MAX_LEN-1:0] unload_q;
  logic [NUM_CHAINS-1:0][MAX_LEN-1:0] kept_load;
  logic load_keep;
  logic [31:0] pending_window_q;
  logic pending_q;
  logic loaded_q;
  logic window_seen_q;
  logic [31:0] window_seen_number_q;
  int unsigned shift_count_q;
  int unsigned unload_count_q;
  logic [63:0] last_shift_q;
  logic fell_since_shift_q;
  logic split_shift_q;
  logic captured_since_shift_q;

  assign len = (KIND == KIND_SAMPLE) ? SAMPLE_CHAIN_LEN :
      ((knobs.chain_len == 0) ? 1 : int'(knobs.chain_len));
  assign in_service = !quiesced && !domain_reset;
  assign protocol_errors = fence_errors + reset_errors + window_errors + shell_errors + load_errors;

  // Keep the loaded state once its window has captured
  assign load_keep = cell_scan_en && !scan_en_q && loaded_q && window_seen_q;

  // Make neighbour traffic from a seeded LFSR
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      traffic_q <= knobs.traffic_seed | 32'h1;
    end else begin
      traffic_q <= {traffic_q[30:0], traffic_q[31] ^ traffic_q[21] ^ traffic_q[1] ^ traffic_q[0]};
    end
  end

  blh_tb_fence #(
      .BUS_W(FENCE_W)
  ) u_fence (
      .clk            (clk),
      .por_n          (por_n),
      .quiesce_req    (quiesce_req),
      .quiesce_ack    (quiesce_ack),
      .knobs          (knobs.fence),
      .bus_in         (fence_in),
      .bus_out        (fence_out),
      .quiesced       (quiesced),
      .protocol_errors(fence_errors)
  );

  blh_tb_reset_ctrl u_reset_ctrl (
      .clk            (clk),
      .por_n          (por_n),
      .reset_req      (reset_req),
      .reset_done     (reset_done),
      .knobs          (knobs.reset),
      .domain_reset   (domain_reset),
      .protocol_errors(reset_errors)
  );

  // Delay scan_en to the scan cells through the partition's own stages
  always_ff @(posedge clk or posedge domain_reset) begin
    if (domain_reset) begin
      se_pipe_q <= '0;
    end else begin
      se_pipe_q <= {se_pipe_q[SE_STAGES_MAX-2:0], scan_en};
    end
  end

  assign cell_scan_en = (knobs.se_depth == 2'd0) ? scan_en : se_pipe_q[knobs.se_depth-1];

  blh_tb_clock_gate #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_clock_gate (
      .clk          (clk),
      .por_n        (por_n),
      .domain_edge  (domain_edge),
      .cg_en        (cg_en),
      .check_en     (clamp && !knobs.cg_check_off),
      .edge_strobe  (edge_strobe),
      .gated_clk    (gated_clk),
      .window_errors(window_errors)
  );

  if (KIND == KIND_GENERIC) begin : g_generic
    logic load_check;

    assign fence_in   = traffic_q;

    // Check a load when scan_en falls after at least len shifts. A split shift
    // after an abort leaves the domains' chains apart, so that load is not checked.
    assign load_check = scan_en_q && !cell_scan_en && (shift_count_q >= len) && !split_shift_q;

    blh_tb_generic_part #(
        .NUM_CHAINS (NUM_CHAINS),
        .MAX_LEN    (MAX_LEN),
        .NUM_DOMAINS(NUM_DOMAINS),
        .NUM_TP     (NUM_TP),
        .NAME       (NAME)
    ) u_part (
        .clk             (clk),
        .por_n           (por_n),
        .domain_edge     (domain_edge),
        .edge_strobe     (edge_strobe),
        .domain_reset    (domain_reset),
        .in_service      (in_service),
        .scan_en         (cell_scan_en),
        .tp_en           (tp_en),
        .scan_in         (scan_in),
        .scan_out        (scan_out),
        .clamp           (clamp),
        .bus_in          (fence_out),
        .knobs           (knobs),
        .load_check      (load_check),
        .load_keep       (load_keep),
        .kept_load       (kept_load),
        .capture_edge    (capture_edge),
        .window          (window),
        .mission_errors  (mission_errors),
        .neighbour_errors(neighbour_errors),
        .load_errors     (load_errors)
    );
  end else if (KIND == KIND_SAMPLE) begin : g_sample
    logic domain_enable;
    logic domain_clk;
    logic mission_valid;
    blh_tb_sample_pkg::sample_cmd_t mission_cmd;
    logic [blh_tb_sample_pkg::DATA_W-1:0] mission_a;
    logic [blh_tb_sample_pkg::DATA_W-1:0] mission_b;
    logic core_valid;
    blh_tb_sample_pkg::sample_cmd_t core_cmd;
    logic [blh_tb_sample_pkg::DATA_W-1:0] core_a;
    logic [blh_tb_sample_pkg::DATA_W-1:0] core_b;
    logic out_valid;
    logic [blh_tb_sample_pkg::PROD_W-1:0] out_result;
    blh_tb_sample_pkg::sample_flags_t out_flags;
    logic [31:0] error_count;
    logic scan_seen_q;
    logic window_counted_q;
    logic [31:0] window_count_q;
    chain_t len_mask;
    logic [NUM_CHAINS-1:0][MAX_LEN-1:0] load_q;

    // Run the mission checker on the ungated domain 0 clock, so a lost edge shows
    always @(negedge clk) domain_enable <= domain_edge[0];
    assign domain_clk = clk & domain_enable;

    // Pass the mission commands through the fence
    assign fence_in = {mission_valid, mission_cmd, mission_a, mission_b};
    assign {core_valid, core_cmd, core_a, core_b} = fence_out;

    blh_tb_sample_core #(
        .NUM_CHAINS(NUM_CHAINS),
        .CHAIN_LEN (SAMPLE_CHAIN_LEN)
    ) u_core (
        .clk          (gated_clk[0]),
        .scan_en      (cell_scan_en),
        .tp_en        (tp_en),
        .scan_in      (scan_in),
        .scan_out     (scan_out),
        .mission_clear(domain_reset),
        .in_valid     (core_valid),
        .in_cmd       (core_cmd),
        .in_a         (core_a),
        .in_b         (core_b),
        .out_valid    (out_valid),
        .out_result   (out_result),
        .out_flags    (out_flags)
    );

    // Clamp the results toward the neighbours, which check them
    blh_tb_sample_mission #(
        .SEED(SEED)
    ) u_mission (
        .clk        (domain_clk),
        .rst_n      (!domain_reset),
        .in_service (in_service),
        .in_valid   (mission_valid),
        .in_cmd     (mission_cmd),
        .in_a       (mission_a),
        .in_b       (mission_b),
        .out_valid  (out_valid && !clamp),
        .out_result (clamp ? '0 : out_result),
        .out_flags  (clamp ? '0 : out_flags),
        .error_count(error_count),
        .op_count   ()
    );

    assign mission_errors = int'(error_count);
    assign load_errors = 0;

    assign len_mask = (len >= MAX_LEN) ? '1 : (chain_t'(1) << len) - 1;

    // Follow the loads at the ports. The whole array is built in a local and
    // written once, because the simulator mishandles element writes to arrays
    // this wide.
    always_ff @(posedge clk) begin
      if (por_n && shift_pulse) begin
        logic [NUM_CHAINS-1:0][MAX_LEN-1:0] next_load;
        next_load = load_q;
        for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
          next_load[c] = ((next_load[c] & len_mask) >> 1) | (chain_t'(scan_in[c]) << (len - 1));
        end
        load_q <= next_load;
      end
    end

    always_ff @(posedge clk) begin
      if (load_keep) kept_load <= load_q;
    end

    // Count cycles in service with the clamp high
    always_ff @(posedge clk or negedge por_n) begin
      if (!por_n) begin
        neighbour_errors <= 0;
      end else if (in_service && clamp) begin
        neighbour_errors <= neighbour_errors + 1;
        $display("%t ERROR %s: clamp high while in service", $realtime, NAME);
      end
    end

    // Number capture windows from the first one after leaving service
    assign capture_edge = edge_strobe[0] && !cell_scan_en && clamp && scan_seen_q && !domain_reset;
    assign window = window_counted_q ? window_count_q - 32'd1 : window_count_q;

    always_ff @(posedge clk) begin
      if (in_service || domain_reset) begin
        scan_seen_q <= 1'b0;
        window_counted_q <= 1'b0;
        window_count_q <= '0;
      end else if (cell_scan_en) begin
        scan_seen_q <= 1'b1;
        window_counted_q <= 1'b0;
      end else if (capture_edge && !window_counted_q) begin
        window_counted_q <= 1'b1;
        window_count_q   <= window_count_q + 32'd1;
      end
    end
  end else begin : g_unknown_kind
    initial $fatal(1, "%s: partition kind %0d is not built", NAME, KIND);
  end

  // ---------------------------------------------------------------------------
  // Pattern monitor, from the ports and the scan cells' scan enable
  // ---------------------------------------------------------------------------

  assign shift_pulse = cell_scan_en && |edge_strobe;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      scan_en_q <= 1'b0;
      pending_q <= 1'b0;
      loaded_q <= 1'b0;
      window_seen_q <= 1'b0;
      shift_count_q <= 0;
      unload_count_q <= 0;
      fell_since_shift_q <= 1'b0;
      split_shift_q <= 1'b0;
      captured_since_shift_q <= 1'b0;
      last_shift_q <= '0;
      dump_valid <= 1'b0;
      gap_valid <= 1'b0;
      shell_errors <= 0;
    end else begin
      scan_en_q  <= cell_scan_en;
      dump_valid <= 1'b0;
      gap_valid  <= 1'b0;

      // Check that every domain takes each shift pulse. An abort lets an open
      // ratioed window finish alone, so a split shift is an error only when
      // any pulse follows it before reset_req rises.
      if (reset_req) split_shift_q <= 1'b0;
      else if (shift_pulse && !(&edge_strobe)) split_shift_q <= 1'b1;
      if (split_shift_q && !reset_req && |edge_strobe) begin
        shell_errors <= shell_errors + 1;
        $display("%t ERROR %s: pulse in domains %b after a shift pulse that missed a domain",
                 $realtime, NAME, edge_strobe);
      end

      // Follow each shift and its unload. The whole array is built in a local
      // and written once, because the simulator mishandles element writes to
      // arrays this wide.
      if (shift_pulse) begin
        logic [NUM_CHAINS-1:0][MAX_LEN-1:0] next_unload;
        next_unload = unload_q;
        for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
          if (unload_count_q < len) next_unload[c][unload_count_q] = scan_out[c];
        end
        unload_q <= next_unload;
        shift_count_q <= shift_count_q + 1;
        unload_count_q <= unload_count_q + 1;
        last_shift_q <= cycle;
        fell_since_shift_q <= 1'b0;
        captured_since_shift_q <= 1'b0;
        if (fell_since_shift_q) begin
          gap_valid <= 1'b1;
          gap_last_shift <= last_shift_q;
          gap_first_shift <= cycle;
          gap_captured <= captured_since_shift_q;
        end
      end
      if (capture_edge) captured_since_shift_q <= 1'b1;

      // Note the window that follows a complete load
      if (capture_edge && loaded_q && !window_seen_q) begin
        window_seen_q <= 1'b1;
        window_seen_number_q <= window;
      end

      // Close a load when scan_en falls
      if (scan_en_q && !cell_scan_en) begin
        fell_since_shift_q <= 1'b1;
        if (pending_q && unload_count_q >= len) begin
          dump_valid <= 1'b1;
          dump_window <= pending_window_q;
          dump_loaded <= kept_load;
          dump_captured <= unload_q;
        end
        pending_q <= 1'b0;
        loaded_q <= (shift_count_q >= len);
        shift_count_q <= 0;
        unload_count_q <= 0;
        window_seen_q <= 1'b0;
      end

      // Open a pending dump when a load follows its captured window
      if (cell_scan_en && !scan_en_q) begin
        if (load_keep) begin
          pending_q <= 1'b1;
          pending_window_q <= window_seen_number_q;
        end
        loaded_q <= 1'b0;
      end
    end
  end

endmodule
