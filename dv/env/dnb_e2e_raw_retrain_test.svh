// dnb_e2e_raw_retrain_test: a retrain of a Raw-format link under AXI traffic (part of
// dnb_env_pkg). Die A's CTRL.FMT_MASK offers Raw only, written right after reset, so the
// links train in Raw. Random AXI writes and reads flow both ways with backpressure (no
// stream traffic while the link drops: the reference model does not predict which stream
// beats a drop loses); die A's CMD.RETRAIN then retrains the link. Raw has no replay, so the
// adapter takes link_up down on both dies for the retrain (adapter section, link state
// manager) and brings the link up again through a new parameter exchange. Checked:
//  - both dies trained in Raw, both links went down and came back in Raw;
//  - requests of die A were outstanding when its link_up fell, and at least one request was
//    answered with SLVERR;
//  - every request got exactly one response: its destination's answer or, if the drop lost
//    it, SLVERR (the reference model; nothing left outstanding, no second response);
//  - INT_STATUS.LINK_DOWN on both dies, AXI_LINKLOSS on every die that gave an SLVERR;
//  - traffic with streams resumes and is delivered intact.
class dnb_e2e_raw_retrain_test #(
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

  // Both dies' STATUS.FORMAT is Raw.
  task check_raw(string what);
    bit [31:0] st;
    for (int d = 0; d < 2; d++) begin
      rd(d, "STATUS", st);
      rpt.check(fget("STATUS", "FORMAT", st) == 32'(dnb_pkg::FMT_RAW), $sformatf(
                "%s: die %s STATUS.FORMAT %0d, expected Raw",
                what,
                (d == 0) ? "A" : "B",
                fget(
                    "STATUS", "FORMAT", st
                )
                ));
    end
  endtask

  virtual task body();
    bit [31:0] v;
    int unsigned waited;
    int unsigned out_at_drop;
    int unsigned slverr0[2];
    int unsigned slverr[2];
    int unsigned b0[2];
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
    traffic(n_bursts / 4, "Raw before the retrain");
    for (int d = 0; d < 2; d++) wr(d, "INT_STATUS", 32'hFFFF_FFFF);
    for (int d = 0; d < 2; d++) begin
      slverr0[d] = env.sb[d].model.n_slverr;
      b0[d] = env.sb[d].model.n_b;
      queue_random(d, n_bursts, n_bursts, 0);
    end
    // The retrain starts once a quarter of the new writes have been answered both ways.
    waited = 0;
    while ((env.sb[0].model.n_b - b0[0] < n_bursts / 4 ||
            env.sb[1].model.n_b - b0[1] < n_bursts / 4) && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(
        env.sb[0].model.n_b - b0[0] >= n_bursts / 4 && env.sb[1].model.n_b - b0[1] >= n_bursts / 4,
        "Raw retrain: traffic did not flow before the retrain");
    env.sb[0].model.link_lost = 1;
    env.sb[1].model.link_lost = 1;
    wr(0, "CMD", fval("CMD", "RETRAIN", 1));
    rpt.info("die A: CMD.RETRAIN on the Raw link");
    waited = 0;
    while (env.probe[0].link_up && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    out_at_drop = env.sb[0].model.outstanding();
    rpt.check(!env.probe[0].link_up, "Raw retrain: die A's link_up did not fall");
    rpt.check(out_at_drop > 0, "Raw retrain: no request of die A outstanding when its link fell");
    wait_relinked("after the Raw retrain");
    wait_quiet(400000, "after the Raw retrain");
    for (int d = 0; d < 2; d++) slverr[d] = env.sb[d].model.n_slverr - slverr0[d];
    rpt.info($sformatf(
             {
               "Raw retrain: %0d requests of die A outstanding at the drop; SLVERR %0d (A) ",
               "%0d (B) of %0d requests each"
             },
             out_at_drop,
             slverr[0],
             slverr[1],
             2 * n_bursts
             ));
    rpt.check(slverr[0] + slverr[1] > 0, "Raw retrain: no request was answered with SLVERR");
    wait_lclk(2000);
    for (int d = 0; d < 2; d++) begin
      rpt.check(
          env.sb[d].model.outstanding() == 0 && env.sb[d].model.n_slverr - slverr0[d] == slverr[d],
          $sformatf("Raw retrain: a second response on die %s", (d == 0) ? "A" : "B"));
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
    check_raw("after the retrain");
    env.sb[0].model.link_lost = 0;
    env.sb[1].model.link_lost = 0;
    traffic(n_bursts / 2, "Raw after the retrain");
  endtask
endclass
