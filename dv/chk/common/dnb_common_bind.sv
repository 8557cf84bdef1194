// dnb_common_bind: binds each common cell's checker into every instance of that cell.
//
// Function: simulation only; not part of the synthesis file list. Internal signals of a cell
//   are connected by their names inside the cell.
module dnb_common_bind;

  bind dnb_reset_sync dnb_reset_sync_chk #(
      .STAGES(STAGES)
  ) u_dnb_reset_sync_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  bind dnb_reset_handshake dnb_reset_handshake_chk u_dnb_reset_handshake_chk (
      .a_clk_i   (a_clk_i),
      .a_rst_ni  (a_rst_ni),
      .a_rst_no  (a_rst_no),
      .a_ann_q   (a_ann_q),
      .a_sees_mir(a_sees_mir),
      .b_clk_i   (b_clk_i),
      .b_rst_ni  (b_rst_ni),
      .b_rst_no  (b_rst_no),
      .b_ann_q   (b_ann_q),
      .b_sees_mir(b_sees_mir)
  );

  bind dnb_pulse_sync dnb_pulse_sync_chk u_dnb_pulse_sync_chk (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_pulse_i(src_pulse_i),
      .src_busy_o (src_busy_o),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_pulse_o(dst_pulse_o)
  );

  bind dnb_req_rsp_sync dnb_req_rsp_sync_chk #(
      .REQ_WIDTH(REQ_WIDTH),
      .RSP_WIDTH(RSP_WIDTH),
      .STAGES   (STAGES)
  ) u_dnb_req_rsp_sync_chk (
      .src_clk_i      (src_clk_i),
      .src_rst_ni     (src_rst_ni),
      .src_valid_i    (src_valid_i),
      .src_ready_o    (src_ready_o),
      .src_req_i      (src_req_i),
      .src_rsp_valid_o(src_rsp_valid_o),
      .src_rsp_ready_i(src_rsp_ready_i),
      .src_rsp_o      (src_rsp_o),
      .src_rsp_abort_o(src_rsp_abort_o),
      .dst_clk_i      (dst_clk_i),
      .dst_rst_ni     (dst_rst_ni),
      .dst_valid_o    (dst_valid_o),
      .dst_ready_i    (dst_ready_i),
      .dst_req_o      (dst_req_o),
      .dst_rsp_valid_i(dst_rsp_valid_i)
  );

  bind dnb_handshake_sync dnb_handshake_sync_chk #(
      .WIDTH(WIDTH)
  ) u_dnb_handshake_sync_chk (
      .src_clk_i  (src_clk_i),
      .src_rst_ni (src_rst_ni),
      .src_valid_i(src_valid_i),
      .src_ready_o(src_ready_o),
      .src_data_i (src_data_i),
      .dst_clk_i  (dst_clk_i),
      .dst_rst_ni (dst_rst_ni),
      .dst_valid_o(dst_valid_o),
      .dst_ready_i(dst_ready_i),
      .dst_data_o (dst_data_o)
  );

  bind dnb_async_fifo dnb_async_fifo_chk #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dnb_async_fifo_chk (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_ni (wr_rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready_o),
      .wr_data_i (wr_data_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_ni (rd_rst_ni),
      .rd_valid_o(rd_valid_o),
      .rd_ready_i(rd_ready_i),
      .rd_data_o (rd_data_o),
      .wr_clear  (wr_clear),
      .rd_clear  (rd_clear),
      .wr_bin_q  (wr_bin_q),
      .rd_bin_q   (rd_bin_q),
      .stage_count(stage_count),
      .inflight_q (inflight_q)
  );

  bind dnb_sync_fifo dnb_sync_fifo_chk #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .FALL_THROUGH(FALL_THROUGH)
  ) u_dnb_sync_fifo_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o),
      .store      (store),
      .unload     (unload)
  );

  bind dnb_reg_slice dnb_reg_slice_chk #(
      .WIDTH(WIDTH)
  ) u_dnb_reg_slice_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o)
  );

  bind dnb_skid_buffer dnb_skid_buffer_chk #(
      .WIDTH(WIDTH)
  ) u_dnb_skid_buffer_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .in_data_i   (in_data_i),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_data_o  (out_data_o),
      .skid_valid_q(skid_valid_q)
  );

  bind dnb_wrr_arbiter dnb_wrr_arbiter_chk #(
      .N          (N),
      .WEIGHT_BITS(WEIGHT_BITS)
  ) u_dnb_wrr_arbiter_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .advance_i  (advance_i),
      .grant_o    (grant_o),
      .grant_idx_o(grant_idx_o)
  );

  bind dnb_credit_counter dnb_credit_counter_chk #(
      .POOL       (POOL),
      .COUNT_BITS (COUNT_BITS),
      .TAKE_BITS  (TAKE_BITS),
      .RETURN_BITS(RETURN_BITS)
  ) u_dnb_credit_counter_chk (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .take_i (take_i),
      .give_i (give_i),
      .avail_o(avail_o),
      .full_o (full_o)
  );

  bind dnb_replica_reg dnb_replica_reg_chk #(
      .WIDTH    (WIDTH),
      .COPIES   (COPIES),
      .RESET_VAL(RESET_VAL)
  ) u_dnb_replica_reg_chk (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (d_i),
      .q_o   (q_o)
  );

endmodule
