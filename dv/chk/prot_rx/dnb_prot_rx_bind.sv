// dnb_prot_rx_bind: binds the protocol RX bridge's checkers into every instance of their
// modules.
//
// Function: simulation only; not part of the synthesis file list. Internal signals are
//   connected by their names inside the checked module.
module dnb_prot_rx_bind;

  bind dnb_prot_rx dnb_prot_rx_chk #(
      .CFG(CFG)
  ) u_dnb_prot_rx_chk (
      .clk_a_i(clk_a_i),
      .rst_a_ni(rst_a_ni),
      .clk_l_i(clk_l_i),
      .rst_l_ni(rst_l_ni),
      .live_o(live_o),
      .hold_o(hold_o),
      .b_valid(s_axi.b_valid),
      .b_ready(s_axi.b_ready),
      .b_payload({s_axi.b_id, s_axi.b_resp}),
      .r_valid(s_axi.r_valid),
      .r_ready(s_axi.r_ready),
      .r_payload({s_axi.r_id, s_axi.r_data, s_axi.r_resp, s_axi.r_last}),
      .aw_valid(m_axi.aw_valid),
      .aw_ready(m_axi.aw_ready),
      .aw_payload({
        m_axi.aw_id,
        m_axi.aw_addr,
        m_axi.aw_len,
        m_axi.aw_size,
        m_axi.aw_burst,
        m_axi.aw_lock,
        m_axi.aw_cache,
        m_axi.aw_prot,
        m_axi.aw_qos,
        m_axi.aw_region
      }),
      .ar_valid(m_axi.ar_valid),
      .ar_ready(m_axi.ar_ready),
      .ar_payload({
        m_axi.ar_id,
        m_axi.ar_addr,
        m_axi.ar_len,
        m_axi.ar_size,
        m_axi.ar_burst,
        m_axi.ar_lock,
        m_axi.ar_cache,
        m_axi.ar_prot,
        m_axi.ar_qos,
        m_axi.ar_region
      }),
      .w_valid(m_axi.w_valid),
      .w_ready(m_axi.w_ready),
      .w_payload({m_axi.w_data, m_axi.w_strb, m_axi.w_last}),
      .t_valid(m_axis.t_valid),
      .t_ready(m_axis.t_ready),
      .t_payload({m_axis.t_data, m_axis.t_keep, m_axis.t_last, m_axis.t_dest, m_axis.t_user}),
      .rx_count(fdi.rx_count)
  );

  bind dnb_prot_rx_pool dnb_prot_rx_pool_chk #(
      .CFG     (CFG),
      .WS_SLOTS(WS_SLOTS)
  ) u_dnb_prot_rx_pool_chk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .wr_cnt          (wr_cnt),
      .rx_hdr_i        (rx_hdr_i),
      .rx_slot_i       (rx_slot_i),
      .occ_q           (occ_q),
      .rd_issue        (rd_issue),
      .need            (need),
      .inflight_q      (inflight_q),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_hdr_o       (out_hdr_o),
      .out_lead_count_o(out_lead_count_o),
      .out_lead_o      (out_lead_o),
      .out_data_o      (out_data_o),
      .cred_released_o (cred_released_o)
  );

  bind dnb_prot_rx_bsplit dnb_prot_rx_bsplit_chk #(
      .CFG(CFG)
  ) u_dnb_prot_rx_bsplit_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .link_up_i  (link_up_i),
      .rx_count_i (rx_count_i),
      .rx_hdr_i   (rx_hdr_i),
      .rx_slot_i  (rx_slot_i),
      .out_count_o(out_count_o),
      .out_hdr_o  (out_hdr_o),
      .out_slot_o (out_slot_o),
      .b_count_q  (b_count_q),
      .q_count_q  (q_count_q),
      .q_pop      (q_pop),
      .b_valid_o  (b_valid_o),
      .b_ready_i  (b_ready_i),
      .b_out      ({b_tag_o, b_resp_o}),
      .keep_count (keep_count),
      .b_count    (b_count)
  );

  bind dnb_prot_rx_req dnb_prot_rx_req_chk #(
      .CFG(CFG)
  ) u_dnb_prot_rx_req_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_up_i      (link_up_i),
      .aw_valid       (m_axi.aw_valid),
      .aw_ready       (m_axi.aw_ready),
      .aw_payload     (aw_out),
      .ar_valid       (m_axi.ar_valid),
      .ar_ready       (m_axi.ar_ready),
      .ar_payload     (ar_out),
      .w_valid        (m_axi.w_valid),
      .w_ready        (m_axi.w_ready),
      .w_last         (m_axi.w_last),
      .w_in_valid     (w_in_valid),
      .w_in_last      (w_in[WBits-1]),
      .bq_valid       (bq_valid),
      .bq_len         (bq_len),
      .bq_count       (bq_count),
      .beat_q         (beat_q),
      .dead_q         (dead_q),
      .take_aw        (take_aw),
      .take_ar        (take_ar),
      .take_w         (take_w),
      .aw_in_ready    (aw_in_ready),
      .ar_in_ready    (ar_in_ready),
      .w_in_ready     (w_in_ready),
      .dead_mode      (dead_mode),
      .aw_len         (ax.len),
      .bq_room        (bq_room),
      .item_valid     (item_valid_i),
      .item_hdr       (item_hdr_i),
      .item_lead_count(item_lead_count_i),
      .item_taken     (take)
  );

  bind dnb_prot_rx_rsp dnb_prot_rx_rsp_chk #(
      .CFG(CFG)
  ) u_dnb_prot_rx_rsp_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .b_valid       (s_axi.b_valid),
      .b_ready       (s_axi.b_ready),
      .b_payload     ({s_axi.b_id, s_axi.b_resp}),
      .r_valid       (s_axi.r_valid),
      .r_ready       (s_axi.r_ready),
      .r_payload     ({s_axi.r_id, s_axi.r_resp, s_axi.r_last, s_axi.r_data}),
      .b_in_valid    (b_in_valid),
      .b_in_ready    (b_in_ready),
      .r_in_valid    (r_in_valid),
      .r_in_ready    (r_in_ready),
      .r_in          (r_in),
      .grp_q         (grp_q),
      .grp_rem_q     (grp_rem_q),
      .dg_busy_q     (dg_busy_q),
      .dg_rem_q      (dg_rem_q),
      .drain_mode    (drain_mode),
      .drain_answer  (drain_answer),
      .rd_drain_valid(trk.rd_drain_valid),
      .wr_drain_valid(trk.wr_drain_valid),
      .dg_take_rd    (dg_take_rd),
      .dg_take_wr    (dg_take_wr),
      .w_open_i      (w_open_i),
      .live_o        (live_o),
      .hold_o        (hold_o),
      .err_linkloss_o(err_linkloss_o),
      .item_valid    (item_valid_i),
      .item_hdr      (item_hdr_i),
      .item_lead     (item_lead_i),
      .take_b        (take_b),
      .b_valid_i     (b_valid_i),
      .take_beat     (take_beat),
      .lead_beat     (lead_beat),
      .lead_beats    (hs.beats),
      .wr_count      (trk.wr_count),
      .rd_count      (trk.rd_count)
  );

  bind dnb_prot_rx_stream dnb_prot_rx_stream_chk #(
      .CFG(CFG)
  ) u_dnb_prot_rx_stream_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up_i   (link_up_i),
      .t_valid     (m_axis.t_valid),
      .t_ready     (m_axis.t_ready),
      .t_payload   (o_data),
      .grp_q       (grp_q),
      .rem_q       (rem_q),
      .take_hdr    (take_hdr),
      .take_beat   (take_beat),
      .take_bad    (take_bad),
      .closing_q   (closing_q),
      .close_beat  (close_beat),
      .open_q      (open_q),
      .scan_q      (scan_q),
      .out_in_valid(take_beat || close_beat),
      .out_ready   (out_ready),
      .item_valid  (item_valid_i),
      .item_hdr    (item_hdr_i),
      .item_lead   (item_lead_i),
      .lead_beat   (lead_beat),
      .lead_beats  (sh.beats),
      .final_beat  (final_beat),
      .o_last      (o_last),
      .o_keep      (o_keep)
  );

endmodule
