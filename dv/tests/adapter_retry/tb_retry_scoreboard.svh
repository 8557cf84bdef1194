// End-to-end scoreboard of one direction: every DATA flit accepted by the sending side's
// retry transmitter must be delivered by the receiving side's retry receiver exactly once, in
// order, with its content (tb_retry_flit::payload_mask) unchanged. Also keeps the set of credit
// triples the sending side may put into CTRL flits, for the unpacker model's credit check.
class tb_retry_scoreboard;
  typedef tb_crc_model::flit_t flit_t;

  dnb_dv_pkg::dnb_dv_report rpt;
  string                    name;
  dnb_pkg::fmt_e            fmt;
  int unsigned              raw_bytes;
  flit_t                    mask;
  flit_t                    exp_q          [$];
  bit                       cred_sent[logic     [35:0]];
  int unsigned              n_sent;
  int unsigned              n_delivered;
  int unsigned              last_id;

  function new(string sb_name, dnb_dv_pkg::dnb_dv_report report);
    name = sb_name;
    rpt = report;
    n_sent = 0;
    n_delivered = 0;
    last_id = 0;
  endfunction

  function void configure(dnb_pkg::fmt_e f, int unsigned rb);
    fmt = f;
    raw_bytes = rb;
    mask = tb_retry_flit::payload_mask(f, rb);
  endfunction

  function void sent(flit_t f);
    exp_q.push_back(f & mask);
    n_sent++;
  endfunction

  function void add_cred(logic [35:0] c);
    cred_sent[c] = 1'b1;
  endfunction

  function bit cred_known(logic [35:0] c);
    return cred_sent.exists(c);
  endfunction

  function void delivered(flit_t f);
    flit_t       got;
    int unsigned gid;
    int          pos;
    got = f & mask;
    gid = tb_retry_flit::id(f, fmt, raw_bytes);
    if (exp_q.size() == 0) begin
      rpt.error($sformatf(
                "%s: DATA flit id %0d delivered with nothing outstanding (duplicate)", name, gid));
      return;
    end
    if (got == exp_q[0]) begin
      rpt.check(1'b1, "");
      void'(exp_q.pop_front());
      n_delivered++;
      last_id = gid;
      return;
    end
    pos = -1;
    foreach (exp_q[i]) if (pos < 0 && exp_q[i] == got) pos = i;
    if (pos > 0) begin
      rpt.error($sformatf(
                "%s: DATA flit id %0d delivered, expected id %0d: %0d flits lost",
                name,
                gid,
                tb_retry_flit::id(
                    exp_q[0], fmt, raw_bytes
                ),
                pos
                ));
      for (int i = 0; i <= pos; i++) void'(exp_q.pop_front());
    end else begin
      rpt.error($sformatf(
                "%s: DATA flit id %0d delivered, expected id %0d (duplicate or corrupt)",
                name,
                gid,
                tb_retry_flit::id(
                    exp_q[0], fmt, raw_bytes
                )
                ));
    end
  endfunction

  function int unsigned outstanding();
    return exp_q.size();
  endfunction

  function void final_check();
    rpt.check(exp_q.size() == 0, $sformatf("%s: %0d DATA flits never delivered", name, exp_q.size()
              ));
    rpt.check(n_sent > 0, $sformatf("%s: no DATA flit was sent", name));
  endfunction
endclass
