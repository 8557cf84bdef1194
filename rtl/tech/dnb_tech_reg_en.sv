// dnb_tech_reg_en: datapath register with a load enable (no reset).
//
// Function: q_o takes d_i at a rising edge of clk_i when en_i is high and holds otherwise.
// Structure: simulation uses an enable flop. In synthesis (SYNTHESIS defined) a register of at
//   least dnb_tech_pkg::CLOCK_GATE_MIN_BITS bits is plain flops on a clock gated by en_i
//   through dnb_tech_clkgate: the ASAP7 library has no enable flop, so an enable costs a
//   multiplexer per bit, which one gate per register replaces. Narrower registers keep the
//   multiplexer. Both structures load and hold on the same edges.
// Timing: en_i is a flop input (it also meets the clock gate's setup to the rising edge).
// Latency: one cycle. Handshakes: none.
// Reset: none (datapath; callers qualify the contents with reset control state).
// Test: the gate's test enable is tied low (no scan insertion in this flow; a DFT flow connects
//   its scan enable there).
module dnb_tech_reg_en #(
    parameter int unsigned WIDTH = 32
) (
    // Clock
    input  logic             clk_i,
    // Load enable and data
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_tech_reg_en: WIDTH must be at least 1");
  end

  if (WIDTH >= dnb_tech_pkg::CLOCK_GATE_MIN_BITS) begin : g_gated
`ifdef SYNTHESIS
    logic clk_gated;

    dnb_tech_clkgate u_clkgate (
        .clk_i    (clk_i),
        .en_i     (en_i),
        .test_en_i(1'b0),
        .clk_o    (clk_gated)
    );

    always_ff @(posedge clk_gated) begin
      q_o <= d_i;
    end
`else
    // Simulation: the enable flop that the gated clock and plain flops are equivalent to.
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        q_o <= d_i;
      end
    end
`endif
  end else begin : g_mux
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        q_o <= d_i;
      end
    end
  end

endmodule
