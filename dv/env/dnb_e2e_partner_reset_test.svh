// dnb_e2e_partner_reset_test: a real link drop by a reset of the partner die alone, with
// every request outstanding (part of dnb_env_pkg):
//  - die A's subordinate port holds OUTSTANDING writes and OUTSTANDING reads of 4 beats each
//    (64 and 64 at Baseband-DFE), taken by die B's SoC, which holds their responses
//    (+soc_hold), or none of them taken while die B's SoC stalls (dnb_e2e_drop_test::fill);
//  - die B alone is reset (all four of its reset inputs) and stays in reset for
//    1,000 link cycles; its SoC forgets what it held (it is reset with the die);
//  - every request gets exactly one response, SLVERR, once (the reference model checks it),
//    and INT_STATUS.AXI_LINKLOSS and LINK_DOWN are set on die A;
//  - die B leaves reset, the links train again and random traffic flows.
class dnb_e2e_partner_reset_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
) extends dnb_e2e_drop_test #(
    .IDW(IDW),
    .AW(AW),
    .DW(DW),
    .MIDW(MIDW),
    .DESTW(DESTW),
    .USERW(USERW)
);
  virtual task body();
    bit [31:0] v;
    set_backpressure(100, 0);
    reset_and_train();
    // Test-length training timeout (link training section): a retrain that cannot complete
    // ends in TRAINERROR, and the link goes down, after 20,000 cycles instead of 200,000.
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(n_bursts / 4, "before the partner reset");
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    fill(outstanding);
    check_at_drop(outstanding, "partner reset");
    env.sb[0].model.link_lost = 1;
    ctrl.die_rst_n <= 2'b01;
    wait_lclk(4);
    env.flush_manager(1);
    rpt.info("die B in reset");
    fork
      check_all_slverr(outstanding, "partner reset");
      begin
        wait_lclk(1000);
        ctrl.die_rst_n <= 2'b11;
        env.sub_drv[1].accept = 1;
        env.sub_drv[1].hold_until = 0;
        rpt.info("die B out of reset");
      end
    join
    rd(0, "INT_STATUS", v);
    rpt.check(fget("INT_STATUS", "AXI_LINKLOSS", v) != 0 && fget("INT_STATUS", "LINK_DOWN", v) != 0,
              $sformatf("partner reset: INT_STATUS 0x%08h", v));
    wait_relinked("after the partner reset");
    env.sb[0].model.link_lost = 0;
    traffic(n_bursts / 2, "after the partner reset");
  endtask
endclass
