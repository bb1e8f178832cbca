// TAP handshake proof

module blh_tap_bridge_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    input logic                clk,
    input logic                tck,
    input logic                por_n,
    input logic                rst_n,
    input logic                trst_n,
    input logic                update_in,
    input logic [REGACC_W-1:0] shift_in,
    input logic                grant_offer,
    input logic                tap_write_error,
    input logic                apb_read_valid,
    input logic [  DATA_W-1:0] read_data,
    input logic                read_error
);

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_ISSUE,
    CORE_READ,
    CORE_ACK
  } core_state_e;

  logic tck_rst_n;
  logic regacc_update;
  logic [REGACC_W-1:0] regacc_shift;
  logic [REGACC_W-1:0] regacc_status;
  blh_reg_req_t tap_req;
  logic tap_grant;
  blh_reg_rsp_t read_rsp;
  logic [1:0] tap_read_q;

  logic [1:0] start_count_q;
  logic [1:0] grant_count_q;
  logic [1:0] owed;
  logic started_write_q;
  logic [ADDR_W-1:0] started_addr_q;
  logic [DATA_W-1:0] started_wdata_q;
  logic core_idle;
  logic reset_since_start_q;
  logic tap_reset_in_flight_q;
  logic access_guard_freeze_q;
  logic core_view_rst_n;
  logic [1:0] active_edges_q;
  logic refused_last_q;

  `include "blh_formal_reset_ctrl.svh"

  assign tck_rst_n = trst_n && core_por_n;

  // Register the staged freeze as Access does before the bridge
  always_ff @(posedge clk or negedge core_por_n) begin
    if (!core_por_n) begin
      access_guard_freeze_q <= 1'b1;
    end else begin
      access_guard_freeze_q <= reach_access_guard_freeze;
    end
  end

  // Present an update as the TAP controller does, from tck flops
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      regacc_update <= 1'b0;
      regacc_shift  <= '0;
    end else begin
      regacc_update <= update_in;
      regacc_shift  <= shift_in;
    end
  end

  blh_tap_bridge u_bridge (
      .tck            (tck),
      .tck_rst_n      (tck_rst_n),
      .regacc_update  (regacc_update),
      .regacc_shift   (regacc_shift),
      .regacc_status  (regacc_status),
      .clk            (clk),
      .por_n          (core_por_n),
      .rst_n          (core_rst_n),
      .guard_freeze   (access_guard_freeze_q),
      .tap_req        (tap_req),
      .tap_grant      (tap_grant),
      .tap_write_error(tap_write_error),
      .read_rsp       (read_rsp)
  );

  // Grant as the register file does, never while the guard is frozen, and
  // answer a TAP read two cycles after its grant
  assign tap_grant = grant_offer && tap_req.valid && !access_guard_freeze_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      tap_read_q <= '0;
    end else begin
      tap_read_q <= {tap_read_q[0], tap_grant && !tap_req.write};
    end
  end

  always_comb begin
    read_rsp = '0;
    read_rsp.valid = tap_read_q[1] || apb_read_valid;
    read_rsp.tap = tap_read_q[1];
    read_rsp.error = read_error;
    read_rsp.rdata = read_data;
  end

  // Count accesses started by the TAP and granted by the core
  assign core_idle = (u_bridge.core_state_q == CORE_IDLE) && !u_bridge.ack_q &&
      (u_bridge.u_req_sync.sync_q == '0);
  assign owed = start_count_q - grant_count_q;

  always_ff @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      start_count_q   <= '0;
      started_write_q <= 1'b0;
      started_addr_q  <= '0;
      started_wdata_q <= '0;
    end else if (u_bridge.start) begin
      assert (owed == 2'd0);
      assert (core_idle);
      start_count_q   <= start_count_q + 1'b1;
      started_write_q <= (regacc_shift[REGACC_OP_W-1:0] == REGACC_WRITE);
      started_addr_q  <= regacc_shift[REGACC_ADDR_LSB+:ADDR_W];
      started_wdata_q <= regacc_shift[REGACC_DATA_LSB+:DATA_W];
    end
  end

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      grant_count_q <= '0;
    end else if (tap_grant) begin
      grant_count_q <= grant_count_q + 1'b1;
    end
  end

  // One core access per started update, with the update's own contents
  always_comb begin
    if (por_n) begin
      assert (owed <= 2'd1);
      if (tap_grant) begin
        assert (owed == 2'd1);
        assert (tap_req.write == started_write_q && tap_req.addr == started_addr_q);
        if (started_write_q) begin
          assert (tap_req.wdata == started_wdata_q);
        end
      end
    end
  end

  // The TAP sees its access completed only once the core has carried it out
  always_ff @(posedge tck) begin
    if (por_n && u_bridge.complete) begin
      assert (owed == 2'd0);
    end
  end

  // Check the state that makes the proof inductive
  always_comb begin
    if (por_n) begin
      if (owed == 2'd1) begin
        assert (u_bridge.req_q);
        assert (u_bridge.core_state_q == CORE_IDLE || u_bridge.core_state_q == CORE_ISSUE);
        assert (!u_bridge.ack_q);
        assert (u_bridge.req_write_q == started_write_q && u_bridge.req_addr_q == started_addr_q);
        assert (u_bridge.req_wdata_q == started_wdata_q);
      end
      if (u_bridge.core_state_q == CORE_ISSUE) begin
        assert (owed == 2'd1);
      end
      if (u_bridge.req_q && (owed == 2'd1)) begin
        assert (u_bridge.u_ack_sync.sync_q == '0);
      end
      if (u_bridge.req_q && (u_bridge.ack_q || (u_bridge.u_ack_sync.sync_q != '0))) begin
        assert (u_bridge.core_state_q == CORE_ACK && u_bridge.ack_q);
        assert (u_bridge.u_ack_sync.sync_q != 2'b10);
      end
      if (!u_bridge.req_q && !u_bridge.u_ack_sync.sync_q[1]) begin
        assert (!u_bridge.ack_q && !u_bridge.u_ack_sync.sync_q[0]);
      end
      if (u_bridge.req_q && (owed == 2'd0)) begin
        assert (u_bridge.core_state_q == CORE_READ || u_bridge.core_state_q == CORE_ACK);
      end
      if (u_bridge.ack_q) begin
        assert (u_bridge.core_state_q == CORE_ACK);
      end
      if (!core_rst_n && !access_guard_freeze_q) begin
        assert (owed == 2'd0 && core_idle && !u_bridge.req_q);
        assert (!u_bridge.core_active_q && !u_bridge.core_active_tck);
      end
      if (active_edges_q != 2'd0) begin
        assert (u_bridge.u_core_active_sync.first_q);
      end
      if (active_edges_q == 2'd2) begin
        assert (u_bridge.u_core_active_sync.last_q);
      end
      assert (active_edges_q != 2'd3);
      assert ((u_bridge.core_state_q == CORE_READ) == (tap_read_q != '0));
      assert (tap_read_q != 2'b11);
    end
  end

  // Count tck edges since the TCK view of the core returned
  assign core_view_rst_n = tck_rst_n && u_bridge.core_active_q;

  always_ff @(posedge tck or negedge core_view_rst_n) begin
    if (!core_view_rst_n) begin
      active_edges_q <= '0;
    end else if (active_edges_q != 2'd2) begin
      active_edges_q <= active_edges_q + 1'b1;
    end
  end

  // Remember that the last update was refused
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      refused_last_q <= 1'b0;
    end else if (u_bridge.start) begin
      refused_last_q <= 1'b0;
    end else if (u_bridge.refuse) begin
      refused_last_q <= 1'b1;
    end
  end

  // Core in reset clears on the second edge whatever the last access was,
  // and a refused update keeps done and error with busy clear
  always_comb begin
    if (por_n) begin
      if (active_edges_q == 2'd2) begin
        assert (!regacc_status[2]);
      end
      if (refused_last_q) begin
        assert (regacc_status[1:0] == 2'b11 && !regacc_status[3]);
      end
    end
  end

  // See an access carried out after a warm reset, and one carried out after
  // a TAP reset that came before its grant
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      reset_since_start_q   <= 1'b0;
      tap_reset_in_flight_q <= 1'b0;
    end else if (owed == 2'd0) begin
      reset_since_start_q   <= 1'b0;
      tap_reset_in_flight_q <= 1'b0;
    end else begin
      if (!core_rst_n) begin
        reset_since_start_q <= 1'b1;
      end
      if (!trst_n) begin
        tap_reset_in_flight_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (por_n) begin
      cover (tap_grant && reset_since_start_q);
      cover (tap_grant && tap_reset_in_flight_q);
      cover (u_bridge.complete && !started_write_q);
      cover (refused_last_q && active_edges_q == 2'd2);
    end
  end

endmodule
