// dnb_prot_trk_bind: binds the request tracker's checker into every instance of the tracker.
//
// Function: simulation only; not part of the synthesis file list. Internal signals are
//   connected by their names inside the checked module.
module dnb_prot_trk_bind;

  bind dnb_prot_tracker dnb_prot_tracker_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tracker_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wq_v_q       (wq_v_q),
      .wr_alloc     (wr_alloc),
      .wr_hit       (wr_hit),
      .wr_hit_tag   (wq_hit_tag_q),
      .wr_tag       (wr_tag),
      .wr_alloc_id  (wq_id_q),
      .wr_retire    (wr_retire),
      .wr_retire_tag(wr_retire_tag),
      .wr_done      (trk.wr_done),
      .drain_wr_take(drain_wr_take),
      .wr_id_q      (wr_id_q),
      .wr_cnt_q     (wr_cnt_q),
      .wr_total_q   (wr_total_q),
      .rq_v_q       (rq_v_q),
      .rd_alloc     (rd_alloc),
      .rd_hit       (rd_hit),
      .rd_hit_tag   (rq_hit_tag_q),
      .rd_tag       (rd_tag),
      .rd_alloc_id  (rq_id_q),
      .rd_step      (rd_step),
      .rd_step_tag  (rd_step_tag),
      .rd_beat      (trk.rd_beat),
      .drain_rd_take(drain_rd_take),
      .rd_id_q      (rd_id_q),
      .rd_cnt_q     (rd_cnt_q),
      .rd_total_q   (rd_total_q)
  );

  bind dnb_prot_tracker dnb_prot_tracker_pin_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tracker_pin_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_pop      (wr_alloc_new && !wr_x_have),
      .wr_pop_tag  (wr_tag),
      .wr_push     (wr_push),
      .wr_push_tag (wr_retire_tag),
      .wr_free_rd_q(wr_free_rd_q),
      .wr_free_wr_q(wr_free_wr_q),
      .wr_cnt_q    (wr_cnt_q),
      .rd_pop      (rd_alloc_new && !rd_excl),
      .rd_pop_tag  (rd_tag),
      .rd_push     (rd_push),
      .rd_push_tag (rd_step_tag),
      .rd_free_rd_q(rd_free_rd_q),
      .rd_free_wr_q(rd_free_wr_q),
      .rd_cnt_q    (rd_cnt_q),
      .x_v_q       (x_v_q),
      .x_owner_q   (x_owner_q),
      .rq_take     (rq_take),
      .rq_v_q      (rq_v_q),
      .rq_lock_q   (rq_lock_q),
      .rq_id_q     (rq_id_q),
      .rd_x_have   (rd_x_have),
      .rd_excl     (rd_excl),
      .rd_alloc    (rd_alloc),
      .rd_tag      (rd_tag)
  );

  bind dnb_prot_tracker dnb_prot_tracker_rec_chk #(
      .CFG(CFG)
  ) u_dnb_prot_tracker_rec_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_alloc     (rd_alloc),
      .rd_tag       (rd_tag),
      .rec_new      (rec_new),
      .alloc_beats  (alloc_beats),
      .rd_beat      (trk.rd_beat),
      .rd_beat_last (trk.rd_beat_last),
      .drain_rd_take(drain_rd_take),
      .drain_beats  (trk.rd_drain_beats),
      .rd_step_tag  (rd_step_tag),
      .rd_retire    (rd_retire),
      .ret_rec      (ret_rec),
      .head_rem_q   (head_rem_q),
      .head_last_q  (head_last_q),
      .rd_cnt_q     (rd_cnt_q),
      .rd_total_q   (rd_total_q)
  );

endmodule
