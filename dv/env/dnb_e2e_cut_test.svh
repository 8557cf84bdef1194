// dnb_e2e_cut_test: a real link drop by a channel cut, with every request outstanding (part
// of dnb_env_pkg):
//  - die A's subordinate port holds OUTSTANDING writes and OUTSTANDING reads of 4 beats each
//    (64 and 64 at Baseband-DFE), taken by die B's SoC, which holds their responses
//    (+soc_hold), or none of them taken while die B's SoC stalls (dnb_e2e_drop_test::fill);
//  - the channel is cut: the forwarded clock of every module fails in both directions
//    and the sideband drops every packet both ways;
//  - every request gets exactly one response, SLVERR, once (the reference model checks it),
//    and INT_STATUS.AXI_LINKLOSS, LINK_DOWN and (the retrain that cannot complete)
//    TRAIN_TIMEOUT are set on die A;
//  - the channel is restored and the links train again; with +soc_hold die B's SoC then
//    answers the requests it held, and none of those answers reaches die A (a stalled SoC
//    takes and answers its requests while the link is still down, or with +late_release
//    after the relink); random traffic flows.
class dnb_e2e_cut_test #(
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
  bit late_release;  // +late_release: a stalled SoC takes its requests after the relink

  function new();
    super.new();
    late_release = $test$plusargs("late_release");
  endfunction

  virtual task body();
    bit [31:0] v;
    set_backpressure(100, 0);
    reset_and_train();
    // Test-length training timeout (link training section): a retrain that cannot complete
    // ends in TRAINERROR, and the link goes down, after 20,000 cycles instead of 200,000.
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(n_bursts / 4, "before the cut");
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    fill(outstanding);
    check_at_drop(outstanding, "channel cut");
    env.sb[0].model.link_lost = 1;
    for (int c = 0; c < 2; c++) begin
      for (int m = 0; m < num_modules; m++) lane_cfg[c].clk_fail[m] = 1'b1;
      sb_cfg[c].drop_packets = 32'h7FFF_FFFF;
    end
    rpt.info("channel cut");
    check_all_slverr(outstanding, "channel cut");
    rd(0, "INT_STATUS", v);
    rpt.check(fget("INT_STATUS", "AXI_LINKLOSS", v) != 0 && fget("INT_STATUS", "LINK_DOWN", v) != 0,
              $sformatf("channel cut: INT_STATUS 0x%08h", v));
    rpt.check(fget("INT_STATUS", "TRAIN_TIMEOUT", v) != 0, $sformatf(
              "channel cut: no TRAIN_TIMEOUT in INT_STATUS 0x%08h", v));
    // A SoC that takes no request is released while the link is down: the requests it then
    // takes are completed locally and their answers meet a link that is down. With
    // +late_release it takes them only after the link is back, as a SoC that stalls longer
    // may: none of their answers may reach die A then either.
    if (soc_stall && !late_release) release_stalls();
    for (int c = 0; c < 2; c++) begin
      lane_cfg[c].clear_faults();
      sb_cfg[c].drop_packets = 0;
    end
    rpt.info("channel restored");
    wait_relinked("after the channel was restored");
    if (!soc_stall || late_release) release_held();
    env.sb[0].model.link_lost = 0;
    traffic(n_bursts / 2, "after the cut");
  endtask
endclass
