// dnb_in_hold_chk: the input-hold rule of a valid/ready input whose source may be reset ahead
// of the checked cell (used by dnb_skid_buffer_chk and dnb_reg_slice_chk).
//
// Checks: a word offered (valid high, ready low) stays offered with stable data until ready.
//   A source on a port is reset by the port's reset, which asserts asynchronously (AXI4: a
//   manager drops AWVALID, ARVALID and WVALID in reset, a subordinate BVALID and RVALID, a
//   stream source TVALID), while the cell's own reset comes through the reset synchronizer up
//   to RST_LAG cycles later. So a drop is reported RST_LAG cycles after it, and only if the
//   cell's reset stayed high through them: a drop that the cell's reset follows within RST_LAG
//   cycles is the source's reset, not a protocol error.
// Latency and handshakes: none; input-only module.
module dnb_in_hold_chk #(
    parameter int unsigned WIDTH   = 32,
    // Cycles from a source's reset to the cell's: dnb_reset_sync's STAGES + 1 at two stages
    parameter int unsigned RST_LAG = 3,
    // Cell name for the message
    parameter string       CELL    = "cell"
) (
    // Clock and the checked cell's reset
    input logic             clk_i,
    input logic             rst_ni,
    // The checked input
    input logic             valid_i,
    input logic             ready_i,
    input logic [WIDTH-1:0] data_i
);

  if (RST_LAG < 2) begin : g_chk_lag
    $error("dnb_in_hold_chk: RST_LAG must be at least 2");
  end

  logic               wait_q;  // valid_i && !ready_i in the previous cycle
  logic [  WIDTH-1:0] data_q;  // data_i in the previous cycle
  logic               drop;  // the word waiting in the previous cycle dropped or changed
  logic [RST_LAG-1:0] drop_q;  // drop over the last RST_LAG cycles

  assign drop = wait_q && !(valid_i && (data_i == data_q));

  always @(posedge clk_i) begin
    data_q <= data_i;
    if (!rst_ni) begin
      wait_q <= 1'b0;
      drop_q <= '0;
    end else begin
      wait_q <= valid_i && !ready_i;
      drop_q <= {drop_q[RST_LAG-2:0], drop};
    end
  end

  a_in_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !drop_q[RST_LAG-1])
  else
    $error(
        "%s: in_valid_i dropped or in_data_i changed before ready (%0d cycles ago)", CELL, RST_LAG
    );

endmodule
