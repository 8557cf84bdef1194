// dnb_replica_reg: registered copies of a quasi-static control, one per group of loads.
//
// Function: every copy q_o[k] takes d_i at each rising edge of clk_i. The caller feeds a
//   control (or its decode) that changes only while its loads are idle (the trained format,
//   width or rate) and gives each group of loads its own copy, so that no single net fans out
//   to a flit-wide datapath and the unit's control logic at once.
// Synthesis: the copies are equal by construction, and a merge of equal flops would rebuild the
//   one high-fanout net (and the buffer chains the flow's mapper puts on it); each copy is a
//   process of its own with the keep attribute, which the flow's register merge leaves apart.
// Latency: one cycle from d_i to every copy; the caller's loads see a change one cycle late,
//   which the control's quasi-static use allows (the caller says why).
// Handshakes: none.
// Reset: synchronous, every copy to RESET_VAL.
module dnb_replica_reg #(
    parameter int unsigned             WIDTH     = 1,
    parameter int unsigned             COPIES    = 2,
    parameter logic        [WIDTH-1:0] RESET_VAL = '0
) (
    // Clock and reset
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Control and its copies
    input  logic [ WIDTH-1:0]            d_i,
    output logic [COPIES-1:0][WIDTH-1:0] q_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_replica_reg: WIDTH must be at least 1");
  end
  if (COPIES < 1) begin : g_chk_copies
    $error("dnb_replica_reg: COPIES must be at least 1");
  end

  for (genvar k = 0; k < COPIES; k++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        q_o[k] <= RESET_VAL;
      end else begin
        q_o[k] <= d_i;
      end
    end
  end

endmodule
