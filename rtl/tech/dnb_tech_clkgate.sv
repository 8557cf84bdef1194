// dnb_tech_clkgate: integrated clock gate.
//
// Function: clk_o follows clk_i while the enable (en_i or test_en_i) captured by a latch that
//   is transparent while clk_i is low is high; otherwise clk_o stays low. Because the latch is
//   closed while clk_i is high, a change of en_i during the high phase cannot cut a clock pulse.
// Timing: en_i and test_en_i must settle before the rising edge of clk_i like a flop input;
//   the gated clock starts or stops at the next rising edge.
// Handshakes: none.
// Simulation: a latch and an AND gate.
// Synthesis (SYNTHESIS defined): the ASAP7 ICGx1_ASAP7_75t_R cell (pins CLK, ENA, SE, GCLK).
module dnb_tech_clkgate (
    // Free-running clock in
    input  logic clk_i,
    // Functional enable and scan/test enable; either one opens the gate
    input  logic en_i,
    input  logic test_en_i,
    // Gated clock out
    output logic clk_o
);

`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latched;

  // Intentional latch: transparent while clk_i is low, holds while clk_i is high.
  always_latch begin
    if (!clk_i) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign clk_o = clk_i & en_latched;
`endif

endmodule
