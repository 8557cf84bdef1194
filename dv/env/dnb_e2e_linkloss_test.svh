// dnb_e2e_linkloss_test: die A holds OUTSTANDING single-beat writes when the link goes down
// through L2 (die A's CMD.PM_L2, while die B's SoC stalls): each gets exactly one SLVERR
// (part of dnb_env_pkg). The abrupt drops (channel cut, partner reset) are
// dnb_e2e_drop_test.
class dnb_e2e_linkloss_test #(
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
  virtual task body();
    int unsigned waited;
    bit [31:0] status;
    set_backpressure(100, 0);
    reset_and_train();
    // Die B's SoC takes no request, so die A's writes stay outstanding.
    env.sub_drv[1].accept = 0;
    for (int unsigned i = 0; i < outstanding; i++) begin
      env.mgr_drv[0].send(
          env.seq[0].make(
          1, MAX_ID_BITS'(i % 4), MAX_ADDR_BITS'(i * 64), 8'd0, 3'($clog2(DW / 8)), BURST_INCR));
    end
    waited = 0;
    while (env.sb[0].model.n_wr < outstanding && waited < 20000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sb[0].model.n_wr == outstanding, $sformatf(
              "die A took %0d of %0d writes", env.sb[0].model.n_wr, outstanding));
    env.sb[0].model.link_lost = 1;
    wr(0, "CMD", fval("CMD", "PM_L2", 1));  // the link goes down
    waited = 0;
    while (env.sb[0].model.n_b < outstanding && waited < 100000) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.sb[0].model.n_b == outstanding && env.sb[0].model.n_slverr == outstanding,
              $sformatf(
              "link loss: %0d B responses, %0d SLVERR, for %0d writes outstanding",
              env.sb[0].model.n_b,
              env.sb[0].model.n_slverr,
              outstanding
              ));
    rpt.check(env.sb[0].model.outstanding() == 0, "writes left without a response");
    wait_lclk(2000);
    rpt.check(env.sb[0].model.n_b == outstanding, "more than one response for a write");
    rd(0, "STATUS", status);
    rpt.check(fget("STATUS", "LINK_UP", status) == 0, "STATUS.LINK_UP still set after L2");
    // Die B's SoC answers the requests it holds; the answers meet a link that is down.
    release_stalls();
  endtask
endclass
