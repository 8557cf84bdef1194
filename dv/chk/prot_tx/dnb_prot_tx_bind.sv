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
      .clk_l_i    (clk_l_i),
      .rst_l_ni   (rst_l_ni),
      .link_up    (link_up),
      .load       (load),
      .fifo_hdr   (fifo_hdr),
      .take       (take),
      .avail      (avail),
      .give_q     (give_q),
      .out_valid_q(out_valid_q)
  );

  bind dnb_prot_ram_fifo dnb_prot_ram_fifo_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dnb_prot_ram_fifo_chk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (in_valid_i),
      .in_ready_o    (in_ready_o),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_data_o    (out_data_o),
      .inflight_q    (inflight_q),
      .stage_in_ready(stage_in_ready),
      .ram_count_q   (ram_count_q)
  );

endmodule
