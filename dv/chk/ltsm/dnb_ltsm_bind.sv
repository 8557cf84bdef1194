// dnb_ltsm_bind: binds the LTSM checkers into every dnb_ltsm, dnb_ltsm_lanes and dnb_ltsm_rate.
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
      .dup         (dup_evt),
      .prev_state  (prev_state),
      .prev_valid  (prev_valid),
      .te          (te_evt),
      .early_req   (early_req_evt),
      .te_idle     (te_idle_evt),
      .hold        (head_hold),
      .repeat_req  (repeat_evt),
      .msg_wait    (msg_wait),
      .deskew_start(deskew_start),
      .lfsr_reset  (lfsr_reset),
      .pm_entry    (phy.pm_entry),
      .tx_mode     (phy.tx_mode),
      .exit_ok     (exit_ok),
      .timed       (timed),
      .entry_q     (entry_q),
      .load_rsp    (u_xchg.load_rsp),
      .load_rep    (u_xchg.load_rep),
      .load_opcode (u_xchg.tx_msg_d.opcode)
  );

  bind dnb_ltsm_lanes dnb_ltsm_lanes_chk #(
      .CFG(CFG)
  ) u_dnb_ltsm_lanes_chk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .apply_rm_i(apply_rm_i),
      .apply_dt_i(apply_dt_i),
      .dt_clear_i(dt_clear_i),
      .rm_local_q(rm_local_eff),
      .rm_part_q (rm_part_eff),
      .dt_local_q(dt_local_q),
      .dt_part_q (dt_part_q),
      .rx_fail_q (rx_fail_q),
      .tx_fail_q (tx_fail_q),
      .full_ok_o (full_ok_o),
      .half_ok_o (half_ok_o)
  );

  bind dnb_ltsm_rate dnb_ltsm_rate_chk #(
      .CFG(CFG)
  ) u_dnb_ltsm_rate_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .state_i      (state_i),
      .state_d_i    (state_d_i),
      .state_chg_i  (state_chg_i),
      .fe_rate_load (fe_rate_load),
      .agreed_rate_q(agreed_rate_q),
      .cur_rate_q   (cur_rate_q),
      .fe_rate_q    (fe_rate_q)
  );

  bind dnb_ltsm_clk dnb_ltsm_clk_chk #(
      .M(M)
  ) u_dnb_ltsm_clk_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .state_i     (state_i),
      .clk_lock_i  (clk_lock_i),
      .tried_q     (tried_q),
      .clk_done_o  (clk_done_o),
      .rx_clk_trk_o(rx_clk_trk_o)
  );

endmodule
