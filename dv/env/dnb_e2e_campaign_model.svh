// dnb_e2e_campaign_model: the reference model of one direction (dnb_e2e_model) with the two
// loss rules the fault campaign needs (part of dnb_env_pkg), both from the protocol section
// (link loss):
//  - SLVERR window: an SLVERR answer is taken only for a request the source port took while
//    its loss window was open (loss_open, or serial below slverr_limit): from the drop of a
//    link until the source die's link is back and the requests outstanding across the drop
//    have been answered (the test closes the window, dnb_e2e_campaign_test). Any other SLVERR
//    is an error, even while the base model's link_lost lets the drain's answers through;
//  - stream beats: a beat sent while the window was open, or a later beat of a packet that
//    was open on the source port when the window closed (up to and including its TLAST: the
//    TX bridge drops the tail of a cut packet), is lossable: it may never arrive. A beat
//    that arrives must be the oldest beat still expected once lossable beats ahead of it are
//    taken as lost (order is kept, nothing is duplicated); an abort beat (TLAST, TKEEP zero,
//    TUSER all ones, TDATA zero) is taken while aborts_ok, and closes no source beat.
// purge_lossable() forgets the lossable beats still expected once the traffic has drained.
class dnb_e2e_campaign_model extends dnb_e2e_model;
  bit loss_open;  // the loss window of this direction's source die is open
  int unsigned slverr_limit;  // requests with a serial below it may have SLVERR
  bit aborts_ok;  // abort beats are expected (a loss happened in this phase)
  bit lossable_q[$];  // per beat of s_q: may be lost
  bit src_open[int unsigned];  // TDEST -> the last source beat had no TLAST
  bit tail[int unsigned];  // TDEST -> later beats up to TLAST are lossable (cut packet)
  int unsigned n_slverr_late;  // SLVERR answers outside the window (errors)
  int unsigned n_stream_lost;  // lossable beats that never arrived
  int unsigned n_abort;  // abort beats taken

  function new(string n, int unsigned bus_bytes_i, dnb_dv_pkg::dnb_dv_report r);
    super.new(n, bus_bytes_i, r);
    loss_open = 0;
    slverr_limit = 0;
    aborts_ok = 0;
    n_slverr_late = 0;
    n_stream_lost = 0;
    n_abort = 0;
  endfunction

  // The window opens: every beat still expected may be lost.
  function void open_window();
    loss_open = 1;
    aborts_ok = 1;
    link_lost = 1;
    foreach (lossable_q[i]) lossable_q[i] = 1;
  endfunction

  // The window closes: requests from the next serial on must not get SLVERR; the packets open
  // on the source port may lose their tails.
  function void close_window();
    loss_open = 0;
    slverr_limit = serial;
    foreach (src_open[d]) if (src_open[d]) tail[d] = 1;
  endfunction

  function bit slverr_ok(dnb_axi_txn s);
    return loss_open || s.serial < slverr_limit;
  endfunction

  virtual function void src_b(int unsigned id, bit [1:0] resp);
    if (resp == RESP_SLVERR && wr_open.exists(id) && wr_open[id].size() != 0) begin
      if (!slverr_ok(wr_open[id][0])) begin
        n_slverr_late++;
        rpt.error($sformatf(
                  "%s: SLVERR B for %s, taken after the loss window closed",
                  name,
                  wr_open[id][0].req_str()
                  ));
      end
    end
    super.src_b(id, resp);
  endfunction

  virtual function void src_r(int unsigned id, bit [MAX_DATA_BITS-1:0] data, bit [1:0] resp,
                              bit last);
    if (resp == RESP_SLVERR && rd_open.exists(id) && rd_open[id].size() != 0) begin
      if (!slverr_ok(rd_open[id][0])) begin
        n_slverr_late++;
        rpt.error($sformatf(
                  "%s: SLVERR R beat for %s, taken after the loss window closed",
                  name,
                  rd_open[id][0].req_str()
                  ));
      end
    end
    super.src_r(id, data, resp, last);
  endfunction

  virtual function void src_stream(dnb_axis_beat b);
    int unsigned d = int'(b.dest);
    bit lossable = loss_open || (tail.exists(d) && tail[d]);
    if (b.last && tail.exists(d)) tail[d] = 0;
    src_open[d] = !b.last;
    super.src_stream(b);
    lossable_q.push_back(lossable);
  endfunction

  // Whether the destination beat d shows the source beat s.
  function bit same_beat(dnb_axis_beat s, dnb_axis_beat d);
    bit [MAX_STRB_BITS-1:0] k = expected_keep(s);
    return d.keep == k && d.last == s.last && d.dest == s.dest && d.user == s.user &&
        (d.data & lane_bits(
        k
    )) == (s.data & lane_bits(
        k
    ));
  endfunction

  function bit is_abort(dnb_axis_beat d);
    bit [MAX_STRB_BITS-1:0] all = '0;
    bit [MAX_DATA_BITS-1:0] dmask;
    for (int unsigned i = 0; i < bus_bytes; i++) all[i] = 1'b1;
    dmask = lane_bits(all);
    return d.last && (d.keep & all) == '0 && d.user == 8'hFF && (d.data & dmask) == '0;
  endfunction

  virtual function void dst_stream(dnb_axis_beat d, output longint unsigned sent_at);
    int j = -1;
    sent_at = 0;
    if (lossable_q.size() != s_q.size()) begin
      rpt.error($sformatf("%s: campaign model: stream queues out of step", name));
    end
    if (aborts_ok && is_abort(d)) begin
      n_abort++;
      n_s++;
      return;
    end
    // The first expected beat it shows, with only lossable beats ahead of it.
    for (int i = 0; i < s_q.size() && j < 0; i++) begin
      if (same_beat(s_q[i], d)) j = i;
      else if (!lossable_q[i]) break;
    end
    if (j > 0) begin
      repeat (j) begin
        void'(s_q.pop_front());
        void'(lossable_q.pop_front());
        n_stream_lost++;
      end
    end
    if (lossable_q.size() != 0) void'(lossable_q.pop_front());
    super.dst_stream(d, sent_at);
  endfunction

  // After the traffic drained: expected beats left are lost if lossable (else kept, so that
  // the drain check reports them). Returns the beats left that were not lossable.
  function int unsigned purge_lossable();
    dnb_axis_beat keep_q[$];
    bit keep_l[$];
    foreach (s_q[i]) begin
      if (lossable_q[i]) begin
        n_stream_lost++;
      end else begin
        keep_q.push_back(s_q[i]);
        keep_l.push_back(0);
      end
    end
    s_q = keep_q;
    lossable_q = keep_l;
    return s_q.size();
  endfunction

  // The loss rules end: from here on nothing may be lost and no SLVERR comes.
  function void end_losses();
    loss_open = 0;
    aborts_ok = 0;
    link_lost = 0;
    slverr_limit = serial;
    tail.delete();
  endfunction

  function string loss_summary();
    return $sformatf(
        "%s: SLVERR %0d (after the window %0d), stream beats lost %0d, abort beats %0d",
        name,
        n_slverr,
        n_slverr_late,
        n_stream_lost,
        n_abort
    );
  endfunction
endclass
