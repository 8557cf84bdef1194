// Test bench model of the unpacker's part in the retry engine, written from the formats and
// adapter sections: it sees the flit the channel presents to the CRC checker in cycle T, holds
// it in its first stage in cycle T+1 together with the retry receiver's decision (dnb_rxdec_if,
// which must be valid exactly then), and in cycle T+2 puts the partner's ack or nak of a
// delivered flit on dnb_ack_if (rx_ack_* / rx_nak_*, one-cycle pulses). Acks come from the
// CTRL slot 0 (nak bit, else ack valid) and, in the 256-byte format, from the header's ack_kind
// of the other flits. Delivered DATA flits go to the scoreboard; delivered CTRL credit triples
// must be ones the partner sent. Credit counts delivered (CTRL slot and 256-byte header) that
// are behind one already delivered of their class are counted (n_stale_cred) and reported: the
// unpacker must not pass such a count on as the partner's count (the adapter loopback test
// checks that at the FDI). Checks: decision timing, no corrupted flit delivered, every good CTRL
// delivered, in Raw every flit delivered, dec.reject exactly for the flits the channel made
// unacceptable (the packer model sends every DATA flit to an enabled destination with slot
// types it allows), which are never delivered; counts the receiver's error pulses.
class tb_unpacker_model;
  typedef tb_crc_model::flit_t flit_t;

  virtual tb_retry_side_if         vif;
  tb_retry_scoreboard              sb;  // direction partner -> this side
  dnb_dv_pkg::dnb_dv_report        rpt;
  string                           name;
  dnb_pkg::fmt_e                   fmt;
  int unsigned                     raw_bytes;
  // First stage.
  bit                              s1_valid;
  flit_t                           s1_flit;
  bit                              s1_corrupt;
  bit                              s1_reject;
  // Outputs for the next cycle.
  bit                              o_ack;
  bit                              o_nak;
  logic                     [ 7:0] o_seq;
  // Receive state as seen by the model.
  logic                     [ 7:0] last_good;
  logic                     [11:0] last_cred                             [3];
  // Counts.
  int unsigned                     n_flits;
  int unsigned                     n_deliver_data;
  int unsigned                     n_drop_good_data;
  int unsigned                     n_drop_bad;
  int unsigned                     n_ctrl;
  int unsigned                     n_acks;
  int unsigned                     n_naks;
  int unsigned                     n_crc_err;
  int unsigned                     n_seq_err;
  int unsigned                     n_flit_rx;
  int unsigned                     n_stale_cred;
  int unsigned                     n_reject;

  function new(string n, virtual tb_retry_side_if v, tb_retry_scoreboard s,
               dnb_dv_pkg::dnb_dv_report r);
    name = n;
    vif  = v;
    sb   = s;
    rpt  = r;
    reset();
    n_flits = 0;
    n_deliver_data = 0;
    n_drop_good_data = 0;
    n_drop_bad = 0;
    n_ctrl = 0;
    n_acks = 0;
    n_naks = 0;
    n_crc_err = 0;
    n_seq_err = 0;
    n_flit_rx = 0;
    n_stale_cred = 0;
    n_reject = 0;
  endfunction

  function void configure(dnb_pkg::fmt_e f, int unsigned rb);
    fmt = f;
    raw_bytes = rb;
  endfunction

  function void reset();
    s1_valid = 1'b0;
    o_ack = 1'b0;
    o_nak = 1'b0;
    o_seq = '0;
    last_good = 8'hFF;
    for (int c = 0; c < 3; c++) last_cred[c] = '0;
  endfunction

  // A delivered count of class c: never behind the last one delivered.
  function void cred_seen(int c, logic [11:0] v, flit_t f);
    if (12'(v - last_cred[c]) >= 12'd2048) begin
      n_stale_cred++;
      if (n_stale_cred <= 3) begin
        rpt.info($sformatf(
                 "%s: credit count of class %0d behind the last delivered: %0d after %0d (%s)",
                 name,
                 c,
                 v,
                 last_cred[c],
                 tb_retry_flit::kind(
                     f
                 ) == dnb_pkg::FK_CTRL ? "CTRL slot" : "DATA header"
                 ));
      end
    end else begin
      last_cred[c] = v;
    end
  endfunction

  // Extract the ack or nak of a delivered flit.
  function void extract_ack(flit_t f);
    dnb_pkg::ctrl_slot_t c;
    if (fmt == dnb_pkg::FMT_RAW) return;
    if (tb_retry_flit::kind(f) == dnb_pkg::FK_CTRL) begin
      c = tb_retry_flit::ctrl(f, fmt, raw_bytes);
      if (c.nak) begin
        o_nak = 1'b1;
        o_seq = c.ack_seq;
        return;
      end
      if (c.ack_valid) begin
        o_ack = 1'b1;
        o_seq = c.ack_seq;
        return;
      end
    end
    if (fmt == dnb_pkg::FMT_256 && tb_retry_flit::kind(f) != dnb_pkg::FK_IDLE) begin
      if (tb_retry_flit::ack_kind(f) == dnb_pkg::ACK_NAK) begin
        o_nak = 1'b1;
        o_seq = tb_retry_flit::ack_seq(f);
      end else if (tb_retry_flit::ack_kind(f) == dnb_pkg::ACK_ACK) begin
        o_ack = 1'b1;
        o_seq = tb_retry_flit::ack_seq(f);
      end
    end
  endfunction

  // corrupt, reject: the channel's tags of the flit on rx_* in this cycle.
  function void sample (bit corrupt, bit reject);
    dnb_pkg::ctrl_slot_t       c;
    logic                [1:0] k;
    bit                        deliver;
    o_ack = 1'b0;
    o_nak = 1'b0;
    if (vif.crc_err) n_crc_err++;
    if (vif.seq_err) n_seq_err++;
    if (vif.flit_rx) n_flit_rx++;
    rpt.check(vif.dec_valid === s1_valid, $sformatf(
              "%s: dec.valid=%0b in the cycle after the flit was presented=%0b",
              name,
              vif.dec_valid,
              s1_valid
              ));
    if (s1_valid) begin
      n_flits++;
      deliver = vif.dec_deliver;
      if (s1_reject) begin
        n_reject++;
        rpt.check(vif.dec_reject && !deliver, $sformatf(
                  "%s: a DATA flit for a destination not enabled: reject %0b, deliver %0b (%s %h)",
                  name,
                  vif.dec_reject,
                  deliver,
                  "header bits 15..0",
                  s1_flit[15:0]
                  ));
      end else begin
        rpt.check(!vif.dec_reject, $sformatf(
                  "%s: dec.reject for a flit of kind %0d to an enabled destination",
                  name,
                  tb_retry_flit::kind(
                      s1_flit
                  )
                  ));
      end
      k = tb_retry_flit::kind(s1_flit);
      if (s1_corrupt) begin
        n_drop_bad++;
        rpt.check(!deliver, $sformatf("%s: a corrupted flit (kind %0d) was delivered", name, k));
      end else if (k == dnb_pkg::FK_CTRL || fmt == dnb_pkg::FMT_RAW) begin
        rpt.check(
            deliver, $sformatf(
            "%s: a good %s flit was not delivered", name, k == dnb_pkg::FK_CTRL ? "CTRL" : "Raw"));
      end
      if (deliver && !s1_corrupt && !s1_reject) begin
        if (k == dnb_pkg::FK_DATA) begin
          sb.delivered(s1_flit);
          n_deliver_data++;
          last_good = last_good + 8'd1;
        end
        if (k == dnb_pkg::FK_CTRL) begin
          n_ctrl++;
          c = tb_retry_flit::ctrl(s1_flit, fmt, raw_bytes);
          if (c.cred_valid) begin
            rpt.check(
                sb.cred_known(tb_retry_flit::creds(c)), $sformatf(
                "%s: CTRL credits %h were never sent by the partner", name, tb_retry_flit::creds(c)
                ));
            cred_seen(0, c.cred_req, s1_flit);
            cred_seen(1, c.cred_rsp, s1_flit);
            cred_seen(2, c.cred_str, s1_flit);
          end
        end
        if (fmt == dnb_pkg::FMT_256 && k != dnb_pkg::FK_IDLE && s1_flit[23:22] != 2'd3) begin
          cred_seen(int'(s1_flit[23:22]), s1_flit[35:24], s1_flit);
        end
        extract_ack(s1_flit);
        if (o_ack) n_acks++;
        if (o_nak) n_naks++;
      end else if (!deliver && !s1_corrupt && k == dnb_pkg::FK_DATA) begin
        n_drop_good_data++;
      end
    end
    s1_valid = vif.rx_valid;
    s1_flit = vif.rx_flit;
    s1_corrupt = corrupt;
    s1_reject = reject;
  endfunction

  function void drive();
    vif.rx_ack_valid <= o_ack;
    vif.rx_nak_valid <= o_nak;
    vif.rx_ack_seq   <= o_seq;
    vif.rx_nak_seq   <= o_seq;
  endfunction
endclass
