// dnb_retry_rx_chk: assertions for dnb_retry_rx, bound from dnb_retry_bind.
//
// Checks: a decision in exactly the cycle of each checked flit; a flit that failed its CRC
//   (with the sequence term of the expected number) is never delivered, nor one the RX
//   gearbox marked unless it is a replay-start CTRL flit; a rejected flit is
//   never delivered and, in a CRC format, leaves the receiver in the error state (so it is
//   never acknowledged); no DATA flit is delivered in the error state; the last good sequence
//   number (the ack sent) moves forward by at most one per cycle and only with a delivered
//   DATA flit; nak_due only in the error state and never while the link is not ACTIVE, and
//   raised by a bad CTRL or IDLE flit or a marked flit received in the error state ACK_RTT or
//   more cycles after the last nak was raised, and
//   again within max(REPLAY_TIMEOUT/2, ACK_RTT) + 2 cycles in ACTIVE without one at every
//   REPLAY_TIMEOUT (0 included), so the error state always has a way out; the
//   ack and nak timers hold outside ACTIVE; a duplicate is never more than RETRY_DEPTH before
//   the expected sequence number; Raw format delivers every flit that is not rejected; the
//   received-flit count pulses for each flit received good and never for a bad one.
// Latency and handshakes: none; input-only module. Sequence differences are modulo 256.
module dnb_retry_rx_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    parameter  int unsigned           ACK_RTT = 256,
    localparam int unsigned           SeqBits = dnb_cfg_pkg::SEQ_BITS
) (
    // Clock, reset and link reset of the checked receiver
    input logic               clk_i,
    input logic               rst_ni,
    input logic               link_reset_i,
    input logic               crc_fmt,
    // Checked flit and the decision
    input logic               chk_valid,
    input logic               bad,               // failed the CRC check (syndrome)
    input logic               frame_bad,
    input logic               rs_flit,           // decodes as a replay-start CTRL flit
    input logic               rejected,
    input logic               is_data,
    input logic               dec_valid,
    input logic               dec_deliver,
    input logic               deliver_data,
    input logic               drop_dup,
    // Receive state
    input logic               in_error,
    input logic               link_active_i,
    input logic [       15:0] nak_timer_q,
    input logic [       15:0] ack_timer_q,
    input logic               nak_due,
    input logic               flit_rx_o,
    input logic [       15:0] replay_timeout_i,
    input logic [SeqBits-1:0] last_good_q,
    input logic [SeqBits-1:0] seq_diff
);

  localparam int unsigned Depth = CFG.RETRY_DEPTH;

  logic active;

  assign active = rst_ni && !link_reset_i;

  a_dec_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid == chk_valid)
  else $error("dnb_retry_rx: dec.valid not in the cycle of the checked flit");

  a_bad_never_delivered :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && chk_valid && bad |-> !dec_deliver)
  else $error("dnb_retry_rx: a flit that failed its CRC was delivered");
  a_marked_not_delivered :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && chk_valid && frame_bad && !rs_flit |-> !dec_deliver)
  else $error("dnb_retry_rx: a flit marked by the RX gearbox was delivered");
  a_reject_not_delivered :
  assert property (@(posedge clk_i) disable iff (!active) chk_valid && rejected |-> !dec_deliver)
  else $error("dnb_retry_rx: a rejected flit was delivered");
  a_reject_not_acked :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && chk_valid && rejected |=> in_error)
  else $error("dnb_retry_rx: a rejected flit did not leave the receiver in its error state");
  a_nak_not_inactive :
  assert property (@(posedge clk_i) disable iff (!active) !link_active_i |=> !nak_due)
  else $error("dnb_retry_rx: nak_due while the link is not ACTIVE");
  a_timers_hold_inactive :
  assert property (@(posedge clk_i) disable iff (!active) !link_active_i && $past(
      !link_active_i
  ) && $past(
      active
  ) |-> (nak_timer_q <= $past(
      nak_timer_q
  )) && (ack_timer_q <= $past(
      ack_timer_q
  )))
  else $error("dnb_retry_rx: an ack or nak timer counted while the link was not ACTIVE");

  a_error_drops_data :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && in_error && chk_valid && is_data |-> !dec_deliver)
  else $error("dnb_retry_rx: a DATA flit was delivered while waiting for the replay start");

  a_raw_delivers :
  assert property (@(posedge clk_i) disable iff (!active)
    !crc_fmt && chk_valid && !rejected |-> dec_deliver)
  else $error("dnb_retry_rx: a Raw flit was not delivered");

  a_last_good_step :
  assert property (@(posedge clk_i) disable iff (!active) ##1 (last_good_q == $past(
      last_good_q
  )) || ((last_good_q == SeqBits'($past(
      last_good_q
  ) + 1)) && $past(
      deliver_data
  )))
  else $error("dnb_retry_rx: the last good sequence number moved without an in-order flit");

  a_error_bad_naks :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && link_active_i && in_error && (nak_timer_q >= 16'(ACK_RTT)) && chk_valid &&
        ((bad && !is_data) || (frame_bad && !rs_flit)) |=> nak_due)
  else $error("dnb_retry_rx: a bad flit in the error state raised no nak");

  // Nak repeat bound: cycles in ACTIVE in the error state without nak_due, against the repeat
  // period recomputed here (the larger of this cycle's and the last cycle's control value).
  logic [16:0] no_nak_cnt;
  logic [15:0] exp_nak_period;
  logic [15:0] exp_nak_period_q;
  logic [15:0] nak_bound;

  assign exp_nak_period = ((replay_timeout_i >> 1) > 16'(ACK_RTT)) ? (replay_timeout_i >> 1) :
      16'(ACK_RTT);
  assign nak_bound = (exp_nak_period > exp_nak_period_q) ? exp_nak_period : exp_nak_period_q;

  always_ff @(posedge clk_i) begin
    exp_nak_period_q <= exp_nak_period;
    if (!active || !crc_fmt || !in_error || nak_due) begin
      no_nak_cnt <= '0;
    end else if (link_active_i && (no_nak_cnt != '1)) begin
      no_nak_cnt <= no_nak_cnt + 1'b1;
    end
  end

  a_nak_repeat_bound :
  assert property (@(posedge clk_i) disable iff (!active) no_nak_cnt <= 17'(nak_bound) + 17'd2)
  else
    $error(
        "dnb_retry_rx: %0d cycles in the error state without a nak, repeat period %0d",
        no_nak_cnt,
        nak_bound
    );

  // Received good: the CRC check passed, and no mark of the RX gearbox unless a replay start.
  logic judged_bad;

  assign judged_bad = bad || (crc_fmt && frame_bad && !rs_flit);

  a_flit_rx_good :
  assert property (@(posedge clk_i) disable iff (!active)
    chk_valid && !judged_bad && !(crc_fmt && in_error && is_data) |=> flit_rx_o)
  else $error("dnb_retry_rx: a flit received good was not counted");
  a_flit_rx_not_bad :
  assert property (@(posedge clk_i) disable iff (!active) !chk_valid || judged_bad |=> !flit_rx_o)
  else $error("dnb_retry_rx: a bad flit or no flit was counted as received");

  a_nak_only_in_error :
  assert property (@(posedge clk_i) disable iff (!active) nak_due |-> in_error)
  else $error("dnb_retry_rx: nak_due outside the error state");

  a_duplicate_in_window :
  assert property (@(posedge clk_i) disable iff (!active) drop_dup |-> (32'(seq_diff) <= Depth))
  else
    $error(
        "dnb_retry_rx: duplicate %0d flits before the expected one, RETRY_DEPTH %0d",
        seq_diff,
        Depth
    );

endmodule
