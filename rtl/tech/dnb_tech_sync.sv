// dnb_tech_sync: one-bit synchronizer, a chain of STAGES flops clocked by clk_i.
//
// Function: brings a level (or one bit of a gray-coded bus) from another clock domain into the
//   clk_i domain. The first flop may go metastable; the following STAGES-1 flops give it time
//   to resolve before q_o is used.
// Latency: q_o follows d_i after STAGES to STAGES+1 rising edges of clk_i, depending on where
//   d_i changes relative to the edge.
// Reset: synchronous, active low; every flop of the chain loads RESET_VALUE.
// Handshakes: none. Only levels or gray-coded signals may pass; a multi-bit binary value
//   synchronized bit by bit can be seen with a mix of old and new bits.
// Technology: ASAP7 has no dedicated synchronizer cell, so the chain is plain flops in both
//   simulation and synthesis; this wrapper is the one place to change that.
module dnb_tech_sync #(
    parameter int unsigned STAGES      = 2,
    parameter bit          RESET_VALUE = 1'b0
) (
    // Clock and reset of the destination domain
    input  logic clk_i,
    input  logic rst_ni,
    // Asynchronous input and synchronized output
    input  logic d_i,
    output logic q_o
);

  if (STAGES < 2) begin : g_chk_stages
    $error("dnb_tech_sync: STAGES must be at least 2");
  end

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sync_q <= {STAGES{RESET_VALUE}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d_i};
    end
  end

  assign q_o = sync_q[STAGES-1];

endmodule
