// dnb_e2e_cut_test: a real link drop by a channel cut, with every request outstanding (part
// of dnb_env_pkg):
//  - die B's SoC stalls, so die A's subordinate port holds up to OUTSTANDING writes and
//    OUTSTANDING reads of 4 beats each (64 and 64 at Baseband-DFE; checked);
//  - the channel is cut: the forwarded clock of every module fails in both directions
//    and the sideband drops every packet both ways;
//  - every request gets exactly one response, SLVERR, once (the reference model checks it),
//    and INT_STATUS.AXI_LINKLOSS, LINK_DOWN and (the retrain that cannot complete)
//    TRAIN_TIMEOUT are set on die A;
//  - the channel is restored, the links train again and random traffic flows.
class dnb_e2e_cut_test #(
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
    bit all_taken;
    bit [31:0] v;
    set_backpressure(100, 0);
    reset_and_train();
    // Test-length training timeout (link training section): a retrain that cannot complete
    // ends in TRAINERROR, and the link goes down, after 20,000 cycles instead of 200,000.
    wr(0, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    wr(1, "TRAIN_TMO", fval("TRAIN_TMO", "TRAIN_TIMEOUT", 20000));
    traffic(n_bursts / 4, "before the cut");
    wr(0, "INT_STATUS", 32'hFFFF_FFFF);
    fill_outstanding(outstanding, 3, all_taken);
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
    // The SoC behind die B answers what it holds; the answers meet a link that is down.
    release_stalls();
    for (int c = 0; c < 2; c++) begin
      lane_cfg[c].clear_faults();
      sb_cfg[c].drop_packets = 0;
    end
    rpt.info("channel restored");
    wait_relinked("after the channel was restored");
    env.sb[0].model.link_lost = 0;
    traffic(n_bursts / 2, "after the cut");
  endtask
endclass
