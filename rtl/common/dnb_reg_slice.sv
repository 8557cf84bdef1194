// dnb_reg_slice: one-entry register slice on a valid/ready channel.
//
// Function: out_valid_o and out_data_o come from flops (the data in dnb_tech_reg_en, on a
//   gated clock in synthesis); a word is loaded when the register is empty or its word leaves
//   in the same cycle, so in_ready_o = !out_valid_o || out_ready_i.
// Timing: in_ready_o follows out_ready_i through one gate (no skid register cuts it), so a
//   user puts it where the ready path on either side is short: the data and valid are
//   registered, the ready is not. Users (protocol section): the RX bridge's AR, W and stream
//   outputs, the TX bridge's R and stream inputs.
// Latency: one cycle. Throughput: one word per cycle with out_ready_i high.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o hold until out_ready_i.
// Reset: synchronous; empty. The data register is not reset.
module dnb_reg_slice #(
    parameter int unsigned WIDTH = 32
) (
    // Clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    // Output side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  if (WIDTH < 1) begin : g_chk_width
    $error("dnb_reg_slice: WIDTH must be at least 1");
  end

  logic valid_q;
  logic load;

  assign in_ready_o = !valid_q || out_ready_i;
  assign load       = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (in_ready_o) begin
      valid_q <= in_valid_i;
    end
  end

  dnb_tech_reg_en #(
      .WIDTH(WIDTH)
  ) u_data (
      .clk_i(clk_i),
      .en_i (load),
      .d_i  (in_data_i),
      .q_o  (out_data_o)
  );

  assign out_valid_o = valid_q;

endmodule
