// dnb_skid_buffer: two-entry spill register that cuts both the valid and the ready path.
//
// Function: an output register and a skid register. in_ready_o is "skid register empty" and
//   out_valid_o/out_data_o are the output register, so no combinational path crosses the cell.
//   A word arriving while the output register is stalled goes into the skid register; the
//   next read moves it to the output register.
// Latency: one cycle. Throughput: one word per cycle with out_ready_i high.
// Handshakes: valid/ready on both sides; out_valid_o and out_data_o hold until out_ready_i.
// Reset: synchronous; both entries empty. The data registers are not reset.
module dnb_skid_buffer #(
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
    $error("dnb_skid_buffer: WIDTH must be at least 1");
  end

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_accept;
  logic             out_free;
  logic             load_out_from_in;
  logic             load_out_from_skid;
  logic             load_skid;

  assign in_ready_o         = !skid_valid_q;
  assign in_accept          = in_valid_i && in_ready_o;
  // The output register can take a word this cycle when it is empty or being read.
  assign out_free           = !out_valid_q || out_ready_i;

  // While the skid register is full, in_ready_o is low, so only one source loads the output.
  assign load_out_from_skid = skid_valid_q && out_free;
  assign load_out_from_in   = in_accept && out_free;
  assign load_skid          = in_accept && !out_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= skid_valid_q || in_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else if (load_skid) begin
      skid_valid_q <= 1'b1;
    end else if (load_out_from_skid) begin
      skid_valid_q <= 1'b0;
    end
  end

  // Data registers: datapath, on load enables (dnb_tech_reg_en). While the skid register is
  // full the input is not accepted, so the output register's source is the skid register
  // exactly when that one is full.
  dnb_tech_reg_en #(
      .WIDTH(WIDTH)
  ) u_out_data (
      .clk_i(clk_i),
      .en_i (load_out_from_skid || load_out_from_in),
      .d_i  (skid_valid_q ? skid_data_q : in_data_i),
      .q_o  (out_data_q)
  );

  dnb_tech_reg_en #(
      .WIDTH(WIDTH)
  ) u_skid_data (
      .clk_i(clk_i),
      .en_i (load_skid),
      .d_i  (in_data_i),
      .q_o  (skid_data_q)
  );

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
