// TCK to core register-access handshake

module blh_tap_bridge
  import blh_build_pkg::*;
  import blh_pkg::*;
  import blh_access_pkg::*;
(
    // TCK side
    input  logic                tck,
    input  logic                tck_rst_n,
    input  logic                regacc_update,
    input  logic [REGACC_W-1:0] regacc_shift,
    output logic [REGACC_W-1:0] regacc_status,

    // Core side
    input  logic         clk,
    input  logic         por_n,
    input  logic         rst_n,
    input  logic         guard_freeze,
    output blh_reg_req_t tap_req,
    input  logic         tap_grant,
    input  logic         tap_write_error,
    input  blh_reg_rsp_t read_rsp
);

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_ISSUE,
    CORE_READ,
    CORE_ACK
  } core_state_e;

  // TCK side state
  logic core_active_rst_n;
  logic core_active_tck;
  logic ack_tck;
  logic req_q;
  logic busy;
  logic update_valid;
  logic start;
  logic refuse;
  logic complete;
  logic done_q;
  logic error_q;
  logic [DATA_W-1:0] rdata_q;
  logic req_write_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [DATA_W-1:0] req_wdata_q;

  // Core side state
  logic core_active_q;
  logic req_clk;
  logic ack_q;
  core_state_e core_state_q;
  logic rsp_error_q;
  logic [DATA_W-1:0] rsp_rdata_q;

  // Clear the core state seen by TCK asynchronously and set it through a
  // reset synchronizer. An update in the first tck cycles of a warm reset is
  // then already refused. The view can fall next to a tck edge, and an update
  // on that edge either starts, to be carried out after the reset, or is
  // refused.
  assign core_active_rst_n = tck_rst_n && core_active_q;

  blh_reset_sync u_core_active_sync (
      .clk        (tck),
      .async_rst_n(core_active_rst_n),
      .sync_rst_n (core_active_tck)
  );

  // Bring the acknowledge into TCK. The request and this synchronizer are
  // reset by por_n only, so trst_n never withdraws an access that the core
  // may already hold. A withdrawn access could still be granted, and its late
  // acknowledge would complete the TAP's next access early. They release
  // with the TAP, from the same clk-synchronized por_n, so asynchronously to
  // tck. The request keeps its reset value over the release, because no
  // update can start before the TAP has left Test-Logic-Reset. Only the
  // first acknowledge stage can meet a changing input there, and the second
  // stage resolves it.
  blh_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk     (tck),
      .rst_n   (por_n),
      .async_in(ack_q),
      .sync_out(ack_tck)
  );

  // Start, refuse or ignore an update
  assign busy = req_q || ack_tck;
  assign update_valid = regacc_update && !busy &&
      (regacc_shift[REGACC_OP_W-1:0] == REGACC_READ ||
       regacc_shift[REGACC_OP_W-1:0] == REGACC_WRITE);
  assign start = update_valid && core_active_tck;
  assign refuse = update_valid && !core_active_tck;
  assign complete = req_q && ack_tck;

  always_ff @(posedge tck or negedge por_n) begin
    if (!por_n) begin
      req_q <= 1'b0;
    end else if (start) begin
      req_q <= 1'b1;
    end else if (complete) begin
      req_q <= 1'b0;
    end
  end

  // Report the last access
  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      if (start) begin
        done_q  <= 1'b0;
        error_q <= 1'b0;
      end else if (refuse) begin
        done_q  <= 1'b1;
        error_q <= 1'b1;
      end else if (complete) begin
        done_q  <= 1'b1;
        error_q <= rsp_error_q;
      end
      if (complete && !req_write_q) begin
        rdata_q <= rsp_rdata_q;
      end
    end
  end

  // Bundled request data has no reset, so a TCK reset never changes it while
  // the core side may still be sampling it
  always_ff @(posedge tck) begin
    if (start) begin
      req_write_q <= (regacc_shift[REGACC_OP_W-1:0] == REGACC_WRITE);
      req_addr_q  <= regacc_shift[REGACC_ADDR_LSB+:ADDR_W];
      req_wdata_q <= regacc_shift[REGACC_DATA_LSB+:DATA_W];
    end
  end

  // Report core in reset from the live view, so it clears after the thaw
  // while done and error still show a refused access
  always_comb begin
    regacc_status = '0;
    regacc_status[0] = done_q;
    regacc_status[1] = error_q;
    regacc_status[2] = !core_active_tck;
    regacc_status[3] = busy;
    regacc_status[REGACC_DATA_LSB+:DATA_W] = rdata_q;
  end

  // Core state seen by the TAP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_active_q <= 1'b0;
    end else begin
      core_active_q <= !guard_freeze;
    end
  end

  // Reset the core half of the handshake with por_n only. A warm reset that
  // cleared a granted acknowledge before TCK saw it would let the request,
  // still high, issue the same access again after the reset. The register
  // file holds the request off while the guard is frozen, so an access not
  // yet granted is carried out once after the reset.
  blh_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk     (clk),
      .rst_n   (por_n),
      .async_in(req_q),
      .sync_out(req_clk)
  );

  // Core side of the handshake
  always_comb begin
    tap_req = '0;
    tap_req.valid = (core_state_q == CORE_ISSUE);
    tap_req.write = req_write_q;
    tap_req.addr = req_addr_q;
    tap_req.wdata = req_wdata_q;
    tap_req.strb = '1;
  end

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      core_state_q <= CORE_IDLE;
      ack_q <= 1'b0;
      rsp_error_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      case (core_state_q)
        CORE_IDLE: begin
          if (req_clk) begin
            core_state_q <= CORE_ISSUE;
          end
        end
        CORE_ISSUE: begin
          if (tap_grant) begin
            if (req_write_q) begin
              rsp_error_q <= tap_write_error;
              ack_q <= 1'b1;
              core_state_q <= CORE_ACK;
            end else begin
              core_state_q <= CORE_READ;
            end
          end
        end
        CORE_READ: begin
          if (read_rsp.valid && read_rsp.tap) begin
            rsp_error_q <= read_rsp.error;
            rsp_rdata_q <= read_rsp.rdata;
            ack_q <= 1'b1;
            core_state_q <= CORE_ACK;
          end
        end
        default: begin
          if (!req_clk) begin
            ack_q <= 1'b0;
            core_state_q <= CORE_IDLE;
          end
        end
      endcase
    end
  end

endmodule
