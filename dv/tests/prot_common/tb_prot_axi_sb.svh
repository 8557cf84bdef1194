// tb_prot_axi_sb: AXI4 scoreboard of one direction of the protocol layer (part of
// tb_prot_pkg): the requesting die's subordinate port against the partner die's manager port.
// Reference model, from the protocol and formats sections of the specification:
//  - the partner's manager port replays every write and read of the subordinate port, per
//    channel in the same order, with the same ADDR, LEN, SIZE, BURST, LOCK, CACHE, PROT, QOS,
//    REGION, the same WSTRB and the same data on every strobed byte (an exclusive read may be
//    replayed with LOCK 0 on an ordinary tag, below OUTSTANDING: exclusive fallback); its ID is
//    a tag below OUTSTANDING + EXCL_TAGS (the ordinary tags, then the exclusive pins); requests
//    of one ID in flight at the partner share one tag, and a tag in flight
//    belongs to one ID;
//  - each request gets exactly one response on the subordinate port, with its original ID, in
//    request order per ID: the B's BRESP is the partner's BRESP for that request; R beats carry
//    the partner's RDATA and RRESP beat by beat with RLAST on beat LEN+1;
//  - after link loss (link_lost set by the test), any response may be SLVERR (the partner's
//    answer may be lost), a replayed W beat may have WSTRB zero (the partner completes bursts
//    cut by the loss), and every request is still answered exactly once. A request that the
//    requesting side has already answered (the link-loss drain) no longer counts for the tag
//    rules, though the partner may still hold it (a stale request). Requests answered by the
//    drain may never reach the partner, so after the loss a request at the partner is paired
//    with the next requested one of equal fields (ADDR, LEN, SIZE, BURST and the others) rather
//    than by count.
// The environment feeds it from the monitors once per AXI clock cycle.
class tb_prot_axi_sb;
  dnb_dv_report rpt;
  int unsigned bus_bytes;
  int unsigned outstanding;
  int unsigned tags;  // tags per direction: OUTSTANDING ordinary ones and the exclusive pins
  bit link_lost;
  // Requesting side, in subordinate-port order
  dnb_axi_txn a_wr[$];
  dnb_axi_txn a_rd[$];
  int unsigned a_wr_by_id[int unsigned][$];  // original ID -> write indexes unanswered
  int unsigned a_rd_by_id[int unsigned][$];
  int unsigned a_rbeat[int unsigned];  // read index -> beats answered
  bit a_wr_done[int unsigned];  // write index -> answered on the requesting side
  bit a_rd_done[int unsigned];  // read index -> answered on the requesting side
  // Partner side
  int unsigned n_b_wr;  // writes replayed so far
  int unsigned n_b_rd;
  int unsigned wr_next;  // requested write the next partner write pairs with, at the earliest
  int unsigned rd_next;
  int unsigned n_excl_fallback;  // exclusive reads replayed as ordinary ones
  int unsigned wr_tag_q[int unsigned][$];  // tag -> write indexes unanswered by partner
  int unsigned rd_tag_q[int unsigned][$];
  bit [1:0] b_exp[int unsigned];  // write index -> partner's BRESP
  dnb_axi_txn r_exp[int unsigned];  // read index -> partner's beats so far
  dnb_axi_txn wr_pend[int unsigned];  // write index -> partner's write awaiting the requester's
  // Counts
  int unsigned n_b;
  int unsigned n_r;
  int unsigned n_slverr_b;
  int unsigned n_slverr_r;

  function new(string name, int unsigned bus_bytes_i, int unsigned outstanding_i);
    rpt = new(name);
    bus_bytes = bus_bytes_i;
    outstanding = outstanding_i;
    tags = outstanding_i + dnb_cfg_pkg::EXCL_TAGS;
    link_lost = 0;
    n_b_wr = 0;
    n_b_rd = 0;
    wr_next = 0;
    rd_next = 0;
    n_b = 0;
    n_r = 0;
    n_slverr_b = 0;
    n_slverr_r = 0;
    n_excl_fallback = 0;
  endfunction

  // Requesting side --------------------------------------------------------------------------
  function void req_write(dnb_axi_txn t);
    int unsigned n = a_wr.size();
    a_wr_by_id[int'(t.id)].push_back(n);
    a_wr.push_back(t);
    if (wr_pend.exists(n)) begin
      compare_write(n, wr_pend[n]);
      wr_pend.delete(n);
    end
  endfunction

  function void req_read(dnb_axi_txn t);
    a_rd_by_id[int'(t.id)].push_back(a_rd.size());
    a_rbeat[a_rd.size()] = 0;
    a_rd.push_back(t);
  endfunction

  // Tag rules at the partner: the tag is in range, tag t's requests in flight have one
  // original ID, and that ID has no request in flight under another tag.
  // The oldest request of a tag's list that the requesting side has not answered, or -1.
  function int live_head(int unsigned q[$], dnb_axi_txn req[$], bit done[int unsigned]);
    foreach (q[i]) begin
      if (q[i] < req.size() && !done.exists(q[i])) return int'(q[i]);
    end
    return -1;
  endfunction

  function void check_tag(int unsigned tag_q[int unsigned][$], dnb_axi_txn req[$],
                          bit done[int unsigned], int unsigned tag, int unsigned n, string what);
    int unsigned id;
    int h;
    rpt.check(tag < tags, $sformatf("%s #%0d: tag %0d not below %0d", what, n, tag, tags));
    if (n >= req.size()) return;
    id = int'(req[n].id);
    if (tag_q.exists(tag)) begin
      h = live_head(tag_q[tag], req, done);
      if (h >= 0) begin
        rpt.check(int'(req[h].id) == id, $sformatf(
                  "%s #%0d: tag %0d in flight for ID %0h, now given to ID %0h",
                  what,
                  n,
                  tag,
                  req[h].id,
                  id
                  ));
      end
    end
    foreach (tag_q[u]) begin
      if (u != tag) begin
        h = live_head(tag_q[u], req, done);
        if (h >= 0 && int'(req[h].id) == id) begin
          rpt.error($sformatf(
                    "%s #%0d: ID %0h in flight under tag %0d and now tag %0d", what, n, id, u, tag
                    ));
        end
      end
    end
  endfunction

  // The requested burst that partner burst t pairs with: the next in order, or after a link loss
  // the next one with t's fields (the ones between were answered by the drain).
  function int unsigned pair(dnb_axi_txn req[$], ref int unsigned next, dnb_axi_txn t);
    int unsigned n = next;
    if (link_lost) begin
      for (int unsigned k = next; k < req.size(); k++) begin
        if (req[k].replayed_as(t)) begin
          n = k;
          break;
        end
      end
      if (n == next && next < req.size() && !req[next].replayed_as(t)) n = req.size();
    end
    next = n + 1;
    return n;
  endfunction

  // A replayed write at the partner's manager port. After link loss the partner completes a
  // cut burst with WSTRB zero beats, possibly before the requesting side has sent its last W
  // beat: the comparison then waits for the requesting side's write.
  function void rsp_write(dnb_axi_txn t);
    int unsigned n = pair(a_wr, wr_next, t);
    n_b_wr++;
    if (n >= a_wr.size()) begin
      if (link_lost) wr_pend[n] = t;
      else rpt.error($sformatf("partner write #%0d %s was never requested", n, t.req_str()));
    end else begin
      compare_write(n, t);
    end
    check_tag(wr_tag_q, a_wr, a_wr_done, int'(t.id), n, "write");
    wr_tag_q[int'(t.id)].push_back(n);
  endfunction

  function void compare_write(int unsigned n, dnb_axi_txn t);
    dnb_axi_txn a = a_wr[n];
    rpt.check(a.same_req(t), $sformatf(
              "write #%0d replayed as %s, requested %s", n, t.req_str(), a.req_str()));
    for (int unsigned k = 0; k < a.beats() && k < t.beats(); k++) begin
      bit [MAX_STRB_BITS-1:0] m = a.strb[k];
      bit ok = (t.strb[k] == m);
      for (int unsigned b = 0; b < bus_bytes; b++) begin
        if (m[b] && t.strb[k][b] && t.data[k][8*b+:8] != a.data[k][8*b+:8]) ok = 0;
      end
      if (link_lost && t.strb[k] == '0) ok = 1;
      rpt.check(ok, $sformatf(
                "write #%0d beat %0d: strobes %h or data differ (requested %h)", n, k, t.strb[k], m
                ));
    end
  endfunction

  function void rsp_read(dnb_axi_txn t);
    dnb_axi_txn  a;
    int unsigned n = pair(a_rd, rd_next, t);
    n_b_rd++;
    if (n >= a_rd.size()) begin
      rpt.error($sformatf("partner read #%0d %s was never requested", n, t.req_str()));
      return;
    end
    a = a_rd[n];
    rpt.check(a.replayed_as(t), $sformatf(
              "read #%0d replayed as %s, requested %s", n, t.req_str(), a.req_str()));
    // Exclusive fallback: an exclusive read replayed without LOCK, on an ordinary tag.
    if (a.lock && !t.lock) begin
      n_excl_fallback++;
      rpt.check(int'(t.id) < int'(outstanding), $sformatf(
                "read #%0d: exclusive read replayed as ordinary on exclusive tag %0d", n, t.id));
    end
    check_tag(rd_tag_q, a_rd, a_rd_done, int'(t.id), n, "read");
    rd_tag_q[int'(t.id)].push_back(n);
    r_exp[n] = new();
  endfunction

  // The partner's B (tag in b.id).
  function void rsp_b(dnb_axi_txn b);
    int unsigned tag = int'(b.id);
    int unsigned n;
    if (!wr_tag_q.exists(tag) || wr_tag_q[tag].size() == 0) begin
      rpt.error($sformatf("partner B for tag %0d with no write in flight", tag));
      return;
    end
    n = wr_tag_q[tag].pop_front();
    b_exp[n] = b.resp[0];
  endfunction

  function void rsp_r(dnb_axi_txn r);
    int unsigned tag = int'(r.id);
    int unsigned n;
    if (!rd_tag_q.exists(tag) || rd_tag_q[tag].size() == 0) begin
      rpt.error($sformatf("partner R for tag %0d with no read in flight", tag));
      return;
    end
    n = rd_tag_q[tag][0];
    // After link loss the requesting side may have finished the read with SLVERR already.
    if (!r_exp.exists(n)) r_exp[n] = new();
    r_exp[n].data.push_back(r.data[0]);
    r_exp[n].resp.push_back(r.resp[0]);
    if (r.last[0] || r_exp[n].data.size() == a_rd[n].beats()) void'(rd_tag_q[tag].pop_front());
  endfunction

  // Responses on the requesting side ---------------------------------------------------------
  function void req_b(dnb_axi_txn b);
    int unsigned id = int'(b.id);
    int unsigned n;
    n_b++;
    if (!a_wr_by_id.exists(id) || a_wr_by_id[id].size() == 0) begin
      rpt.error($sformatf("B for ID %0h with no write outstanding", id));
      return;
    end
    n = a_wr_by_id[id].pop_front();
    a_wr_done[n] = 1;
    if (b.resp[0] == RESP_SLVERR) n_slverr_b++;
    if (link_lost && b.resp[0] == RESP_SLVERR) begin
      rpt.check(1'b1, "link-loss SLVERR B");
    end else if (b_exp.exists(n)) begin
      rpt.check(b.resp[0] == b_exp[n], $sformatf(
                "write #%0d (ID %0h): BRESP %0d, partner %0d", n, id, b.resp[0], b_exp[n]));
    end else begin
      rpt.error($sformatf(
                "write #%0d (ID %0h): BRESP %0d before the partner answered (%0d replayed)",
                n,
                id,
                b.resp[0],
                n_b_wr
                ));
    end
    if (b_exp.exists(n)) b_exp.delete(n);
  endfunction

  function void req_r(dnb_axi_txn r);
    int unsigned id = int'(r.id);
    int unsigned n;
    int unsigned k;
    bit have;
    n_r++;
    if (!a_rd_by_id.exists(id) || a_rd_by_id[id].size() == 0) begin
      rpt.error($sformatf("R for ID %0h with no read outstanding", id));
      return;
    end
    n = a_rd_by_id[id][0];
    k = a_rbeat[n]++;
    rpt.check(r.last[0] == (k + 1 == a_rd[n].beats()), $sformatf(
              "read #%0d (ID %0h) beat %0d of %0d: RLAST %0b", n, id, k, a_rd[n].beats(), r.last[0]
              ));
    have = r_exp.exists(n) && r_exp[n].data.size() > k;
    if (r.resp[0] == RESP_SLVERR) n_slverr_r++;
    if (link_lost && r.resp[0] == RESP_SLVERR) begin
      rpt.check(1'b1, "link-loss SLVERR beat");
    end else if (have) begin
      rpt.check(r.resp[0] == r_exp[n].resp[k] && r.data[0] == r_exp[n].data[k], $sformatf(
                "read #%0d (ID %0h) beat %0d: RRESP %0d data %h, partner gave %0d %h%s",
                n,
                id,
                k,
                r.resp[0],
                r.data[0][63:0],
                r_exp[n].resp[k],
                r_exp[n].data[k][63:0],
                find_beat(
                    r.data[0]
                )
                ));
    end else begin
      rpt.error(
          $sformatf(
          "read #%0d (ID %0h) beat %0d: RRESP %0d before the partner sent it", n, id, k, r.resp[0]
          ));
    end
    if (k + 1 >= a_rd[n].beats() || r.last[0]) begin
      void'(a_rd_by_id[id].pop_front());
      a_rd_done[n] = 1;
      if (r_exp.exists(n)) r_exp.delete(n);
    end
  endfunction

  // Diagnosis of a data mismatch: which partner beat, if any, carried this data.
  function string find_beat(bit [MAX_DATA_BITS-1:0] d);
    foreach (r_exp[m]) begin
      foreach (r_exp[m].data[j]) begin
        if (r_exp[m].data[j] == d) return $sformatf(" (data of read #%0d beat %0d)", m, j);
      end
    end
    return " (no partner beat in flight has this data)";
  endfunction

  // The requesting side's domain was reset: its manager forgot every request in flight, so
  // none may be answered any more; the partner may still complete them (as after a link loss).
  function void forget_requests();
    foreach (a_wr_by_id[i]) foreach (a_wr_by_id[i][k]) a_wr_done[a_wr_by_id[i][k]] = 1;
    foreach (a_rd_by_id[i]) foreach (a_rd_by_id[i][k]) a_rd_done[a_rd_by_id[i][k]] = 1;
    a_wr_by_id.delete();
    a_rd_by_id.delete();
    link_lost = 1;
  endfunction

  // Requests of the subordinate port without their response yet.
  function int unsigned unanswered();
    int unsigned u = 0;
    foreach (a_wr_by_id[i]) u += a_wr_by_id[i].size();
    foreach (a_rd_by_id[i]) u += a_rd_by_id[i].size();
    return u;
  endfunction

  function void final_check();
    rpt.check(unanswered() == 0, $sformatf("%0d requests without a response", unanswered()));
    rpt.check(wr_pend.size() == 0, $sformatf("%0d partner writes never requested", wr_pend.size()));
    if (!link_lost) begin
      rpt.check(n_b_wr == a_wr.size() && n_b_rd == a_rd.size(), $sformatf(
                "partner saw %0d of %0d writes, %0d of %0d reads",
                n_b_wr,
                a_wr.size(),
                n_b_rd,
                a_rd.size()
                ));
    end
    rpt.info($sformatf(
             "writes %0d reads %0d B %0d R beats %0d SLVERR B %0d R %0d exclusive fallbacks %0d",
             a_wr.size(),
             a_rd.size(),
             n_b,
             n_r,
             n_slverr_b,
             n_slverr_r,
             n_excl_fallback
             ));
    rpt.summary();
  endfunction
endclass
