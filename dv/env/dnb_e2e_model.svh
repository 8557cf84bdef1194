// dnb_e2e_model: transaction-level reference model of one direction of a die pair (part of
// dnb_env_pkg), written from the protocol section of the specification: what the destination
// die's manager port and stream output must show, given what the source die's subordinate port
// and stream input were given, and what the source's subordinate port must answer, given what
// the destination's manager port was answered.
// Rules modelled:
//  - AW and AR reach the destination manager port in source order per channel (one request
//    class, in order), with every request field unchanged except the ID, which is the tag,
//    and LOCK of an exclusive read, which may arrive cleared (exclusive fallback):
//    outstanding requests of one source ID share one tag, and one tag serves one source ID at a
//    time (separate write and read tables);
//  - W beats arrive with the source's strobes and the data of every strobed byte;
//  - a B or R beat from the destination SoC for tag t answers the oldest request of t; the
//    source subordinate port gives it with the original ID, per ID in request order; RLAST on
//    the request's last beat;
//  - after a link loss, every request still unanswered is answered with SLVERR, once (a B
//    or the remaining R beats of a read whose answer the link lost, too); a write
//    burst in flight at the destination is completed there with its owed W beats at WSTRB
//    zero (protocol section, link loss): from the first beat with zero strobes on, every beat
//    of the burst has zero strobes. Such a write can reach the destination manager port
//    before the source SoC has given its last W beats (the source's owed beats are accepted
//    and discarded, and its B, SLVERR, comes after the last one): it is held as an early
//    write until the source's write completes, and must then be that write (requests keep
//    their order), with zero strobes at least on its last beat. Writes the source took ahead
//    of a write that reached the destination after a link loss never arrive (one request
//    class, in order): they were lost with the link and are answered with SLVERR;
//  - stream beats arrive in order with TDATA (kept bytes), TDEST and TUSER unchanged, TLAST,
//    and TKEEP all ones, or on a TLAST beat the first bytes when the source TKEEP was
//    contiguous from byte 0 (any other pattern is carried as all ones).
// Response codes (predict_rsp, set by a test): each request's response is predicted when it
// reaches the destination, from the destination SoC's error windows (err_map: the bench's
// configuration of that SoC, dnb_axi_err_map, whose rules the prediction retypes) and from a
// model of the SoC's exclusive monitors, one per destination ID (the tag), after the AMBA AXI
// rules for exclusive accesses: an exclusive read (LOCK as it arrived) with no beat in a window
// gets EXOKAY on every beat and sets its ID's monitor to the bytes it covers; an exclusive write
// outside the windows gets EXOKAY and writes only while its ID's monitor holds exactly its
// bytes, else OKAY and writes nothing; every write that writes a byte clears every monitor
// holding it. The destination's answer and the source's response are both checked against
// the prediction (so a response given to another request of the same ID shows). Requests
// that reach the destination in one cycle are taken reads first, as the SoC model does (the
// scoreboard's order). The prediction assumes no reset of the destination SoC.
// The model only predicts; dnb_e2e_scoreboard feeds it from the monitors and counts checks.
class dnb_e2e_model;
  string name;
  int unsigned bus_bytes;
  dnb_dv_pkg::dnb_dv_report rpt;

  // Requests taken on the source subordinate port, waiting for the destination manager port.
  dnb_axi_txn wr_to_dst[$];
  dnb_axi_txn rd_to_dst[$];
  // Requests at the destination, per tag, waiting for their responses.
  dnb_axi_txn wr_at_tag[int unsigned][$];
  dnb_axi_txn rd_at_tag[int unsigned][$];
  int unsigned wr_tag_id[int unsigned];  // tag -> source ID while in use
  int unsigned rd_tag_id[int unsigned];
  // Requests outstanding on the source subordinate port, per source ID, in request order.
  dnb_axi_txn wr_open[int unsigned][$];
  dnb_axi_txn rd_open[int unsigned][$];
  int unsigned rd_src_beat[int unsigned];  // beats given for the head read of an ID
  // Beats of each read as the destination SoC answered them (by request serial).
  bit [MAX_DATA_BITS-1:0] rd_data[int unsigned][$];
  bit [1:0] rd_resp[int unsigned][$];
  bit b_seen[int unsigned];
  bit [1:0] b_resp[int unsigned];
  // Stream beats in flight.
  dnb_axis_beat s_q[$];
  // Link state: set by the test when the link was lost with requests outstanding.
  bit link_lost;
  // Requests answered with SLVERR at the source after a link loss (by serial): one still on
  // its way may reach the destination later, or never (flushed); one already there may still
  // be answered by the destination SoC. They are kept apart so that their arrival or answer
  // is taken without a check of its result.
  bit dropped[int unsigned];
  bit rd_cut[int unsigned];  // reads whose remaining beats come with SLVERR (link lost)
  dnb_axi_txn wr_drop_at_tag[int unsigned][$];
  dnb_axi_txn rd_drop_at_tag[int unsigned][$];
  // Writes the destination completed at a link loss before the source SoC had given all of
  // their W beats (destination view, in arrival order), waiting for the source's write.
  dnb_axi_txn wr_early[$];
  // Counters for the reports.
  int unsigned n_wr;
  int unsigned n_rd;
  int unsigned n_b;
  int unsigned n_r;
  int unsigned n_s;
  int unsigned n_slverr;
  int unsigned n_early;  // writes that reached the destination before their source completed
  int unsigned n_lost;  // writes lost on their way at a link loss
  int unsigned serial;
  // Response prediction (see the header).
  bit predict_rsp;
  dnb_axi_err_map err_map;  // the destination SoC's error windows (null: none)
  bit [MAX_ADDR_BITS-1:0] xm_lo[int unsigned];  // destination ID -> bytes its monitor holds
  bit [MAX_ADDR_BITS-1:0] xm_hi[int unsigned];
  bit [1:0] exp_b[int unsigned];  // serial -> predicted BRESP
  bit [1:0] exp_r[int unsigned][$];  // serial -> predicted RRESP per beat
  int unsigned n_resp[4];  // responses at the source by code: B per write, R per beat
  int unsigned n_rlast;  // R beats with RLAST at the source
  int unsigned n_rsp_checked;  // source responses checked against a prediction (B or R beat)
  int unsigned n_overtake;  // responses that passed an older unanswered request of another ID

  function new(string n, int unsigned bus_bytes_i, dnb_dv_pkg::dnb_dv_report r);
    name = n;
    bus_bytes = bus_bytes_i;
    rpt = r;
    link_lost = 0;
    n_wr = 0;
    n_rd = 0;
    n_b = 0;
    n_r = 0;
    n_s = 0;
    n_slverr = 0;
    n_early = 0;
    n_lost = 0;
    serial = 0;
    predict_rsp = 0;
    err_map = null;
    n_resp = '{0, 0, 0, 0};
    n_rlast = 0;
    n_rsp_checked = 0;
    n_overtake = 0;
  endfunction

  // Everything in flight is forgotten (both dies were reset).
  function void flush();
    dropped.delete();
    rd_cut.delete();
    wr_drop_at_tag.delete();
    rd_drop_at_tag.delete();
    wr_early.delete();
    wr_to_dst.delete();
    rd_to_dst.delete();
    wr_at_tag.delete();
    rd_at_tag.delete();
    wr_tag_id.delete();
    rd_tag_id.delete();
    wr_open.delete();
    rd_open.delete();
    rd_src_beat.delete();
    rd_data.delete();
    rd_resp.delete();
    b_seen.delete();
    b_resp.delete();
    s_q.delete();
    xm_lo.delete();
    xm_hi.delete();
    exp_b.delete();
    exp_r.delete();
    link_lost = 0;
  endfunction

  function int unsigned outstanding();
    int unsigned n = 0;
    foreach (wr_open[id]) n += wr_open[id].size();
    foreach (rd_open[id]) n += rd_open[id].size();
    return n;
  endfunction

  // ---- source subordinate port: requests ----
  function void src_write(dnb_axi_txn t);
    dnb_axi_txn d;
    t.serial = serial++;
    wr_open[int'(t.id)].push_back(t);
    n_wr++;
    if (wr_early.size() != 0) begin
      // The oldest early write is this one: every source write ahead of it completed on the
      // source port before it (W follows AW order), and reached the destination or was lost.
      d = wr_early.pop_front();
      if (t.same_req(d)) begin
        check_beats(t, d, 1);
        dropped[t.serial] = 1;  // its B at the source is the link loss's SLVERR
        return;
      end
      rpt.error($sformatf(
                "%s: write %s at the destination that no source request explains (completed %s)",
                name,
                d.req_str(),
                "before its source write; the next source write is another"
                ));
    end
    wr_to_dst.push_back(t);
  endfunction

  function void src_read(dnb_axi_txn t);
    t.serial = serial++;
    rd_to_dst.push_back(t);
    rd_open[int'(t.id)].push_back(t);
    rd_data[t.serial] = {};
    rd_resp[t.serial] = {};
    n_rd++;
  endfunction

  // Tag rules for a request of source ID id arriving with tag tag (write or read table).
  function void check_tag(bit is_write, int unsigned tag, int unsigned id);
    string kind = is_write ? "write" : "read";
    int unsigned n_at_tag[int unsigned];
    int unsigned ids[int unsigned];
    if (is_write) begin
      foreach (wr_at_tag[t]) n_at_tag[t] = wr_at_tag[t].size();
      ids = wr_tag_id;
    end else begin
      foreach (rd_at_tag[t]) n_at_tag[t] = rd_at_tag[t].size();
      ids = rd_tag_id;
    end
    if (n_at_tag.exists(tag) && n_at_tag[tag] != 0) begin
      rpt.check(ids[tag] == id, $sformatf(
                "%s: %s tag %0d serves ID %0h and ID %0h at once", name, kind, tag, ids[tag], id));
    end
    foreach (n_at_tag[t]) begin
      if (t != tag && n_at_tag[t] != 0 && ids[t] == id) begin
        rpt.error(
            $sformatf(
            "%s: %s ID %0h on tags %0d and %0d at once (same ID, one tag)", name, kind, id, t, tag
            ));
      end
    end
    if (is_write) wr_tag_id[tag] = id;
    else rd_tag_id[tag] = id;
  endfunction

  // ---- destination manager port: requests ----
  // Beats of the destination's write d against the source's write s. With cut_ok (a link
  // loss), beats owed at the loss come with zero strobes from the first such beat to the last.
  function void check_beats(dnb_axi_txn s, dnb_axi_txn d, bit cut_ok);
    bit cut;
    cut = 0;
    for (int unsigned k = 0; k < s.beats() && k < d.beats(); k++) begin
      bit [MAX_DATA_BITS-1:0] m;
      if (k >= s.strb.size()) begin
        // A beat the source never gave (its AXI domain was reset): owed, zero strobes.
        rpt.check(cut_ok && d.strb[k] == '0, $sformatf(
                  "%s: write %s beat %0d, never given by the source, has strobes %0h",
                  name,
                  s.req_str(),
                  k,
                  d.strb[k]
                  ));
        rpt.check(d.last[k] == (k + 1 == d.beats()), $sformatf(
                  "%s: write %s WLAST on beat %0d", name, s.req_str(), k));
        cut = 1;
        continue;
      end
      m = '0;
      for (int unsigned b = 0; b < bus_bytes; b++) if (s.strb[k][b]) m[8*b+:8] = 8'hFF;
      if (cut_ok && d.strb[k] == '0 && (cut || s.strb[k] != '0)) cut = 1;
      if (cut) begin
        rpt.check(d.strb[k] == '0, $sformatf(
                  "%s: write %s beat %0d has strobes %0h after a beat owed at the link loss",
                  name,
                  s.req_str(),
                  k,
                  d.strb[k]
                  ));
        rpt.check(d.last[k] == (k + 1 == d.beats()), $sformatf(
                  "%s: write %s WLAST on beat %0d", name, s.req_str(), k));
        continue;
      end
      rpt.check(
          d.strb[k] == s.strb[k], $sformatf(
          "%s: write %s beat %0d strobes %0h, sent %0h", name, s.req_str(), k, d.strb[k], s.strb[k]
          ));
      rpt.check((d.data[k] & m) == (s.data[k] & m), $sformatf(
                "%s: write %s beat %0d data differs on strobed bytes", name, s.req_str(), k));
      rpt.check(d.last[k] == (k + 1 == d.beats()), $sformatf(
                "%s: write %s WLAST on beat %0d", name, s.req_str(), k));
    end
  endfunction

  function void dst_write(dnb_axi_txn d);
    dnb_axi_txn        s;
    int unsigned       tag;
    int                j;
    int                n_ahead;
    bit          [1:0] code;
    tag  = int'(d.id);
    code = predict_rsp ? predict_write(d) : RESP_OKAY;
    if (link_lost) begin
      // Requests arrive in the source's order: the first waiting source write with d's fields
      // is d, and every write ahead of it was lost with the link (never arrives; the source
      // answers it with SLVERR). With none, d came before its source write was complete.
      j = -1;
      for (int i = 0; i < wr_to_dst.size() && j < 0; i++) if (wr_to_dst[i].same_req(d)) j = i;
      n_ahead = (j < 0) ? wr_to_dst.size() : j;
      repeat (n_ahead) begin
        s = wr_to_dst.pop_front();
        if (!dropped.exists(s.serial)) n_lost++;
        dropped[s.serial] = 1;
      end
      if (j < 0) begin
        rpt.check(d.strb[d.beats()-1] == '0, $sformatf(
                  "%s: write %s at the destination before its source gave the last W beat, %s",
                  name,
                  d.req_str(),
                  "with strobes on its last beat"
                  ));
        wr_early.push_back(d);
        wr_drop_at_tag[tag].push_back(d);
        n_early++;
        return;
      end
    end else begin
      // Dropped requests that never arrived (flushed at the link loss) are skipped.
      while (wr_to_dst.size() != 0 && dropped.exists(
          wr_to_dst[0].serial
      ) && !wr_to_dst[0].same_req(
          d
      )) begin
        void'(wr_to_dst.pop_front());
      end
    end
    if (wr_to_dst.size() == 0) begin
      rpt.error($sformatf(
                "%s: write %s at the destination that no source request explains", name, d.req_str()
                ));
      return;
    end
    s = wr_to_dst.pop_front();
    rpt.check(s.same_req(d), $sformatf(
              "%s: write fields: sent %s, arrived %s", name, s.req_str(), d.req_str()));
    check_beats(s, d, link_lost);
    if (dropped.exists(s.serial)) begin
      wr_drop_at_tag[tag].push_back(s);
      return;
    end
    check_tag(1, tag, int'(s.id));
    wr_at_tag[tag].push_back(s);
    if (predict_rsp) exp_b[s.serial] = code;
  endfunction

  function void dst_read(dnb_axi_txn d);
    dnb_axi_txn  s;
    int unsigned tag;
    bit    [1:0] codes[$];
    if (predict_rsp) predict_read(d, codes);
    // Dropped requests that never arrived (flushed at the link loss) are skipped.
    while (rd_to_dst.size() != 0 && dropped.exists(
        rd_to_dst[0].serial
    ) && !rd_to_dst[0].replayed_as(
        d
    )) begin
      void'(rd_to_dst.pop_front());
    end
    if (rd_to_dst.size() == 0) begin
      rpt.error($sformatf(
                "%s: read %s at the destination that no source request explains", name, d.req_str()
                ));
      return;
    end
    s   = rd_to_dst.pop_front();
    tag = int'(d.id);
    rpt.check(s.replayed_as(d), $sformatf(
              "%s: read fields: sent %s, arrived %s", name, s.req_str(), d.req_str()));
    if (dropped.exists(s.serial)) begin
      rd_drop_at_tag[tag].push_back(s);
      return;
    end
    check_tag(0, tag, int'(s.id));
    rd_at_tag[tag].push_back(s);
    if (predict_rsp) exp_r[s.serial] = codes;
  endfunction

  // ---- response prediction (see the header) ----
  function bit [1:0] window_code(bit [MAX_ADDR_BITS-1:0] a);
    return (err_map == null) ? RESP_OKAY : err_map.code_at(a);
  endfunction

  // Bytes an exclusive access covers: LEN+1 beats of SIZE from its address aligned to the total.
  function void excl_bytes(dnb_axi_txn d, output bit [MAX_ADDR_BITS-1:0] lo,
                           output bit [MAX_ADDR_BITS-1:0] hi);
    bit [MAX_ADDR_BITS-1:0] total = MAX_ADDR_BITS'(d.beats()) << d.size;
    lo = d.addr & ~(total - 1);
    hi = lo + total - 1;
  endfunction

  // Per-beat RRESP of a read as it reached the destination; an exclusive one may set a monitor.
  function void predict_read(dnb_axi_txn d, output bit [1:0] codes[$]);
    bit in_win = 0;
    bit [1:0] plain = RESP_OKAY;
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    codes.delete();
    for (int unsigned k = 0; k < d.beats(); k++) begin
      codes.push_back(window_code(d.beat_addr(k)));
      if (codes[k] != RESP_OKAY) in_win = 1;
    end
    if (d.lock && !in_win) begin
      plain = RESP_EXOKAY;
      excl_bytes(d, lo, hi);
      xm_lo[int'(d.id)] = lo;
      xm_hi[int'(d.id)] = hi;
    end
    foreach (codes[k]) if (codes[k] == RESP_OKAY) codes[k] = plain;
  endfunction

  // BRESP of a write as it reached the destination, and its effect on the monitors.
  function bit [1:0] predict_write(dnb_axi_txn d);
    bit [1:0] w = RESP_OKAY;
    bit [MAX_ADDR_BITS-1:0] lo;
    bit [MAX_ADDR_BITS-1:0] hi;
    int unsigned tag = int'(d.id);
    for (int unsigned k = 0; k < d.beats(); k++) begin
      bit [1:0] c = window_code(d.beat_addr(k));
      if (c == RESP_DECERR) w = RESP_DECERR;
      else if (c == RESP_SLVERR && w == RESP_OKAY) w = RESP_SLVERR;
    end
    if (w != RESP_OKAY) return w;
    if (!d.lock) begin
      monitors_written(d);
      return RESP_OKAY;
    end
    excl_bytes(d, lo, hi);
    if (xm_lo.exists(tag) && xm_lo[tag] == lo && xm_hi[tag] == hi) begin
      monitors_written(d);
      return RESP_EXOKAY;
    end
    return RESP_OKAY;
  endfunction

  // A write d writes its strobed bytes: every monitor holding one of them is cleared.
  function void monitors_written(dnb_axi_txn d);
    int unsigned hit[$];
    if (xm_lo.size() == 0) return;
    for (int unsigned k = 0; k < d.beats(); k++) begin
      bit [MAX_ADDR_BITS-1:0] base = d.beat_addr(k) & ~MAX_ADDR_BITS'(bus_bytes - 1);
      for (int unsigned b = 0; b < bus_bytes; b++) begin
        if (!d.strb[k][b]) continue;
        foreach (xm_lo[i]) begin
          if (base + MAX_ADDR_BITS'(b) >= xm_lo[i] && base + MAX_ADDR_BITS'(b) <= xm_hi[i]) begin
            hit.push_back(i);
          end
        end
      end
    end
    foreach (hit[i]) begin
      xm_lo.delete(hit[i]);
      xm_hi.delete(hit[i]);
    end
  endfunction

  // The response of request s of ID id passes an older unanswered request of another ID.
  function void count_overtake(ref dnb_axi_txn q[int unsigned][$], int unsigned id, dnb_axi_txn s);
    foreach (q[i]) begin
      if (i != id && q[i].size() != 0 && q[i][0].serial < s.serial) begin
        n_overtake++;
        return;
      end
    end
  endfunction

  // ---- destination manager port: responses from the destination SoC ----
  function void dst_b(int unsigned tag, bit [1:0] resp);
    dnb_axi_txn s;
    // Answers to dropped requests come first: they are the tag's oldest.
    if (wr_drop_at_tag.exists(tag) && wr_drop_at_tag[tag].size() != 0) begin
      void'(wr_drop_at_tag[tag].pop_front());
      return;
    end
    if (!wr_at_tag.exists(tag) || wr_at_tag[tag].size() == 0) begin
      rpt.error($sformatf("%s: B for tag %0d with no write of that tag", name, tag));
      return;
    end
    s = wr_at_tag[tag].pop_front();
    b_seen[s.serial] = 1;
    b_resp[s.serial] = resp;
    if (exp_b.exists(s.serial)) begin
      rpt.check(resp == exp_b[s.serial], $sformatf(
                "%s: the destination SoC answered %s (tag %0d) with BRESP %0d, predicted %0d",
                name,
                s.req_str(),
                tag,
                resp,
                exp_b[s.serial]
                ));
    end
  endfunction

  function void dst_r(int unsigned tag, bit [MAX_DATA_BITS-1:0] data, bit [1:0] resp, bit last);
    dnb_axi_txn s;
    if (rd_drop_at_tag.exists(tag) && rd_drop_at_tag[tag].size() != 0) begin
      if (last) void'(rd_drop_at_tag[tag].pop_front());
      return;
    end
    if (!rd_at_tag.exists(tag) || rd_at_tag[tag].size() == 0) begin
      rpt.error($sformatf("%s: R beat for tag %0d with no read of that tag", name, tag));
      return;
    end
    s = rd_at_tag[tag][0];
    if (exp_r.exists(s.serial) && rd_resp[s.serial].size() < exp_r[s.serial].size()) begin
      rpt.check(resp == exp_r[s.serial][rd_resp[s.serial].size()], $sformatf(
                "%s: the destination SoC answered %s (tag %0d) beat %0d with RRESP %0d, %s %0d",
                name,
                s.req_str(),
                tag,
                rd_resp[s.serial].size(),
                resp,
                "predicted",
                exp_r[s.serial][rd_resp[s.serial].size()]
                ));
    end
    rd_data[s.serial].push_back(data);
    rd_resp[s.serial].push_back(resp);
    if (rd_data[s.serial].size() == s.beats()) void'(rd_at_tag[tag].pop_front());
  endfunction

  // ---- source subordinate port: responses ----
  virtual function void src_b(int unsigned id, bit [1:0] resp);
    dnb_axi_txn s;
    n_b++;
    if (!wr_open.exists(id) || wr_open[id].size() == 0) begin
      rpt.error($sformatf("%s: B for ID %0h with no write outstanding", name, id));
      return;
    end
    s = wr_open[id].pop_front();
    n_resp[resp]++;
    count_overtake(wr_open, id, s);
    if (exp_b.exists(s.serial) && !(link_lost && resp == RESP_SLVERR)) begin
      rpt.check(resp == exp_b[s.serial], $sformatf(
                "%s: B of %s is %0d, predicted %0d", name, s.req_str(), resp, exp_b[s.serial]));
      n_rsp_checked++;
    end
    exp_b.delete(s.serial);
    if (b_seen.exists(s.serial) && link_lost && resp == RESP_SLVERR) begin
      // The destination's answer was lost with the link: SLVERR instead.
      n_slverr++;
      b_seen.delete(s.serial);
      b_resp.delete(s.serial);
    end else if (b_seen.exists(s.serial)) begin
      rpt.check(resp == b_resp[s.serial], $sformatf(
                "%s: B of %s is %0d, the destination answered %0d",
                name,
                s.req_str(),
                resp,
                b_resp[s.serial]
                ));
      b_seen.delete(s.serial);
      b_resp.delete(s.serial);
    end else begin
      rpt.check(link_lost && resp == RESP_SLVERR, $sformatf(
                "%s: B of %s (resp %0d) before the destination answered it%s",
                name,
                s.req_str(),
                resp,
                link_lost ? "" : " (link up)"
                ));
      n_slverr++;
      drop_request(s);
    end
  endfunction

  virtual function void src_r(int unsigned id, bit [MAX_DATA_BITS-1:0] data, bit [1:0] resp,
                              bit last);
    dnb_axi_txn s;
    int unsigned k;
    bit [MAX_DATA_BITS-1:0] m;
    bit predicted;
    n_r++;
    if (!rd_open.exists(id) || rd_open[id].size() == 0) begin
      rpt.error($sformatf("%s: R beat for ID %0h with no read outstanding", name, id));
      return;
    end
    s = rd_open[id][0];
    k = rd_src_beat.exists(id) ? rd_src_beat[id] : 0;
    n_resp[resp]++;
    if (last) n_rlast++;
    if (k == 0) count_overtake(rd_open, id, s);
    predicted = exp_r.exists(s.serial) && k < exp_r[s.serial].size();
    if (predicted && !(link_lost && resp == RESP_SLVERR)) begin
      rpt.check(resp == exp_r[s.serial][k], $sformatf(
                "%s: RRESP %0d of %s beat %0d, predicted %0d",
                name,
                resp,
                s.req_str(),
                k,
                exp_r[s.serial][k]
                ));
      n_rsp_checked++;
    end
    rpt.check(last == (k + 1 == s.beats()), $sformatf(
              "%s: RLAST=%0b on beat %0d of %s", name, last, k, s.req_str()));
    if (k < rd_data[s.serial].size() && link_lost && resp == RESP_SLVERR) begin
      // Beats the destination gave but the link lost: the remaining beats come with SLVERR.
      if (!rd_cut.exists(s.serial)) n_slverr++;
      rd_cut[s.serial] = 1;
    end else if (k < rd_data[s.serial].size()) begin
      rpt.check(!rd_cut.exists(s.serial), $sformatf(
                "%s: R beat %0d of %s after an SLVERR beat of the same read", name, k, s.req_str()
                ));
      m = lane_bits(s.lane_mask(k, bus_bytes));
      rpt.check(resp == rd_resp[s.serial][k], $sformatf(
                "%s: RRESP of %s beat %0d", name, s.req_str(), k));
      rpt.check((data & m) == (rd_data[s.serial][k] & m), $sformatf(
                "%s: R data of %s beat %0d differs from the destination's", name, s.req_str(), k));
    end else begin
      rpt.check(link_lost && resp == RESP_SLVERR, $sformatf(
                "%s: R beat %0d of %s (resp %0d) before the destination gave it%s",
                name,
                k,
                s.req_str(),
                resp,
                link_lost ? "" : " (link up)"
                ));
      if (!rd_cut.exists(s.serial)) n_slverr++;
      rd_cut[s.serial] = 1;
    end
    if (k + 1 == s.beats() || last) begin
      void'(rd_open[id].pop_front());
      rd_src_beat[id] = 0;
      if (k + 1 > rd_data[s.serial].size()) drop_request(s);
      rd_data.delete(s.serial);
      rd_resp.delete(s.serial);
      rd_cut.delete(s.serial);
      exp_r.delete(s.serial);
    end else begin
      rd_src_beat[id] = k + 1;
    end
  endfunction

  // The source die's AXI domain was reset alone, its SoC with it: every request outstanding on
  // the source port is forgotten there (no response may come for it, so a later one is
  // reported as a response with nothing outstanding) and dropped: one on its way may still
  // reach the destination, and one there may still be answered, both unchecked. cut: the
  // writes whose AW the source port had taken without all of their W beats, in AW order, each
  // with the beats it was given; at the destination their owed beats have zero strobes.
  function void src_reset(dnb_axi_txn cut[$]);
    dnb_axi_txn d;
    foreach (wr_open[id]) foreach (wr_open[id][i]) drop_request(wr_open[id][i]);
    foreach (rd_open[id]) foreach (rd_open[id][i]) drop_request(rd_open[id][i]);
    wr_open.delete();
    rd_open.delete();
    rd_src_beat.delete();
    rd_cut.delete();
    rd_data.delete();
    rd_resp.delete();
    b_seen.delete();
    b_resp.delete();
    foreach (cut[i]) begin
      cut[i].serial = serial++;
      n_wr++;
      if (wr_early.size() != 0 && cut[i].same_req(wr_early[0])) begin
        d = wr_early.pop_front();
        check_beats(cut[i], d, 1);
      end else begin
        dropped[cut[i].serial] = 1;
        wr_to_dst.push_back(cut[i]);
      end
    end
  endfunction

  // A request answered with SLVERR after link loss may never reach the destination, or may
  // have reached it without an answer: it is marked dropped (see dropped).
  function void drop_request(dnb_axi_txn s);
    dropped[s.serial] = 1;
    if (s.is_write) begin
      foreach (wr_at_tag[t])
      foreach (wr_at_tag[t][i])
      if (wr_at_tag[t][i] == s) begin
        wr_at_tag[t].delete(i);
        wr_drop_at_tag[t].push_back(s);
        return;
      end
    end else begin
      foreach (rd_at_tag[t])
      foreach (rd_at_tag[t][i])
      if (rd_at_tag[t][i] == s) begin
        rd_at_tag[t].delete(i);
        rd_drop_at_tag[t].push_back(s);
        return;
      end
    end
  endfunction

  // Writes at the destination still waiting for their source write (early writes).
  function int unsigned unexplained();
    return wr_early.size();
  endfunction

  // Requests on their way to the destination, dropped ones not counted.
  function int unsigned to_dst();
    int unsigned n = 0;
    foreach (wr_to_dst[i]) if (!dropped.exists(wr_to_dst[i].serial)) n++;
    foreach (rd_to_dst[i]) if (!dropped.exists(rd_to_dst[i].serial)) n++;
    return n;
  endfunction

  static function bit [MAX_DATA_BITS-1:0] lane_bits(bit [MAX_STRB_BITS-1:0] lanes);
    bit [MAX_DATA_BITS-1:0] m = '0;
    for (int unsigned b = 0; b < MAX_STRB_BITS; b++) if (lanes[b]) m[8*b+:8] = 8'hFF;
    return m;
  endfunction

  // ---- stream ----
  virtual function void src_stream(dnb_axis_beat b);
    s_q.push_back(b);
  endfunction

  // TKEEP the destination must show for a source beat (protocol section, TX bridge).
  function bit [MAX_STRB_BITS-1:0] expected_keep(dnb_axis_beat b);
    bit [MAX_STRB_BITS-1:0] all;
    bit [MAX_STRB_BITS-1:0] k;
    all = '0;
    for (int unsigned i = 0; i < bus_bytes; i++) all[i] = 1'b1;
    k = b.keep & all;
    if (!b.last) return all;
    if (k != '0 && ((k & (k + 1)) == '0)) return k;  // contiguous from byte 0
    return all;
  endfunction

  virtual function void dst_stream(dnb_axis_beat d, output longint unsigned sent_at);
    dnb_axis_beat s;
    bit [MAX_STRB_BITS-1:0] k;
    n_s++;
    sent_at = 0;
    if (s_q.size() == 0) begin
      rpt.error($sformatf("%s: stream %s with no beat sent", name, d.str()));
      return;
    end
    s = s_q.pop_front();
    sent_at = s.t_hs;
    k = expected_keep(s);
    rpt.check(d.keep == k && d.last == s.last && d.dest == s.dest && d.user == s.user, $sformatf(
              "%s: stream beat: sent %s (keep expected %0h), got %s", name, s.str(), k, d.str()));
    rpt.check((d.data & lane_bits(k)) == (s.data & lane_bits(k)), $sformatf(
              "%s: stream %s data differs on kept bytes", name, s.str()));
  endfunction
endclass
