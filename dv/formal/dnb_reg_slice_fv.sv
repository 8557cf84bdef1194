// dnb_reg_slice_fv: formal harness of dnb_reg_slice (SymbiYosys, reg_slice.sby).
//
// Function: free inputs drive the cell; dnb_stream_fv_shadow proves, for a capacity of
//   1 word(s): no overflow, no word delivered that was not accepted (no duplication), no
//   word lost or kept back, data order on a tracked word, and output valid and data held until
//   ready. Assumed: reset in the first cycle. The same properties are concurrent SVA in
//   dnb_reg_slice_chk.
module dnb_reg_slice_fv #(
    parameter int unsigned WIDTH = 3
) (
    // Clock and free inputs
    input logic             clk_i,
    input logic             rst_ni,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic             init_q = 1'b1;

  dnb_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  dnb_stream_fv_shadow #(
      .WIDTH       (WIDTH),
      .CAPACITY    (1),
      .FALL_THROUGH(1'b0)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_i (out_data),
      .track_i    (track_i)
  );

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

endmodule
