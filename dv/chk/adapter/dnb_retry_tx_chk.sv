// dnb_retry_tx_chk: assertions for dnb_retry_tx, bound from dnb_retry_bind.
//
// Checks: valid/ready hold on in (the packer's side of the contract) and on out; the retry
//   buffer is never written at an entry that holds an unacknowledged flit, never written while
//   a replay reads it, and never read and written in one cycle; occupancy within 0 ..
//   RETRY_DEPTH and in.ready low for a DATA flit when full; a CTRL or IDLE flit is taken in the
//   normal state whenever stage 1 is free for it, full buffer or not; outside ACTIVE no flit
//   enters stage 1, the replay timer does not count, no replay starts by the timer and the
//   replay count does not change; a retrain's replay leaves the count at 0; the partner's ack
//   and nak sequence numbers never
//   name a flit not yet sent; the replay start and read pointer stay inside the buffered
//   flits; Raw format keeps the retry state idle; ack and nak never sent by the same flit; a
//   replayed flit never counts as carrying the ack; the hold after a retrain or an L1 exit
//   lets no flit but the replay-start CTRL flit in and lasts at most 4,095 cycles in
//   ACTIVE (Raw: ended by a retrain request); the replay timer fires only at a nonzero
//   REPLAY_TIMEOUT and after at least max(REPLAY_TIMEOUT, ACK_TIMEOUT + ACK_RTT) cycles
//   without ack progress (with the controls steady). No-overwrite rule against a shadow of the
//   buffer kept here: per entry the sequence number written, released by the partner's acks
//   and naks inside this checker's own window; a write never hits an unreleased entry, and a
//   replay read names an entry holding that sequence number. Covers: nak and ack during a
//   replay, buffer full.
// Latency and handshakes: none; input-only module. Sequence differences are modulo 256.
module dnb_retry_tx_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG      = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter  int unsigned           ACK_RTT  = 256,
    localparam int unsigned           SeqBits  = dnb_cfg_pkg::SEQ_BITS,
    localparam int unsigned           FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG)
) (
    // Clock, reset and link reset of the checked transmitter
    input logic                clk_i,
    input logic                rst_ni,
    input logic                link_reset_i,
    input logic                crc_fmt,
    // Packer side and output side handshakes
    input logic                in_valid,
    input logic                in_ready,
    input logic [FlitBits-1:0] in_flit,
    input logic                out_valid,
    input logic                out_ready,
    input logic [FlitBits-1:0] out_flit,
    // Sequence state
    input logic [ SeqBits-1:0] next_seq_q,
    input logic [ SeqBits-1:0] ack_ptr_q,
    input logic [ SeqBits-1:0] rp_seq_q,
    input logic [ SeqBits-1:0] rd_ptr_q,
    input logic [ SeqBits-1:0] used,
    input logic                rd_active,
    // Retry buffer accesses
    input logic                buf_we,
    input logic                rd_issue,
    // Partner's acks and the local ack state sent
    input logic                rx_ack_valid,
    input logic [ SeqBits-1:0] rx_ack_seq,
    input logic                rx_nak_valid,
    input logic [ SeqBits-1:0] rx_nak_seq,
    input logic                ack_sent,
    input logic                nak_sent,
    // Retry state frozen outside ACTIVE
    input logic                link_active_i,
    input logic                replay_all_i,
    input logic                gen_load,
    input logic                src_new_ok,
    input logic                in_ctrl_idle,
    input logic                timer_fire,
    input logic [        15:0] timer_q,
    input logic [        15:0] replay_timeout_i,
    input logic [        15:0] ack_timeout_i,
    input logic [         3:0] rp_cnt_q,
    input logic                hold_q,
    input logic                rp_ctrl_load,      // the replay-start CTRL flit enters stage 1
    input logic                escalate_o,
    input logic                rp_load            // a replayed flit enters stage 1
);

  localparam int unsigned Depth = CFG.RETRY_DEPTH;
  localparam int unsigned HalfSeq = 1 << (SeqBits - 1);
  localparam int unsigned IdxBits = $clog2(Depth);

  logic active;
  logic [SeqBits-1:0] ack_ahead;
  logic [SeqBits-1:0] ack_behind;
  logic [SeqBits-1:0] nak_ahead;
  logic [SeqBits-1:0] nak_behind;

  assign active     = rst_ni && !link_reset_i;
  assign ack_ahead  = rx_ack_seq - ack_ptr_q;
  assign ack_behind = ack_ptr_q - rx_ack_seq;
  assign nak_ahead  = rx_nak_seq - ack_ptr_q;
  assign nak_behind = ack_ptr_q - rx_nak_seq;

  // Handshakes ---------------------------------------------------------------------------------
  a_in_hold :
  assert property (@(posedge clk_i) disable iff (!active)
    in_valid && !in_ready |=> in_valid && $stable(
      in_flit
  ))
  else $error("dnb_retry_tx: the packer dropped or changed a flit while in.ready was low");

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!active)
    out_valid && !out_ready |=> out_valid && $stable(
      out_flit
  ))
  else $error("dnb_retry_tx: out dropped or changed a flit while out.ready was low");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_ready, out_valid, buf_we, rd_issue}
  ))
  else $error("dnb_retry_tx: in.ready, out.valid or a buffer control is unknown");

  // Retry buffer -------------------------------------------------------------------------------
  // The entry of next_seq holds flit next_seq - RETRY_DEPTH, which must be acknowledged.
  a_no_overwrite_unacked :
  assert property (@(posedge clk_i) disable iff (!active) buf_we |-> (32'(used) < Depth))
  else $error("dnb_retry_tx: write over an unacknowledged flit (%0d unacknowledged)", used);

  a_no_write_in_replay :
  assert property (@(posedge clk_i) disable iff (!active) rd_active |-> !buf_we)
  else $error("dnb_retry_tx: new flit written into the buffer during a replay");

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!active) !(buf_we && rd_issue))
  else $error("dnb_retry_tx: read and write of the one-port retry buffer in one cycle");

  // Occupancy ----------------------------------------------------------------------------------
  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!active) 32'(used) <= Depth)
  else $error("dnb_retry_tx: %0d unacknowledged flits, RETRY_DEPTH is %0d", used, Depth);

  a_full_stalls :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && (32'(used) == Depth) && !in_ctrl_idle |-> !in_ready)
  else $error("dnb_retry_tx: in.ready high for a DATA flit with the retry buffer full");
  a_ctrl_not_held_by_full :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && link_active_i && !hold_q && in_valid && in_ctrl_idle && src_new_ok |-> in_ready)
  else $error("dnb_retry_tx: a CTRL or IDLE flit was held although stage 1 was free for it");
  // Frozen outside ACTIVE ----------------------------------------------------------------------
  a_no_flit_inactive :
  assert property (@(posedge clk_i) disable iff (!active) !link_active_i |-> !gen_load)
  else $error("dnb_retry_tx: a flit entered stage 1 while the link was not ACTIVE");
  a_no_timer_inactive :
  assert property (@(posedge clk_i) disable iff (!active)
    !link_active_i |-> !timer_fire ##1 (timer_q <= $past(
      timer_q
  )))
  else $error("dnb_retry_tx: the replay timer ran while the link was not ACTIVE");
  // Replay timer floor --------------------------------------------------------------------------
  // Expected period from the controls, recomputed here; the controls must have been steady for
  // the two cycles the design takes to register its period.
  logic [16:0] exp_floor;
  logic [15:0] exp_period;
  logic [15:0] rt_q1;
  logic [15:0] rt_q2;
  logic [15:0] ato_q1;
  logic [15:0] ato_q2;

  assign exp_floor = 17'(ack_timeout_i) + 17'(ACK_RTT);
  assign exp_period = (exp_floor > 17'(replay_timeout_i)) ?
      ((exp_floor > 17'hFFFF) ? 16'hFFFF : exp_floor[15:0]) : replay_timeout_i;

  always_ff @(posedge clk_i) begin
    rt_q1  <= replay_timeout_i;
    rt_q2  <= rt_q1;
    ato_q1 <= ack_timeout_i;
    ato_q2 <= ato_q1;
  end

  a_timer_off_at_zero :
  assert property (@(posedge clk_i) disable iff (!active) replay_timeout_i == '0 |-> !timer_fire)
  else $error("dnb_retry_tx: the replay timer fired at REPLAY_TIMEOUT 0");
  a_timer_floor :
  assert property (@(posedge clk_i) disable iff (!active)
    timer_fire && (rt_q1 == replay_timeout_i) && (rt_q2 == replay_timeout_i) &&
        (ato_q1 == ack_timeout_i) && (ato_q2 == ack_timeout_i) |-> timer_q >= exp_period)
  else
    $error(
        "dnb_retry_tx: the replay timer fired after %0d cycles, below its period %0d",
        timer_q,
        exp_period
    );
  a_no_count_inactive :
  assert property (@(posedge clk_i) disable iff (!active)
    !link_active_i && !replay_all_i |=> rp_cnt_q == $past(
      rp_cnt_q
  ))
  else $error("dnb_retry_tx: the replay count changed while the link was not ACTIVE");
  a_count_zero_after_retrain :
  assert property (@(posedge clk_i) disable iff (!active) replay_all_i |=> rp_cnt_q == '0)
  else $error("dnb_retry_tx: the replay count was not 0 after a retrain's replay request");

  a_raw_idle :
  assert property (@(posedge clk_i) disable iff (!active)
    !crc_fmt |-> (used == '0) && !rd_issue && !rp_load && !buf_we)
  else $error("dnb_retry_tx: retry state active in Raw format");

  // Hold after a retrain or an L1 exit --------------------------------------------------------
  // No flit but the replay-start CTRL flit enters stage 1 while the hold lasts (no flit of the
  // packer, no ack, nak or credit CTRL flit, no replayed flit); the hold lasts at most 4,095
  // cycles in ACTIVE (Raw: then a retrain request within a cycle, and the link leaves ACTIVE
  // within a few more).
  logic [12:0] hold_cnt;

  always_ff @(posedge clk_i) begin
    if (!active || !hold_q) begin
      hold_cnt <= '0;
    end else if (link_active_i && (hold_cnt != '1)) begin
      hold_cnt <= hold_cnt + 1'b1;
    end
  end

  a_hold_no_data :
  assert property (@(posedge clk_i) disable iff (!active) hold_q && gen_load |-> rp_ctrl_load)
  else $error("dnb_retry_tx: a flit other than the replay start entered stage 1 during the hold");
  a_hold_bound :
  assert property (@(posedge clk_i) disable iff (!active) hold_cnt <= 13'd4103)
  else $error("dnb_retry_tx: the hold after a retrain lasted %0d cycles in ACTIVE", hold_cnt);
  a_raw_hold_escalates :
  assert property (@(posedge clk_i) disable iff (!active)
    !crc_fmt && hold_q && link_active_i && (hold_cnt == 13'd4094) |=> escalate_o || !hold_q)
  else $error("dnb_retry_tx: a Raw hold reached its limit without a retrain request");

  // Ack window ---------------------------------------------------------------------------------
  // An ack or nak names a flit already sent, or an older one (stale, behind the pointer).
  a_ack_in_window :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && rx_ack_valid |-> (ack_ahead <= used) || (32'(ack_behind) < HalfSeq))
  else $error("dnb_retry_tx: partner ack %0d beyond the newest flit sent", rx_ack_seq);

  a_nak_in_window :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && rx_nak_valid |-> (nak_ahead <= used) || (32'(nak_behind) < HalfSeq))
  else $error("dnb_retry_tx: partner nak %0d beyond the newest flit sent", rx_nak_seq);

  a_ack_nak_one :
  assert property (@(posedge clk_i) disable iff (!active) !(ack_sent && nak_sent))
  else $error("dnb_retry_tx: one flit marked as carrying both an ack and a nak");

  // Replay pointers ----------------------------------------------------------------------------
  // During a replay no flit is written, so every entry from next_seq - RETRY_DEPTH on is intact.
  a_replay_start_in_window :
  assert property (@(posedge clk_i) disable iff (!active)
    rd_active |-> (32'(SeqBits'(next_seq_q - rp_seq_q)) <= Depth))
  else $error("dnb_retry_tx: replay start %0d outside the buffered flits", rp_seq_q);

  a_read_in_window :
  assert property (@(posedge clk_i) disable iff (!active)
    rd_issue |-> (next_seq_q != rd_ptr_q) && (32'(SeqBits'(next_seq_q - rd_ptr_q)) <= Depth))
  else $error("dnb_retry_tx: replay read of %0d outside the buffered flits", rd_ptr_q);

  a_replay_carries_no_ack :
  assert property (@(posedge clk_i) disable iff (!active) rp_load |-> !ack_sent)
  else $error("dnb_retry_tx: a replayed flit was counted as carrying the ack");

  // Shadow of the retry buffer -----------------------------------------------------------------
  // Kept from the buffer writes and the partner's acks alone: sh_next counts the writes, sh_ack
  // is the last sequence number released (an ack or nak inside sh_ack .. newest written).
  logic [  Depth-1:0]              sh_written;
  logic [  Depth-1:0][SeqBits-1:0] sh_seq;
  logic [  Depth-1:0]              sh_unreleased;
  logic [SeqBits-1:0]              sh_next;
  logic [SeqBits-1:0]              sh_ack;
  logic [SeqBits-1:0]              sh_newest_ofs;
  logic [IdxBits-1:0]              wr_idx;
  logic [IdxBits-1:0]              rd_idx;

  assign sh_newest_ofs = sh_next - sh_ack - SeqBits'(1);
  assign wr_idx        = next_seq_q[IdxBits-1:0];
  assign rd_idx        = rd_ptr_q[IdxBits-1:0];

  for (genvar i = 0; i < Depth; i++) begin : g_shadow
    logic [SeqBits-1:0] ofs;
    assign ofs = sh_seq[i] - sh_ack;
    assign sh_unreleased[i] = sh_written[i] && (ofs != '0) && ((ofs - SeqBits'(1)) < sh_newest_ofs);
  end

  always_ff @(posedge clk_i) begin
    if (!active) begin
      sh_written <= '0;
      sh_next    <= '0;
      sh_ack     <= '1;
    end else begin
      if (crc_fmt && rx_nak_valid &&
          (SeqBits'(rx_nak_seq - sh_ack) <= SeqBits'(sh_next - sh_ack - SeqBits'(1)))) begin
        sh_ack <= rx_nak_seq;
      end else if (crc_fmt && rx_ack_valid &&
          (SeqBits'(rx_ack_seq - sh_ack) <= SeqBits'(sh_next - sh_ack - SeqBits'(1)))) begin
        sh_ack <= rx_ack_seq;
      end
      if (buf_we) begin
        sh_written[wr_idx] <= 1'b1;
        sh_seq[wr_idx]     <= sh_next;
        sh_next            <= sh_next + SeqBits'(1);
      end
    end
  end

  a_shadow_seq :
  assert property (@(posedge clk_i) disable iff (!active) buf_we |-> (next_seq_q == sh_next))
  else $error("dnb_retry_tx: buffer write of %0d, shadow expects %0d", next_seq_q, sh_next);

  a_shadow_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!active) buf_we |-> !sh_unreleased[wr_idx])
  else
    $error(
        "dnb_retry_tx: write over entry %0d holding unacknowledged flit %0d", wr_idx, sh_seq[wr_idx]
    );

  // Cover points of the test plan (sequences the covergroups do not see): the partner's nak
  // and ack arriving while a replay reads the buffer, and the buffer full of unacknowledged
  // flits.
  c_nak_in_replay :
  cover property (@(posedge clk_i) disable iff (!active) rd_active && rx_nak_valid);
  c_ack_in_replay :
  cover property (@(posedge clk_i) disable iff (!active) rd_active && rx_ack_valid);
  c_buffer_full :
  cover property (@(posedge clk_i) disable iff (!active) 32'(used) == Depth);

  a_shadow_read :
  assert property (@(posedge clk_i) disable iff (!active)
    rd_issue |-> sh_written[rd_idx] && (sh_seq[rd_idx] == rd_ptr_q))
  else $error("dnb_retry_tx: replay read of %0d from an entry that does not hold it", rd_ptr_q);

endmodule
