// dnb_e2e_retry_mon: retry corner cases of the two dies, decoded from the RDI flit logs of
// dnb_e2e_flit_pkg alone (test bench only; no design signal), written from the formats
// section (flit headers, CTRL slot 0) and the retry engine rules of the adapter section.
//  - Transmit numbering per die: the die's DATA flits are numbered by the monitor (0 after a
//    link reset, set by each CTRL flit with replay start, +1 per DATA flit); the newest number
//    sent marks the end of a replay: the die is replaying while its next number is not the
//    newest + 1.
//  - Nak accepted during a replay (naks_in_replay_o[d]): die d receives a good CTRL flit with
//    a fresh nak n while it is replaying, sends no new DATA flit after it, and then sends a
//    replay start from n + 1: the nak restarted the replay. A nak is fresh when die 1-d sent it
//    after receiving every replay start die d had sent (an error found in or after the current
//    replay, not a repeat of the nak that started it: CTRL flits carry the nak while it is due).
//  - Ack-carrying flit corrupted (ack_corrupt_o[d]): a flit die d sent that carries an ack (a
//    CTRL flit with ack valid and no nak, or a 256-byte DATA or CTRL flit with ack_kind ACK)
//    arrives at die 1-d with a CRC error. The received flit is paired with the sent one by
//    the smallest Hamming distance (at most MAX_ERR_BITS) among the flits die d sent in the
//    last WINDOW_CYCLES cycles, so a corrupted header still finds its original.
//  - Unacknowledged flits (unacked_o[d]): DATA flits die d sent (newest number) beyond the last
//    ack or nak die d received in a good flit (a nak n acknowledges up to n), the value kept
//    only inside the window from the last acknowledged to the newest sent number.
// Timing: the logs are drained at each falling clock edge, after every monitor's rising-edge
// append; records of one cycle are taken transmit first.
module dnb_e2e_retry_mon #(
    parameter int unsigned WINDOW_CYCLES = 2000,  // oldest sent flit a received one pairs with
    parameter int unsigned MAX_ERR_BITS = 24  // most flipped bits of a paired corrupted flit
) (
    input logic clk_i,  // link clock
    // Counts per die, since time 0
    output longint unsigned naks_in_replay_o[2],
    output longint unsigned ack_corrupt_o[2],
    output longint unsigned replays_o[2],  // replay-start CTRL flits sent
    output longint unsigned naks_rx_o[2],  // good CTRL flits with a nak received
    output longint unsigned corrupt_o[2],  // flits sent by die d paired with a CRC error
    output longint unsigned unpaired_o[2],  // CRC errors at die 1-d with no original found
    output longint unsigned ack_sent_o[2],  // ack-carrying flits sent by die d
    output int unsigned unacked_o[2]  // DATA flits die d sent and not yet acknowledged to it
);
  import dnb_spec_consts_pkg::*;
  typedef dnb_e2e_flit_pkg::flit_rec_t rec_t;

  // Transmit numbering of die d.
  logic [7:0] tx_next[2];  // number of the next DATA flit die d sends
  logic [7:0] tx_newest[2];  // newest number die d sent
  logic [7:0] rx_acked[2];  // last number acknowledged to die d
  int unsigned tx_epoch[2];
  // The partner's replay starts die d has received, counted by the partner's count of the last
  // one received good (for the freshness of die d's naks).
  longint unsigned rs_rx[2];
  // A nak received during a replay, waiting for the restart.
  bit pend_nak[2];
  logic [7:0] pend_seq[2];
  // Flits die d sent, for pairing with what die 1-d received.
  rec_t sent_q[2][$];

  function automatic int unsigned slot0_bit(logic [1:0] fmt);
    return (fmt == SPEC_FMT_256) ? SPEC_H256_SLOT0_BIT : SPEC_H68_SLOT0_BIT;
  endfunction

  function automatic bit is_ctrl(rec_t f);
    return f.bytes[1:0] == SPEC_FK_CTRL;
  endfunction

  function automatic bit ctrl_bit(rec_t f, int unsigned b);
    return f.bytes[slot0_bit(f.fmt)+b];
  endfunction

  function automatic logic [7:0] ctrl_byte(rec_t f, int unsigned lsb);
    return f.bytes[slot0_bit(f.fmt)+lsb+:8];
  endfunction

  function automatic bit carries_ack(rec_t f);
    logic [1:0] kind = f.bytes[1:0];
    if (f.fmt == SPEC_FMT_RAW) return 1'b0;
    if (f.fmt == SPEC_FMT_256 && (kind == SPEC_FK_DATA || kind == SPEC_FK_CTRL) &&
        f.bytes[SPEC_H256_ACK_KIND_LSB+:2] == SPEC_ACK_ACK)
      return 1'b1;
    return kind == SPEC_FK_CTRL && ctrl_bit(
        f, SPEC_CTRL_ACK_BIT
    ) && !ctrl_bit(
        f, SPEC_CTRL_NAK_BIT
    );
  endfunction

  function automatic bit replaying(bit d);
    return tx_next[d] != 8'(tx_newest[d] + 8'd1);
  endfunction

  // A flit die d sent: numbering, replay starts, restart of a pending nak, fresh naks.
  function automatic void take_tx(bit d, rec_t f);
    logic [1:0] kind = f.bytes[1:0];
    if (f.epoch != tx_epoch[d]) begin
      tx_epoch[d]  = f.epoch;
      tx_next[d]   = 8'd0;
      tx_newest[d] = 8'hFF;
      rx_acked[d]  = 8'hFF;
      pend_nak[d]  = 1'b0;
    end
    if (f.fmt == SPEC_FMT_RAW) return;
    if (carries_ack(f)) ack_sent_o[d]++;
    if (kind == SPEC_FK_CTRL && ctrl_bit(f, SPEC_CTRL_NAK_BIT)) begin
      f.fresh_nak = (rs_rx[d] == replays_o[!d]);
    end
    if (kind == SPEC_FK_CTRL && ctrl_bit(f, SPEC_CTRL_REPLAY_BIT)) begin
      replays_o[d]++;
      f.replay_no = replays_o[d];
      tx_next[d]  = ctrl_byte(f, SPEC_CTRL_REPLAY_SEQ_LSB);
      if (pend_nak[d] && tx_next[d] == 8'(pend_seq[d] + 8'd1)) naks_in_replay_o[d]++;
      pend_nak[d] = 1'b0;
    end else if (kind == SPEC_FK_DATA) begin
      if (!replaying(d)) begin
        tx_newest[d] = tx_next[d];
        pend_nak[d]  = 1'b0;  // a new flit went: the nak, if taken, did not restart a replay
      end
      tx_next[d]++;
    end
    while (sent_q[d].size() > 0 && sent_q[d][0].cyc + 64'(WINDOW_CYCLES) < f.cyc) begin
      void'(sent_q[d].pop_front());
    end
    sent_q[d].push_back(f);
  endfunction

  // The last number a good flit acknowledges (ack or nak), if it carries one.
  function automatic bit ack_of(rec_t f, output logic [7:0] a);
    a = '0;
    if (is_ctrl(f) && (ctrl_bit(f, SPEC_CTRL_ACK_BIT) || ctrl_bit(f, SPEC_CTRL_NAK_BIT))) begin
      a = ctrl_byte(f, SPEC_CTRL_ACK_SEQ_LSB);
      return 1'b1;
    end
    if (f.fmt == SPEC_FMT_256 && f.bytes[1:0] == SPEC_FK_DATA &&
        f.bytes[SPEC_H256_ACK_KIND_LSB+:2] inside {SPEC_ACK_ACK, SPEC_ACK_NAK}) begin
      a = f.bytes[SPEC_H256_ACK_SEQ_LSB+:8];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A flit die d received (sent by die 1-d): pairing with the sent flit, corrupted flits,
  // acks, naks and replay starts of good flits.
  function automatic void take_rx(bit d, rec_t f);
    bit s = !d;
    int best = -1;
    int unsigned best_dist = MAX_ERR_BITS + 1;
    bit fresh = 1'b0;
    longint unsigned paired_replay_no = 0;
    logic [7:0] a;
    if (f.fmt == SPEC_FMT_RAW) return;
    // Pair with die s's sent flits: drop those too old to be in flight, then search.
    while (sent_q[s].size() > 0 && sent_q[s][0].cyc + 64'(WINDOW_CYCLES) < f.cyc) begin
      void'(sent_q[s].pop_front());
    end
    for (int i = 0; i < sent_q[s].size() && best_dist != 0; i++) begin
      int unsigned hd = $countones(sent_q[s][i].bytes ^ f.bytes);
      if (hd < best_dist) begin
        best_dist = hd;
        best = i;
      end
    end
    if (best >= 0) begin
      fresh = sent_q[s][best].fresh_nak;
      paired_replay_no = sent_q[s][best].replay_no;
    end
    if (f.crc_bad) begin
      if (best < 0) begin
        unpaired_o[s]++;
      end else begin
        corrupt_o[s]++;
        if (carries_ack(sent_q[s][best])) ack_corrupt_o[s]++;
      end
    end
    // Everything sent before the paired flit was lost or already paired.
    if (best >= 0) begin
      for (int i = 0; i <= best; i++) void'(sent_q[s].pop_front());
    end
    if (f.verdict != dnb_e2e_flit_pkg::FV_GOOD) return;
    // The partner's replay starts up to this one have arrived (a lost one is passed over).
    if (is_ctrl(f) && ctrl_bit(f, SPEC_CTRL_REPLAY_BIT) && best_dist == 0) begin
      rs_rx[d] = paired_replay_no;
    end
    if (is_ctrl(f) && ctrl_bit(f, SPEC_CTRL_NAK_BIT)) begin
      naks_rx_o[d]++;
      if (fresh && best_dist == 0 && replaying(d)) begin
        pend_nak[d] = 1'b1;
        pend_seq[d] = ctrl_byte(f, SPEC_CTRL_ACK_SEQ_LSB);
      end
    end
    if (ack_of(f, a) && 8'(a - rx_acked[d]) <= 8'(tx_newest[d] - rx_acked[d])) rx_acked[d] = a;
  endfunction

  initial begin
    for (int d = 0; d < 2; d++) begin
      naks_in_replay_o[d] = 0;
      ack_corrupt_o[d] = 0;
      replays_o[d] = 0;
      naks_rx_o[d] = 0;
      corrupt_o[d] = 0;
      unpaired_o[d] = 0;
      ack_sent_o[d] = 0;
      unacked_o[d] = 0;
      tx_next[d] = 8'd0;
      tx_newest[d] = 8'hFF;
      rx_acked[d] = 8'hFF;
      tx_epoch[d] = 0;
      pend_nak[d] = 1'b0;
      pend_seq[d] = 8'd0;
      rs_rx[d] = 0;
    end
    forever begin
      @(negedge clk_i);
      for (int d = 0; d < 2; d++) begin
        while (dnb_e2e_flit_pkg::tx_log[d].size() > 0) begin
          take_tx(1'(d), dnb_e2e_flit_pkg::tx_log[d].pop_front());
        end
      end
      for (int d = 0; d < 2; d++) begin
        while (dnb_e2e_flit_pkg::rx_log[d].size() > 0) begin
          take_rx(1'(d), dnb_e2e_flit_pkg::rx_log[d].pop_front());
        end
        unacked_o[d] = 32'(8'(tx_newest[d] - rx_acked[d]));
      end
    end
  end
endmodule
