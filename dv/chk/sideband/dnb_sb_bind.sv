// dnb_sb_bind: binds the sideband controller's checkers into every dnb_sb_ctrl,
// dnb_sb_tx_engine and dnb_sb_rx_engine.
//
// Function: simulation only; not part of the synthesis file list. Internal signals are
//   connected by their names inside the checked module. Queue vectors are ordered by class
//   (bit 0 training, 1 link management, 2 register access). The controller's checks are off
//   while either its input reset or the reset its handshake gives that side is low (the
//   latter holds a random value until the first reset edge).
module dnb_sb_bind;

  bind dnb_sb_ctrl dnb_sb_ctrl_chk #(
      .RX_DEPTH(RxQueueDepth)
  ) u_dnb_sb_ctrl_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni && l_rst_n),
      .txq_valid     ({reg_tx.valid, link_tx.valid, train_tx.valid}),
      .txq_ready     ({reg_tx.ready, link_tx.ready, train_tx.ready}),
      .txq_msg       ({reg_tx.msg, link_tx.msg, train_tx.msg}),
      .rxq_valid     ({reg_rx.valid, link_rx.valid, train_rx.valid}),
      .rxq_ready     ({reg_rx.ready, link_rx.ready, train_rx.ready}),
      .rxq_msg       ({reg_rx.msg, link_rx.msg, train_rx.msg}),
      .rxq_count     ({rxq_count_unused[2], rxq_count_unused[1], rxq_count_unused[0]}),
      .tx_grant      (tx_grant),
      .tx_cross_valid(tx_cross_valid),
      .tx_cross_ready(tx_cross_ready),
      .tx_cross_msg  (tx_msg),
      .rx_cross_valid(rx_cross_valid),
      .rx_cross_ready(rx_cross_ready),
      .rxq_in_ready  (rxq_in_ready),
      .rx_drop       (rx_drop),
      .rx_sel        (rx_sel),
      .sb_clk_i      (sb_clk_i),
      .sb_rst_ni     (sb_rst_ni && s_rst_n),
      .err_acc       (err_acc_q),
      .rxq_in_valid  (rxq_in_valid),
      .ev_pending    (ev_pending_q)
  );

  bind dnb_sb_tx_engine dnb_sb_tx_engine_chk u_dnb_sb_tx_engine_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .msg_valid_i  (msg_valid_i),
      .msg_ready_o  (msg_ready_o),
      .msg_i        (msg_i),
      .sb_tx_word_o (sb_tx_word_o),
      .sb_tx_valid_o(sb_tx_valid_o)
  );

  bind dnb_sb_rx_engine dnb_sb_rx_engine_chk u_dnb_sb_rx_engine_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .msg_valid_o(msg_valid_o),
      .msg_ready_i(msg_ready_i),
      .msg_o      (msg_o),
      .err_o      (err_o)
  );

endmodule
