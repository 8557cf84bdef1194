// dnb_retry_tx: transmit side of the retry engine: sequence numbers, ack fields, CTRL flits,
// retry buffer writes, go-back-N replay, replay timer, escalation, CRC generation.
//
// Function: each cycle at most one flit enters CRC stage 1, by priority: a CTRL flit for the
//   replay start, nak_due, ack_due (when no new flit carries the ack) or held credits; a flit
//   read back from the retry buffer; the packer's flit. A replayed flit carries the current
//   ack fields but does not count as carrying the ack (the partner drops duplicates).
//   New DATA flits get the next sequence number and are written into the retry buffer at
//   seq mod RETRY_DEPTH; every DATA flit enters the CRC generator with its sequence number.
//   256B DATA and all CTRL flits carry the current ack state and credits; IDLE flits none. A
//   nak, the replay timer (period max(REPLAY_TIMEOUT, ACK_TIMEOUT + ACK_RTT_CYCLES), off at
//   REPLAY_TIMEOUT 0) or replay_all_i starts a replay: the replay-start CTRL flit, then
//   every buffered flit from its start to the newest; after replay_all_i every flit but that
//   lone replay start waits for partner_flit_i (bounded), which repeats the replay start.
//   link_active_i low: nothing enters, timers hold.
// Latency: in to out 2 cycles; a nak in cycle t: replay-start CTRL flit on out t+3, replays t+4.
// Handshakes: valid/ready on in and out; in.ready may depend on in.valid and the flit kind: a
//   full buffer holds a DATA flit, never a CTRL or IDLE flit. ack_sent/nak_sent pulse as a flit
//   carrying the ack/nak enters stage 1; replay_o, escalate_o, flit_tx_o are registered pulses.
// Reset: rst_ni and link_reset_i (level), synchronous.
module dnb_retry_tx #(
    parameter dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE,
    // Longest round trip of a flit and the partner's ack without coalescing (link cycles)
    parameter int unsigned ACK_RTT_CYCLES = 256
) (
    // Clock and reset
    input logic clk_i,
    input logic rst_ni,
    // Flits from the packer: no sequence number, ack fields or CRC
    dnb_flit_if.dst in,
    // Complete flits with CRC, to the TX gearbox
    dnb_flit_if.src out,
    // Local receive state and the partner's acks
    dnb_ack_if.retry_tx ack,
    // Cumulative released slot counts per credit class, for the CTRL flits created here
    input logic [dnb_pkg::NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] cred_i,
    // Control: format in force, replay timeout (0: off), replays before escalation (0: off),
    // the ack timeout of the receive side (the partner's acks are coalesced alike)
    input dnb_pkg::fmt_e fmt_i,
    input logic [15:0] replay_timeout_i,
    input logic [3:0] replay_max_i,
    input logic [15:0] ack_timeout_i = '0,
    // Link reset (level); the link is ACTIVE (level: low freezes the retry state); replay of
    // every unacknowledged flit after a retrain (pulse)
    input logic link_reset_i,
    input logic link_active_i = 1'b1,
    input logic replay_all_i,
    // A flit from the partner arrived (pulse or level; defaults to 1 for a unit without a
    // receive path): after a retrain the partner's receive path is running
    input logic partner_flit_i = 1'b1,
    // Status: buffer empty, unacknowledged flits, event pulses
    output logic buf_empty_o,
    output logic [dnb_cfg_pkg::SEQ_BITS-1:0] used_o,
    output logic escalate_o,
    output logic replay_o,
    output logic flit_tx_o
);
  import dnb_pkg::*;

  localparam int unsigned Depth = CFG.RETRY_DEPTH;
  localparam int unsigned IdxBits = $clog2(Depth);
  localparam int unsigned SeqBits = dnb_cfg_pkg::SEQ_BITS;
  localparam int unsigned FlitBits = 8 * dnb_cfg_pkg::flit_max_bytes(CFG);
  localparam bit Has256 = dnb_cfg_pkg::fmt256_supported(CFG);
  localparam int unsigned SlotBits = dnb_cfg_pkg::SLOT_BITS;
  localparam int unsigned H256Bits = 8 * H256_BYTES;
  localparam int unsigned H68Bits = 8 * H68_BYTES;
  localparam int unsigned TimerBits = $bits(replay_timeout_i);
  localparam int unsigned RpCntBits = $bits(replay_max_i);
  localparam logic [SeqBits-1:0] SeqReset = '0;  // first DATA flit after a link reset
  localparam logic [SeqBits-1:0] AckReset = '1;  // nothing acknowledged yet
  // Longest hold after a retrain: far above the hundreds of cycles by which the two dies'
  // exits from a retrain differ; a hold that reaches it ends as if the partner's flit came.
  localparam int unsigned HoldBits = 12;

  dnb_cfg_check #(.CFG(CFG)) u_cfg_check ();

  if (!dnb_cfg_pkg::is_pow2(Depth) || Depth < 2 || Depth > 64) begin : g_chk_depth
    $error("dnb_retry_tx: RETRY_DEPTH must be a power of two from 2 to 64");
  end
  if (FlitBits != 8 * FLIT256_BYTES && FlitBits != 8 * FLIT68_BYTES) begin : g_chk_flit
    $error("dnb_retry_tx: the widest flit must be 256 or 68 bytes");
  end

  // Replay state machine.
  typedef enum logic [1:0] {
    TX_NORMAL   = 2'd0,  // new flits from the packer
    TX_RP_START = 2'd1,  // the replay-start CTRL flit waits for stage 1; first buffer read
    TX_REPLAY   = 2'd2   // buffered flits are read back and sent one per cycle
  } tx_state_e;

  // Source of the flit entering CRC stage 1.
  typedef enum logic [1:0] {
    SRC_NONE   = 2'd0,
    SRC_CTRL   = 2'd1,  // CTRL flit created here
    SRC_REPLAY = 2'd2,  // flit read back from the retry buffer
    SRC_NEW    = 2'd3   // the packer's flit
  } src_e;

  tx_state_e state_q;
  tx_state_e state_d;
  logic [SeqBits-1:0] next_seq_q;  // sequence number of the next new DATA flit
  logic [SeqBits-1:0] next_seq_d;
  logic [SeqBits-1:0] ack_ptr_q;  // last acknowledged sequence number
  logic [SeqBits-1:0] ack_ptr_d;
  logic [SeqBits-1:0] rp_seq_q;  // first sequence number of the pending replay
  logic [SeqBits-1:0] rp_seq_d;
  logic [SeqBits-1:0] rd_ptr_q;  // next sequence number to read from the buffer
  logic [SeqBits-1:0] rd_ptr_d;
  logic [SeqBits-1:0] rd_seq_q;  // sequence number of the flit the RAM output holds
  logic rp_retrain_q;  // the pending replay start is a retrain's
  logic rp_retrain_d;
  logic rp_repeat_q;  // the pending replay start repeats the retrain's (not counted again)
  logic rp_repeat_d;
  logic rd_pending_q;  // the RAM output holds a flit not yet sent
  logic hold_q;  // after a retrain: no flit from the partner yet, DATA flits wait
  logic hold_d;
  logic hold_release;  // the partner's first flit after a retrain, or the hold's limit
  logic hold_expire;  // Raw: the hold reached its limit without the partner's flit
  logic [HoldBits-1:0] hold_tmr_q;  // cycles of the hold in ACTIVE
  logic rd_pending_d;
  logic [TimerBits-1:0] timer_q;
  logic [TimerBits-1:0] timer_d;
  logic [TimerBits-1:0] rtt_floor_q;  // ACK_TIMEOUT + ACK_RTT_CYCLES, saturated
  logic [TimerBits-1:0] period_q;  // replay timer period in force
  logic [RpCntBits-1:0] rp_cnt_q;  // replays since the last ack progress
  logic [RpCntBits-1:0] rp_cnt_d;
  logic escalate_d;
  logic replay_q;
  logic escalate_q;
  logic flit_tx_q;

  logic [1:0][$bits(fmt_e)-1:0] fmt_q;  // per copy (dnb_replica_reg)
  logic crc_fmt;
  logic fmt256;
  logic crc_fmt_dp;
  logic fmt256_dp;
  logic lay256_dp;  // the 256-byte layout: 256B, and Raw where 256-byte flits are supported
  logic [SeqBits-1:0] used;
  logic full_q;  // RETRY_DEPTH flits unacknowledged
  logic full_d;
  logic [SeqBits-1:0] ack_ofs;
  logic [SeqBits-1:0] nak_ofs;
  logic ack_ok;
  logic nak_ok;
  logic progress;
  logic timer_fire;
  logic rp_req;
  logic [SeqBits-1:0] rp_start_seq;
  flit_kind_e in_kind;
  logic in_data;
  logic in_ctrl;
  logic new_ok;
  logic new_carrier;
  logic ctrl_rp;
  logic ctrl_nak;
  logic ctrl_ack;
  logic ctrl_cred;
  // Credit counts carried by the last CTRL flit sent (all three classes).
  logic [NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] cred_sent_q;
  logic rp_data;
  src_e src;
  logic gen_ready;
  logic gen_load;
  logic rp_ctrl_load;
  logic new_load;
  logic buf_we;
  logic rd_active;
  logic rd_more;
  logic rd_issue;
  logic rd_consume;
  logic replay_done;
  logic carries_ack;
  ack_kind_e cur_ack_kind;
  logic [FlitBits-1:0] rd_flit;
  logic [FlitBits-1:0] new_flit;
  logic [FlitBits-1:0] replay_flit;
  logic [FlitBits-1:0] ctrl_flit;
  logic [FlitBits-1:0] gen_flit;
  logic gen_rst_n;
  logic gen_seq_en;
  logic [SeqBits-1:0] gen_seq;

  dnb_flit_if #(.CFG(CFG)) gen_in ();

  // ---------------------------------------------------------------------------------------
  // Format, buffer occupancy and the partner's acks
  // ---------------------------------------------------------------------------------------
  // The format, registered twice (dnb_replica_reg): one copy for the control logic (acks,
  // timers, hold, source select, write enable), one for the flit-wide selects of the flit
  // contents (CTRL flit layout, header rewrite), so that no single net fans out to both. The
  // format changes only while the link is outside ACTIVE, where link_reset_i holds this unit
  // empty, so the copies' cycle of lag is never seen by a flit.
  localparam int unsigned CpCtl = 0;
  localparam int unsigned CpDp = 1;

  dnb_replica_reg #(
      .WIDTH    ($bits(fmt_e)),
      .COPIES   (2),
      .RESET_VAL(FMT_RAW)
  ) u_fmt_reg (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (fmt_i),
      .q_o   (fmt_q)
  );

  assign crc_fmt    = (fmt_q[CpCtl] != FMT_RAW);
  assign fmt256     = Has256 && (fmt_q[CpCtl] == FMT_256);
  assign crc_fmt_dp = (fmt_q[CpDp] != FMT_RAW);
  assign fmt256_dp  = Has256 && (fmt_q[CpDp] == FMT_256);
  assign lay256_dp  = Has256 && (fmt_q[CpDp] != FMT_68);
  // Sequence numbers ack_ptr+1 .. next_seq-1 are unacknowledged (at most RETRY_DEPTH of them,
  // a quarter of the sequence space, so the modulo-256 differences below are unambiguous).
  assign used       = next_seq_q - ack_ptr_q - SeqBits'(1);

  // Full is registered, so the source select of the 2,048-bit stage-1 multiplexer does not
  // wait for a subtraction. Both outcomes of this cycle's write are computed from registers
  // and this cycle's ack; the late write enable only picks one of them.
  always_comb begin
    logic [SeqBits-1:0] used_no_wr;
    logic [SeqBits-1:0] used_wr;
    used_no_wr = next_seq_q - ack_ptr_d - SeqBits'(1);
    used_wr    = next_seq_q - ack_ptr_d;
    full_d     = buf_we ? (used_wr >= SeqBits'(Depth)) : (used_no_wr >= SeqBits'(Depth));
  end

  // An ack or nak counts only inside the window ack_ptr .. newest sent: a stale value never
  // moves the pointer backwards, and none moves it past the newest flit. A nak also
  // acknowledges its own sequence number (the partner's last good one).
  assign ack_ofs  = ack.rx_ack_seq - ack_ptr_q;
  assign nak_ofs  = ack.rx_nak_seq - ack_ptr_q;
  assign ack_ok   = crc_fmt && ack.rx_ack_valid && (ack_ofs <= used);
  assign nak_ok   = crc_fmt && ack.rx_nak_valid && (nak_ofs <= used);
  assign progress = (ack_ok && (ack_ofs != '0)) || (nak_ok && (nak_ofs != '0));

  always_comb begin
    ack_ptr_d = ack_ptr_q;
    if (nak_ok) begin
      ack_ptr_d = ack.rx_nak_seq;
    end else if (ack_ok) begin
      ack_ptr_d = ack.rx_ack_seq;
    end
  end

  // Replay requests: a nak replays from its sequence number + 1; the replay timer and
  // replay_all_i from the oldest unacknowledged flit. A request during a replay restarts it.
  assign timer_fire   = crc_fmt && link_active_i && !hold_q && (replay_timeout_i != '0) &&
                        (used != '0) && (timer_q >= period_q);
  // Raw: replay_all_i (an L1 exit) and the hold's release send the replay-start CTRL flit alone
  // (nothing is buffered), the marker of the hold below.
  assign rp_req = nak_ok || replay_all_i || hold_release || (crc_fmt && timer_fire);
  assign rp_start_seq = nak_ok ? (ack.rx_nak_seq + SeqBits'(1)) : (ack_ptr_d + SeqBits'(1));

  // ---------------------------------------------------------------------------------------
  // Hold after a retrain
  // ---------------------------------------------------------------------------------------
  // The two dies leave a retrain (or an L1 exit, which passes through it) at different times,
  // and a flit sent before the partner's receive path runs is lost there. After a retrain's
  // replay request the replay-start CTRL flit goes out at once (the partner learns from it
  // that this die is up), and then no flit at all until a flit from the partner has arrived:
  // neither DATA, replayed or new, nor the packer's CTRL and IDLE flits, nor an ack, nak or
  // credit CTRL flit of this transmitter. The partner's RX gearbox takes its first chunk as
  // the start of a flit, and a stream without gaps would keep a gearbox that started inside a
  // flit misframed until the next gap (every flit then fails the CRC, and each nak restarts a
  // replay and counts towards REPLAY_MAX). Alone, with a PDS and an empty transfer slot before
  // it and nothing after it, the replay start is either received whole or, by a gearbox that
  // starts while it arrives, dropped at the next missed transfer slot without a mark. The
  // partner's flit proves its receive path runs; its arrival repeats the retrain's replay
  // start (no DATA flit has gone since the first, so the replayed flits still go once), with
  // the empty transfer slot before it, and everything after the repeat is framed from there.
  // The wait ends with the partner's first flit after its own exit (its replay start) or with
  // the link reset, and is bounded: in the CRC formats after 2^HoldBits - 1 cycles in ACTIVE
  // it ends as if that flit had come (flits then sent may be lost, as without the hold, and
  // the partner's nak or the replay timer recovers them). Raw (an L1 exit keeps the link up)
  // has no CRC to drop what a gearbox frames wrongly: a Raw hold that reaches its limit
  // releases nothing and requests a retrain (escalate_o), which in Raw takes the link down, so
  // no flit goes to a receive path not known to run.
  localparam logic [HoldBits-1:0] HoldLast = {{(HoldBits - 1) {1'b1}}, 1'b0};

  assign hold_release = hold_q && link_active_i &&
                        (partner_flit_i || (crc_fmt && (hold_tmr_q == '1)));
  assign hold_expire  = !crc_fmt && hold_q && link_active_i && !partner_flit_i &&
                        (hold_tmr_q == HoldLast);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i || !hold_q) begin
      hold_tmr_q <= '0;
    end else if (link_active_i && (hold_tmr_q != '1)) begin
      hold_tmr_q <= hold_tmr_q + 1'b1;
    end
  end

  always_comb begin
    hold_d = hold_q;
    if (hold_release) begin
      hold_d = 1'b0;
    end else if (replay_all_i && !partner_flit_i) begin
      // Tied high (no receive path), partner_flit_i never lets the hold begin.
      hold_d = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------------------
  // The replay-start CTRL flit precedes the replayed flits. A nak goes out in a CTRL flit at
  // once, because a partner in its error state drops DATA flits with their headers and
  // delivers only CTRL flits. An ack that is due goes into a CTRL flit of its own unless a
  // new flit that carries it (a packer CTRL flit; in 256B format a new DATA flit) enters now;
  // a replayed flit never counts as carrying it, because the partner drops a duplicate with
  // its header, so during a replay the ack CTRL flit goes ahead of the next replayed flit.
  // IDLE flits carry none. Replayed flits go before new ones.
  // A CTRL or IDLE flit is not stored, so a full buffer does not hold it: credit returns
  // never wait for acks. Nothing enters while the link is not ACTIVE.
  assign in_kind = flit_kind(in.flit[H68Bits-1:0]);
  assign in_data = (in_kind == FK_DATA);
  assign in_ctrl = (in_kind == FK_CTRL);
  // During the hold after a retrain only the replay-start CTRL flit enters (above); a nak, ack
  // or credit count that falls due then goes out after it ends.
  assign new_ok = link_active_i && (state_q == TX_NORMAL) && !hold_q &&
                  !(crc_fmt && in_data && full_q);
  assign new_carrier = in.valid && new_ok && (in_ctrl || (fmt256 && in_data));
  assign ctrl_rp = link_active_i && (state_q == TX_RP_START);
  assign ctrl_nak = crc_fmt && link_active_i && !hold_q && ack.nak_due;
  assign ctrl_ack = crc_fmt && link_active_i && !hold_q && ack.ack_due && !new_carrier;
  // A DATA flit held by a full buffer also holds the packer's credit CTRL flits behind it: the
  // transmitter then sends its own CTRL flit whenever the counts differ from those of the last
  // CTRL flit sent, so credit return never waits for acks (no DATA flit can go anyway).
  assign ctrl_cred  = crc_fmt && link_active_i && (state_q == TX_NORMAL) && full_q && !hold_q &&
                      in.valid && in_data && (cred_i != cred_sent_q);
  assign rp_data = link_active_i && (state_q == TX_REPLAY) && rd_pending_q && !hold_q;

  always_comb begin
    if (ctrl_rp || ctrl_nak || ctrl_ack || ctrl_cred) begin
      src = SRC_CTRL;
    end else if (rp_data) begin
      src = SRC_REPLAY;
    end else if (in.valid && new_ok) begin
      src = SRC_NEW;
    end else begin
      src = SRC_NONE;
    end
  end

  assign gen_load = (src != SRC_NONE) && gen_ready && !link_reset_i;
  assign new_load = gen_load && (src == SRC_NEW);
  assign rp_ctrl_load = gen_load && ctrl_rp;
  assign rd_consume = gen_load && (src == SRC_REPLAY);
  assign in.ready = (src == SRC_NEW) && gen_ready && !link_reset_i;
  assign buf_we = new_load && crc_fmt && in_data;

  // The ack state rides in every new 256B DATA flit and in every CTRL flit; a replayed flit
  // carries the current ack fields too, but is not counted as carrying them (the partner may
  // drop it as a duplicate). The nak is sent only in CTRL flits (ctrl_nak has the highest
  // priority), so nak_sent names a CTRL flit.
  assign carries_ack  = gen_load && crc_fmt && ((src == SRC_CTRL) ||
                        ((src == SRC_NEW) && (in_ctrl || (fmt256 && in_data))));
  assign ack.ack_sent = carries_ack && !ack.nak_due;
  assign ack.nak_sent = carries_ack && ack.nak_due;
  assign cur_ack_kind = ack.nak_due ? ACK_NAK : ACK_ACK;

  // ---------------------------------------------------------------------------------------
  // Flit contents
  // ---------------------------------------------------------------------------------------
  // 256B header: sequence number (new DATA flits only; a replayed flit keeps its own), ack
  // fields, and the current count of the header's credit class. Counts are refreshed in new
  // and replayed flits alike, so no flit carries a count older than one sent before it (a
  // replayed flit would otherwise move the partner's cumulative count backwards).
  function automatic logic [FlitBits-1:0] set_h256(
      logic [FlitBits-1:0] flit, logic set_seq, logic [SeqBits-1:0] seq, ack_kind_e akind,
      logic [SeqBits-1:0] aseq, logic [NUM_CLASSES-1:0][dnb_cfg_pkg::CRED_CNT_BITS-1:0] cred);
    logic  [FlitBits-1:0] f;
    h256_t                h;
    f = flit;
    h = h256_t'(flit[H256Bits-1:0]);
    if (set_seq) begin
      h.seq = seq;
    end
    h.ack_kind = akind;
    h.ack_seq  = aseq;
    if (h.cred_class != CL_NONE) begin
      h.cred_count = cred[h.cred_class];
    end
    f[H256Bits-1:0] = h;
    return f;
  endfunction

  // CTRL flit: replay start (only in TX_RP_START), ack or nak, and the three counts of
  // cred_i. A CTRL flit from the packer (credits only) is replaced by this flit, which carries
  // the same counts or newer ones.
  always_comb begin
    ctrl_slot_t cs;
    h256_t      h;
    h68_t       h68;
    cs              = '0;
    cs.ack_valid    = !ack.nak_due;
    cs.nak          = ack.nak_due;
    cs.ack_seq      = ack.ack_seq;
    cs.replay_start = ctrl_rp;
    cs.replay_seq   = ctrl_rp ? rp_seq_q : '0;
    cs.cred_valid   = 1'b1;
    cs.cred_req     = cred_i[CL_REQ];
    cs.cred_rsp     = cred_i[CL_RSP];
    cs.cred_str     = cred_i[CL_STR];
    h               = '0;
    h.kind          = FK_CTRL;
    h.ack_kind      = cur_ack_kind;
    h.ack_seq       = ack.ack_seq;
    h.cred_class    = CL_NONE;
    h68             = '0;
    h68.kind        = FK_CTRL;
    ctrl_flit       = '0;
    if (lay256_dp) begin
      ctrl_flit[H256Bits-1:0]       = h;
      ctrl_flit[H256Bits+:SlotBits] = cs;
    end else begin
      ctrl_flit[H68Bits-1:0]       = h68;
      ctrl_flit[H68Bits+:SlotBits] = cs;
    end
  end

  // The packer's flit: DATA gets its sequence number (256B: and the ack and credit fields); a
  // CTRL flit is rebuilt (above); IDLE and Raw flits pass unchanged.
  always_comb begin
    new_flit = in.flit;
    if (crc_fmt_dp && in_ctrl) begin
      new_flit = ctrl_flit;
    end else if (fmt256_dp && in_data) begin
      new_flit = set_h256(in.flit, 1'b1, next_seq_q, cur_ack_kind, ack.ack_seq, cred_i);
    end
  end

  // A replayed 256B flit gets the current ack state (an old nak in it would start a needless
  // replay at the partner); its CRC is computed again in the same pipeline.
  always_comb begin
    replay_flit = rd_flit;
    if (fmt256_dp) begin
      replay_flit = set_h256(rd_flit, 1'b0, next_seq_q, cur_ack_kind, ack.ack_seq, cred_i);
    end
  end

  always_comb begin
    unique case (src)
      SRC_REPLAY: gen_flit = replay_flit;
      SRC_NEW:    gen_flit = new_flit;
      default:    gen_flit = ctrl_flit;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // CRC generator (stage 1 and the output register); link_reset_i empties it as well
  // ---------------------------------------------------------------------------------------
  // Every DATA flit's CRC covers its sequence number: the next one for a new flit, the
  // buffered one's for a replayed flit. CTRL and IDLE flits have none.
  assign gen_seq_en    = crc_fmt && ((src == SRC_REPLAY) || ((src == SRC_NEW) && in_data));
  assign gen_seq       = (src == SRC_REPLAY) ? rd_seq_q : next_seq_q;

  assign gen_rst_n     = rst_ni && !link_reset_i;
  assign gen_in.valid  = (src != SRC_NONE) && !link_reset_i;
  assign gen_in.flit   = gen_flit;
  assign gen_in.fmt    = fmt_e'(fmt_q[CpDp]);
  assign gen_in.bad    = 1'b0;
  assign gen_in.replay = (src == SRC_REPLAY);
  assign gen_ready     = gen_in.ready;

  dnb_crc_gen #(
      .CFG(CFG)
  ) u_crc_gen (
      .clk_i   (clk_i),
      .rst_ni  (gen_rst_n),
      .in      (gen_in),
      .seq_i   (gen_seq),
      .seq_en_i(gen_seq_en),
      .out     (out)
  );

  // ---------------------------------------------------------------------------------------
  // Retry buffer and replay reads
  // ---------------------------------------------------------------------------------------
  // Writes happen only in TX_NORMAL (new DATA flits), reads only in TX_RP_START and
  // TX_REPLAY, when no new flit is taken: the one-port RAM never sees both in one cycle, and
  // no entry is written while a replay reads the buffer. The first read is issued while the
  // replay-start CTRL flit waits or enters stage 1, so the first replayed flit follows it
  // without a gap. One read is outstanding at most: the next is issued when the RAM output is
  // free or moves into stage 1 this cycle (the RAM holds its read data until the next read).
  assign rd_active = (state_q == TX_RP_START) || (state_q == TX_REPLAY);
  assign rd_more = (rd_ptr_q != next_seq_q);
  assign rd_issue    = rd_active && link_active_i && !rp_req && rd_more && !link_reset_i &&
                       (!rd_pending_q || rd_consume);
  assign replay_done = !rd_more && (!rd_pending_q || rd_consume);

  dnb_retry_buf #(
      .CFG(CFG)
  ) u_retry_buf (
      .clk_i    (clk_i),
      .wr_en_i  (buf_we),
      .wr_idx_i (next_seq_q[IdxBits-1:0]),
      .wr_flit_i(new_flit),
      .rd_en_i  (rd_issue),
      .rd_idx_i (rd_ptr_q[IdxBits-1:0]),
      .rd_flit_o(rd_flit)
  );

  // A new request drops the outstanding read and restarts at its own sequence number.
  always_comb begin
    rd_pending_d = rd_pending_q;
    if (rp_req || !rd_active) begin
      rd_pending_d = 1'b0;
    end else if (rd_issue) begin
      rd_pending_d = 1'b1;
    end else if (rd_consume) begin
      rd_pending_d = 1'b0;
    end
  end

  always_comb begin
    rd_ptr_d = rd_ptr_q;
    if (rp_req) begin
      rd_ptr_d = rp_start_seq;
    end else if (rd_issue) begin
      rd_ptr_d = rd_ptr_q + SeqBits'(1);
    end
  end

  assign rp_seq_d = rp_req ? rp_start_seq : rp_seq_q;

  // A retrain's replay (replay_all_i, and its repeat at hold_release) is not counted towards
  // escalation; a nak or timer request that replaces it before its CTRL flit goes out is.
  always_comb begin
    rp_retrain_d = rp_retrain_q;
    rp_repeat_d  = rp_repeat_q;
    if (rp_req) begin
      rp_retrain_d = (replay_all_i || hold_release) && !nak_ok && !timer_fire;
      rp_repeat_d  = hold_release && !replay_all_i && !nak_ok && !timer_fire;
    end else if (rp_ctrl_load) begin
      rp_retrain_d = 1'b0;
      rp_repeat_d  = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Replay state machine
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      TX_NORMAL: begin
        if (rp_req) begin
          state_d = TX_RP_START;
        end
      end
      TX_RP_START: begin
        // A request in the cycle the CTRL flit goes out sends another one for the new start.
        if (!rp_req && rp_ctrl_load) begin
          state_d = (rp_seq_q == next_seq_q) ? TX_NORMAL : TX_REPLAY;
        end
      end
      TX_REPLAY: begin
        if (rp_req) begin
          state_d = TX_RP_START;
        end else if (replay_done) begin
          state_d = TX_NORMAL;
        end
      end
      default: state_d = TX_NORMAL;
    endcase
  end

  // New DATA flits take sequence numbers only in TX_NORMAL, so a replay's range is fixed.
  assign next_seq_d = buf_we ? (next_seq_q + SeqBits'(1)) : next_seq_q;

  // ---------------------------------------------------------------------------------------
  // Replay timer and escalation
  // ---------------------------------------------------------------------------------------
  // Cycles without ack progress while flits are unacknowledged; restarted by progress, by
  // each replay start, by its own expiry and by a retrain's replay request; held while the
  // link is not ACTIVE and while the hold after a retrain lasts (a retrain of any length, and
  // a partner slower to leave it, give no expiry).
  always_comb begin
    timer_d = timer_q;
    if (!crc_fmt || (used == '0) || progress || rp_ctrl_load || timer_fire || replay_all_i) begin
      timer_d = '0;
    end else if (link_active_i && !hold_q && (timer_q != '1)) begin
      timer_d = timer_q + TimerBits'(1);
    end
  end

  // The timer's period is never below the ack round trip: ACK_TIMEOUT (the partner coalesces
  // acks alike) plus ACK_RTT_CYCLES, so without a lost flit or ack no expiry comes before the
  // ack could, and each expiry that counts towards REPLAY_MAX follows a whole round trip
  // without ack progress. Two register stages (the add, then the compare with
  // REPLAY_TIMEOUT) keep the 16-bit add off the timer's compare; a control change takes effect
  // two cycles later.
  localparam int unsigned RttBits = TimerBits + 1;
  localparam logic [RttBits-1:0] RttCycles = RttBits'(ACK_RTT_CYCLES);

  if (ACK_RTT_CYCLES == 0 || ACK_RTT_CYCLES >= (1 << TimerBits)) begin : g_chk_rtt
    $error("dnb_retry_tx: ACK_RTT_CYCLES must be from 1 to 65535");
  end

  logic [RttBits-1:0] rtt_sum;

  assign rtt_sum = RttBits'(ack_timeout_i) + RttCycles;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rtt_floor_q <= '1;
      period_q    <= '1;
    end else begin
      rtt_floor_q <= rtt_sum[TimerBits] ? '1 : rtt_sum[TimerBits-1:0];
      period_q    <= (replay_timeout_i > rtt_floor_q) ? replay_timeout_i : rtt_floor_q;
    end
  end

  // Replays in a row without ack progress; the REPLAY_MAX-th requests a retrain and starts a
  // new count (the buffer is kept and replayed after the retrain). replay_max_i = 0: never.
  // A retrain's replay starts a new count from 0 and is not counted itself. A Raw hold that
  // expires requests a retrain too (above).
  always_comb begin
    logic [RpCntBits-1:0] base;
    base       = (progress || replay_all_i) ? '0 : rp_cnt_q;
    rp_cnt_d   = base;
    escalate_d = hold_expire;
    if (rp_ctrl_load && !rp_retrain_q) begin
      rp_cnt_d = (base != '1) ? base + RpCntBits'(1) : base;
      if ((replay_max_i != '0) && (rp_cnt_d >= replay_max_i)) begin
        escalate_d = 1'b1;
        rp_cnt_d   = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      state_q <= TX_NORMAL;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      next_seq_q   <= SeqReset;
      ack_ptr_q    <= AckReset;
      full_q       <= 1'b0;
      rp_seq_q     <= SeqReset;
      rd_ptr_q     <= SeqReset;
      rd_pending_q <= 1'b0;
      rp_retrain_q <= 1'b0;
      rp_repeat_q  <= 1'b0;
      hold_q       <= 1'b0;
      timer_q      <= '0;
      rp_cnt_q     <= '0;
    end else begin
      next_seq_q   <= next_seq_d;
      ack_ptr_q    <= ack_ptr_d;
      full_q       <= full_d;
      rp_seq_q     <= rp_seq_d;
      rd_ptr_q     <= rd_ptr_d;
      rd_pending_q <= rd_pending_d;
      rp_retrain_q <= rp_retrain_d;
      rp_repeat_q  <= rp_repeat_d;
      hold_q       <= hold_d;
      timer_q      <= timer_d;
      rp_cnt_q     <= rp_cnt_d;
    end
  end

  // Every CTRL flit carries the three counts of cred_i; remember those last sent.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || link_reset_i) begin
      cred_sent_q <= '0;
    end else if (gen_load && crc_fmt && ((src == SRC_CTRL) || ((src == SRC_NEW) && in_ctrl))) begin
      cred_sent_q <= cred_i;
    end
  end

  // Datapath register: the sequence number of the buffer entry being read.
  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_seq_q <= rd_ptr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_q   <= 1'b0;
      escalate_q <= 1'b0;
      flit_tx_q  <= 1'b0;
    end else begin
      // The repeat of a retrain's replay start is the same replay: counted once. Raw replays
      // nothing: the replay-start CTRL flit of its hold is not counted.
      replay_q   <= rp_ctrl_load && !rp_repeat_q && crc_fmt;
      escalate_q <= escalate_d;
      flit_tx_q  <= out.valid && out.ready;
    end
  end

  assign buf_empty_o = (used == '0);
  assign used_o      = used;
  assign replay_o    = replay_q;
  assign escalate_o  = escalate_q;
  assign flit_tx_o   = flit_tx_q;

endmodule
