// dnb_retry_rx: receive side of the retry engine: expected sequence number, drop of bad,
// rejected and duplicate flits, ack and nak generation, wait for the replay start.
//
// Function: decides for each flit from the CRC checker whether the unpacker delivers it. A
//   flit is good with its syndrome equal to SEQ_TERM(r) for a DATA flit (r: arrival number of
//   the next DATA flit), zero otherwise, and without the RX gearbox's mark (a flit lost
//   before it), which a replay-start CTRL flit ignores. A good DATA flit for a
//   destination not enabled or with a reserved slot type is rejected (dec.reject): bad in the
//   CRC formats, dropped in Raw, never acknowledged. A good DATA flit with r equal to the
//   expected number e (256B: seq field too) is delivered, e and r advance; r before e is a
//   duplicate: dropped, r advances, an ack is due. A bad flit enters the error state: nak_due,
//   DATA flits dropped unchecked until a good replay-start CTRL flit sets r; nak_due again
//   every max(REPLAY_TIMEOUT/2, ACK_RTT_CYCLES) cycles there, and for a bad or marked flit
//   ACK_RTT_CYCLES or more after the last nak.
//   Good CTRL and IDLE flits are always delivered. ack_due after ACK_THRESHOLD flits or
//   ACK_TIMEOUT cycles. link_active_i low: timers hold, nak_due clear.
// Latency: dec in the cycle of chk.valid (combinational); ack state registered (ack_due one
//   cycle after its condition); crc_err_o, seq_err_o, flit_rx_o one cycle after the decision.
// Handshakes: chk.ready is tied high (no backpressure). ack_sent/nak_sent from the
//   transmitter clear ack_due and the pending count, or nak_due.
// Reset: synchronous rst_ni, and link_reset_i (level): e = r = 0, nothing pending.
module dnb_retry_rx #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    // Longest round trip of a nak and the partner's replay start (link cycles)
    parameter int unsigned ACK_RTT_CYCLES = 256
) (
    // Clock and reset
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Checked flits from dnb_crc_check
           dnb_flit_if.chk_dst          chk,
    // Decision per flit, to the unpacker
           dnb_rxdec_if.retry_rx        dec,
    // Local receive state, to the retry transmitter
           dnb_ack_if.retry_rx          ack,
    // Control
    input  dnb_pkg::fmt_e               fmt_i,
    input  logic                 [ 7:0] ack_threshold_i,
    input  logic                 [15:0] ack_timeout_i,
    input  logic                 [15:0] replay_timeout_i,
    input  logic                        link_reset_i,
    input  logic                        link_active_i = 1'b1,
    // Event pulses: CRC error, sequence error, a flit received good
    output logic                        crc_err_o,
    output logic                        seq_err_o,
    output logic                        flit_rx_o
);
  import dnb_pkg::*;

  localparam int unsigned SeqBits = dnb_cfg_pkg::SEQ_BITS;
  localparam bit Has256 = dnb_cfg_pkg::fmt256_supported(CFG);
  localparam int unsigned FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam int unsigned H256Bits = 8 * H256_BYTES;
  localparam int unsigned H68Bits = 8 * H68_BYTES;
  localparam int unsigned TimerBits = $bits(replay_timeout_i);
  localparam int unsigned AckCntBits = $bits(ack_threshold_i);
  localparam int unsigned TypeBits = $bits(slot_type_e);
  localparam logic [SeqBits-1:0] LastGoodReset = '1;  // the first DATA flit is number 0
  localparam logic [SeqBits-1:0] RxSeqReset = '0;

  if (FlitBits != 8 * FLIT256_BYTES && FlitBits != 8 * FLIT68_BYTES) begin : g_chk_flit
    $error("dnb_retry_rx: the widest flit must be 256 or 68 bytes");
  end

  // Receive state machine: one-hot.
  typedef enum logic [1:0] {
    RX_NORMAL = 2'b01,  // flits accepted in order
    RX_ERROR  = 2'b10   // waiting for a good replay-start CTRL flit
  } rx_state_e;

  rx_state_e state_q;
  rx_state_e state_d;
  logic [SeqBits-1:0] last_good_q;  // e - 1, the ack sequence number
  logic [SeqBits-1:0] last_good_d;
  logic [SeqBits-1:0] rx_seq_q;  // r, number of the next DATA flit to arrive
  logic [SeqBits-1:0] rx_seq_d;
  logic [AckCntBits-1:0] ack_cnt_q;  // good DATA flits since the last ack sent
  logic [AckCntBits-1:0] ack_cnt_d;
  logic [TimerBits-1:0] ack_timer_q;
  logic [TimerBits-1:0] ack_timer_d;
  logic ack_due_q;
  logic ack_due_d;
  logic dup_q;  // a duplicate arrived since the last ack sent
  logic dup_d;
  logic dup_armed_q;  // no duplicate seen yet since the last replay start
  logic dup_armed_d;
  logic nak_due_q;
  logic nak_due_d;
  logic [TimerBits-1:0] nak_timer_q;
  logic [TimerBits-1:0] nak_timer_d;
  logic crc_err_q;
  logic seq_err_q;
  logic flit_rx_q;

  logic crc_fmt;
  logic fmt256;
  logic [FlitBits-1:0] flit;
  flit_kind_e kind;
  logic [SeqBits-1:0] hdr_seq;
  logic [SeqBits-1:0] exp_seq;
  logic [SeqBits-1:0] seq_diff;
  logic good;
  logic flit_good;
  logic is_data;
  logic is_ctrl;
  logic is_idle;
  logic seq_field_ok;
  logic in_order;
  logic duplicate;
  logic crc_err;
  logic seq_err;
  logic deliver_data;
  logic drop_dup;
  logic err_entry;
  logic err_again;
  logic rp_accept;
  logic nak_repeat;
  logic [TimerBits-1:0] nak_half;
  logic [TimerBits-1:0] nak_period_q;
  logic in_error;
  logic rejected;
  logic dst_off;
  logic rsvd_type;
  logic [CRC_MAX_BITS-1:0] seq_term;
  logic [CRC_MAX_BITS-1:0] exp_syn;
  logic syn_bad;
  logic rs_flit;
  logic marked;
  logic bad;

  // No backpressure. The flit's format is the configured one while the link is up, so the
  // registered copy of fmt_i is used throughout; chk.fmt, chk.replay and chk.bad are not read
  // (lint waivers).
  assign chk.ready = 1'b1;

  // The format, registered here (dnb_replica_reg), so that this unit's decodes start at a flop
  // of their own instead of the far end of the format register's fanout to the transmit
  // datapath. The format changes only while the link is outside ACTIVE, where link_reset_i
  // holds this unit, so the cycle of lag is never seen by a flit.
  logic [0:0][$bits(fmt_e)-1:0] fmt_q;

  dnb_replica_reg #(
      .WIDTH    ($bits(fmt_e)),
      .COPIES   (1),
      .RESET_VAL(FMT_RAW)
  ) u_fmt_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fmt_i),
      .q_o   (fmt_q)
  );

  assign in_error = (state_q == RX_ERROR);

  // Decode --------------------------------------------------------------------------------------
  assign crc_fmt = (fmt_q[0] != FMT_RAW);
  assign fmt256  = Has256 && (fmt_q[0] == FMT_256);
  assign flit    = chk.flit;  // only the decoded fields below are read
  assign kind    = flit_kind(flit[H68Bits-1:0]);
  assign is_data = (kind == FK_DATA);
  assign is_ctrl = (kind == FK_CTRL);
  assign is_idle = (kind == FK_IDLE);

  // The fields the decision needs: kind and destination, the slot map (reserved types), the
  // 256B seq field, and the replay start and replay sequence number of CTRL slot 0 (at the slot
  // base of the layout in force).
  localparam int unsigned SlotBits = dnb_cfg_pkg::SLOT_BITS;

  logic                     rp_start_bit;
  logic       [SeqBits-1:0] rp_seq_field;
  ctrl_slot_t               cslot68;
  h68_t                     h68;
  logic       [SLOTS68-1:0] rsvd68;

  assign cslot68 = ctrl_slot_t'(flit[H68Bits+:SlotBits]);
  assign h68     = h68_t'(flit[H68Bits-1:0]);

  for (genvar k = 0; k < SLOTS68; k++) begin : g_rsvd68
    assign rsvd68[k] = (h68.slot_map[TypeBits*k+:TypeBits] == ST_RSVD);
  end

  if (Has256) begin : g_dec256
    ctrl_slot_t                cslot256;
    h256_t                     h256;
    logic       [SLOTS256-1:0] rsvd256;

    assign cslot256 = ctrl_slot_t'(flit[H256Bits+:SlotBits]);
    assign h256     = h256_t'(flit[H256Bits-1:0]);
    for (genvar k = 0; k < SLOTS256; k++) begin : g_rsvd256
      assign rsvd256[k] = (h256.slot_map[TypeBits*k+:TypeBits] == ST_RSVD);
    end

    // Raw uses the 256-byte layout in this configuration.
    assign hdr_seq      = h256.seq;
    assign rp_start_bit = fmt256 ? cslot256.replay_start : cslot68.replay_start;
    assign rp_seq_field = fmt256 ? cslot256.replay_seq : cslot68.replay_seq;
    assign rsvd_type    = (fmt_q[0] == FMT_68) ? (rsvd68 != '0) : (rsvd256 != '0);
  end else begin : g_dec68
    assign hdr_seq      = '0;
    assign rp_start_bit = cslot68.replay_start;
    assign rp_seq_field = cslot68.replay_seq;
    assign rsvd_type    = (rsvd68 != '0);
  end

  // Destination check (formats section): only the AXI stack is enabled in this release.
  assign dst_off = (flit_dst(flit[H68Bits-1:0]) inside {DST_MGMT, DST_RSVD});

  // Sequence term of r for the CRC check of a DATA flit (formats section): an XOR of at most
  // SEQ_BITS constant columns per CRC bit, from the r register.
  localparam logic [SeqBits-1:0][CRC_MAX_BITS-1:0] SeqCols16 = crc_seq_columns(
      CRC16_BITS, CRC_MAX_BITS'(CRC16_POLY), CRC68_BYTE
  );

  if (Has256) begin : g_term256
    localparam logic [SeqBits-1:0][CRC_MAX_BITS-1:0] SeqCols32 = crc_seq_columns(
        CRC32_BITS, CRC_MAX_BITS'(CRC32_POLY), CRC256_BYTE
    );

    assign seq_term = fmt256 ? crc_seq_term(
        SeqCols32, rx_seq_q
    ) : crc_seq_term(
        SeqCols16, rx_seq_q
    );
  end else begin : g_term68
    assign seq_term = crc_seq_term(SeqCols16, rx_seq_q);
  end

  // The received kind selects the expected syndrome; a kind bit error is part of the error
  // pattern the CRC detects (formats section).
  assign exp_syn = (crc_fmt && is_data) ? seq_term : '0;
  assign syn_bad = crc_fmt && (chk.syndrome != exp_syn);
  // The RX gearbox marks the flit after one it lost (cut short by missed words, misframed).
  // A replay-start CTRL flit that passes its CRC check is taken despite the mark: the replay
  // resends every DATA flit from replay_seq, which is never after the first DATA flit this
  // receiver has not delivered (its acks and naks name delivered flits only, and a replay
  // starts after one of them), and the acks and credit counts of a lost CTRL flit are
  // cumulative, so what was lost before it is sent again or superseded. The flit that a
  // realigning gearbox presents after the empty transfer slot before a replay start is that
  // replay start, so the mark never rejects the flit that ends the error state.
  assign rs_flit = is_ctrl && rp_start_bit;
  assign marked = crc_fmt && chk.frame_bad && !rs_flit;
  assign bad = syn_bad || marked;

  // Sequence position of the arriving DATA flit relative to e: 0 in order, 1..127 before e
  // (a duplicate from a replay), 128..255 after e (flits were lost). The retry buffer holds
  // at most 64 flits, so a legitimate duplicate is never more than 64 before e.
  assign exp_seq = last_good_q + SeqBits'(1);
  assign seq_diff = exp_seq - rx_seq_q;
  assign in_order = (seq_diff == '0);
  assign duplicate = !in_order && !seq_diff[SeqBits-1];
  assign seq_field_ok = !fmt256 || (hdr_seq == rx_seq_q);

  // Decision ----------------------------------------------------------------------------------
  assign good = chk.valid && !bad;
  // A DATA flit in the error state is dropped anyway and not checked for its destination.
  assign rejected = good && is_data && (dst_off || rsvd_type) && (!crc_fmt || !in_error);
  // In the error state a DATA flit is dropped unchecked: r is not its number until the replay
  // start sets it, so its check says nothing and it is not counted as a CRC error.
  assign crc_err = crc_fmt && chk.valid && bad && !(in_error && is_data);
  assign seq_err      = crc_fmt && good && is_data && !rejected && (state_q == RX_NORMAL) &&
                        (!seq_field_ok || (!in_order && !duplicate));
  assign deliver_data = crc_fmt && good && is_data && !rejected && (state_q == RX_NORMAL) &&
                        seq_field_ok && in_order;
  assign drop_dup     = crc_fmt && good && is_data && !rejected && (state_q == RX_NORMAL) &&
                        seq_field_ok && duplicate;
  assign err_entry = (state_q == RX_NORMAL) && (crc_err || seq_err || (crc_fmt && rejected));
  // In the error state a bad CTRL or IDLE flit, or any flit marked by the RX gearbox for a flit
  // lost before it, may have been the replay start this receiver waits for (or followed it):
  // it naks again at once instead of waiting for the repeat period, but only ACK_RTT_CYCLES
  // or more after its last nak was raised, the round trip of a nak and the partner's replay
  // start: a flit arriving sooner was sent before the partner could answer that nak, and a
  // nak for it would only restart the partner's replay, counting towards REPLAY_MAX, before
  // its start could arrive (a receiver out of the partner's flit alignment takes a bad flit
  // every flit time until that replay start realigns it).
  // The round trip of a nak and the partner's replay start; also the nak repeat's floor below.
  localparam logic [TimerBits-1:0] NakRtt = TimerBits'(ACK_RTT_CYCLES);

  assign err_again = in_error && (nak_timer_q >= NakRtt) && (crc_err || (chk.valid && marked));
  assign rp_accept = crc_fmt && good && is_ctrl && rp_start_bit;

  // CNT_FLIT_RX counts every flit received good, of every kind (DATA new and duplicate, CTRL,
  // IDLE; in Raw every flit); a DATA flit dropped unchecked in the error state is not known
  // to be good and is not counted.
  assign flit_good = good && !(crc_fmt && in_error && is_data);

  assign dec.valid = chk.valid;
  assign dec.deliver = crc_fmt ? (deliver_data || (good && (is_ctrl || is_idle))) :
                                 (chk.valid && !rejected);
  assign dec.reject = rejected;

  // Sequence state ----------------------------------------------------------------------------
  assign last_good_d = deliver_data ? exp_seq : last_good_q;

  always_comb begin
    rx_seq_d = rx_seq_q;
    if (rp_accept) begin
      rx_seq_d = rp_seq_field;
    end else if (deliver_data || drop_dup) begin
      rx_seq_d = rx_seq_q + SeqBits'(1);
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RX_NORMAL: begin
        if (err_entry) begin
          state_d = RX_ERROR;
        end
      end
      RX_ERROR: begin
        if (rp_accept) begin
          state_d = RX_NORMAL;
        end
      end
      default: state_d = RX_NORMAL;
    endcase
  end

  // Nak ---------------------------------------------------------------------------------------
  // Raised on error entry and every REPLAY_TIMEOUT/2 cycles in the error state (a lost nak
  // or replay-start flit is repaired that way); cleared when a nak went out or the replay
  // start arrived (a nak sent after that would only cause a needless replay). The repeat
  // period is never below ACK_RTT_CYCLES, the time the partner's answer needs, so that a
  // repeat never restarts a replay whose start is still on its way; REPLAY_TIMEOUT 0 (the
  // partner's replay timer off) gives that floor, so the error state ends at every setting.
  // The period is a register (a compare with a 16-bit control), taking effect a cycle later.

  if (ACK_RTT_CYCLES == 0 || ACK_RTT_CYCLES >= (1 << TimerBits)) begin : g_chk_rtt
    $error("dnb_retry_rx: ACK_RTT_CYCLES must be from 1 to 65535");
  end

  assign nak_half = replay_timeout_i >> 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      nak_period_q <= '1;
    end else begin
      nak_period_q <= (nak_half > NakRtt) ? nak_half : NakRtt;
    end
  end

  // Outside ACTIVE the timer holds and no nak is due: after a retrain the partner replays every
  // unacknowledged flit, and a nak sent then would only start a second replay.
  assign nak_repeat = link_active_i && in_error && (nak_timer_q >= nak_period_q);

  always_comb begin
    nak_timer_d = nak_timer_q;
    if (!in_error || nak_repeat || rp_accept || err_again) begin
      nak_timer_d = '0;
    end else if (link_active_i && (nak_timer_q != '1)) begin
      nak_timer_d = nak_timer_q + TimerBits'(1);
    end
  end

  always_comb begin
    nak_due_d = nak_due_q;
    if (!link_active_i) begin
      nak_due_d = 1'b0;
    end else if (err_entry || err_again || (nak_repeat && !rp_accept)) begin
      nak_due_d = 1'b1;
    end else if (ack.nak_sent || rp_accept) begin
      nak_due_d = 1'b0;
    end
  end

  // Ack ---------------------------------------------------------------------------------------
  // A flit carrying ack_seq as an ACK or as a NAK acknowledges every flit counted so far; a
  // flit delivered in the same cycle is not covered (it updates ack_seq at this edge).
  always_comb begin
    ack_cnt_d = ack_cnt_q;
    if (ack.ack_sent || ack.nak_sent) begin
      ack_cnt_d = deliver_data ? AckCntBits'(1) : '0;
    end else if (deliver_data && (ack_cnt_q != '1)) begin
      ack_cnt_d = ack_cnt_q + AckCntBits'(1);
    end
  end

  always_comb begin
    ack_timer_d = ack_timer_q;
    if ((ack_cnt_q == '0) || ack.ack_sent || ack.nak_sent) begin
      ack_timer_d = '0;
    end else if (link_active_i && (ack_timer_q != '1)) begin
      ack_timer_d = ack_timer_q + TimerBits'(1);
    end
  end

  // A duplicate means the partner did not see an ack: the next ack goes out at once, even
  // with no new flit to acknowledge (else the partner's replay timer would expire again).
  // Only the first duplicate after each replay start asks for it, so a long replay of
  // duplicates does not turn into one CTRL flit per duplicate.
  always_comb begin
    dup_armed_d = dup_armed_q;
    if (rp_accept) begin
      dup_armed_d = 1'b1;
    end else if (drop_dup) begin
      dup_armed_d = 1'b0;
    end
  end

  always_comb begin
    dup_d = dup_q;
    if (ack.ack_sent || ack.nak_sent) begin
      dup_d = 1'b0;
    end else if (drop_dup && dup_armed_q) begin
      dup_d = 1'b1;
    end
  end

  // Registered from the current count, timer and duplicate flag: ack_due rises one cycle
  // after its condition and falls in the cycle after an ack went out.
  assign ack_due_d = !ack.ack_sent && !ack.nak_sent &&
                     (dup_q || ((ack_cnt_q != '0) &&
                                ((ack_cnt_q >= ack_threshold_i) ||
                                 (ack_timer_q >= ack_timeout_i))));

  // Registers --------------------------------------------------------------------------------
  // Receive state and sequence state advance only in the CRC formats.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      state_q <= RX_NORMAL;
    end else if (crc_fmt) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      last_good_q <= LastGoodReset;
      rx_seq_q    <= RxSeqReset;
      ack_cnt_q   <= '0;
      ack_timer_q <= '0;
      ack_due_q   <= 1'b0;
      dup_q       <= 1'b0;
      dup_armed_q <= 1'b1;
      nak_due_q   <= 1'b0;
      nak_timer_q <= '0;
    end else if (crc_fmt) begin
      last_good_q <= last_good_d;
      rx_seq_q    <= rx_seq_d;
      ack_cnt_q   <= ack_cnt_d;
      ack_timer_q <= ack_timer_d;
      ack_due_q   <= ack_due_d;
      dup_q       <= dup_d;
      dup_armed_q <= dup_armed_d;
      nak_due_q   <= nak_due_d;
      nak_timer_q <= nak_timer_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_err_q <= 1'b0;
      seq_err_q <= 1'b0;
      flit_rx_q <= 1'b0;
    end else begin
      crc_err_q <= crc_err;
      seq_err_q <= seq_err;
      flit_rx_q <= flit_good;
    end
  end

  assign ack.ack_seq = last_good_q;
  assign ack.ack_due = ack_due_q;
  assign ack.nak_due = nak_due_q;
  assign crc_err_o   = crc_err_q;
  assign seq_err_o   = seq_err_q;
  assign flit_rx_o   = flit_rx_q;

endmodule
