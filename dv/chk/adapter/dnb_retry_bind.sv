// dnb_retry_bind: binds the retry engine's checkers into every instance of dnb_retry_tx,
// dnb_retry_rx and dnb_retry_buf.
//
// Function: simulation and lint only; not part of the synthesis file list. Internal signals
//   of a unit are connected by their names inside it, interface signals through the unit's
//   interface ports.
module dnb_retry_bind;

  bind dnb_retry_tx dnb_retry_tx_chk #(
      .CFG    (CFG),
      .ACK_RTT(ACK_RTT_CYCLES)
  ) u_dnb_retry_tx_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_reset_i(link_reset_i),
      .crc_fmt(crc_fmt),
      .in_valid(in.valid),
      .in_ready(in.ready),
      .in_flit(in.flit),
      .out_valid(out.valid),
      .out_ready(out.ready),
      .out_flit(out.flit),
      .next_seq_q(next_seq_q),
      .ack_ptr_q(ack_ptr_q),
      .rp_seq_q(rp_seq_q),
      .rd_ptr_q(rd_ptr_q),
      .used(used),
      .rd_active(rd_active),
      .buf_we(buf_we),
      .rd_issue(rd_issue),
      .rx_ack_valid(ack.rx_ack_valid),
      .rx_ack_seq(ack.rx_ack_seq),
      .rx_nak_valid(ack.rx_nak_valid),
      .rx_nak_seq(ack.rx_nak_seq),
      .ack_sent(ack.ack_sent),
      .nak_sent(ack.nak_sent),
      .link_active_i(link_active_i),
      .replay_all_i(replay_all_i),
      .gen_load(gen_load),
      .src_new_ok  ((state_q == TX_NORMAL) && gen_ready && !link_reset_i &&
                    !(ctrl_rp || ctrl_nak || ctrl_ack || ctrl_cred || rp_data)),
      .in_ctrl_idle(!in_data),
      .timer_fire(timer_fire),
      .timer_q(timer_q),
      .replay_timeout_i(replay_timeout_i),
      .ack_timeout_i(ack_timeout_i),
      .rp_cnt_q(rp_cnt_q),
      .hold_q(hold_q),
      .rp_ctrl_load(rp_ctrl_load),
      .escalate_o(escalate_o),
      .rp_load(rd_consume)
  );

  bind dnb_retry_rx dnb_retry_rx_chk #(
      .CFG    (CFG),
      .ACK_RTT(ACK_RTT_CYCLES)
  ) u_dnb_retry_rx_chk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_reset_i    (link_reset_i),
      .crc_fmt         (crc_fmt),
      .chk_valid       (chk.valid),
      .bad             (syn_bad),
      .frame_bad       (chk.frame_bad),
      .rs_flit         (rs_flit),
      .rejected        (rejected),
      .is_data         (is_data),
      .dec_valid       (dec.valid),
      .dec_deliver     (dec.deliver),
      .deliver_data    (deliver_data),
      .drop_dup        (drop_dup),
      .in_error        (in_error),
      .link_active_i   (link_active_i),
      .nak_timer_q     (nak_timer_q),
      .ack_timer_q     (ack_timer_q),
      .nak_due         (ack.nak_due),
      .flit_rx_o       (flit_rx_o),
      .replay_timeout_i(replay_timeout_i),
      .last_good_q     (last_good_q),
      .seq_diff        (seq_diff)
  );

  bind dnb_retry_buf dnb_retry_buf_chk u_dnb_retry_buf_chk (
      .clk_i  (clk_i),
      .wr_en_i(wr_en_i),
      .rd_en_i(rd_en_i)
  );

endmodule
