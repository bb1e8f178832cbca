// APB port proof

module blh_apb_formal
  import blh_build_pkg::*;
  import blh_pkg::*;
(
    input logic [2:0] PPROT,
    `include "blh_formal_access_inputs.svh"
);

  localparam logic [2:0] RESET_RUN = 3'b001;
  localparam logic [2:0] RESET_FREEZE = 3'b011;

  logic snap_pending_q;
  blh_snap_req_t snap_req_q;
  logic landed_q;
  logic apb_landing;
  logic frozen_q;
  logic fresh_q;
  logic apb_read_q1;
  logic apb_read_q2;

  `include "blh_formal_access_common.svh"

  // Hold a snapshot request until it is taken
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      snap_pending_q <= 1'b0;
      snap_req_q <= '0;
    end else begin
      snap_pending_q <= sched_access_snap_req.valid && !access_sched_snap_taken && core_rst_n;
      snap_req_q <= sched_access_snap_req;
    end
  end

  always_comb begin
    if (snap_pending_q && core_rst_n) begin
      assume (sched_access_snap_req == snap_req_q);
    end
  end

  // Name the APB reads in the register file pipeline
  assign apb_read_q1 = u_access.u_regfile.read_valid_q1 && !u_access.u_regfile.read_tap_q1;
  assign apb_read_q2 = u_access.u_regfile.read_rsp_q2.valid && !u_access.u_regfile.read_rsp_q2.tap;

  // Count what the transfer wrote or read, across warm resets
  assign apb_landing = u_access.apb_grant;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      landed_q <= 1'b0;
    end else if (PSEL && !PENABLE) begin
      landed_q <= 1'b0;
    end else if (apb_landing) begin
      landed_q <= 1'b1;
    end
  end

  // Ready and error follow the protocol
  always_comb begin
    if (started_q) begin
      if (PREADY) begin
        assert (PSEL && PENABLE);
      end
      if (PSLVERR) begin
        assert (PREADY);
      end
      if (!PREADY) begin
        assert (PRDATA == '0);
      end
    end
  end

  // Nothing is accepted while the logic behind the port is in reset. A
  // transfer granted before the freeze completes inside the freeze lead.
  always_comb begin
    if (started_q) begin
      if (PREADY) begin
        assert (core_rst_n);
      end
      if (apb_landing) begin
        assert (core_rst_n && !u_access.guard_freeze_q);
      end
    end
  end

  // Each transfer reaches the register file exactly once, with its own
  // address, data and strobes, and completes with no reset in between
  always_comb begin
    if (started_q) begin
      if (landed_q && in_transfer_q) begin
        assert (core_rst_n && u_access.u_apb.issued_q);
      end
      if (u_reset_ctrl.state_q != RESET_RUN) begin
        assert (guard_freeze);
        if (u_reset_ctrl.state_q != RESET_FREEZE || int'(u_reset_ctrl.count_q) >= FABRIC_STAGES)
        begin
          assert (u_access.guard_freeze_q);
        end
      end
      if (u_access.u_apb.issued_q && core_rst_n) begin
        assert (u_access.u_apb.write_done_q || apb_read_q1 || apb_read_q2);
        if (u_reset_ctrl.state_q != RESET_RUN) begin
          assert (u_reset_ctrl.state_q == RESET_FREEZE);
          if (int'(u_reset_ctrl.count_q) > FABRIC_STAGES) begin
            assert (apb_read_q2 && !u_access.u_apb.write_done_q);
          end
        end
      end
    end
    if (started_q && core_rst_n) begin
      if (apb_landing) begin
        assert (in_transfer_q && PSEL && PENABLE);
        assert (!landed_q);
        assert (u_access.apb_req.write == PWRITE && u_access.apb_req.addr == PADDR);
        if (PWRITE) begin
          assert (u_access.apb_req.wdata == PWDATA && u_access.apb_req.strb == PSTRB);
        end
      end
      if (PREADY) begin
        assert (landed_q);
      end
    end
  end

  // Check the state that makes the proof inductive
  always_comb begin
    if (started_q && core_rst_n) begin
      if (u_access.u_apb.pending_q || u_access.u_apb.issued_q) begin
        assert (in_transfer_q);
        assert (u_access.u_apb.write_q == write_q && u_access.u_apb.addr_q == addr_q);
        assert (u_access.u_apb.wdata_q == wdata_q && u_access.u_apb.strb_q == strb_q);
      end
      if (u_access.u_apb.pending_q) begin
        assert (!u_access.u_apb.issued_q && !landed_q);
      end
      if (u_access.u_apb.issued_q) begin
        assert (landed_q);
      end
      if (u_access.u_apb.write_done_q) begin
        assert (u_access.u_apb.issued_q && u_access.u_apb.write_q);
      end
      if (u_access.u_regfile.read_valid_q1 && !u_access.u_regfile.read_tap_q1) begin
        assert (u_access.u_apb.issued_q && !u_access.u_apb.write_q);
        assert (!u_access.u_apb.write_done_q);
      end
      if (u_access.u_regfile.read_rsp_q2.valid && !u_access.u_regfile.read_rsp_q2.tap) begin
        assert (u_access.u_apb.issued_q && !u_access.u_apb.write_q);
        assert (!u_access.u_apb.write_done_q);
        assert (!(u_access.u_regfile.read_valid_q1 && !u_access.u_regfile.read_tap_q1));
      end
    end
  end

  // The window port takes nothing new from the freeze on. A merge is the
  // second cycle of an APB write taken before the freeze, and it completes
  // with that write's PREADY, before the internal reset.
  always_comb begin
    if (started_q && core_rst_n) begin
      if (u_access.guard_freeze_q && frozen_q) begin
        assert (!u_access.u_window_ram.ram_enable);
      end
      if (u_access.u_apb.write_done_q) begin
        assert (!frozen_q);
      end
      if (u_access.u_window_ram.merge_q) begin
        assert (u_access.u_apb.write_done_q && u_access.u_apb.strb_q != '1);
        assert (in_transfer_q && landed_q && PSEL && PENABLE);
      end
    end
    if (started_q && !core_rst_n) begin
      assert (!u_access.u_window_ram.ram_enable);
    end
  end

  // See a write complete in the first cycle after the guard thaws, and a
  // transfer held off by a snapshot
  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      frozen_q <= 1'b0;
      fresh_q  <= 1'b0;
    end else begin
      frozen_q <= u_access.guard_freeze_q;
      if (frozen_q && !u_access.guard_freeze_q) begin
        fresh_q <= PSEL && !PENABLE && PWRITE;
      end else if (PREADY) begin
        fresh_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (started_q) begin
      cover (fresh_q && PREADY);
      cover (u_access.snap_busy && PSEL && PENABLE && !PREADY && PADDR[15]);
      cover (PREADY && PSLVERR && PWRITE);
      cover (u_access.u_window_ram.merge_q && u_access.guard_freeze_q);
    end
  end

endmodule
