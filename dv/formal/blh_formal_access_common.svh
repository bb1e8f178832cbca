// Access under proof with its reset controller

  logic [DATA_W-1:0] PRDATA;
  logic PREADY;
  logic PSLVERR;
  logic tdo;
  logic tdo_en;
  blh_sched_cfg_t access_sched_cfg;
  blh_sw_cmd_t access_sched_cmd;
  logic access_sched_snap_taken;
  blh_snap_rsp_t access_sched_snap_rsp;
  blh_snap_word_t access_fabric_snap_word;
  blh_glb_cfg_t access_fabric_glb_cfg;
  blh_ate_owner_t [NUM_GROUPS-1:0] access_fabric_ate_owner;
  logic access_fabric_table_credit;
  logic [$clog2(TABLE_REQ_DEPTH + 1)-1:0] table_credits_q;
  blh_table_rsp_t access_fabric_table_rsp;
  logic access_diag_log_pop;
  blh_irq_t access_diag_irq_clear;
  blh_irq_t access_diag_irq_enable;

  logic started_q = 1'b0;
  logic in_transfer_q;
  logic write_q;
  logic [ADDR_W-1:0] addr_q;
  logic [DATA_W-1:0] wdata_q;
  logic [DATA_W/8-1:0] strb_q;

  `include "blh_formal_reset_ctrl.svh"

  // The TAP runs on clk here, so both masters meet in every cycle pattern
  blh_access u_access (
      .clk                       (clk),
      .por_n                     (core_por_n),
      .rst_n                     (core_rst_n),
      .guard_freeze              (reach_access_guard_freeze),
      .PSEL                      (PSEL),
      .PENABLE                   (PENABLE),
      .PWRITE                    (PWRITE),
      .PADDR                     (PADDR),
      .PWDATA                    (PWDATA),
      .PSTRB                     (PSTRB),
      .PPROT                     (PPROT),
      .PRDATA                    (PRDATA),
      .PREADY                    (PREADY),
      .PSLVERR                   (PSLVERR),
      .tck                       (clk),
      .tms                       (tms),
      .tdi                       (tdi),
      .tdo                       (tdo),
      .tdo_en                    (tdo_en),
      .trst_n                    (trst_n),
      .access_sched_cfg          (access_sched_cfg),
      .access_sched_cmd          (access_sched_cmd),
      .sched_access_snap_req     (sched_access_snap_req),
      .access_sched_snap_taken   (access_sched_snap_taken),
      .access_sched_snap_rsp     (access_sched_snap_rsp),
      .access_fabric_snap_word   (access_fabric_snap_word),
      .access_fabric_glb_cfg     (access_fabric_glb_cfg),
      .access_fabric_ate_owner   (access_fabric_ate_owner),
      .fabric_access_table_req   (fabric_access_table_req),
      .access_fabric_table_credit(access_fabric_table_credit),
      .access_fabric_table_rsp   (access_fabric_table_rsp),
      .sched_access_status       (sched_access_status),
      .fabric_access_status      (fabric_access_status),
      .diag_access_log           (diag_access_log),
      .access_diag_log_pop       (access_diag_log_pop),
      .diag_access_irq           (diag_access_irq),
      .access_diag_irq_clear     (access_diag_irq_clear),
      .access_diag_irq_enable    (access_diag_irq_enable),
      .diag_access_result        (diag_access_result)
  );

  // Start from a power-on reset that is then released for good
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!por_n);
      assume (!rst_n);
    end else begin
      assume (por_n);
    end
  end

  // Drive APB4 as a master does
  blh_formal_apb_master apb_master (
      .clk          (clk),
      .por_n        (por_n),
      .started      (started_q),
      .PSEL         (PSEL),
      .PENABLE      (PENABLE),
      .PWRITE       (PWRITE),
      .PADDR        (PADDR),
      .PWDATA       (PWDATA),
      .PSTRB        (PSTRB),
      .PREADY       (PREADY),
      .in_transfer_q(in_transfer_q),
      .write_q      (write_q),
      .addr_q       (addr_q),
      .wdata_q      (wdata_q),
      .strb_q       (strb_q)
  );

  // Send table reads only with a credit, as the fabric does
  blh_formal_credits #(
      .DEPTH(TABLE_REQ_DEPTH)
  ) table_credits (
      .clk      (clk),
      .rst_n    (core_rst_n),
      .started  (started_q),
      .send     (fabric_access_table_req.valid),
      .credit   (access_fabric_table_credit),
      .credits_q(table_credits_q)
  );

  always_comb begin
    if (started_q && core_rst_n) begin
      assert (int'(table_credits_q) + int'(u_access.table_queue_count) +
              int'(u_access.fabric_access_table_req_q.valid) + int'(u_access.table_credit_q) ==
              int'(TABLE_REQ_DEPTH));
    end
  end
