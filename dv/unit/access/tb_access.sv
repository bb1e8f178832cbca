// Access unit testbench top

module tb_access;
  import access_tb_pkg::*;

  localparam time CLK_HALF = 1ns;

  access_if vif ();

  // Subsystem clock
  initial begin
    vif.clk = 1'b0;
    forever #(CLK_HALF) vif.clk = ~vif.clk;
  end

  blh_access dut (
      .clk                      (vif.clk),
      .por_n                    (vif.por_n),
      .rst_n                    (vif.rst_n),
      .guard_freeze             (vif.guard_freeze),
      .PSEL                     (vif.PSEL),
      .PENABLE                  (vif.PENABLE),
      .PWRITE                   (vif.PWRITE),
      .PADDR                    (vif.PADDR),
      .PWDATA                   (vif.PWDATA),
      .PSTRB                    (vif.PSTRB),
      .PPROT                    (vif.PPROT),
      .PRDATA                   (vif.PRDATA),
      .PREADY                   (vif.PREADY),
      .PSLVERR                  (vif.PSLVERR),
      .tck                      (vif.tck),
      .tms                      (vif.tms),
      .tdi                      (vif.tdi),
      .tdo                      (vif.tdo),
      .tdo_en                   (vif.tdo_en),
      .trst_n                   (vif.trst_n),
      .access_sched_cfg         (vif.access_sched_cfg),
      .access_sched_cmd         (vif.access_sched_cmd),
      .sched_access_snap_req    (vif.sched_access_snap_req),
      .access_sched_snap_taken  (vif.access_sched_snap_taken),
      .access_sched_snap_rsp    (vif.access_sched_snap_rsp),
      .access_fabric_snap_word  (vif.access_fabric_snap_word),
      .access_fabric_glb_cfg    (vif.access_fabric_glb_cfg),
      .access_fabric_ate_owner  (vif.access_fabric_ate_owner),
      .fabric_access_table_req  (vif.fabric_access_table_req),
      .access_fabric_table_credit(vif.access_fabric_table_credit),
      .access_fabric_table_rsp  (vif.access_fabric_table_rsp),
      .sched_access_status      (vif.sched_access_status),
      .fabric_access_status     (vif.fabric_access_status),
      .diag_access_log          (vif.diag_access_log),
      .access_diag_log_pop      (vif.access_diag_log_pop),
      .diag_access_irq          (vif.diag_access_irq),
      .access_diag_irq_clear    (vif.access_diag_irq_clear),
      .access_diag_irq_enable   (vif.access_diag_irq_enable),
      .diag_access_result       (vif.diag_access_result)
  );

  assign vif.probe_req_clk   = dut.u_bridge.req_clk;

  // The TAP request at the first synchronizer stage. A snapshot requested
  // on it passes the Access port register as the request passes the second.
  assign vif.probe_req_first = dut.u_bridge.u_req_sync.sync_q[0];
  assign vif.probe_apb_grant = dut.u_regfile.apb_grant;
  assign vif.probe_tap_grant = dut.u_regfile.tap_grant;
  assign vif.probe_tap_req   = dut.u_bridge.req_q;
  assign vif.probe_tap_ack   = dut.u_bridge.ack_tck;

  initial begin
    access_env   env;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    env = new(vif, seed);
    env.run();
    $finish;
  end

  // Stop a hung transfer instead of running forever
  initial begin
    #(10ms);
    $display("FAIL: access unit testbench timed out");
    $fatal(1, "timeout");
  end

endmodule
