// Top-level testbench harness

module blh_tb_top #(
    parameter bit SAMPLE_CORE = 1'b0
);

  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_tb_part_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned TCK_HALF_PERIOD_PS = 10_000;

  logic clk;
  logic phase_ref;
  logic [63:0] cycle;
  logic [NUM_PARTITIONS-1:0][NUM_DOMAINS-1:0] domain_edge;

  blh_apb_if apb_if (.clk(clk));
  blh_tap_if tap_if ();
  blh_sm_if sm_if (.clk(clk));
  blh_ate_if ate_if (.clk(clk));
  blh_part_if part_if (.clk(clk));

  assign part_if.cycle = cycle;
  assign part_if.phase_ref = phase_ref;
  assign part_if.domain_edge = domain_edge;
  assign part_if.sample_built = SAMPLE_CORE;

  // Clocks
  blh_tb_clock_gen #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .NUM_DOMAINS   (NUM_DOMAINS)
  ) u_clock_gen (
      .clk        (clk),
      .phase_ref  (phase_ref),
      .cycle      (cycle),
      .ratio      (part_if.ratio),
      .domain_edge(domain_edge),
      .domain_clk ()
  );

  // Run tck at 50 MHz while the TAP agent asks for it. One pulse comes first,
  // inside the power-on reset, because a reset that is low from time zero
  // gives the simulator no edge and the TCK flops would keep random values.
  initial begin
    tap_if.tck_gen = 1'b0;
    #200ps tap_if.tck_gen = 1'b1;
    #200ps tap_if.tck_gen = 1'b0;
    forever begin
      #(TCK_HALF_PERIOD_PS);
      tap_if.tck_gen = tap_if.tck_run ? ~tap_if.tck_gen : 1'b0;
    end
  end

  blh_lbist dut (
      .clk               (clk),
      .por_n             (part_if.por_n),
      .rst_n             (part_if.rst_n),
      .phase_ref         (phase_ref),
      .PSEL              (apb_if.PSEL),
      .PENABLE           (apb_if.PENABLE),
      .PWRITE            (apb_if.PWRITE),
      .PADDR             (apb_if.PADDR),
      .PWDATA            (apb_if.PWDATA),
      .PSTRB             (apb_if.PSTRB),
      .PPROT             (apb_if.PPROT),
      .PRDATA            (apb_if.PRDATA),
      .PREADY            (apb_if.PREADY),
      .PSLVERR           (apb_if.PSLVERR),
      .tck               (tap_if.tck),
      .tms               (tap_if.tms),
      .tdi               (tap_if.tdi),
      .tdo               (tap_if.tdo),
      .tdo_en            (tap_if.tdo_en),
      .trst_n            (tap_if.trst_n),
      .sm_test_req       (sm_if.test_req),
      .sm_abort          (sm_if.abort),
      .sm_done           (sm_if.done),
      .sm_result         (sm_if.result),
      .sm_fault_valid    (sm_if.fault_valid),
      .sm_fault_ready    (sm_if.fault_ready),
      .sm_fault_partition(sm_if.fault_partition),
      .sm_fault_code     (sm_if.fault_code),
      .sm_fault_interval (sm_if.fault_interval),
      .irq               (sm_if.irq),
      .ate_in_valid      (ate_if.in_valid),
      .ate_in_ready      (ate_if.in_ready),
      .ate_in_data       (ate_if.in_data),
      .ate_out_valid     (ate_if.out_valid),
      .ate_out_ready     (ate_if.out_ready),
      .ate_out_data      (ate_if.out_data),
      .part_scan_in      (part_if.scan_in),
      .part_scan_out     (part_if.scan_out),
      .part_scan_en      (part_if.scan_en),
      .part_tp_en        (part_if.tp_en),
      .part_cg_en        (part_if.cg_en),
      .part_clamp        (part_if.clamp),
      .part_reset_req    (part_if.reset_req),
      .part_reset_done   (part_if.reset_done),
      .part_quiesce_req  (part_if.quiesce_req),
      .part_quiesce_ack  (part_if.quiesce_ack)
  );

  // Partitions with their invariant checkers
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    localparam string NAME = $sformatf("partition %0d", p);

    logic [NUM_CHAINS-1:0] generic_scan_out;
    logic generic_reset_done;
    logic generic_quiesce_ack;
    logic generic_select;
    logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] generic_loaded;
    logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] generic_captured;
    logic generic_dump_valid;
    logic [31:0] generic_dump_window;
    int unsigned generic_mission_errors;
    int unsigned generic_neighbour_errors;
    int unsigned generic_protocol_errors;
    logic generic_in_service;
    logic generic_cell_scan_en;
    logic generic_shift_pulse;
    logic generic_capture_edge;
    logic [NUM_DOMAINS-1:0] generic_edge_strobe;

    // Only partition 0 can hand its ports to the sample core
    assign generic_select = (p != 0) || !part_if.sample_select;

    blh_tb_partition #(
        .KIND(KIND_GENERIC),
        .NAME(NAME)
    ) u_generic (
        .clk             (clk),
        .por_n           (part_if.por_n),
        .cycle           (cycle),
        .domain_edge     (domain_edge[p]),
        .scan_in         (generic_select ? part_if.scan_in[p] : '0),
        .scan_out        (generic_scan_out),
        .scan_en         (generic_select && part_if.scan_en[p]),
        .tp_en           (generic_select ? part_if.tp_en[p] : '0),
        .cg_en           (generic_select ? part_if.cg_en[p] : '1),
        .clamp           (generic_select && part_if.clamp[p]),
        .reset_req       (generic_select && part_if.reset_req[p]),
        .reset_done      (generic_reset_done),
        .quiesce_req     (generic_select && part_if.quiesce_req[p]),
        .quiesce_ack     (generic_quiesce_ack),
        .knobs           (part_if.knobs[p]),
        .in_service      (generic_in_service),
        .quiesced        (),
        .domain_reset    (),
        .cell_scan_en    (generic_cell_scan_en),
        .edge_strobe     (generic_edge_strobe),
        .shift_pulse     (generic_shift_pulse),
        .capture_edge    (generic_capture_edge),
        .window          (),
        .mission_errors  (generic_mission_errors),
        .neighbour_errors(generic_neighbour_errors),
        .protocol_errors (generic_protocol_errors),
        .gap_valid       (),
        .gap_last_shift  (),
        .gap_first_shift (),
        .gap_captured    (),
        .dump_valid      (generic_dump_valid),
        .dump_window     (generic_dump_window),
        .dump_loaded     (generic_loaded),
        .dump_captured   (generic_captured)
    );

    if (SAMPLE_CORE && p == 0) begin : g_sample
      logic [NUM_CHAINS-1:0] sample_scan_out;
      logic sample_reset_done;
      logic sample_quiesce_ack;
      logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] sample_loaded;
      logic [NUM_CHAINS-1:0][MAX_CHAIN_LEN-1:0] sample_captured;
      logic sample_dump_valid;
      logic [31:0] sample_dump_window;
      int unsigned sample_mission_errors;
      int unsigned sample_neighbour_errors;
      int unsigned sample_protocol_errors;
      logic sample_in_service;
      logic sample_cell_scan_en;
      logic sample_shift_pulse;
      logic sample_capture_edge;
      logic [NUM_DOMAINS-1:0] sample_edge_strobe;
      logic sample_select;

      assign sample_select = part_if.sample_select;

      blh_tb_partition #(
          .KIND(KIND_SAMPLE),
          .NAME("partition 0 sample core")
      ) u_sample (
          .clk             (clk),
          .por_n           (part_if.por_n),
          .cycle           (cycle),
          .domain_edge     (domain_edge[p]),
          .scan_in         (sample_select ? part_if.scan_in[p] : '0),
          .scan_out        (sample_scan_out),
          .scan_en         (sample_select && part_if.scan_en[p]),
          .tp_en           (sample_select ? part_if.tp_en[p] : '0),
          .cg_en           (sample_select ? part_if.cg_en[p] : '1),
          .clamp           (sample_select && part_if.clamp[p]),
          .reset_req       (sample_select && part_if.reset_req[p]),
          .reset_done      (sample_reset_done),
          .quiesce_req     (sample_select && part_if.quiesce_req[p]),
          .quiesce_ack     (sample_quiesce_ack),
          .knobs           (part_if.knobs[p]),
          .in_service      (sample_in_service),
          .quiesced        (),
          .domain_reset    (),
          .cell_scan_en    (sample_cell_scan_en),
          .edge_strobe     (sample_edge_strobe),
          .shift_pulse     (sample_shift_pulse),
          .capture_edge    (sample_capture_edge),
          .window          (),
          .mission_errors  (sample_mission_errors),
          .neighbour_errors(sample_neighbour_errors),
          .protocol_errors (sample_protocol_errors),
          .gap_valid       (),
          .gap_last_shift  (),
          .gap_first_shift (),
          .gap_captured    (),
          .dump_valid      (sample_dump_valid),
          .dump_window     (sample_dump_window),
          .dump_loaded     (sample_loaded),
          .dump_captured   (sample_captured)
      );

      assign part_if.scan_out[p] = sample_select ? sample_scan_out : generic_scan_out;
      assign part_if.reset_done[p] = sample_select ? sample_reset_done : generic_reset_done;
      assign part_if.quiesce_ack[p] = sample_select ? sample_quiesce_ack : generic_quiesce_ack;
      assign part_if.in_service[p] = sample_select ? sample_in_service : generic_in_service;
      assign part_if.cell_scan_en[p] = sample_select ? sample_cell_scan_en : generic_cell_scan_en;
      assign part_if.shift_pulse[p] = sample_select ? sample_shift_pulse : generic_shift_pulse;
      assign part_if.capture_edge[p] = sample_select ? sample_capture_edge : generic_capture_edge;
      assign part_if.edge_strobe[p] = sample_select ? sample_edge_strobe : generic_edge_strobe;
      assign part_if.dump_valid = sample_select ? sample_dump_valid : generic_dump_valid;
      assign part_if.dump_window = sample_select ? sample_dump_window : generic_dump_window;
      assign part_if.dump_loaded = sample_select ? sample_loaded : generic_loaded;
      assign part_if.dump_captured = sample_select ? sample_captured : generic_captured;
      assign part_if.mission_errors[p] = sample_mission_errors + generic_mission_errors;
      assign part_if.neighbour_errors[p] = sample_neighbour_errors + generic_neighbour_errors;
      assign part_if.protocol_errors[p] = sample_protocol_errors + generic_protocol_errors;
    end else begin : g_generic_only
      assign part_if.scan_out[p] = generic_scan_out;
      assign part_if.reset_done[p] = generic_reset_done;
      assign part_if.quiesce_ack[p] = generic_quiesce_ack;
      assign part_if.in_service[p] = generic_in_service;
      assign part_if.cell_scan_en[p] = generic_cell_scan_en;
      assign part_if.shift_pulse[p] = generic_shift_pulse;
      assign part_if.capture_edge[p] = generic_capture_edge;
      assign part_if.edge_strobe[p] = generic_edge_strobe;
      assign part_if.mission_errors[p] = generic_mission_errors;
      assign part_if.neighbour_errors[p] = generic_neighbour_errors;
      assign part_if.protocol_errors[p] = generic_protocol_errors;
      if (p == 0) begin : g_dump
        assign part_if.dump_valid = generic_dump_valid;
        assign part_if.dump_window = generic_dump_window;
        assign part_if.dump_loaded = generic_loaded;
        assign part_if.dump_captured = generic_captured;
      end
    end

    blh_tb_invariant_chk #(
        .NAME(NAME)
    ) u_invariant_chk (
        .clk              (clk),
        .por_n            (part_if.por_n),
        .phase_ref        (phase_ref),
        .cycle            (cycle),
        .domain_edge      (domain_edge[p]),
        .scan_in          (part_if.scan_in[p]),
        .scan_en          (part_if.scan_en[p]),
        .cell_scan_en     (part_if.cell_scan_en[p]),
        .se_depth         (part_if.knobs[p].se_depth),
        .tp_en            (part_if.tp_en[p]),
        .cg_en            (part_if.cg_en[p]),
        .clamp            (part_if.clamp[p]),
        .reset_req        (part_if.reset_req[p]),
        .reset_done       (part_if.reset_done[p]),
        .quiesce_req      (part_if.quiesce_req[p]),
        .quiesce_ack      (part_if.quiesce_ack[p]),
        .cfg_active       (part_if.cfg_active[p]),
        .cfg_strict       (part_if.cfg_strict[p]),
        .cfg_stop         (part_if.cfg_stop[p]),
        .cfg              (part_if.timing_cfg[p]),
        .selected         (part_if.selected[p]),
        .dirty            (),
        .select_errors    (part_if.select_errors[p]),
        .reentry_errors   (part_if.reentry_errors[p]),
        .timing_errors    (part_if.timing_errors[p]),
        .overhead_valid   (part_if.overhead_valid[p]),
        .overhead         (part_if.overhead[p]),
        .expected_overhead(part_if.expected_overhead[p])
    );
  end

  // Print one partition's handshakes and the safety-manager port each cycle
  // with +TRACE_PART=<p>, from +TRACE_FROM to +TRACE_TO
  initial begin
    int unsigned trace_part;
    longint unsigned trace_from;
    longint unsigned trace_to;
    if ($value$plusargs("TRACE_PART=%d", trace_part)) begin
      if (!$value$plusargs("TRACE_FROM=%d", trace_from)) trace_from = 0;
      if (!$value$plusargs("TRACE_TO=%d", trace_to)) trace_to = '1;
      forever begin
        @(negedge clk);
        #2ps;
        if (cycle >= trace_from && cycle <= trace_to) begin
          $display(
              "TRACE %0d p%0d: req %b abort %b quiesce %b/%b clamp %b scan_en %b reset %b/%b done %b result %0d fault %b/%b p%0d code %0d apb %b%b%b%b %h %h",
              cycle, trace_part, sm_if.test_req[trace_part], sm_if.abort[trace_part],
              part_if.quiesce_req[trace_part], part_if.quiesce_ack[trace_part],
              part_if.clamp[trace_part], part_if.scan_en[trace_part],
              part_if.reset_req[trace_part], part_if.reset_done[trace_part],
              sm_if.done[trace_part], sm_if.result[trace_part], sm_if.fault_valid,
              sm_if.fault_ready, sm_if.fault_partition, sm_if.fault_code, apb_if.PSEL,
              apb_if.PENABLE, apb_if.PREADY, apb_if.PWRITE, apb_if.PADDR, apb_if.PWDATA);
        end
      end
    end
  end

  // Run the test named by +TEST
  initial begin
    blh_top_env_pkg::blh_top_tests tests;
    tests = new(apb_if, tap_if, sm_if, ate_if, part_if);
    tests.main();
  end

endmodule
