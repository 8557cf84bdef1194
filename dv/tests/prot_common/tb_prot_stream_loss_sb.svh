// tb_prot_stream_loss_sb: stream scoreboard of one direction across a link loss (part of
// tb_prot_pkg), from the protocol section of the specification (link loss: stream packets cut
// by the loss). Input beats are grouped into packets per TDEST (a packet ends at TLAST). Each
// output packet of a TDEST (ending at TLAST) must be one input packet of that TDEST, in input
// order, either whole or, once the loss has happened (lost set by the test), a prefix of it
// closed by one abort beat (TLAST, TKEEP all zero, TUSER all ones, TDATA zero): the tail of a
// cut packet never appears, and no output packet holds beats of two input packets. Input
// packets may be missing from the output only after the loss. Every input packet whose first
// beat was taken at or after resume_cyc (set by the test once the link is back and the drain
// is over) must arrive whole. Beats compare as in tb_prot_stream_sb.
class tb_prot_stream_loss_sb extends tb_prot_stream_sb;
  bit lost;
  bit resumed;
  longint unsigned resume_cyc;
  // Input packets: id -> beats (expected form), first beat's cycle, TDEST; per TDEST the ids
  // not yet finished at the output, oldest first, and the id of the packet open at the input.
  dnb_axis_beat in_beats[int unsigned][$];
  longint unsigned pkt_t0[int unsigned];
  bit pkt_whole[int unsigned];  // id -> arrived whole
  int unsigned dest_pkts[int unsigned][$];
  int unsigned in_open[int unsigned];
  int unsigned n_pkt;
  // Output: per TDEST the packet open at the output and its next beat.
  int unsigned out_open[int unsigned];
  int unsigned out_pos[int unsigned];
  int unsigned n_abort;
  int unsigned n_dropped;
  int unsigned n_whole;
  int unsigned n_whole_after;

  function new(string name, int unsigned bus_bytes_i);
    super.new(name, bus_bytes_i);
    lost = 0;
    resumed = 0;
    resume_cyc = 0;
    n_pkt = 0;
    n_abort = 0;
    n_dropped = 0;
    n_whole = 0;
    n_whole_after = 0;
  endfunction

  virtual function void beat_in(dnb_axis_beat b);
    dnb_axis_beat e = new();
    int unsigned  d = int'(b.dest);
    int unsigned  id;
    e.data   = b.data;
    e.keep   = exp_keep(b);
    e.last   = b.last;
    e.dest   = b.dest;
    e.user   = b.user;
    e.serial = n_in++;
    e.t_hs   = b.t_hs;
    if (!in_open.exists(d)) begin
      id = n_pkt++;
      in_open[d] = id;
      pkt_t0[id] = b.t_hs;
      pkt_whole[id] = 0;
      dest_pkts[d].push_back(id);
    end
    id = in_open[d];
    in_beats[id].push_back(e);
    if (b.last) in_open.delete(d);
  endfunction

  function bit is_abort(dnb_axis_beat b);
    bit [MAX_DATA_BITS-1:0] m = '0;
    for (int unsigned i = 0; i < 8 * bus_bytes; i++) m[i] = 1'b1;
    return b.last && (b.keep & all_ones()) == '0 && b.user == 8'hFF && (b.data & m) == '0;
  endfunction

  function bit same_beat(dnb_axis_beat b, dnb_axis_beat e);
    bit ok = (b.keep == e.keep) && (b.last == e.last) && (b.dest == e.dest) && (b.user == e.user);
    for (int unsigned i = 0; i < bus_bytes; i++) begin
      if (e.keep[i] && b.data[8*i+:8] != e.data[8*i+:8]) ok = 0;
    end
    return ok;
  endfunction

  // The packet at the front of TDEST d's list has finished at the output.
  function void finish(int unsigned d, bit whole);
    int unsigned id = dest_pkts[d].pop_front();
    out_open.delete(d);
    if (!whole) return;
    pkt_whole[id] = 1;
    n_whole++;
    if (resumed && pkt_t0[id] >= resume_cyc) n_whole_after++;
  endfunction

  virtual function void beat_out(dnb_axis_beat b);
    int unsigned d = int'(b.dest);
    int unsigned id;
    n_out++;
    if (!out_open.exists(d)) begin
      if (is_abort(b)) begin
        rpt.error($sformatf("TDEST %0h: abort beat with no packet open at the output", d));
        return;
      end
      // A new output packet: the first input packet of TDEST d that starts with this beat;
      // those before it were dropped whole.
      while (dest_pkts.exists(
          d
      ) && dest_pkts[d].size() != 0 && !same_beat(
          b, in_beats[dest_pkts[d][0]][0]
      )) begin
        id = dest_pkts[d].pop_front();
        n_dropped++;
        if (!lost) rpt.error($sformatf("TDEST %0h: input packet %0d dropped, no link loss", d, id));
        if (resumed && pkt_t0[id] >= resume_cyc) begin
          rpt.error($sformatf("TDEST %0h: packet %0d sent after the link came back dropped", d, id
                    ));
        end
      end
      if (!dest_pkts.exists(d) || dest_pkts[d].size() == 0) begin
        rpt.error(
            $sformatf(
            "TDEST %0h: output beat starts no input packet (a tail or a merge): %s", d, b.str()));
        return;
      end
      rpt.check(1'b1, "packet start");
      if (b.last) begin
        finish(d, 1'b1);
      end else begin
        out_open[d] = dest_pkts[d][0];
        out_pos[d]  = 1;
      end
      return;
    end
    id = out_open[d];
    if (is_abort(b)) begin
      rpt.check(lost, $sformatf("TDEST %0h: packet %0d aborted with no link loss", d, id));
      n_abort++;
      finish(d, 1'b0);
      return;
    end
    if (out_pos[d] >= in_beats[id].size()) begin
      rpt.error($sformatf("TDEST %0h: packet %0d longer at the output than at the input", d, id));
      return;
    end
    rpt.check(same_beat(b, in_beats[id][out_pos[d]]), $sformatf(
              "TDEST %0h packet %0d beat %0d: got %s, expected %s (beats of two packets merged?)",
              d,
              id,
              out_pos[d],
              b.str(),
              in_beats[id][out_pos[d]].str()
              ));
    out_pos[d]++;
    if (b.last) finish(d, 1'b1);
  endfunction

  // Before the loss every beat is expected; after it, the beats of the packets that must
  // arrive whole (started at or after resume_cyc).
  virtual function int unsigned pending();
    int unsigned n = 0;
    foreach (dest_pkts[d]) begin
      foreach (dest_pkts[d][i]) begin
        int unsigned id = dest_pkts[d][i];
        if (!lost || (resumed && pkt_t0[id] >= resume_cyc)) n += in_beats[id].size();
      end
    end
    return n;
  endfunction

  virtual function void final_check();
    rpt.check(out_open.size() == 0, $sformatf(
              "%0d packets still open at the output at the end", out_open.size()));
    foreach (pkt_t0[id]) begin
      if (resumed && pkt_t0[id] >= resume_cyc && !pkt_whole[id]) begin
        rpt.error($sformatf("packet %0d, sent after the link came back, did not arrive whole", id));
      end
    end
    rpt.info($sformatf(
             "stream packets in %0d: whole %0d (%0d after the link came back), cut %0d, lost %0d",
             n_pkt,
             n_whole,
             n_whole_after,
             n_abort,
             n_dropped
             ));
    rpt.summary();
  endfunction
endclass
