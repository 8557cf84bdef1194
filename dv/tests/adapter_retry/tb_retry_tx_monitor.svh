// Model and checks of one side's retry transmitter, from the retry engine section. It numbers
// the DATA flits accepted on in (from 0 after a link reset), keeps a copy per sequence number,
// tracks the partner's acks and naks (on dnb_ack_if) and checks on every flit sent on out:
//  - the CRC bytes against the reference model, with the sequence number in a DATA flit's CRC
//    (Raw: the flit is the accepted one, unchanged, in order, with nothing inserted);
//  - DATA: the sequence number follows the running count, restarted by each replay-start CTRL
//    flit at its replay_seq; a new flit is the next accepted one in order (replay low), a
//    replayed flit equals the copy sent with that number (replay high); 256B: the header's seq
//    is that number and ack_kind is ACK or NAK;
//  - acks sent (header or CTRL) never name a flit the local receiver has not delivered;
//  - replay_seq is the oldest unacknowledged flit or the last nak's sequence + 1;
//  - every packer CTRL flit leaves as a CTRL flit (the transmitter may rebuild it with newer
//    acks and credits); the credits of every CTRL flit and the count in a 256-byte header are
//    the current cred_i (or the value before it, for flits in the pipeline);
//  - the valid/ready hold rule on out, the 2-cycle in-to-out latency when nothing stalls;
//  - never more than RETRY_DEPTH unacknowledged flits, in.ready low for a DATA flit when that
//    many are outstanding, a CTRL flit taken then within CTRL_FULL_WAIT_MAX cycles with the
//    output ready; escalate_o exactly after replay_max replays without ack progress.
class tb_retry_tx_monitor;
  typedef tb_crc_model::flit_t flit_t;
  // Cycles (with the output ready, outside a replay) a packer CTRL flit may wait behind a
  // full buffer: the transmitter's own CTRL flits (replay start, nak, 68-byte ack) go first.
  localparam int unsigned CTRL_FULL_WAIT_MAX = 8;
  typedef struct {
    flit_t       flit;
    int unsigned cycle;
  } in_t;

  virtual tb_retry_side_if vif;
  tb_unpacker_model local_rx;
  tb_retry_scoreboard sb;  // direction this side -> partner (credit triples)
  dnb_dv_pkg::dnb_dv_report rpt;
  string name;
  dnb_pkg::fmt_e fmt;
  int unsigned raw_bytes;
  int unsigned depth;
  flit_t mask;
  // Transmit model.
  flit_t sent_data[256];
  in_t in_data_q[$];
  in_t in_ctrl_q[$];
  in_t raw_q[$];
  logic [7:0] next_in;
  logic [7:0] acked;
  logic [7:0] cur_seq;
  logic [7:0] next_new;
  logic [7:0] last_nak;
  bit nak_seen;
  bit replaying;
  logic [35:0] cred_cur;
  logic [35:0] cred_prev;
  // Output tracking.
  bit prev_stall;
  flit_t prev_flit;
  int unsigned first_valid;
  int last_ready_low;
  int last_inserted;
  int last_replay_act;
  int last_progress;
  int busy_start;
  // Counts.
  int unsigned replays_since_progress;
  int unsigned n_out;
  int unsigned n_new;
  int unsigned n_replayed;
  int unsigned n_replay_ctrl;
  int unsigned n_replay_pulses;
  int unsigned n_escalate;
  int unsigned n_flit_tx;
  int unsigned n_acks;
  int unsigned n_naks;
  int unsigned n_stale;
  int unsigned n_progress;
  int unsigned n_nak_in_replay;
  int unsigned n_inserted_ctrl;
  int unsigned n_full_stall;
  int unsigned n_ctrl_full_offer;
  int unsigned n_ctrl_full_taken;
  int unsigned ctrl_full_wait;
  int unsigned max_unacked;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned n_lat_strict;
  int unsigned replay_cycles[$];
  bit trace;  // +retry_trace: print acks, naks, replays, escalations

  function new(string n, virtual tb_retry_side_if v, tb_unpacker_model rx, tb_retry_scoreboard s,
               dnb_dv_pkg::dnb_dv_report r);
    name = n;
    vif = v;
    local_rx = rx;
    sb = s;
    rpt = r;
    n_out = 0;
    n_new = 0;
    n_replayed = 0;
    n_replay_ctrl = 0;
    n_replay_pulses = 0;
    n_escalate = 0;
    n_flit_tx = 0;
    n_acks = 0;
    n_naks = 0;
    n_stale = 0;
    n_progress = 0;
    n_nak_in_replay = 0;
    n_inserted_ctrl = 0;
    n_full_stall = 0;
    n_ctrl_full_offer = 0;
    n_ctrl_full_taken = 0;
    ctrl_full_wait = 0;
    max_unacked = 0;
    lat_min = 1000000;
    lat_max = 0;
    n_lat_strict = 0;
    cred_cur = '0;
    cred_prev = '0;
    trace = $test$plusargs("retry_trace");
    link_reset();
  endfunction

  function void trace_msg(int cyc, string msg);
    if (trace) rpt.info($sformatf("%s cycle %0d: %s", name, cyc, msg));
  endfunction

  function void configure(dnb_pkg::fmt_e f, int unsigned rb, int unsigned d);
    fmt = f;
    raw_bytes = rb;
    depth = d;
    mask = tb_retry_flit::payload_mask(f, rb);
  endfunction

  // State after a link reset: sequence numbers from 0, nothing outstanding.
  function void link_reset();
    next_in = 8'd0;
    acked = 8'hFF;
    cur_seq = 8'd0;
    next_new = 8'd0;
    nak_seen = 1'b0;
    replaying = 1'b0;
    prev_stall = 1'b0;
    replays_since_progress = 0;
    in_data_q.delete();
    in_ctrl_q.delete();
    raw_q.delete();
    last_ready_low = -1;
    last_inserted = -1;
    last_replay_act = -1;
    last_progress = -1;
    busy_start = -1;
  endfunction

  function void set_cred(logic [35:0] c);
    cred_prev = cred_cur;
    cred_cur  = c;
  endfunction

  function int unsigned unacked();
    return int'(8'(next_in - 8'd1 - acked));
  endfunction

  // An acknowledgement from the partner: seq is its last good sequence number.
  function void rx_ack(logic [7:0] s, bit is_nak, int cyc);
    logic [7:0] d;
    d = 8'(s - acked);
    if (int'(d) <= unacked()) begin
      if (d != 0) begin
        acked = s;
        replays_since_progress = 0;
        n_progress++;
        last_progress = cyc;
      end
    end else if (8'(acked - s) < 8'd128) begin
      n_stale++;
    end else begin
      rpt.error($sformatf(
                "%s: partner acknowledged seq %0d, beyond the last flit sent (%0d)",
                name,
                s,
                8'(next_in - 8'd1)
                ));
    end
    if (is_nak) begin
      last_nak = s;
      nak_seen = 1'b1;
      if (replaying) n_nak_in_replay++;
    end
  endfunction

  // The local receiver must have delivered every flit an ack names.
  function void check_ack_field(logic [7:0] s, string what);
    rpt.check(8'(local_rx.last_good - s) < 8'd128, $sformatf(
              "%s: %s names seq %0d, the local receiver has delivered up to %0d",
              name,
              what,
              s,
              local_rx.last_good
              ));
  endfunction

  function void check_latency(int unsigned acc, int cyc);
    int unsigned lat;
    lat = first_valid - acc;
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    rpt.check(lat >= 2, $sformatf("%s: in-to-out latency %0d, the specification states 2", name, lat
              ));
    if (last_ready_low < int'(acc) && last_inserted < int'(acc) && last_replay_act < int'(acc))
    begin
      n_lat_strict++;
      rpt.check(
          lat == 2, $sformatf(
          "%s: in-to-out latency %0d with nothing stalling, the specification states 2", name, lat
          ));
    end
  endfunction

  // The 256-byte header's credit count is the current count of its class.
  function void check_hdr_cred(flit_t f);
    logic [ 1:0] cls;
    logic [11:0] cnt;
    cls = f[23:22];
    cnt = f[35:24];
    if (cls == dnb_pkg::CL_NONE) return;
    rpt.check(cnt == cred_cur[12*cls+:12] || cnt == cred_prev[12*cls+:12], $sformatf(
              "%s: header credit count %0d of class %0d, cred_i is %0d (before: %0d)",
              name,
              cnt,
              cls,
              cred_cur[12*cls+:12],
              cred_prev[12*cls+:12]
              ));
  endfunction

  function void out_ctrl(flit_t f, int cyc);
    dnb_pkg::ctrl_slot_t       c;
    flit_t                     allowed;
    logic                [7:0] oldest;
    bit                        packer;
    c = tb_retry_flit::ctrl(f, fmt, raw_bytes);
    // Only slot 0's defined fields and the header's retry and credit fields may be non-zero.
    allowed = '0;
    allowed[1:0] = '1;
    if (fmt == dnb_pkg::FMT_256) allowed[35:12] = '1;
    allowed[tb_retry_flit::slot_base(fmt, raw_bytes)+:61]  = {61{1'b1}};
    allowed[tb_retry_flit::slot_base(fmt, raw_bytes)+3+:5] = '0;
    rpt.check((f & mask & ~allowed) == '0, $sformatf(
              "%s: CTRL flit has non-zero bits outside its defined fields", name));
    if (c.replay_start) begin
      trace_msg(cyc, $sformatf("replay start %0d (next new %0d)", c.replay_seq, next_new));
      oldest = acked + 8'd1;
      n_replay_ctrl++;
      rpt.check(c.replay_seq == oldest || (nak_seen && c.replay_seq == 8'(last_nak + 8'd1)),
                $sformatf(
                "%s: replay_seq %0d, oldest unacknowledged %0d, last nak %0d",
                name,
                c.replay_seq,
                oldest,
                last_nak
                ));
      rpt.check(int'(8'(next_new - c.replay_seq)) <= depth, $sformatf(
                "%s: replay_seq %0d outside the buffered flits (next new %0d)",
                name,
                c.replay_seq,
                next_new
                ));
      cur_seq = c.replay_seq;
      replaying = (cur_seq != next_new);
      nak_seen = 1'b0;
      last_replay_act = cyc;
    end
    if (c.ack_valid || c.nak) check_ack_field(c.ack_seq, "CTRL ack");
    // A CTRL flit other than a replay start stands for the oldest waiting packer CTRL flit
    // once that one has had the 2-cycle pipeline to get here; else it is one the transmitter
    // created.
    packer = !c.replay_start && in_ctrl_q.size() != 0 && int'(in_ctrl_q[0].cycle) + 2 <= cyc;
    if (packer) begin
      void'(in_ctrl_q.pop_front());
    end else begin
      n_inserted_ctrl++;
      last_inserted = cyc;
    end
    if (c.cred_valid) begin
      rpt.check(tb_retry_flit::creds(c) == cred_cur || tb_retry_flit::creds(c) == cred_prev,
                $sformatf("%s: CTRL credits %h are not cred_i", name, tb_retry_flit::creds(c)));
    end
  endfunction

  function void out_data(flit_t f, bit rep, int cyc);
    logic [7:0] behind;
    if (fmt == dnb_pkg::FMT_256) begin
      rpt.check(tb_retry_flit::seq(f) == cur_seq, $sformatf(
                "%s: DATA seq field %0d, expected %0d", name, tb_retry_flit::seq(f), cur_seq));
      rpt.check(
          tb_retry_flit::ack_kind(f) inside {dnb_pkg::ACK_ACK, dnb_pkg::ACK_NAK}, $sformatf(
          "%s: 256B DATA flit without ack state (ack_kind %0d)", name, tb_retry_flit::ack_kind(f)));
      if (!rep) check_ack_field(tb_retry_flit::ack_seq(f), "DATA header ack");
      check_hdr_cred(f);
    end
    behind = 8'(next_new - cur_seq);
    if (behind == 0) begin
      rpt.check(!rep, $sformatf("%s: new DATA flit seq %0d marked as replay", name, cur_seq));
      if (in_data_q.size() == 0) begin
        rpt.error($sformatf("%s: DATA flit seq %0d sent that was never accepted", name, cur_seq));
      end else begin
        rpt.check((f & mask) == (in_data_q[0].flit & mask), $sformatf(
                  "%s: new DATA flit seq %0d differs from the accepted one (id %0d, got %0d)",
                  name,
                  cur_seq,
                  tb_retry_flit::id(
                      in_data_q[0].flit, fmt, raw_bytes
                  ),
                  tb_retry_flit::id(
                      f, fmt, raw_bytes
                  )
                  ));
        check_latency(in_data_q[0].cycle, cyc);
        void'(in_data_q.pop_front());
      end
      next_new = next_new + 8'd1;
      n_new++;
    end else if (int'(behind) <= depth) begin
      n_replayed++;
      last_replay_act = cyc;
      rpt.check(rep, $sformatf("%s: replayed DATA flit seq %0d not marked as replay", name, cur_seq
                ));
      rpt.check((f & mask) == (sent_data[cur_seq] & mask), $sformatf(
                "%s: replayed DATA flit seq %0d differs from the flit first sent (id %0d, got %0d)",
                name,
                cur_seq,
                tb_retry_flit::id(
                    sent_data[cur_seq], fmt, raw_bytes
                ),
                tb_retry_flit::id(
                    f, fmt, raw_bytes
                )
                ));
    end else begin
      rpt.error($sformatf(
                "%s: DATA flit seq %0d is not buffered (next new %0d)", name, cur_seq, next_new));
    end
    cur_seq = cur_seq + 8'd1;
    if (cur_seq == next_new) replaying = 1'b0;
  endfunction

  function void out_flit(flit_t f, bit rep, int cyc);
    logic [ 1:0] k;
    logic [31:0] exp_crc;
    n_out++;
    if (fmt == dnb_pkg::FMT_RAW) begin
      if (raw_q.size() == 0) begin
        rpt.error($sformatf("%s: Raw flit sent that was never accepted", name));
      end else begin
        rpt.check(
            f == raw_q[0].flit, $sformatf(
            "%s: Raw flit changed (id %0d)", name, tb_retry_flit::id(raw_q[0].flit, fmt, raw_bytes)
            ));
        check_latency(raw_q[0].cycle, cyc);
        void'(raw_q.pop_front());
      end
      return;
    end
    // A DATA flit's CRC covers the sequence number it is sent with (the running count:
    // cur_seq); CTRL flits carry none.
    k = tb_retry_flit::kind(f);
    exp_crc = (k == dnb_pkg::FK_DATA) ? tb_crc_model::compute_seq(f, fmt, cur_seq) :
        tb_crc_model::compute(f, fmt);
    rpt.check(tb_crc_model::field(f, fmt) == exp_crc, $sformatf(
              "%s: CRC field %h of a sent flit of kind %0d, the reference model gives %h",
              name,
              tb_crc_model::field(
                  f, fmt
              ),
              k,
              exp_crc
              ));
    if (fmt == dnb_pkg::FMT_68) begin
      rpt.check(f[2047:8*68] == '0, $sformatf("%s: 68-byte flit with non-zero upper bytes", name));
    end
    k = tb_retry_flit::kind(f);
    if (fmt == dnb_pkg::FMT_256 && k != dnb_pkg::FK_DATA) begin
      rpt.check(tb_retry_flit::seq(f) == 8'd0, $sformatf(
                "%s: non-DATA flit with seq %0d", name, tb_retry_flit::seq(f)));
    end
    case (k)
      dnb_pkg::FK_DATA: out_data(f, rep, cyc);
      dnb_pkg::FK_CTRL: out_ctrl(f, cyc);
      default: rpt.error($sformatf("%s: retry transmitter sent a flit of kind %0d", name, k));
    endcase
  endfunction

  function void sample (int cyc);
    flit_t f;
    if (vif.rx_ack_valid) begin
      trace_msg(cyc, $sformatf("ack %0d (acked %0d)", vif.rx_ack_seq, acked));
      n_acks++;
      rx_ack(vif.rx_ack_seq, 1'b0, cyc);
    end
    if (vif.rx_nak_valid) begin
      trace_msg(cyc, $sformatf(
                "nak %0d (acked %0d, replaying %0b)", vif.rx_nak_seq, acked, replaying));
      n_naks++;
      rx_ack(vif.rx_nak_seq, 1'b1, cyc);
    end
    if (vif.replay) begin
      trace_msg(cyc, $sformatf("replay_o (%0d since progress)", replays_since_progress + 1));
      n_replay_pulses++;
      replays_since_progress++;
      last_replay_act = cyc;
      replay_cycles.push_back(cyc);
    end
    if (vif.escalate) begin
      trace_msg(cyc, "escalate_o");
      n_escalate++;
      rpt.check(replays_since_progress == int'(vif.replay_max), $sformatf(
                "%s: escalate_o after %0d replays without ack progress, replay_max is %0d",
                name,
                replays_since_progress,
                vif.replay_max
                ));
      // The retrain request starts a new count.
      replays_since_progress = 0;
    end
    if (vif.flit_tx) n_flit_tx++;
    rpt.check(int'(vif.used) <= depth, $sformatf("%s: used_o=%0d above RETRY_DEPTH", name, vif.used
              ));
    rpt.check(vif.buf_empty == (vif.used == 0), $sformatf(
              "%s: buf_empty_o=%0b with used_o=%0d", name, vif.buf_empty, vif.used));
    // A full buffer stalls a new DATA flit only: a CTRL flit from the packer is not stored and
    // is taken in any cycle in which no flit of higher priority takes stage 1 (outside a
    // replay). Its wait is counted over cycles with the output ready.
    if (fmt != dnb_pkg::FMT_RAW && unacked() >= depth && vif.src_valid && tb_retry_flit::kind(
            vif.src_flit
        ) == dnb_pkg::FK_DATA) begin
      n_full_stall++;
      rpt.check(!vif.src_ready, $sformatf(
                "%s: in.ready high for a DATA flit with %0d unacknowledged flits (RETRY_DEPTH %0d)",
                name,
                unacked(),
                depth
                ));
    end
    if (fmt != dnb_pkg::FMT_RAW && unacked() >= depth && vif.src_valid && tb_retry_flit::kind(
            vif.src_flit
        ) != dnb_pkg::FK_DATA) begin
      n_ctrl_full_offer++;
      if (vif.src_ready) n_ctrl_full_taken++;
      else if (vif.out_ready && !replaying) ctrl_full_wait++;
      rpt.check(ctrl_full_wait <= CTRL_FULL_WAIT_MAX, $sformatf(
                "%s: a CTRL flit waited %0d cycles with the output ready behind a full buffer",
                name,
                ctrl_full_wait
                ));
    end
    if (!(vif.src_valid && !vif.src_ready)) ctrl_full_wait = 0;
    // Accepted flit.
    if (vif.src_valid && vif.src_ready) begin
      f = vif.src_flit;
      if (fmt == dnb_pkg::FMT_RAW) begin
        raw_q.push_back('{f, cyc});
      end else if (tb_retry_flit::kind(f) == dnb_pkg::FK_DATA) begin
        if (unacked() == 0) busy_start = cyc;
        sent_data[next_in] = f;
        in_data_q.push_back('{f, cyc});
        next_in = next_in + 8'd1;
        rpt.check(
            unacked() <= depth, $sformatf(
            "%s: %0d unacknowledged flits accepted, RETRY_DEPTH is %0d", name, unacked(), depth));
        if (unacked() > max_unacked) max_unacked = unacked();
      end else begin
        in_ctrl_q.push_back('{f, cyc});
      end
    end
    // Output: hold rule, then the flit.
    if (!vif.out_ready) last_ready_low = cyc;
    if (prev_stall) begin
      rpt.check(vif.out_valid && vif.out_flit == prev_flit, $sformatf(
                "%s: out changed or dropped valid while not ready", name));
    end
    if (vif.out_valid && !prev_stall) first_valid = cyc;
    if (vif.out_valid && vif.out_ready) out_flit(vif.out_flit, vif.out_replay, cyc);
    prev_stall = vif.out_valid && !vif.out_ready;
    prev_flit  = vif.out_flit;
  endfunction

  // Checks once both sides are drained.
  function void final_check();
    rpt.check(in_data_q.size() == 0 && in_ctrl_q.size() == 0 && raw_q.size() == 0, $sformatf(
              "%s: %0d DATA, %0d CTRL, %0d Raw accepted flits never sent",
              name,
              in_data_q.size(),
              in_ctrl_q.size(),
              raw_q.size()
              ));
    rpt.check(n_flit_tx == n_out, $sformatf(
              "%s: %0d flit_tx_o pulses for %0d flits sent", name, n_flit_tx, n_out));
    rpt.check(n_replay_pulses == n_replay_ctrl, $sformatf(
              "%s: %0d replay_o pulses for %0d replay-start CTRL flits",
              name,
              n_replay_pulses,
              n_replay_ctrl
              ));
    if (fmt != dnb_pkg::FMT_RAW) begin
      rpt.check(unacked() == 0, $sformatf("%s: %0d flits never acknowledged", name, unacked()));
      rpt.check(
          vif.buf_empty && vif.used == 0, $sformatf(
          "%s: buffer not empty after every flit was acknowledged (used_o=%0d)", name, vif.used));
    end else begin
      rpt.check(n_inserted_ctrl == 0 && n_replay_pulses == 0, $sformatf(
                "%s: Raw format with %0d inserted CTRL flits and %0d replays",
                name,
                n_inserted_ctrl,
                n_replay_pulses
                ));
    end
  endfunction
endclass
