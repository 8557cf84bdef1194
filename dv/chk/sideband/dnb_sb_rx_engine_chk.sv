// dnb_sb_rx_engine_chk: assertions for dnb_sb_rx_engine, bound from dnb_sb_bind.
//
// Checks: the received message holds valid with a stable message until ready; a message is
//   never of the reserved class; the error output is a one-cycle pulse.
// Latency and handshakes: none; input-only module.
module dnb_sb_rx_engine_chk (
    // Sideband clock and reset
    input logic             clk_i,
    input logic             rst_ni,
    // Received message and error
    input logic             msg_valid_o,
    input logic             msg_ready_i,
    input dnb_pkg::sb_msg_t msg_o,
    input logic             err_o
);
  import dnb_pkg::*;

  // Nothing is defined before the first reset: the engine's reset comes from the controller's
  // reset handshake, whose output holds a random value until its first reset edge.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  a_msg_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    msg_valid_o && !msg_ready_i |=> msg_valid_o && $stable(
      msg_o
  ))
  else $error("dnb_sb_rx_engine: message dropped or changed before ready");

  a_msg_class :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    msg_valid_o |-> msg_o.mclass != SBC_RSVD)
  else $error("dnb_sb_rx_engine: message of the reserved class passed");

  a_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) err_o |=> !err_o)
  else $error("dnb_sb_rx_engine: error longer than one cycle");

endmodule
