// dnb_e2e_scoreboard: end-to-end scoreboard of one direction of a die pair (part of
// dnb_env_pkg). Each cycle, step() moves what the monitors observed into the reference model
// (dnb_e2e_model) in causal order: source requests, destination requests, destination
// responses, source responses, stream beats in, stream beats out. The model checks every
// observation against its prediction; drained() tells that nothing is left in flight. It also
// keeps the AXI-to-AXI latency of stream beats (source handshake to destination handshake, in
// the monitors' AXI clock cycles).
class dnb_e2e_scoreboard #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef dnb_axi_monitor#(
      .IDW(IDW),
      .AW (AW),
      .DW (DW)
  ) sub_mon_t;
  typedef dnb_axi_monitor#(
      .IDW(MIDW),
      .AW (AW),
      .DW (DW)
  ) mgr_mon_t;
  typedef dnb_axis_monitor#(
      .DW(DW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) axis_mon_t;

  dnb_e2e_model    model;
  sub_mon_t        src_sub;  // source die subordinate port (requests in, responses out)
  mgr_mon_t        dst_mgr;  // destination die manager port
  axis_mon_t       src_axis;  // source die stream input
  axis_mon_t       dst_axis;  // destination die stream output
  longint unsigned lat_min;
  longint unsigned lat_max;
  longint unsigned lat_sum;
  int unsigned     lat_n;

  function new(string name, dnb_dv_pkg::dnb_dv_report rpt, sub_mon_t s, mgr_mon_t d, axis_mon_t sa,
               axis_mon_t da);
    model = new(name, DW / 8, rpt);
    src_sub = s;
    dst_mgr = d;
    src_axis = sa;
    dst_axis = da;
    lat_reset();
  endfunction

  function void lat_reset();
    lat_min = '1;
    lat_max = 0;
    lat_sum = 0;
    lat_n   = 0;
  endfunction

  function void step();
    dnb_axi_txn t;
    dnb_axis_beat b;
    longint unsigned sent_at;
    while (src_sub.wr_q.size() != 0) model.src_write(src_sub.wr_q.pop_front());
    while (src_sub.ar_q.size() != 0) model.src_read(src_sub.ar_q.pop_front());
    // Reads before writes: the destination SoC model takes an AR before the writes completed
    // in the same cycle (the order the model's exclusive-monitor prediction follows).
    while (dst_mgr.ar_q.size() != 0) model.dst_read(dst_mgr.ar_q.pop_front());
    while (dst_mgr.wr_q.size() != 0) model.dst_write(dst_mgr.wr_q.pop_front());
    while (dst_mgr.b_q.size() != 0) begin
      t = dst_mgr.b_q.pop_front();
      model.dst_b(int'(t.id), t.resp[0]);
    end
    while (dst_mgr.r_q.size() != 0) begin
      t = dst_mgr.r_q.pop_front();
      model.dst_r(int'(t.id), t.data[0], t.resp[0], t.last[0]);
    end
    while (src_sub.b_q.size() != 0) begin
      t = src_sub.b_q.pop_front();
      model.src_b(int'(t.id), t.resp[0]);
    end
    while (src_sub.r_q.size() != 0) begin
      t = src_sub.r_q.pop_front();
      model.src_r(int'(t.id), t.data[0], t.resp[0], t.last[0]);
    end
    while (src_axis.q.size() != 0) model.src_stream(src_axis.q.pop_front());
    while (dst_axis.q.size() != 0) begin
      b = dst_axis.q.pop_front();
      model.dst_stream(b, sent_at);
      if (sent_at != 0) begin
        lat_sum += b.t_hs - sent_at;
        lat_n++;
        if (b.t_hs - sent_at < lat_min) lat_min = b.t_hs - sent_at;
        if (b.t_hs - sent_at > lat_max) lat_max = b.t_hs - sent_at;
      end
    end
  endfunction

  // Nothing in flight in this direction.
  function bit drained();
    return model.outstanding() == 0 && model.to_dst() == 0 && model.s_q.size() == 0 &&
        model.unexplained() == 0;
  endfunction

  // The source die's AXI domain was reset alone (its SoC with it): what the source monitor
  // observed before is taken first; then the model forgets the source's outstanding requests
  // (dnb_e2e_model::src_reset), given the writes whose W beats were still being given, and
  // the source monitor forgets what it held. Call while the source port is in reset.
  function void src_reset();
    dnb_axi_txn cut[$];
    step();
    foreach (src_sub.aw_pend[i]) begin
      dnb_axi_txn t = src_sub.aw_pend[i];
      // Only the oldest open write can have beats: W follows AW order.
      if (i == 0) begin
        foreach (src_sub.wd_q[k]) begin
          t.data.push_back(src_sub.wd_q[k]);
          t.strb.push_back(src_sub.ws_q[k]);
          t.last.push_back(src_sub.wl_q[k]);
        end
      end
      cut.push_back(t);
    end
    model.src_reset(cut);
    src_sub.wr_q.delete();
    src_sub.ar_q.delete();
    src_sub.b_q.delete();
    src_sub.r_q.delete();
    src_sub.aw_pend.delete();
    src_sub.wd_q.delete();
    src_sub.ws_q.delete();
    src_sub.wl_q.delete();
  endfunction

  function void flush();
    src_sub.wr_q.delete();
    src_sub.ar_q.delete();
    src_sub.b_q.delete();
    src_sub.r_q.delete();
    src_sub.aw_pend.delete();
    src_sub.wd_q.delete();
    src_sub.ws_q.delete();
    src_sub.wl_q.delete();
    dst_mgr.wr_q.delete();
    dst_mgr.ar_q.delete();
    dst_mgr.b_q.delete();
    dst_mgr.r_q.delete();
    dst_mgr.aw_pend.delete();
    dst_mgr.wd_q.delete();
    dst_mgr.ws_q.delete();
    dst_mgr.wl_q.delete();
    src_axis.q.delete();
    dst_axis.q.delete();
    model.flush();
  endfunction

  function string summary();
    int unsigned at_dst_wr = 0;
    int unsigned at_dst_rd = 0;
    foreach (model.wr_at_tag[t]) at_dst_wr += model.wr_at_tag[t].size();
    foreach (model.rd_at_tag[t]) at_dst_rd += model.rd_at_tag[t].size();
    return $sformatf(
        {
          "%s: writes=%0d reads=%0d B=%0d R beats=%0d stream beats=%0d ",
          "SLVERR=%0d; not yet at the destination: %0d writes %0d reads %0d beats; ",
          "at the destination unanswered: %0d writes %0d reads; ",
          "writes completed at a link loss before their source: %0d (%0d unexplained), ",
          "lost on the way: %0d"
        },
        model.name,
        model.n_wr,
        model.n_rd,
        model.n_b,
        model.n_r,
        model.n_s,
        model.n_slverr,
        model.wr_to_dst.size(),
        model.rd_to_dst.size(),
        model.s_q.size(),
        at_dst_wr,
        at_dst_rd,
        model.n_early,
        model.unexplained(),
        model.n_lost
    );
  endfunction
endclass
