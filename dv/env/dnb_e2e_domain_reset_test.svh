// dnb_e2e_domain_reset_test: a reset of die A's AXI clock domain alone (its arst_ni, the
// other three resets of both dies held high) under random AXI traffic both ways (part of
// dnb_env_pkg). Before the reset the SoCs of both dies stop taking requests for a while, so
// that requests of both dies are outstanding at the reset (checked). Die A's
// SoC models (manager and subordinate port) are reset with the domain and forget what they
// held. Checked:
//  - every request of die B gets exactly one response (SLVERR allowed: the link is lost);
//  - no response reaches die A's subordinate port for a request from before its reset (the
//    reference model has forgotten them, so one is a response with nothing outstanding);
//  - a write die A had not given all of its W beats reaches die B, if at all, with the owed
//    beats at zero strobes;
//  - both links go down and train again;
//  - fresh random traffic both ways, stream included, passes the scoreboard;
//  - afterwards, on a quiet link, every transmit credit counter of both dies is back at its
//    pool, and OUTSTANDING reads zero on both dies (credits and tags in step); the bound
//    tracker and credit checkers stay silent.
class dnb_e2e_domain_reset_test #(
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
  // Cycles die A's AXI domain is held in reset: at least 8 cycles of its clock (integration
  // section, resets), here about 100.
  localparam int unsigned RESET_CYCLES = 200;

  // Credits of every class of both dies back at their pool, and OUTSTANDING zero.
  task check_in_step(string what);
    bit [31:0] v;
    wait_lclk(3000);
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 3; c++) begin
        rpt.check(env.probe[d].credits[c] == env.probe[d].credit_pool, $sformatf(
                  "%s: die %0d holds %0d credits of class %0d on a quiet link, pool %0d",
                  what,
                  d,
                  env.probe[d].credits[c],
                  c,
                  env.probe[d].credit_pool
                  ));
      end
      rd(d, "OUTSTANDING", v);
      rpt.check(v == 0, $sformatf("%s: die %0d OUTSTANDING 0x%08h on a quiet link", what, d, v));
    end
  endtask

  virtual task body();
    int unsigned waited;
    int unsigned b_out;
    int unsigned a_out;
    int unsigned b_slverr0;
    set_backpressure(80, 20);
    reset_and_train();
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(n_bursts / 4, "before the domain reset");
    check_in_step("before the domain reset");
    // Random requests both ways (no stream: a stream beat in flight at a loss may be lost).
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, 0);
    wait_lclk(600);
    // Both SoCs stop taking requests, so requests of both dies are outstanding at the reset.
    env.sub_drv[0].accept = 0;
    env.sub_drv[1].accept = 0;
    wait_lclk(1000);
    a_out = env.sb[0].model.outstanding();
    b_out = env.sb[1].model.outstanding();
    rpt.check(a_out > 0, "die A has no request outstanding at its domain reset");
    rpt.check(b_out > 0, "die B has no request outstanding at die A's domain reset");
    rpt.info($sformatf(
             "die A's AXI domain reset with %0d requests of die A and %0d of die B outstanding",
             a_out,
             b_out
             ));
    b_slverr0 = env.sb[1].model.n_slverr;
    env.sb[0].model.link_lost = 1;
    env.sb[1].model.link_lost = 1;
    ctrl.axi_rst_n <= 2'b10;
    waited = 0;
    while (env.s_vif[0].rst_ni && waited < 1000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(!env.s_vif[0].rst_ni, "die A's AXI port did not enter reset");
    // Die A's SoC is reset with its domain: it forgets its requests, and the requests of die
    // B it held.
    env.sb[0].src_reset();
    env.mgr_drv[0].flush();
    env.src_drv[0].q.delete();
    env.flush_manager(0);
    env.sub_drv[0].accept = 1;
    wait_lclk(RESET_CYCLES);
    ctrl.axi_rst_n <= 2'b11;
    env.sub_drv[1].accept = 1;
    rpt.info("die A's AXI domain out of reset");
    wait_relinked("after die A's AXI domain reset", 200000);
    // Every request of die B answered once.
    waited = 0;
    while (env.sb[1].model.outstanding() != 0 && waited < 200000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sb[1].model.outstanding() == 0, $sformatf(
              "%0d requests of die B without a response %0d cycles after die A's domain reset",
              env.sb[1].model.outstanding(),
              waited
              ));
    rpt.info($sformatf(
             "die B: %0d SLVERR responses after die A's domain reset",
             env.sb[1].model.n_slverr - b_slverr0
             ));
    release_stalls();
    wait_quiet(400000, "after die A's domain reset");
    env.sb[0].model.link_lost = 0;
    env.sb[1].model.link_lost = 0;
    traffic(n_bursts / 2, "fresh traffic after die A's domain reset");
    check_in_step("after die A's domain reset");
  endtask
endclass
