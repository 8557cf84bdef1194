// dnb_ltsm_bind: binds the LTSM checker into every dnb_ltsm.
//
// Function: simulation only; not part of the synthesis file list. Internal signals are
//   connected by their names inside dnb_ltsm.
module dnb_ltsm_bind;

  bind dnb_ltsm dnb_ltsm_chk u_dnb_ltsm_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .state_q     (state_q),
      .state_d     (state_d),
      .state_chg   (state_chg),
      .in_xchg     (in_xchg),
      .tx_valid    (sb_tx.valid),
      .tx_ready    (sb_tx.ready),
      .tx_msg      (sb_tx.msg),
      .rx_valid    (sb_rx.valid),
      .rx_ready    (sb_rx.ready),
      .rx_rsp      (act_rsp),
      .head_state  (head_state),
      .act         (act),
      .stale       (stale_evt),
      .te          (te_evt),
      .early_req   (early_req_evt),
      .te_idle     (te_idle_evt),
      .hold        (head_hold),
      .deskew_start(deskew_start),
      .lfsr_reset  (lfsr_reset),
      .entry_q     (entry_q),
      .load_rsp    (u_xchg.load_rsp),
      .load_opcode (u_xchg.tx_msg_d.opcode)
  );

endmodule
