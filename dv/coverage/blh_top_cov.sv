// Top-level functional cover points

module blh_top_cov
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PARTITIONS-1:0] sm_test_req,
    input logic [NUM_PARTITIONS-1:0] sm_done,
    input logic [NUM_PARTITIONS-1:0][3:0] sm_result,
    input logic sm_fault_valid,
    input logic sm_fault_ready,
    input logic [3:0] sm_fault_code,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic [15:0] paddr,
    input blh_reg_req_t apb_req,
    input logic apb_grant,
    input blh_reg_req_t tap_req,
    input logic tap_grant,
    input blh_sched_cfg_t sched_cfg,
    input blh_sw_cmd_t sw_cmd,
    input blh_sched_status_t sched_status,
    input blh_log_status_t log_status,
    input blh_slice_status_t [NUM_PARTITIONS-1:0] slice_status,
    input blh_tb_part_pkg::blh_tb_part_knobs_t [NUM_PARTITIONS-1:0] knobs,
    input logic [NUM_PARTITIONS-1:0] scan_en
);

  localparam int unsigned READY_WAIT = 8;

  logic [NUM_PARTITIONS-1:0] running_q;
  logic [NUM_PARTITIONS-1:0] admitted;
  logic [NUM_PARTITIONS-1:0] class_safety_q;
  logic [NUM_PARTITIONS-1:0] class_software_q;
  logic [NUM_PARTITIONS-1:0][1:0] admit_class;
  logic [BUDGET_W-1:0] budget_q;
  logic [15:0] dropped_q;
  logic [7:0] ready_wait_q;
  logic table_write;
  logic [PART_W-1:0] table_partition;
  logic x_unmasked;
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] run_chain_mask;
  int unsigned ate_runs;

  // Follow admissions and the best request class behind each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= '0;
      class_safety_q <= '0;
      class_software_q <= '0;
      budget_q <= '0;
      dropped_q <= '0;
    end else begin
      running_q <= sched_status.running;
      class_safety_q <= (class_safety_q | sm_test_req) & ~admitted;
      class_software_q <= (class_software_q | sw_cmd.start |
                           (sw_cmd.keyon ? sched_cfg.keyon_mask : '0)) & ~admitted;
      budget_q <= sched_cfg.budget;
      dropped_q <= log_status.dropped;
    end
  end

  assign admitted = sched_status.running & ~running_q;

  always_comb begin
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      admit_class[partition] = class_safety_q[partition] ? 2'd0 :
          class_software_q[partition] ? 2'd1 : 2'd2;
    end
  end

  // Count the cycles a fault report waits for ready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_wait_q <= '0;
    end else if (sm_fault_valid && !sm_fault_ready) begin
      ready_wait_q <= (ready_wait_q == 8'hFF) ? ready_wait_q : ready_wait_q + 1'b1;
    end else begin
      ready_wait_q <= '0;
    end
  end

  // Chain masks of the runs, from the run registers of the slices
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_run_mask
    assign run_chain_mask[partition] = dut.g_slice[partition].u_slice.run_cfg.chain_mask;
  end

  // Reduce the per-partition ports
  always_comb begin
    x_unmasked = 1'b0;
    ate_runs   = 0;
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      x_unmasked |= scan_en[partition] && (knobs[partition].x_chains & ~run_chain_mask[partition]) != '0;
      ate_runs += int'(slice_status[partition].ate_active);
    end
  end

  assign table_write = psel && penable && pwrite && pready && paddr[15];
  assign table_partition = PART_W'(paddr[14:9]);

  // Sample result codes, fault codes and admissions
  always @(posedge clk) begin
    if (rst_n) begin
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (sm_done[partition]) blh_cov_pkg::collector.result_cg.sample(sm_result[partition], 1'b0);
        if (admitted[partition]) begin
          blh_cov_pkg::collector.admit_cg.sample(admit_class[partition], sched_cfg.prio[partition]);
        end
      end
      if (sm_fault_valid && sm_fault_ready)
        blh_cov_pkg::collector.result_cg.sample(sm_fault_code, 1'b1);
    end
  end

  cover_fault_ready_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      sm_fault_valid && sm_fault_ready && ready_wait_q >= READY_WAIT);

  // Corner cases of the requirements
  cover_table_write_mid_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      table_write && sched_status.running[table_partition]);

  cover_unmasked_x :
  cover property (@(posedge clk) disable iff (!rst_n) x_unmasked);

  cover_apb_tap_same_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      apb_grant && tap_grant && apb_req.write && tap_req.write && apb_req.addr == tap_req.addr);

  // ATE runs side by side, which need two groups
  if (NUM_GROUPS > 1) begin : g_two_ate_runs
    cover_two_ate_runs :
    cover property (@(posedge clk) disable iff (!rst_n) ate_runs >= 2);
  end

  // Fail log full with a record dropped
  cover_log_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      log_status.dropped != dropped_q && log_status.entries != '0);

  // Every partition busy at once
  cover_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &sched_status.running);

  // Budget changes while runs are held
  cover_budget_raised_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_status.held != '0 && sched_cfg.budget > budget_q);
  cover_budget_lowered_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      sched_status.held != '0 && sched_cfg.budget < budget_q);

endmodule

bind blh_tb_top blh_top_cov u_top_cov (
    .clk           (clk),
    .rst_n         (part_if.por_n && part_if.rst_n),
    .sm_test_req   (sm_if.test_req),
    .sm_done       (sm_if.done),
    .sm_result     (sm_if.result),
    .sm_fault_valid(sm_if.fault_valid),
    .sm_fault_ready(sm_if.fault_ready),
    .sm_fault_code (sm_if.fault_code),
    .psel          (apb_if.PSEL),
    .penable       (apb_if.PENABLE),
    .pwrite        (apb_if.PWRITE),
    .pready        (apb_if.PREADY),
    .paddr         (apb_if.PADDR),
    .apb_req       (dut.u_access.apb_req),
    .apb_grant     (dut.u_access.u_regfile.apb_grant),
    .tap_req       (dut.u_access.tap_req),
    .tap_grant     (dut.u_access.u_regfile.tap_grant),
    .sched_cfg     (dut.access_sched_cfg),
    .sw_cmd        (dut.access_sched_cmd),
    .sched_status  (dut.sched_access_status),
    .log_status    (dut.diag_access_log),
    .slice_status  (dut.fabric_central_status),
    .knobs         (part_if.knobs),
    .scan_en       (part_if.scan_en)
);

bind blh_lbist blh_port_toggle_mon u_port_toggle_mon (
    .clk               (clk),
    .por_n             (por_n),
    .rst_n             (rst_n),
    .phase_ref         (phase_ref),
    .PSEL              (PSEL),
    .PENABLE           (PENABLE),
    .PWRITE            (PWRITE),
    .PADDR             (PADDR),
    .PWDATA            (PWDATA),
    .PSTRB             (PSTRB),
    .PPROT             (PPROT),
    .PRDATA            (PRDATA),
    .PREADY            (PREADY),
    .PSLVERR           (PSLVERR),
    .tck               (tck),
    .tms               (tms),
    .tdi               (tdi),
    .tdo               (tdo),
    .tdo_en            (tdo_en),
    .trst_n            (trst_n),
    .sm_test_req       (sm_test_req),
    .sm_abort          (sm_abort),
    .sm_done           (sm_done),
    .sm_result         (sm_result),
    .sm_fault_valid    (sm_fault_valid),
    .sm_fault_ready    (sm_fault_ready),
    .sm_fault_partition(sm_fault_partition),
    .sm_fault_code     (sm_fault_code),
    .sm_fault_interval (sm_fault_interval),
    .irq               (irq),
    .ate_in_valid      (ate_in_valid),
    .ate_in_ready      (ate_in_ready),
    .ate_in_data       (ate_in_data),
    .ate_out_valid     (ate_out_valid),
    .ate_out_ready     (ate_out_ready),
    .ate_out_data      (ate_out_data),
    .part_scan_in      (part_scan_in),
    .part_scan_out     (part_scan_out),
    .part_scan_en      (part_scan_en),
    .part_tp_en        (part_tp_en),
    .part_cg_en        (part_cg_en),
    .part_clamp        (part_clamp),
    .part_reset_req    (part_reset_req),
    .part_reset_done   (part_reset_done),
    .part_quiesce_req  (part_quiesce_req),
    .part_quiesce_ack  (part_quiesce_ack)
);
