// dnb_phy_bind: binds the logical PHY's checkers into every instance of their modules.
//
// Function: simulation only; not part of the synthesis file list. Internal signals of a module
//   are connected by their names inside it.
module dnb_phy_bind;

  bind dnb_phy_lane_map dnb_phy_lane_map_chk #(
      .CFG    (CFG),
      .FORWARD(FORWARD)
  ) u_dnb_phy_lane_map_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .busy_q      (busy_q),
      .snap_mask_q (snap_mask_q),
      .snap_half_q (snap_half_q),
      .snap_upper_q(snap_upper_q),
      .sel_q       (sel_q),
      .used_q      (used_q),
      .in_word_i   (in_word_i),
      .out_word_o  (out_word_o)
  );

  bind dnb_phy_deskew dnb_phy_deskew_chk #(
      .CFG(CFG)
  ) u_dnb_phy_deskew_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_q       (state_q),
      .deskew_start_i(deskew_start_i),
      .mb_off_i      (mb_off_i),
      .deskew_done_o (deskew_done_o),
      .deskew_fail_o (deskew_fail_o),
      .in_use        (in_use),
      .push          (push),
      .drop          (drop),
      .pop           (pop),
      .out_valid     (out_valid),
      .seen_q        (seen_q),
      .lane_count    (lane_count),
      .rd_o          (rd_o),
      .used          (used),
      .is_vld        (is_vld),
      .err_q         (err_q),
      .tmo_q         (tmo_q),
      .tmo_done_q    (tmo_done_q),
      .all_seen_q    (all_seen_q),
      .health_evt_o  (health_evt_o)
  );

  bind dnb_phy_tx dnb_phy_tx_chk #(
      .CFG(CFG)
  ) u_dnb_phy_tx_chk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tx_valid_i        (tx_valid_i),
      .tx_ready_o        (tx_ready_o),
      .tx_slot_o         (tx_slot_o),
      .tx_data_i         (tx_data_i),
      .half_width_i      (half_width_i),
      .data_mode         (data_mode),
      .slot              (slot),
      .map_busy          (map_busy),
      .half_pend_q       (half_pend_q),
      .last_phase        (ph_q == ph_last),
      .share_sel_q       (share_sel_q),
      .link_modules_i    (link_modules_i),
      .lfsr_reset_i      (lfsr_reset_i),
      .fe_tx_word_valid_o(fe_tx_word_valid_o),
      .fe_tx_vld_lane_o  (fe_tx_vld_lane_o)
  );

  bind dnb_phy_rx dnb_phy_rx_chk #(
      .CFG(CFG)
  ) u_dnb_phy_rx_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .data_mode_i   (data_mode_i),
      .cmp_start_i   (cmp_start_i),
      .aligned       (aligned),
      .rd            (pk_rd[0]),
      .map_busy      (map_busy),
      .deskew_start_i(deskew_start_i),
      .head_word     (head_word),
      .data_word     (data_word),
      .last_phase    (last_phase),
      .rx_valid_o    (rx_valid_o),
      .dstr_ctl      ({half_width_i, half_upper_i, fold_log}),
      .cnt_own_q     (u_pattern_cmp.cnt_own_q),
      .cnt_rev_q     (u_pattern_cmp.cnt_rev_q)
  );

  bind dnb_phy_scrambler dnb_phy_scrambler_chk #(
      .WORD_BITS (WORD_BITS),
      .LANE_INDEX(LANE_INDEX)
  ) u_dnb_phy_scrambler_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (load_i),
      .advance_i  (advance_i),
      .state_q    (state_q),
      .keystream_o(keystream_o)
  );

  bind dnb_phy_pattern_gen dnb_phy_pattern_gen_chk #(
      .CFG(CFG)
  ) u_dnb_phy_pattern_gen_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .tx_mode_i(tx_mode_i),
      .tx_pat_i (tx_pat_i),
      .word_i   (word_i),
      .lane_o   (lane_o),
      .vld_o    (vld_o),
      .trk_o    (trk_o)
  );

  bind dnb_phy_pattern_cmp dnb_phy_pattern_cmp_chk #(
      .CFG(CFG)
  ) u_dnb_phy_pattern_cmp_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_pat_i      (rx_pat_i),
      .cmp_start_i   (cmp_start_i),
      .err_max_i     (err_max_i),
      .lane_sel_i    (lane_sel_i),
      .cnt_own_q     (cnt_own_q),
      .lane_cnt_q    (lane_cnt_q),
      .cmp_win       (cmp_win),
      .cmp_err_mask_o(cmp_err_mask_o),
      .rev_err_mask_o(rev_err_mask_o),
      .lane_err_o    (lane_err_o)
  );

endmodule
