// dnb_pulse_sync: crossing of single-cycle pulses between two unrelated clocks.
//
// Function: each src_pulse_i toggles a source flag; the flag crosses through dnb_tech_sync and
//   every change of its synchronized copy gives one one-cycle dst_pulse_o. The destination's
//   copy crosses back, and src_busy_o is high from the cycle after the pulse until the toggle
//   has been seen back in the source domain.
// Latency: dst_pulse_o 2 to 3 destination cycles after the pulse (STAGES=2); src_busy_o for
//   about 3 destination plus 3 source cycles.
// Handshakes: src_pulse_i while src_busy_o is high is a protocol violation (asserted in the
//   checker); such a pulse would cancel the toggle in flight.
// Reset: src_rst_ni clears the source flag and busy; dst_rst_ni makes the destination copy
//   follow the synchronized flag, so leaving reset gives no pulse. Both resets are applied
//   together (from one source through two dnb_reset_sync); a pulse in flight during a reset is
//   lost.
module dnb_pulse_sync #(
    parameter int unsigned STAGES = 2
) (
    // Source domain
    input  logic src_clk_i,
    input  logic src_rst_ni,
    input  logic src_pulse_i,
    output logic src_busy_o,
    // Destination domain
    input  logic dst_clk_i,
    input  logic dst_rst_ni,
    output logic dst_pulse_o
);

  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_pulse_sync: STAGES must be at least 2");
  end

  logic src_toggle_q;
  logic src_ack_sync;
  logic dst_toggle_sync;
  logic dst_toggle_q;

  // ---------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_toggle_q <= 1'b0;
    end else if (src_pulse_i) begin
      src_toggle_q <= ~src_toggle_q;
    end
  end

  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_ack (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_toggle_q),
      .q_o   (src_ack_sync)
  );

  assign src_busy_o = src_toggle_q ^ src_ack_sync;

  // ---------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------
  // The forward chain is not reset: a reset value could differ from the source flag and give
  // a false pulse on leaving reset. The source flag is reset, so the chain holds a known value
  // after STAGES cycles of a reset applied to both sides.
  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_toggle (
      .clk_i (dst_clk_i),
      .rst_ni(1'b1),
      .d_i   (src_toggle_q),
      .q_o   (dst_toggle_sync)
  );

  // Loaded in reset too, so that the copy equals the chain when reset is released.
  always_ff @(posedge dst_clk_i) begin
    dst_toggle_q <= dst_toggle_sync;
  end

  assign dst_pulse_o = dst_rst_ni & (dst_toggle_sync ^ dst_toggle_q);

endmodule
