// dnb_e2e_raw_l1_test: L1 entry and exit of a link trained in Raw format under AXI traffic
// (part of dnb_env_pkg). CTRL.FMT_MASK offers Raw only on both dies, written right after
// reset, so the links train in Raw. Per round (+rounds=N, default 4): random AXI writes and
// reads both ways, drained; CMD.PM_L1 on one die (alternating), both LSMs in LS_L1; a few
// requests queued on both dies while in L1; CMD.PM_EXIT on one die (alternating, so each die
// leaves first with each requester); both LSMs back in LS_ACTIVE. Adapter section, link state
// manager: the exit from LS_L1 keeps link_up in Raw as well, PM entry having drained both
// sides, so nothing may be lost: every request reaches its destination as sent and is
// answered once as the reference model predicts, nothing arrives that was not sent, no
// SLVERR, link_up never falls, and both dies still show Raw in STATUS.FORMAT. The design's
// checkers (credit counts within the pools) stay on throughout.
class dnb_e2e_raw_l1_test #(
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
  localparam int unsigned IN_L1 = 3;  // requests of each kind queued per die while in L1
  bit link_fell;

  task watch_link();
    forever begin
      @(posedge ctrl.clk_i);
      if (!env.probe[0].link_up || !env.probe[1].link_up) link_fell = 1;
    end
  endtask

  task check_raw(string what);
    bit [31:0] v;
    for (int d = 0; d < 2; d++) begin
      rd_field(d, "STATUS", "FORMAT", v);
      rpt.check(v == 32'(dnb_spec_consts_pkg::SPEC_FMT_RAW), $sformatf(
                "%s: die %s STATUS.FORMAT %0d, expected Raw", what, (d == 0) ? "A" : "B", v));
    end
  endtask

  virtual task body();
    bit [31:0] v;
    bit ok;  // the check inside wait_both reports a miss; the rounds go on regardless
    int unsigned waited;
    int unsigned rounds;
    int unsigned slverr0[2];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    set_backpressure(80, 20);
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    for (int d = 0; d < 2; d++) begin
      rd(d, "CTRL", v);
      v = (v & ~fval("CTRL", "FMT_MASK", 7)) | fval("CTRL", "FMT_MASK", FMT_MASK_RAW);
      wr(d, "CTRL", v);
    end
    wait_links_up(400000, "Raw training", waited);
    rpt.info($sformatf("links up in Raw %0d cycles after reset", waited));
    check_raw("after training");
    for (int d = 0; d < 2; d++) slverr0[d] = env.sb[d].model.n_slverr;
    link_fell = 0;
    fork
      watch_link();
    join_none
    for (int unsigned r = 0; r < rounds; r++) begin
      int unsigned req_die = r % 2;
      int unsigned exit_die = (r / 2) % 2;
      string what = $sformatf(
          "round %0d (L1 by die %s, exit by die %s)",
          r,
          (req_die == 0) ? "A" : "B",
          (exit_die == 0) ? "A" : "B"
      );
      traffic(n_bursts / 4, {what, ": before L1"});
      wr(req_die, "CMD", fval("CMD", "PM_L1", 1));
      wait_both(dnb_pkg::LS_L1, 100000, {what, ": L1 entry"}, ok);
      for (int d = 0; d < 2; d++) queue_random(d, IN_L1, IN_L1, 0);
      wait_lclk(500);
      wr(exit_die, "CMD", fval("CMD", "PM_EXIT", 1));
      wait_both(dnb_pkg::LS_ACTIVE, 100000, {what, ": L1 exit"}, ok);
      wait_quiet(200000, {what, ": requests queued in L1"});
      if (rpt.errors != 0) break;  // the rounds after a failed one would only wait
    end
    check_raw("after the L1 exits");
    for (int d = 0; d < 2; d++) begin
      rpt.check(env.sb[d].model.n_slverr == slverr0[d], $sformatf(
                "die %s: %0d SLVERR responses across the L1 exits, none expected",
                (d == 0) ? "A" : "B",
                env.sb[d].model.n_slverr - slverr0[d]
                ));
    end
    rpt.check(!link_fell, "link_up fell across an L1 entry or exit in Raw");
    traffic(n_bursts / 4, "after the L1 rounds");
  endtask
endclass
