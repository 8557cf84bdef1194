// dnb_handshake_sync_chk: assertions for dnb_handshake_sync, bound from dnb_common_bind.
//
// Checks: on both sides, valid once high stays high with stable data until ready (the source
//   side checks the connected unit, the destination side the cell).
// Latency and handshakes: none; input-only module.
module dnb_handshake_sync_chk #(
    parameter int unsigned WIDTH = 32
) (
    // Source domain
    input logic             src_clk_i,
    input logic             src_rst_ni,
    input logic             src_valid_i,
    input logic             src_ready_o,
    input logic [WIDTH-1:0] src_data_i,
    // Destination domain
    input logic             dst_clk_i,
    input logic             dst_rst_ni,
    input logic             dst_valid_o,
    input logic             dst_ready_i,
    input logic [WIDTH-1:0] dst_data_o
);

  logic src_reset_seen;
  logic dst_reset_seen;

  // Checks start once the side has been reset (a dnb_reset_sync output can be high for its
  // first cycles after power-up, before anything is defined).
  initial begin
    src_reset_seen = 1'b0;
    dst_reset_seen = 1'b0;
  end

  always @(posedge src_clk_i) begin
    if (!src_rst_ni) begin
      src_reset_seen <= 1'b1;
    end
  end

  always @(posedge dst_clk_i) begin
    if (!dst_rst_ni) begin
      dst_reset_seen <= 1'b1;
    end
  end

  a_src_valid_held :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_valid_i && !src_ready_o |=> src_valid_i && $stable(
      src_data_i
  ))
  else $error("dnb_handshake_sync: src_valid_i dropped or src_data_i changed before ready");

  a_dst_valid_held :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_reset_seen)
    dst_valid_o && !dst_ready_i |=> dst_valid_o && $stable(
      dst_data_o
  ))
  else $error("dnb_handshake_sync: dst_valid_o dropped or dst_data_o changed before ready");

endmodule
