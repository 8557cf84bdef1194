// dnb_retry_rx_chk: assertions for dnb_retry_rx, bound from dnb_retry_bind.
//
// Checks: a decision in exactly the cycle of each checked flit; a flit that failed its CRC is
//   never delivered; no DATA flit is delivered in the error state; the last good sequence
//   number (the ack sent) moves forward by at most one per cycle and only with a delivered
//   DATA flit; nak_due only in the error state; a duplicate is never more than RETRY_DEPTH
//   before the expected sequence number; Raw format delivers every flit.
// Latency and handshakes: none; input-only module. Sequence differences are modulo 256.
module dnb_retry_rx_chk #(
    parameter  dnb_cfg_pkg::dnb_cfg_t CFG     = dnb_cfg_pkg::DNB_CFG_BBDFE,
    localparam int unsigned           SeqBits = dnb_cfg_pkg::SEQ_BITS
) (
    // Clock, reset and link reset of the checked receiver
    input logic               clk_i,
    input logic               rst_ni,
    input logic               link_reset_i,
    input logic               crc_fmt,
    // Checked flit and the decision
    input logic               chk_valid,
    input logic               chk_bad,
    input logic               is_data,
    input logic               dec_valid,
    input logic               dec_deliver,
    input logic               deliver_data,
    input logic               drop_dup,
    // Receive state
    input logic               in_error,
    input logic               nak_due,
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
    crc_fmt && chk_valid && chk_bad |-> !dec_deliver)
  else $error("dnb_retry_rx: a flit that failed its CRC was delivered");

  a_error_drops_data :
  assert property (@(posedge clk_i) disable iff (!active)
    crc_fmt && in_error && chk_valid && is_data |-> !dec_deliver)
  else $error("dnb_retry_rx: a DATA flit was delivered while waiting for the replay start");

  a_raw_delivers :
  assert property (@(posedge clk_i) disable iff (!active) !crc_fmt && chk_valid |-> dec_deliver)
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
