// dnb_pulse_sync_chk: assertions for dnb_pulse_sync, bound from dnb_common_bind.
//
// Checks: no source pulse while busy; busy rises after every pulse; a destination pulse lasts
//   one cycle.
// Latency and handshakes: none; input-only module.
module dnb_pulse_sync_chk (
    // Source domain
    input logic src_clk_i,
    input logic src_rst_ni,
    input logic src_pulse_i,
    input logic src_busy_o,
    // Destination domain
    input logic dst_clk_i,
    input logic dst_rst_ni,
    input logic dst_pulse_o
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

  a_no_pulse_while_busy :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_pulse_i |-> !src_busy_o)
  else $error("dnb_pulse_sync: src_pulse_i while src_busy_o");

  a_busy_after_pulse :
  assert property (@(posedge src_clk_i) disable iff (!src_rst_ni || !src_reset_seen)
    src_pulse_i |=> src_busy_o)
  else $error("dnb_pulse_sync: src_busy_o not set after a pulse");

  a_single_cycle_pulse :
  assert property (@(posedge dst_clk_i) disable iff (!dst_rst_ni || !dst_reset_seen)
    dst_pulse_o |=> !dst_pulse_o)
  else $error("dnb_pulse_sync: dst_pulse_o longer than one cycle");

endmodule
