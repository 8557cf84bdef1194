// tb_lead_fdi_mon: FDI item monitor of one direction of the protocol layer bench (part of
// tb_prot_lead_pkg): the sending die's transmit items and the receiving die's receive slots.
// Written from the interfaces section (FDI transmit items, receive, credits) and the formats
// section (protocol messages in slots, W strobes, credits) of the specification.
//  - Items: counted per class by kind (header item, beat item) and lead count, and by shape:
//    the message names of the item's header slots then its beat, e.g. "AW+WS+WS+W" (an AW with
//    its first W beat and that beat's two WS slots), "H:AR" (a header item).
//  - Request class decode: each AW header's fields against the test's next write (AW order),
//    then per W beat its implied strobe (tb_lead_strb) against the write's WSTRB: a beat whose
//    WSTRB is its implied strobe has no WS slot before it, any other has its WS slots (part 0
//    first, all parts) before its data (an AW or AR header between them is counted), and they
//    give its WSTRB; the strobed data bytes equal the write's. An AW slot that leads a beat
//    item is the first slot of the item and the beat is its burst's first (no earlier burst
//    still owes beats). AR headers between two W beats of one burst are counted.
//  - Response and stream classes: an R (SH) header gives 1 to 8 beats that follow before the
//    next R (SH) header; a lead slot of these classes is an R (SH) header that opens a group.
//    B header items may come between the beats of an R group (they pass R items). R
//    group sizes, B headers, SH groups whose TDEST differs from the previous group's, and SH
//    groups whose last beat has TLAST with fewer than all bytes are counted.
//  - Credits: per class, slots sent (1 per header item, BEAT_SLOTS + lead count per beat item;
//    none for a B header item, which costs no credit and takes no pool slot) less the sender's
//    cred_partner (modulo 4096) stays within the pool: the sender's counter neither goes
//    negative nor above its pool; slots received (B header slots apart) less the receiver's
//    cred_released stays within the pool too. At the end every slot sent was received, freed
//    and returned, and every B header sent was received.
class tb_lead_fdi_mon;
  localparam int unsigned NCL = 3;
  localparam int unsigned SB = 128;
  localparam int unsigned ML = 3;
  localparam int unsigned WS_BITS = 120;
  localparam int unsigned MAX_GROUP = 8;
  localparam bit [3:0] M_AW = 4'd1;
  localparam bit [3:0] M_AR = 4'd2;
  localparam bit [3:0] M_WS = 4'd3;
  localparam bit [3:0] M_B = 4'd4;
  localparam bit [3:0] M_R = 4'd5;
  localparam bit [3:0] M_SH = 4'd6;
  localparam int unsigned C_REQ = 0;
  localparam int unsigned C_RSP = 1;
  localparam int unsigned C_STR = 2;

  typedef bit [SB-1:0] slot_t;

  dnb_dv_report rpt;
  string name;
  int unsigned bus_bytes;
  int unsigned bs;
  int unsigned nparts;
  int unsigned pool;

  // Item counts.
  longint unsigned n_hdr_items[NCL];
  longint unsigned n_beat_items[NCL][ML+1];
  longint unsigned shapes[string];  // "<class>:<shape>" -> items

  // Request class.
  dnb_axi_txn exp_wr[$];  // the test's writes in AW order
  dnb_axi_txn aw_q[$];  // AW headers seen whose W beats are not all seen
  int unsigned w_beat;  // next beat of aw_q[0]
  bit [ML*WS_BITS-1:0] ws_strb;  // strobe bits of the WS parts seen (wider than any strobe)
  int unsigned ws_parts;
  longint unsigned partial[string];  // burst kind -> beats with WS slots
  longint unsigned n_implied_part;  // beats without WS whose implied strobe is not all ones
  longint unsigned n_ar_in_burst;
  longint unsigned n_ws_split;  // AW or AR headers between WS slots and their beat
  longint unsigned n_w;

  // Response class.
  int unsigned r_left;
  longint unsigned r_groups[MAX_GROUP+1];
  longint unsigned n_b;
  longint unsigned n_b_recv;  // B header slots received

  // Stream class.
  int unsigned sh_left;
  int sh_dest;
  longint unsigned sh_groups[MAX_GROUP+1];
  longint unsigned n_sh_dest_change;
  longint unsigned n_sh_short_last;

  // Credits, per class: slots sent and received, modulo 4096 and in all.
  bit [11:0] sent[NCL];
  bit [11:0] recv[NCL];
  longint unsigned slots_sent[NCL];
  longint unsigned slots_recv[NCL];

  function new(string name_i, int unsigned bus_bytes_i, int unsigned nparts_i, int unsigned pool_i);
    name = name_i;
    rpt = new(name_i);
    bus_bytes = bus_bytes_i;
    bs = bus_bytes_i / 16;
    nparts = nparts_i;
    pool = pool_i;
    w_beat = 0;
    ws_strb = '0;
    ws_parts = 0;
    n_implied_part = 0;
    n_ar_in_burst = 0;
    n_ws_split = 0;
    n_w = 0;
    r_left = 0;
    n_b = 0;
    n_b_recv = 0;
    sh_left = 0;
    sh_dest = -1;
    n_sh_dest_change = 0;
    n_sh_short_last = 0;
    for (int c = 0; c < NCL; c++) begin
      n_hdr_items[c] = 0;
      for (int l = 0; l <= ML; l++) n_beat_items[c][l] = 0;
      sent[c] = '0;
      recv[c] = '0;
      slots_sent[c] = 0;
      slots_recv[c] = 0;
    end
    for (int g = 0; g <= MAX_GROUP; g++) begin
      r_groups[g]  = 0;
      sh_groups[g] = 0;
    end
  endfunction

  static function string class_name(int unsigned c);
    return c == C_REQ ? "req" : (c == C_RSP ? "rsp" : "str");
  endfunction

  static function string msg_name(bit [3:0] m);
    case (m)
      M_AW: return "AW";
      M_AR: return "AR";
      M_WS: return "WS";
      M_B: return "B";
      M_R: return "R";
      M_SH: return "SH";
      default: return $sformatf("msg%0d", m);
    endcase
  endfunction

  // Burst kind of a write, for the partial-strobe coverage.
  function string burst_kind(dnb_axi_txn t);
    if (t.burst == BURST_FIXED) return "fixed";
    if (t.burst == BURST_WRAP) return "wrap";
    if ((1 << t.size) < bus_bytes) return "incr_narrow";
    if (t.addr % bus_bytes != 0) return "incr_unaligned";
    return "incr_full";
  endfunction

  function void count_shape(int unsigned c, string shape);
    string k = {class_name(c), ":", shape};
    if (!shapes.exists(k)) shapes[k] = 0;
    shapes[k]++;
  endfunction

  function longint unsigned shape_count(int unsigned c, string shape);
    string k = {class_name(c), ":", shape};
    return shapes.exists(k) ? shapes[k] : 0;
  endfunction

  // One transmit handshake of class c.
  function void item(int unsigned c, bit hdr, bit [MAX_DATA_BITS-1:0] data, int unsigned nl,
                     slot_t lead[ML]);
    string shape = "";
    int unsigned n = hdr ? 1 : bs + nl;
    if (c == C_RSP && hdr && data[3:0] == M_B) begin
      n_hdr_items[c]++;
      count_shape(c, {"H:", header(c, data[SB-1:0], 0, 0)});
      return;
    end
    sent[c] += 12'(n);
    slots_sent[c] += n;
    if (hdr) begin
      n_hdr_items[c]++;
      count_shape(c, {"H:", header(c, data[SB-1:0], 0, 0)});
      return;
    end
    rpt.check(nl <= ML, $sformatf("%s class %s: lead count %0d", name, class_name(c), nl));
    n_beat_items[c][nl<=ML?nl : ML]++;
    for (int unsigned k = 0; k < nl && k < ML; k++) begin
      shape = {shape, header(c, lead[k], 1, k), "+"};
    end
    beat(c, data);
    count_shape(c, {shape, c == C_REQ ? "W" : "beat"});
  endfunction

  // A header slot of class c (a header item, or lead slot pos of a beat item); returns its
  // message name.
  function string header(int unsigned c, slot_t s, bit in_lead, int unsigned pos);
    bit [3:0] m = s[3:0];
    case (c)
      C_REQ: req_header(s, in_lead, pos);
      C_RSP: begin
        rpt.check(m == M_B || m == M_R, $sformatf(
                  "%s: %s slot in the response class", name, msg_name(m)));
        rpt.check(r_left == 0 || m == M_B, $sformatf(
                  "%s: %s header inside an R group (%0d beats owed)", name, msg_name(m), r_left));
        rpt.check(!in_lead || (m == M_R && pos == 0), $sformatf(
                  "%s: %s as response lead slot %0d", name, msg_name(m), pos));
        if (m == M_B) n_b++;
        if (m == M_R) begin
          int unsigned g = int'(s[18:15]);
          rpt.check(g >= 1 && g <= MAX_GROUP, $sformatf("%s: R header of %0d beats", name, g));
          if (g <= MAX_GROUP) r_groups[g]++;
          r_left = g;
        end
      end
      default: begin
        rpt.check(m == M_SH, $sformatf("%s: %s slot in the stream class", name, msg_name(m)));
        rpt.check(sh_left == 0, $sformatf(
                  "%s: SH header inside a stream group (%0d beats owed)", name, sh_left));
        rpt.check(!in_lead || pos == 0, $sformatf("%s: stream lead slot %0d", name, pos));
        if (m == M_SH) begin
          int unsigned g = int'(s[15:12]);
          int dest = int'(s[11:4]);
          rpt.check(g >= 1 && g <= MAX_GROUP, $sformatf("%s: SH header of %0d beats", name, g));
          if (g <= MAX_GROUP) sh_groups[g]++;
          if (sh_dest >= 0 && dest != sh_dest) n_sh_dest_change++;
          if (s[16] && int'(s[24:17]) + 1 < bus_bytes) n_sh_short_last++;
          sh_dest = dest;
          sh_left = g;
        end
      end
    endcase
    return msg_name(m);
  endfunction

  function void req_header(slot_t s, bit in_lead, int unsigned pos);
    bit [3:0] m = s[3:0];
    case (m)
      M_AW: begin
        dnb_axi_txn t;
        // The formats section puts a beat's WS slots before it in the class stream, not
        // necessarily next to it: a header between them is counted, not an error.
        if (ws_parts != 0) n_ws_split++;
        rpt.check(!in_lead || pos == 0, $sformatf("%s: AW as request lead slot %0d", name, pos));
        // The item's beat must be this burst's first, so no earlier burst may owe beats.
        rpt.check(!in_lead || aw_q.size() == 0, $sformatf(
                  "%s: AW leads a beat while %0d earlier bursts owe W beats", name, aw_q.size()));
        if (exp_wr.size() == 0) begin
          rpt.error($sformatf("%s: AW header (addr %0h) with no write requested", name, s[59:12]));
          return;
        end
        t = exp_wr.pop_front();
        rpt.check(
            MAX_ADDR_BITS'(s[59:12]) == t.addr && s[67:60] == t.len && s[70:68] == t.size &&
                s[72:71] == t.burst && s[73] == t.lock && s[77:74] == t.cache &&
                s[80:78] == t.prot && s[84:81] == t.qos && s[88:85] == t.region,
            $sformatf(
            "%s: AW header addr %0h len %0d size %0d burst %0d, next write is %s",
            name,
            s[59:12],
            s[67:60],
            s[70:68],
            s[72:71],
            t.req_str()
            ));
        aw_q.push_back(t);
      end
      M_AR: begin
        rpt.check(!in_lead, $sformatf("%s: AR as a lead slot", name));
        if (ws_parts != 0) n_ws_split++;
        if (aw_q.size() != 0 && w_beat != 0) n_ar_in_burst++;
      end
      M_WS: begin
        int unsigned p = int'(s[127:124]);
        rpt.check(p == ws_parts && p < nparts, $sformatf(
                  "%s: WS part %0d after %0d parts (%0d per beat)", name, p, ws_parts, nparts));
        if (p < nparts) ws_strb[WS_BITS*p+:WS_BITS] = s[123:4];
        ws_parts++;
      end
      default: rpt.error($sformatf("%s: %s slot in the request class", name, msg_name(m)));
    endcase
  endfunction

  // The data beat of a beat item of class c.
  function void beat(int unsigned c, bit [MAX_DATA_BITS-1:0] data);
    if (c == C_RSP) begin
      if (r_left == 0) rpt.error($sformatf("%s: response data beat without an R header", name));
      else r_left--;
    end else if (c == C_STR) begin
      if (sh_left == 0) rpt.error($sformatf("%s: stream data beat without an SH header", name));
      else sh_left--;
    end else begin
      w_data(data);
    end
  endfunction

  function void w_data(bit [MAX_DATA_BITS-1:0] data);
    dnb_axi_txn t;
    bit [MAX_STRB_BITS-1:0] imp;
    bit [MAX_STRB_BITS-1:0] lanes = tb_lead_strb::all_lanes(bus_bytes);
    bit [MAX_STRB_BITS-1:0] want;
    bit ok = 1;
    n_w++;
    if (aw_q.size() == 0) begin
      rpt.error($sformatf("%s: W beat with no AW header before it", name));
      ws_parts = 0;
      return;
    end
    t = aw_q[0];
    imp = tb_lead_strb::implied(longint'(t.addr), int'(t.size), t.burst, int'(t.len), w_beat,
                                bus_bytes);
    want = t.strb[w_beat] & lanes;
    if (want == imp) begin
      rpt.check(ws_parts == 0, $sformatf(
                "%s: %s beat %0d has WS slots, its WSTRB %h is its implied strobe",
                name,
                t.req_str(),
                w_beat,
                want
                ));
      if (imp != lanes) n_implied_part++;
    end else begin
      string k = burst_kind(t);
      rpt.check(ws_parts == nparts && (MAX_STRB_BITS'(ws_strb) & lanes) == want, $sformatf(
                "%s: %s beat %0d: %0d WS parts give %h, WSTRB %h (implied %h)",
                name,
                t.req_str(),
                w_beat,
                ws_parts,
                MAX_STRB_BITS'(ws_strb) & lanes,
                want,
                imp
                ));
      if (!partial.exists(k)) partial[k] = 0;
      partial[k]++;
    end
    for (int unsigned b = 0; b < bus_bytes; b++) begin
      if (want[b] && data[8*b+:8] != t.data[w_beat][8*b+:8]) ok = 0;
    end
    rpt.check(ok, $sformatf("%s: %s beat %0d: strobed data differs", name, t.req_str(), w_beat));
    ws_parts = 0;
    ws_strb  = '0;
    w_beat++;
    if (w_beat == t.beats()) begin
      void'(aw_q.pop_front());
      w_beat = 0;
    end
  endfunction

  // Receive side: rx_count slots of class c this cycle.
  // Slots received in class c this cycle, nb of them B headers (response class).
  function void received(int unsigned c, int unsigned n, int unsigned nb);
    recv[c] += 12'(n - nb);
    slots_recv[c] += n - nb;
    n_b_recv += nb;
  endfunction

  // Credit counts of this cycle: the sender's cred_partner and the receiver's cred_released.
  function void credits(int unsigned c, bit [11:0] partner, bit [11:0] released);
    bit [11:0] held_tx = sent[c] - partner;
    bit [11:0] held_rx = recv[c] - released;
    rpt.check(int'(held_tx) <= pool, $sformatf(
              {
                "%s class %s: %0d slots sent and not returned (sent %0d, returned count %0d), ",
                "pool %0d"
              },
              name,
              class_name(
                  c
              ),
              held_tx,
              sent[c],
              partner,
              pool
              ));
    rpt.check(int'(held_rx) <= pool, $sformatf(
              {
                "%s class %s: %0d slots received and not freed (received %0d, freed count %0d), ",
                "pool %0d"
              },
              name,
              class_name(
                  c
              ),
              held_rx,
              recv[c],
              released,
              pool
              ));
  endfunction

  // After the traffic: nothing owed, every slot received, freed and its credit returned.
  function void final_check(bit [11:0] partner[NCL], bit [11:0] released[NCL]);
    rpt.check(exp_wr.size() == 0 && aw_q.size() == 0, $sformatf(
              "%s: %0d writes without an AW header, %0d without all W beats",
              name,
              exp_wr.size(),
              aw_q.size()
              ));
    rpt.check(
        r_left == 0 && sh_left == 0 && ws_parts == 0, $sformatf(
        "%s: %0d R beats, %0d stream beats, %0d WS parts owed", name, r_left, sh_left, ws_parts));
    rpt.check(n_b == n_b_recv, $sformatf("%s: %0d B headers sent, %0d received", name, n_b, n_b_recv
              ));
    for (int c = 0; c < NCL; c++) begin
      rpt.check(slots_sent[c] == slots_recv[c] && released[c] == recv[c] && partner[c] == sent[c],
                $sformatf(
                "%s class %s: %0d slots sent, %0d received, freed count %0d of %0d, returned %0d",
                name,
                class_name(
                    c
                ),
                slots_sent[c],
                slots_recv[c],
                released[c],
                recv[c],
                partner[c]
                ));
    end
  endfunction

  function void print();
    for (int c = 0; c < NCL; c++) begin
      $display("LEADMON %s %s: header items %0d, beat items by lead count 0..3: %0d %0d %0d %0d",
               name, class_name(c), n_hdr_items[c], n_beat_items[c][0], n_beat_items[c][1],
               n_beat_items[c][2], n_beat_items[c][3]);
    end
    foreach (shapes[k]) $display("LEADMON %s shape %s: %0d items", name, k, shapes[k]);
    foreach (partial[k]) $display("LEADMON %s WS beats in %s bursts: %0d", name, k, partial[k]);
    $display("LEADMON %s W beats %0d, implied narrow strobes %0d, AR between W beats %0d", name,
             n_w, n_implied_part, n_ar_in_burst);
    $display("LEADMON %s R groups of 1..8 beats: %0d %0d %0d %0d %0d %0d %0d %0d, B %0d", name,
             r_groups[1], r_groups[2], r_groups[3], r_groups[4], r_groups[5], r_groups[6],
             r_groups[7], r_groups[8], n_b);
    $display("%s",
             $sformatf(
                 {"LEADMON %s SH groups of 1..8 beats: %0d %0d %0d %0d %0d %0d %0d %0d, TDEST ",
                  "changes %0d, short TLAST %0d"}, name, sh_groups[1], sh_groups[2], sh_groups[3],
                   sh_groups[4], sh_groups[5], sh_groups[6], sh_groups[7], sh_groups[8],
                   n_sh_dest_change, n_sh_short_last));
    $display("LEADMON %s WS slots separated from their beat by an AW or AR header: %0d", name,
             n_ws_split);
  endfunction

  // Scenarios any item format reaches with this traffic.
  function void cover_base();
    string kinds[5] = '{"incr_full", "incr_narrow", "incr_unaligned", "wrap", "fixed"};
    foreach (kinds[i]) begin
      rpt.check(partial.exists(kinds[i]), $sformatf(
                "%s: no beat with WS slots in a %s burst", name, kinds[i]));
    end
    rpt.check(n_implied_part != 0, $sformatf(
              "%s: no narrow or unaligned beat sent on its implied strobe", name));
    rpt.check(n_ar_in_burst != 0, $sformatf("%s: no AR between two W beats of a burst", name));
    rpt.check(n_b != 0, $sformatf("%s: no B header", name));
    for (int g = 1; g <= MAX_GROUP; g++) begin
      rpt.check(r_groups[g] != 0, $sformatf("%s: no R group of %0d beats", name, g));
    end
    rpt.check(n_sh_dest_change != 0 && sh_groups[1] != 0, $sformatf(
              "%s: no one-beat SH group with a new TDEST", name));
    rpt.check(n_sh_short_last != 0, $sformatf("%s: no TLAST beat with a short TKEEP", name));
  endfunction

  // Lead-item shapes (interfaces section, FDI transmit items): a header that leads its first
  // beat, WS slots that lead their beat, both at once. Returns the shapes never reached.
  function int unsigned cover_leads();
    string ws = "";
    string need[$];
    int unsigned missed = 0;
    for (int unsigned p = 0; p < nparts; p++) ws = {ws, "WS+"};
    need = '{"req:AW+W", {"req:AW+", ws, "W"}, {"req:", ws, "W"}, "rsp:R+beat", "str:SH+beat"};
    foreach (need[i]) begin
      if (!shapes.exists(need[i])) begin
        $display("LEADMON %s: lead shape %s never reached", name, need[i]);
        missed++;
      end
    end
    return missed;
  endfunction
endclass
