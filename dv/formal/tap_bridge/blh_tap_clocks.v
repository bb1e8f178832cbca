// Clock rules for the TAP handshake proof

module blh_tap_clocks #(
    parameter TCK_HALF = 2
) (
    input        clk,
    input        tck,
    input        por_n,
    input        rst_n,
    input        trst_n,
    input        update_in,
    input [49:0] shift_in,
    input        grant_offer,
    input        tap_write_error,
    input        apb_read_valid,
    input [31:0] read_data,
    input        read_error
);

  reg clk_q = 1'b0;
  reg tck_q = 1'b0;
  reg por_n_q = 1'b0;
  reg [3:0] tck_phase_q = 4'd0;

  blh_tap_bridge_formal u_harness (
      .clk            (clk),
      .tck            (tck),
      .por_n          (por_n),
      .rst_n          (rst_n),
      .trst_n         (trst_n),
      .update_in      (update_in),
      .shift_in       (shift_in),
      .grant_offer    (grant_offer),
      .tap_write_error(tap_write_error),
      .apb_read_valid (apb_read_valid),
      .read_data      (read_data),
      .read_error     (read_error)
  );

  // Track the clocks between solver steps
  always @($global_clock) begin
    clk_q <= clk;
    tck_q <= tck;
    por_n_q <= por_n;
    if (tck != tck_q) begin
      tck_phase_q <= 4'd1;
    end else if (tck_phase_q != 4'd15) begin
      tck_phase_q <= tck_phase_q + 4'd1;
    end
  end

  // Toggle clk every step and hold each tck phase for at least TCK_HALF clk
  // cycles, so tck runs at a quarter of clk or slower, or stops
  always @* begin
    assume (clk != clk_q);
    if (tck != tck_q) begin
      assume (tck_phase_q >= 2 * TCK_HALF);
      assume (clk && !clk_q);
    end
  end

  // Power up once, in reset
  always @* begin
    if (!por_n_q) begin
      assume (!trst_n && !rst_n);
    end
    if (por_n_q) begin
      assume (por_n);
    end
  end

  initial assume (!por_n);

endmodule
