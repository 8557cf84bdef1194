// dnb_prot_tx_bind: binds the protocol TX bridge's checkers into every instance of its modules.
//
// Function: simulation only; not part of the synthesis file list. Internal signals are
//   connected by their names inside the checked module.
module dnb_prot_tx_bind;

  bind dnb_prot_tx dnb_prot_tx_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tx_chk (
      .clk_l_i       (clk_l_i),
      .rst_l_ni      (rst_l_ni),
      .link_up       (fdi.link_up),
      .tx_valid      (fdi.tx_valid),
      .tx_ready      (fdi.tx_ready),
      .tx_hdr        (fdi.tx_hdr),
      .tx_data       (fdi.tx_data),
      .tx_lead_count (fdi.tx_lead_count),
      .tx_lead       (fdi.tx_lead),
      .clk_a_i       (clk_a_i),
      .rst_a_ni      (rst_a_ni),
      .aw_ready      (s_axi.aw_ready),
      .w_ready       (s_axi.w_ready),
      .ar_ready      (s_axi.ar_ready),
      .b_ready       (m_axi.b_ready),
      .r_ready       (m_axi.r_ready),
      .t_ready       (s_axis.t_ready),
      .wr_alloc_valid(trk.wr_alloc_valid),
      .wr_alloc_id   (trk.wr_alloc_id),
      .rd_alloc_valid(trk.rd_alloc_valid),
      .rd_alloc_id   (trk.rd_alloc_id)
  );

  bind dnb_prot_tx_gate dnb_prot_tx_gate_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tx_gate_chk (
      .clk_l_i        (clk_l_i),
      .rst_l_ni       (rst_l_ni),
      .link_up        (link_up),
      .load           (load),
      .fifo_hdr       (fifo_hdr),
      .fifo_lead_count(fifo_lead_count),
      .take           (take),
      .avail          (avail),
      .give_q         (give_q),
      .out_valid_q    (out_valid_q),
      .load_b         (load_b),
      .r_ok_rsp       (r_ok[dnb_pkg::CL_RSP]),
      .out_free_rsp   (out_free[dnb_pkg::CL_RSP]),
      .b_valid        (b_valid)
  );

  bind dnb_prot_ram_fifo dnb_prot_ram_fifo_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dnb_prot_ram_fifo_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_data_o  (out_data_o),
      .hold_valid_q(hold_valid_q),
      .rd_valid_q  (rd_valid_q),
      .direct      (direct),
      .rd_en       (rd_en),
      .ram_count_q (ram_count_q)
  );

  bind dnb_prot_tx_axi dnb_prot_tx_axi_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tx_axi_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .item_valid_o     (item_valid_o),
      .item_ready_i     (item_ready_i),
      .item_hdr_o       (item_hdr_o),
      .item_data_o      (item_data_o),
      .item_lead_count_o(item_lead_count_o),
      .item_lead_o      (item_lead_o),
      .aw_alloc         (aw_alloc),
      .ar_alloc         (ar_alloc),
      .awh_in_ready     (awh_in_ready),
      .arh_in_ready     (arh_in_ready),
      .info_in_ready    (info_in_ready),
      .info_count       (info_count),
      .bursts_q         (bursts_q),
      .dead_q           (dead_q),
      .awh_count        (awh_count),
      .arh_count        (arh_count),
      .awh_dead_q       (awh_dead_q),
      .arh_dead_q       (arh_dead_q),
      .owed_q           (owed_q),
      .awh_valid        (awh_valid),
      .awh_dead         (awh_dead),
      .arh_dead         (arh_dead),
      .hold_q           (hold_q),
      .out_in_valid     (out_in_valid),
      .sel_w            (sel_w),
      .sel_aw           (sel_aw),
      .sel_ar           (sel_ar),
      .sel_lead_aw      (sel_lead_aw),
      .wf_valid         (wf_valid),
      .wf_first         (wf.first),
      .wf_partial       (wf.partial)
  );

  bind dnb_prot_tx_rsp dnb_prot_tx_rsp_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tx_rsp_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_up_i        (link_up_i),
      .item_valid_o     (item_valid_o),
      .item_ready_i     (item_ready_i),
      .item_hdr_o       (item_hdr_o),
      .item_data_o      (item_data_o),
      .item_lead_count_o(item_lead_count_o),
      .item_lead_o      (item_lead_o),
      .b_item_valid_o   (b_item_valid_o),
      .b_item_ready_i   (b_item_ready_i),
      .b_item           ({b_item_tag_o, b_item_resp_o}),
      .b_dead           (b_dead),
      .b_hold_q         (b_hold_q),
      .wr_owed_q        (wr_owed_q),
      .wr_stale_q       (wr_stale_q),
      .rd_owed_q        (rd_owed_q),
      .rd_stale_q       (rd_stale_q),
      .b_done           (b_done),
      .r_done           (r_done),
      .b_tag            (b_q.tag),
      .d_tag            (d_tag),
      .msg_drop         (msg_drop),
      .hold_q           (hold_q),
      .busy_q           (busy_q),
      .rem_q            (rem_q)
  );

  bind dnb_prot_tx_stream dnb_prot_tx_stream_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tx_stream_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .live_i           (live_i),
      .item_valid_o     (item_valid_o),
      .item_ready_i     (item_ready_i),
      .item_hdr_o       (item_hdr_o),
      .item_data_o      (item_data_o),
      .item_lead_count_o(item_lead_count_o),
      .item_lead_o      (item_lead_o),
      .busy_q           (busy_q),
      .rem_q            (rem_q),
      .open_q           (open_q),
      .cut_q            (cut_q),
      .desc_take        (desc_take),
      .sel_dead         (sel_dead),
      .hold_q           (hold_q),
      .d_dest           (d_dest)
  );

  bind dnb_prot_tx_group dnb_prot_tx_group_chk #(
      .DATA_BITS(DATA_BITS),
      .DESC_BITS(DescBits)
  ) u_dnb_prot_tx_group_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .desc_valid_o (desc_valid_o),
      .desc_ready_i (desc_ready_i),
      .desc_o       (desc_o),
      .data_valid_o (data_valid_o),
      .data_ready_i (data_ready_i),
      .data_o       (data_o),
      .open_q       (open_q),
      .sealed_q     (sealed_q),
      .cnt_q        (cnt_q),
      .join_grp     (join_grp),
      .push         (push),
      .desc_in_ready(desc_in_ready)
  );

endmodule
