// Packer model of one side: offers DATA flits (and CTRL flits with credits) on dnb_retry_tx.in
// with valid/ready, holding each offer until it is taken. Credit fields (CTRL slot, 256-byte
// header) carry the side's current cumulative released counts, as the packer takes them from
// the same FDI counts the retry transmitter gets on cred_i. Knobs:
// enabled, valid_pct (offer rate), ctrl_pm (CTRL flits per thousand offers), ctrl_when_full
// (while the side's buffer holds RETRY_DEPTH unacknowledged flits, the first new offer and then
// half of them are CTRL flits; a DATA flit offered then is held until an ack makes room) and
// data_limit (stop after that many DATA flits; 0: no limit). Accepted DATA flits go to the
// direction's scoreboard.
typedef class tb_retry_tx_monitor;

class tb_retry_source;
  typedef tb_crc_model::flit_t flit_t;

  virtual tb_retry_side_if        vif;
  tb_retry_scoreboard             sb;
  dnb_pkg::fmt_e                  fmt;
  int unsigned                    raw_bytes;
  int unsigned                    id_base;
  tb_retry_tx_monitor             mon;  // the side's transmitter monitor (unacknowledged count)
  bit                             enabled;
  bit                             ctrl_when_full;
  bit                             full_ctrl_sent;  // a CTRL flit offered in this full stretch
  int unsigned                    valid_pct;
  int unsigned                    ctrl_pm;
  int unsigned                    data_limit;
  int unsigned                    n_data;
  int unsigned                    n_ctrl;
  int unsigned                    n_data_phase;
  logic                    [35:0] cred_now;

  function new(virtual tb_retry_side_if v, tb_retry_scoreboard s, int unsigned base);
    vif = v;
    sb = s;
    id_base = base;
    enabled = 1'b0;
    ctrl_when_full = 1'b0;
    full_ctrl_sent = 1'b0;
    mon = null;
    valid_pct = 100;
    ctrl_pm = 0;
    data_limit = 0;
    n_data = 0;
    n_ctrl = 0;
    n_data_phase = 0;
    cred_now = '0;
  endfunction

  // Current cumulative released counts {STREAM, RSP, REQ}.
  function void set_cred(logic [35:0] c);
    cred_now = c;
  endfunction

  function void configure(dnb_pkg::fmt_e f, int unsigned rb);
    fmt = f;
    raw_bytes = rb;
  endfunction

  // Start offering: at most limit DATA flits from now (0: no limit).
  function void start(int unsigned pct, int unsigned cpm, int unsigned limit);
    enabled = 1'b1;
    valid_pct = pct;
    ctrl_pm = cpm;
    data_limit = limit;
    n_data_phase = 0;
  endfunction

  function void stop();
    enabled = 1'b0;
  endfunction

  // 1 while an offer is pending.
  function bit busy();
    return vif.src_valid === 1'b1;
  endfunction

  function void sample ();
    flit_t f;
    if (vif.src_valid && vif.src_ready) begin
      f = vif.src_flit;
      if (tb_retry_flit::kind(f) == dnb_pkg::FK_DATA) begin
        sb.sent(f);
        n_data++;
        n_data_phase++;
      end else begin
        n_ctrl++;
      end
    end
  endfunction

  function void drive();
    flit_t f;
    bit    full;
    if (vif.src_valid && !vif.src_ready) return;  // hold the offer
    if (!enabled || (data_limit != 0 && n_data_phase >= data_limit) || $urandom_range(
            99, 0
        ) >= valid_pct) begin
      vif.src_valid <= 1'b0;
      vif.src_flit  <= {64{$urandom}};
      return;
    end
    full = ctrl_when_full && mon != null && mon.unacked() >= mon.depth;
    if (!full) full_ctrl_sent = 1'b0;
    if ($urandom_range(
            999, 0
        ) < ctrl_pm || (full && (!full_ctrl_sent || $urandom_range(
            1, 0
        ) != 0))) begin
      if (full) full_ctrl_sent = 1'b1;
      f = tb_retry_flit::make_ctrl(fmt, raw_bytes, cred_now);
    end else begin
      f = tb_retry_flit::make_data(fmt, raw_bytes, id_base + n_data + 1, cred_now);
    end
    vif.src_valid <= 1'b1;
    vif.src_flit  <= f;
  endfunction
endclass
