// dnb_e2e_raw_retrain_str_test: a retrain of a Raw-format link under AXI and stream traffic
// both ways (part of dnb_env_pkg; adapter section, link state manager: a Raw retrain takes
// link_up down; protocol section, link loss). As dnb_e2e_raw_retrain_test, with stream packets
// queued on both dies while the link drops, checked by the fault campaign's reference models
// (dnb_e2e_campaign_model): from the fall of link_up until both links are up and every request
// taken before has been answered, requests may get SLVERR and stream beats may be lost (order
// kept, nothing duplicated; a cut packet may end with the protocol section's abort beat);
// outside that window nothing may be lost. Checked: both dies trained in Raw and came back in
// Raw; stream beats were in flight (taken by a source port, not yet delivered) when die A's
// link_up fell, and requests of die A were outstanding; at least one SLVERR; every request got
// exactly one response and every stream beat not lossable arrived; INT_STATUS.LINK_DOWN on
// both dies; traffic with streams afterwards is delivered intact (no loss allowed).
class dnb_e2e_raw_retrain_str_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  localparam bit [31:0] FMT_MASK_RAW = 32'd1;  // CTRL.FMT_MASK bit 0: Raw

  dnb_e2e_campaign_model cm[2];  // cm[0]: A to B, cm[1]: B to A
  bit dropped;  // a link_up fell after the retrain request
  int unsigned out_at_drop;  // die A's requests outstanding then
  int unsigned str_at_drop;  // stream beats taken by a source port and not yet delivered then

  // Both dies' STATUS.FORMAT is Raw.
  task check_raw(string what);
    bit [31:0] st;
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "FORMAT", st) == 32'(dnb_spec_consts_pkg::SPEC_FMT_RAW), $sformatf(
                "%s: die %s STATUS.FORMAT %0d, expected Raw",
                what,
                (d == 0) ? "A" : "B",
                fget(
                    "STATUS", "FORMAT", st
                )
                ));
    end
  endtask

  // The serial of the oldest request still outstanding on the source port ('1 if none).
  static function int unsigned oldest_open(dnb_e2e_campaign_model m);
    int unsigned s = '1;
    foreach (m.wr_open[id])
    foreach (m.wr_open[id][i])
    if (m.wr_open[id][i].serial < s) begin
      s = m.wr_open[id][i].serial;
    end
    foreach (m.rd_open[id])
    foreach (m.rd_open[id][i])
    if (m.rd_open[id][i].serial < s) begin
      s = m.rd_open[id][i].serial;
    end
    return s;
  endfunction

  // Every driver idle, nothing outstanding, only lossable stream beats still expected.
  function bit drained_lossy();
    for (int d = 0; d < 2; d++) begin
      if (!env.mgr_drv[d].idle() || !env.sub_drv[d].idle() || !env.src_drv[d].idle()) return 0;
      if (cm[d].outstanding() != 0 || cm[d].to_dst() != 0 || cm[d].unexplained() != 0) return 0;
      foreach (cm[d].lossable_q[i]) if (!cm[d].lossable_q[i]) return 0;
    end
    return 1;
  endfunction

  virtual task body();
    bit [31:0] v;
    int unsigned waited;
    int unsigned s_rel[2];
    int unsigned slverr0[2];
    int unsigned slverr[2];
    int unsigned b0[2];
    int unsigned s0[2];
    set_backpressure(80, 20);
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    rd(0, "CTRL", v);
    v = (v & ~fval("CTRL", "FMT_MASK", 7)) | fval("CTRL", "FMT_MASK", FMT_MASK_RAW);
    wr(0, "CTRL", v);
    wait_links_up(400000, "Raw training", waited);
    check_raw("after training");
    // The campaign's reference models, in place of the environment's, before any traffic.
    for (int d = 0; d < 2; d++) begin
      cm[d] = new(env.sb[d].model.name, DW / 8, rpt);
      env.sb[d].model = cm[d];
    end
    traffic(n_bursts / 4, "Raw before the retrain");
    for (int d = 0; d < 2; d++) wr(d, "INT_STATUS", 32'hFFFF_FFFF);
    for (int d = 0; d < 2; d++) begin
      slverr0[d] = cm[d].n_slverr;
      b0[d] = cm[d].n_b;
      s0[d] = cm[d].n_s;
      queue_random(d, n_bursts, n_bursts, n_bursts);
    end
    // The retrain starts once a quarter of the new writes have been answered and stream beats
    // have arrived, both ways.
    waited = 0;
    while ((cm[0].n_b - b0[0] < n_bursts / 4 || cm[1].n_b - b0[1] < n_bursts / 4 ||
            cm[0].n_s == s0[0] || cm[1].n_s == s0[1]) && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        cm[0].n_b - b0[0] >= n_bursts / 4 && cm[1].n_b - b0[1] >= n_bursts / 4 &&
              cm[0].n_s != s0[0] && cm[1].n_s != s0[1],
        "Raw retrain: AXI and stream traffic did not flow before the retrain");
    // The loss window opens at the first fall of either die's link_up, which may come before
    // the APB write below has ended.
    dropped = 0;
    fork
      begin
        int unsigned w = 0;
        while (links_up() && w < 200000) begin
          wait_lclk(1);
          w++;
        end
        cm[0].open_window();
        cm[1].open_window();
        out_at_drop = cm[0].outstanding();
        str_at_drop = cm[0].s_q.size() + cm[1].s_q.size();
        rpt.info($sformatf(
                 {
                   "Raw retrain: at the drop %0d requests of die A outstanding, stream beats ",
                   "in flight %0d (A to B) %0d (B to A), queued %0d and %0d"
                 },
                 out_at_drop,
                 cm[0].s_q.size(),
                 cm[1].s_q.size(),
                 env.src_drv[0].q.size(),
                 env.src_drv[1].q.size()
                 ));
        dropped = 1;
      end
    join_none
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    rpt.info("die A: CMD.RETRAIN on the Raw link");
    waited = 0;
    while (!dropped && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(dropped, "Raw retrain: no link_up fell");
    rpt.check(out_at_drop > 0, "Raw retrain: no request of die A outstanding when the link fell");
    rpt.check(str_at_drop > 0, "Raw retrain: no stream beat in flight when the link fell");
    wait_relinked("after the Raw retrain");
    // The window closes once both links are up and every request taken before that has been
    // answered, and 64 cycles more.
    for (int d = 0; d < 2; d++) s_rel[d] = cm[d].serial;
    waited = 0;
    while ((oldest_open(
        cm[0]
    ) < s_rel[0] || oldest_open(
        cm[1]
    ) < s_rel[1]) && waited < 400000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(links_up(), "Raw retrain: a link went down again after the relink");
    wait_lclk(64);
    cm[0].close_window();
    cm[1].close_window();
    waited = 0;
    while (!drained_lossy() && waited < 400000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(drained_lossy(), $sformatf(
              "after the Raw retrain: traffic not drained after %0d cycles (%s; %s)",
              waited,
              env.sb[0].summary(),
              env.sb[1].summary()
              ));
    if (!drained_lossy()) env.dump();
    wait_lclk(2000);
    for (int d = 0; d < 2; d++) begin
      int unsigned left = cm[d].purge_lossable();
      rpt.check(left == 0, $sformatf("%s: %0d stream beats never arrived", cm[d].name, left));
      rpt.info(cm[d].loss_summary());
      slverr[d] = cm[d].n_slverr - slverr0[d];
      rpt.check(cm[d].outstanding() == 0, $sformatf(
                "Raw retrain: die %s has requests without a response", (d == 0) ? "A" : "B"));
      rd(d, "INT_STATUS", v);
      rpt.check(fget("INT_STATUS", "LINK_DOWN", v) != 0, $sformatf(
                "Raw retrain: die %s INT_STATUS 0x%08h without LINK_DOWN", (d == 0) ? "A" : "B", v
                ));
      rpt.check(slverr[d] == 0 || fget("INT_STATUS", "AXI_LINKLOSS", v) != 0, $sformatf(
                "Raw retrain: die %s gave SLVERR, INT_STATUS 0x%08h without AXI_LINKLOSS",
                (d == 0) ? "A" : "B",
                v
                ));
    end
    rpt.check(slverr[0] + slverr[1] > 0, "Raw retrain: no request was answered with SLVERR");
    check_raw("after the retrain");
    for (int d = 0; d < 2; d++) cm[d].end_losses();
    traffic(n_bursts / 2, "Raw after the retrain");
  endtask
endclass
