// dnb_sync_fifo_fv: formal harness of dnb_sync_fifo (SymbiYosys, sync_fifo.sby).
//
// Function: free inputs drive the FIFO (flop array: the small sizes proved here never use
//   the RAM wrapper); dnb_stream_fv_shadow proves no overflow, no underflow or duplication,
//   no loss, data order on a tracked word and output held until ready, with flush at any time.
//   Also proved: count_o equals the shadow's count of words held. Assumed: reset in the first
//   cycle. The same properties are concurrent SVA in dnb_sync_fifo_chk.
module dnb_sync_fifo_fv #(
    parameter  int unsigned WIDTH        = 3,
    parameter  int unsigned DEPTH        = 3,
    parameter  bit          FALL_THROUGH = 1'b0,
    localparam int unsigned CountBits    = $clog2(DEPTH + 1)
) (
    // Clock and free inputs
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i
);

  logic                 in_ready;
  logic                 out_valid;
  logic [    WIDTH-1:0] out_data;
  logic [CountBits-1:0] count;
  logic [CountBits-1:0] held_count_q;
  logic                 init_q = 1'b1;

  dnb_sync_fifo #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  dnb_stream_fv_shadow #(
      .WIDTH       (WIDTH),
      .CAPACITY    (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_shadow (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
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

  // The shadow's count, from the handshakes only (a word bypassing an empty FIFO is not held).
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_q + CountBits'(in_valid_i && in_ready) -
          CountBits'(out_valid && out_ready_i);
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!init_q && rst_ni) begin
      assert (count == held_count_q);
    end
  end

endmodule
