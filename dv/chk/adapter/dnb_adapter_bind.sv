// dnb_adapter_bind: binds the checkers of the adapter's packer, slot buffers, flit fill, unpacker,
// gearboxes, link state manager, CRC units and the adapter top into every instance of those
// units (the retry engine's checkers are bound from dnb_retry_bind).
//
// Function: simulation and lint only; not part of the synthesis file list. Internal signals
//   of a unit are connected by their names inside it, interface signals through the unit's
//   interface ports.
module dnb_adapter_bind;

  bind dnb_slot_buffer dnb_slot_buffer_chk #(
      .DEPTH     (DEPTH),
      .CW        (CW),
      .PW        (PW),
      .LEAD_SLOTS(LEAD_SLOTS),
      .LW        (LW)
  ) u_dnb_slot_buffer_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .item_valid_i     (item_valid_i),
      .item_hdr_i       (item_hdr_i),
      .item_lead_count_i(item_lead_count_i),
      .ready_o          (ready_o),
      .avail_o          (avail_o),
      .take_i           (take_i),
      .item_slots       (item_slots),
      .occ_q            (occ_q),
      .rd_q             (rd_q),
      .wr_q             (wr_q)
  );

  bind dnb_flit_packer dnb_flit_packer_chk #(
      .CFG(CFG)
  ) u_dnb_flit_packer_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_reset_i     (link_reset_i),
      .stop_i           (stop_i),
      .lay256           (lay256),
      .fs_eff           (fs_eff),
      .tx_valid         (fdi.tx_valid),
      .tx_ready         (fdi.tx_ready),
      .tx_hdr           (fdi.tx_hdr),
      .tx_data          (fdi.tx_data),
      .out_valid        (out.valid),
      .out_ready        (out.ready),
      .out_flit         (out.flit),
      .arb_grant        (arb_grant),
      .alloc_valid      (alloc_valid),
      .cnt              (cnt),
      .mine             (mine),
      .partial_timeout_i(partial_timeout_i),
      .arb_weight_i     (arb_weight_i),
      .occ              (occ),
      .build_dst        (build_dst)
  );

  bind dnb_flit_fill dnb_flit_fill_chk #(
      .CFG       (CFG),
      .NCL       (NCL),
      .FS        (FS),
      .CW        (CW),
      .FW        (FW),
      .FILL_SLOTS(FILL_SLOTS)
  ) u_dnb_flit_fill_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .item_valid_i     (item_valid_i),
      .item_hdr_i       (item_hdr_i),
      .item_lead_count_i(item_lead_count_i),
      .ready_o          (ready_o),
      .valid_q          (valid_q),
      .build_q          (build_q),
      .fill_q           (fill_q),
      .base             (base),
      .moving           (moving),
      .n                (n),
      .close            (close),
      .dst              (dst),
      .dst_go_i         (dst_go_i),
      .left             (left),
      .fill_next        (fill_next),
      .start_ok_o       (start_ok_o),
      .start_ctrl_i     (start_ctrl_i),
      .start_idle_i     (start_idle_i),
      .start_data_i     (start_data_i),
      .occ_q            (occ_q),
      .rem              (rem),
      .hofs             (hofs),
      .head_slots       (head_slots),
      .move_cnt_o       (move_cnt_o),
      .move_mine_o      (move_mine_o),
      .kind_q           (kind_q),
      .type_q           (type_q)
  );

  bind dnb_flit_unpacker dnb_flit_unpacker_chk #(
      .CFG(CFG)
  ) u_dnb_flit_unpacker_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_reset_i(link_reset_i),
      .s1_valid_q  (s1_valid_q),
      .dec_valid   (dec.valid),
      .take        (take),
      .take_data   (take_data),
      .s1_cnt_q    (s1_cnt_q),
      .rx_count    (rx_count_q),
      .cred_partner(cred_q),
      .ack_q       (ack_q),
      .nak_q       (nak_q)
  );

  bind dnb_tx_gearbox dnb_tx_gearbox_chk #(
      .RDI_BITS(RDI_BITS),
      .FW      (FW),
      .WG      (WG),
      .CG      (CG),
      .RG      (RG),
      .SW      (SW)
  ) u_dnb_tx_gearbox_chk (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush_i),
      .tx_valid(rdi.tx_valid),
      .tx_ready(rdi.tx_ready),
      .tx_data (rdi.tx_data),
      .fill_q  (fill_q),
      .accept  (accept),
      .in_valid(in.valid),
      .in_ready(in.ready),
      .is_rs   (is_rs),
      .discard (discard),
      .gap_q   (gap_q),
      .close   (close),
      .emit    (emit),
      .pds_pos (pds_pos),
      .comb    (comb)
  );

  bind dnb_rx_gearbox dnb_rx_gearbox_chk u_dnb_rx_gearbox_chk (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .flush_i  (flush_i),
      .bypass   (bypass),
      .overrun  (overrun),
      .out_valid(out.valid),
      .frame_err(frame_err),
      .ring_cut (ring_cut),
      .ring_take(ring_take),
      .aligned_q(aligned_q),
      .lost_q   (lost_q)
  );

  bind dnb_lsm dnb_lsm_chk #(
      .CFG      (CFG),
      .RAW_DRAIN(RAW_DRAIN_CYCLES)
  ) u_dnb_lsm_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .state_q       (state_q),
      .pm_q          (pm_q),
      .pm_d          (pm_d),
      .partner_up_q  (partner_up_q),
      .retry_empty_i (retry_empty_i),
      .tx_idle_i     (tx_idle_i),
      .pm_msg_set    (pend_set[TXM_PM_REQ] || pend_set[TXM_PM_ACK]),
      .fmt_q         (fmt_q),
      .pm_nak_set    (pend_set[TXM_PM_NAK]),
      .timeout_i     (timeout_i),
      .pm_deny_i     (pm_deny_i),
      .state_req     (rdi.state_req),
      .link_up_o     (link_up_o),
      .stop_o        (stop_o),
      .tx_reset_o    (tx_reset_o),
      .retrain_start (retrain_start),
      .raw_loss_q    (raw_loss_q),
      .state_d       (state_d),
      .prot_reset_i  (prot_reset_i),
      .linkerror_set (pend_set[TXM_LINKERROR]),
      .partner_pool_o(partner_pool_o),
      .sb_tx_valid   (sb_tx.valid),
      .sb_tx_ready   (sb_tx.ready),
      .sb_tx_msg     (sb_tx.msg)
  );

  bind dnb_adapter dnb_adapter_chk u_dnb_adapter_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .link_up     (link_up),
      .cred_partner(fdi_int.cred_partner),
      .partner_pool(partner_pool_o),
      .rx_any      ({fdi.rx_count[2] != '0, fdi.rx_count[1] != '0, fdi.rx_count[0] != '0}),
      .fmt         (fmt),
      .fmt_quiet   (link_reset && tx_reset && gb_flush)
  );

  bind dnb_crc_gen dnb_crc_gen_chk #(
      .FlitBits(FlitBits)
  ) u_dnb_crc_gen_chk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_valid  (in.valid),
      .in_ready  (in.ready),
      .out_valid (out.valid),
      .out_ready (out.ready),
      .out_flit  (out.flit),
      .s1_valid_q(s1_valid_q),
      .s1_move   (s1_move),
      .s1_fmt_q  (s1_fmt_q),
      .s1_flit_q (s1_flit_q),
      .out_free  (out_free),
      .seq_en_i  (seq_en_i),
      .term16    (term16)
  );

  bind dnb_crc_check dnb_crc_check_chk u_dnb_crc_check_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid     (in.valid),
      .out_valid    (out.valid),
      .out_fmt      (out.fmt),
      .out_bad      (out.bad),
      .out_frame_bad(out.frame_bad),
      .out_syndrome (out.syndrome)
  );

endmodule
