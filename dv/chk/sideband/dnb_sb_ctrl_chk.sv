// dnb_sb_ctrl_chk: assertions for dnb_sb_ctrl, bound from dnb_sb_bind.
//
// Checks: every transmit queue holds valid with a stable message until ready (connected unit)
//   and every receive queue does the same (this controller), with the message's class matching
//   the queue; the transmit grant is one-hot or zero, present exactly when some queue is valid,
//   and the message offered to the crossing holds until the crossing takes it; a message
//   leaving the receive crossing is of exactly one class and goes to its receive queue, or is
//   dropped only when that queue is full (the crossing is never stopped, so no class blocks
//   another), and a receive queue is written only when it is ready; receive queue occupancy
//   stays within its depth; the error counts never reach their limits (the sbclk count of
//   bad packets between transfers and the lclk count of events waiting), so no error or
//   drop event is lost.
// Latency and handshakes: none; input-only module.
module dnb_sb_ctrl_chk #(
    parameter  int unsigned RX_DEPTH  = 4,
    localparam int unsigned CountBits = $clog2(RX_DEPTH + 1)
) (
    // Link clock and reset
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // Transmit queues: valid, ready, message
    input logic             [2:0]                txq_valid,
    input logic             [2:0]                txq_ready,
    input dnb_pkg::sb_msg_t [2:0]                txq_msg,
    // Receive queues: valid, ready, message
    input logic             [2:0]                rxq_valid,
    input logic             [2:0]                rxq_ready,
    input dnb_pkg::sb_msg_t [2:0]                rxq_msg,
    input logic             [2:0][CountBits-1:0] rxq_count,
    // Transmit arbitration and crossing input
    input logic             [2:0]                tx_grant,
    input logic                                  tx_cross_valid,
    input logic                                  tx_cross_ready,
    input dnb_pkg::sb_msg_t                      tx_cross_msg,
    // Receive crossing output and class select
    input logic                                  rx_cross_valid,
    input logic             [2:0]                rx_sel,
    input logic                                  rx_cross_ready,
    input logic             [2:0]                rxq_in_ready,
    input logic                                  rx_drop,
    // Sideband clock and reset, bad-packet count
    input logic                                  sb_clk_i,
    input logic                                  sb_rst_ni,
    input logic             [3:0]                err_acc,
    input logic             [2:0]                rxq_in_valid,
    input logic             [5:0]                ev_pending
);
  import dnb_pkg::*;

  for (genvar q = 0; q < 3; q++) begin : g_q
    a_txq_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      txq_valid[q] && !txq_ready[q] |=> txq_valid[q] && $stable(
        txq_msg[q]
    ))
    else $error("dnb_sb_ctrl: transmit queue %0d dropped valid or changed its message", q);

    a_txq_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      txq_valid[q] |-> txq_msg[q].mclass == 2'(q))
    else $error("dnb_sb_ctrl: transmit queue %0d carries another class", q);

    a_rxq_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rxq_valid[q] && !rxq_ready[q] |=> rxq_valid[q] && $stable(
        rxq_msg[q]
    ))
    else $error("dnb_sb_ctrl: receive queue %0d dropped valid or changed its message", q);

    a_rxq_class :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rxq_valid[q] |-> rxq_msg[q].mclass == 2'(q))
    else $error("dnb_sb_ctrl: receive queue %0d carries another class", q);

    a_rxq_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rxq_count[q]) <= RX_DEPTH)
    else $error("dnb_sb_ctrl: receive queue %0d above its depth", q);
  end

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tx_grant))
  else $error("dnb_sb_ctrl: transmit grant not one-hot");

  a_grant_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tx_grant != '0) == tx_cross_valid)
  else $error("dnb_sb_ctrl: transmit grant without a request, or a request without grant");

  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tx_grant & ~txq_valid) == '0)
  else $error("dnb_sb_ctrl: transmit grant to a queue without a message");

  a_cross_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_cross_valid && !tx_cross_ready |=> tx_cross_valid && $stable(
      tx_cross_msg
  ))
  else $error("dnb_sb_ctrl: message to the transmit crossing changed before it was taken");

  a_rx_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_cross_valid |-> $onehot(rx_sel))
  else $error("dnb_sb_ctrl: received message not of exactly one class");

  a_rx_never_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_cross_valid |-> rx_cross_ready)
  else $error("dnb_sb_ctrl: the receive crossing was stopped");

  a_rx_drop_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_cross_valid |-> rx_drop == ((rx_sel & rxq_in_ready) == '0))
  else $error("dnb_sb_ctrl: received message dropped with room in its queue, or lost");

  a_rxq_in_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rxq_in_valid & ~rxq_in_ready) == '0)
  else $error("dnb_sb_ctrl: receive queue written while full");

  a_rxq_in_sel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rxq_in_valid == ({3{rx_cross_valid}} & rx_sel & rxq_in_ready))
  else $error("dnb_sb_ctrl: received message not written to its queue although it had room");

  a_err_acc_room :
  assert property (@(posedge sb_clk_i) disable iff (!sb_rst_ni) err_acc != '1)
  else $error("dnb_sb_ctrl: bad-packet count at its limit (events could be lost)");

  a_ev_pending_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_pending < 6'd32)
  else $error("dnb_sb_ctrl: waiting error events above the bound (events could be lost)");

  c_rx_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rx_cross_valid && rx_drop);

endmodule
