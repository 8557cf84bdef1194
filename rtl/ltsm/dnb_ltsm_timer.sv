// dnb_ltsm_timer: programmable down-counting timer of the LTSM (substate timeout, PLL relock
// wait), link clock.
//
// Function: clear_i loads the limit; the count then falls by one per cycle and stops at zero.
//   expired_o is high while the count is zero: the clear is given in the last cycle before the
//   timed interval, and expired_o rises limit_i cycles after the interval's first cycle. A
//   change of limit_i takes effect at the next clear. expired_o is a register loaded with the
//   zero test of the next count (limit_i = 0 on a clear, count at most 1 otherwise), so the
//   24-bit test sits before the flop, not on the LTSM's next-state path.
// Latency: expired_o rises limit_i + 1 cycles after the cycle of clear_i (1 for a zero limit);
//   it comes from a register only, not from clear_i.
// Handshakes: none.
module dnb_ltsm_timer #(
    parameter int unsigned WIDTH = 24
) (
    // Link clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Restart with a new limit
    input  logic             clear_i,
    input  logic [WIDTH-1:0] limit_i,
    // Limit reached
    output logic             expired_o,
    // Remaining cycles (for the checker)
    output logic [WIDTH-1:0] count_o
);

  if (WIDTH < 2) begin : g_chk_width
    $error("dnb_ltsm_timer: WIDTH must be at least 2");
  end

  logic [WIDTH-1:0] count_q;
  logic             expired_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= limit_i;
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expired_q <= 1'b1;
    end else if (clear_i) begin
      expired_q <= (limit_i == '0);
    end else begin
      expired_q <= (count_q <= WIDTH'(1));
    end
  end

  assign expired_o = expired_q;
  assign count_o   = count_q;

endmodule
