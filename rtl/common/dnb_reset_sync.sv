// dnb_reset_sync: reset synchronizer for one clock domain.
//
// Function: takes a reset request from any domain (rst_ni, active low, any timing) and gives a
//   reset for the clk_i domain (rst_no) whose both edges are aligned to clk_i. The request is
//   the data input of a dnb_tech_sync chain, so assertion and release both pass through
//   STAGES flops and neither edge reaches a flop's reset path unsynchronized.
// Latency: rst_no goes low STAGES (at most STAGES+1) clk_i cycles after rst_ni goes low, and
//   high STAGES to STAGES+1 cycles after it goes high.
// Requirement: the design resets synchronously, so the requester holds rst_ni low for at least
//   STAGES+2 cycles of the slowest clock that uses it; this also flushes the chain from an
//   unknown initial state.
// Handshakes: none.
module dnb_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    // Clock of the domain being reset
    input  logic clk_i,
    // Reset request from another domain (active low, asynchronous to clk_i)
    input  logic rst_ni,
    // Reset for this domain (active low, synchronous to clk_i)
    output logic rst_no
);

  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_reset_sync: STAGES must be at least 2");
  end

  // The chain's own reset is not used: the request travels on the data input, and holding it
  // low for STAGES cycles fills the chain with zeros. The chain's reset value is 0 (in reset).
  dnb_tech_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(1'b1),
      .d_i   (rst_ni),
      .q_o   (rst_no)
  );

endmodule
