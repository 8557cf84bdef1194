// tb_prot_stale_rsp: the partner's SoC answers requests from before a link loss only after the
// link has come back (protocol section, link loss: manager port; a response is discarded while
// its tag has a stale request left, so no response to a request from before the loss reaches
// the requester). Die 0 sends multi-beat reads and writes on a few IDs to die 1, whose SoC
// takes them all and holds every answer. The link falls: die 0 answers everything with
// SLVERR. The link comes back and die 0 sends new reads and writes on the same IDs, which reach
// die 1 behind the stale ones. Then die 1's SoC answers everything, stale first per ID.
// Checks: every new request gets exactly one response, OKAY, with the partner's data for that
// request (scoreboard), so no stale answer reached die 0 and no new one was dropped; die 0
// never sees a response with no request outstanding (protocol checker); die 1's SoC answered
// the stale requests (the scenario was reached). Die 1 sends random traffic the whole time after
// the link comes back, so the direction that had nothing stale keeps working.
module tb_prot_stale_rsp;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned NID = 4;
  localparam int unsigned NRD = 16;
  localparam int unsigned NWR = 8;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_stale_rsp")
  ) u_bench ();

  dnb_dv_report rpt;

  task automatic queue_reqs(int unsigned round);
    bit [MAX_ADDR_BITS-1:0] base = 48'h10000 + 48'h8000 * round;
    for (int i = 0; i < NRD; i++) begin
      u_bench.env.mgr[0].send(
          u_bench.env.seq[0].make(
          1'b0, 8'(i % NID), base + 48'h400 * i, 8'(1 + i % 4), 3'($clog2(DW / 8)), BURST_INCR));
    end
    for (int i = 0; i < NWR; i++) begin
      u_bench.env.mgr[0].send(u_bench.env.seq[0].make(
                              1'b1,
                              8'(i % NID),
                              base + 48'h4000 + 48'h400 * i,
                              8'(i % 3),
                              3'($clog2(
                                  DW / 8
                              )),
                              BURST_INCR
                              ));
    end
  endtask

  initial begin
    bit ok;
    int unsigned slverr_r;
    int unsigned slverr_b;
    int unsigned rd1;
    int unsigned wr1;
    rpt = new("prot_stale_rsp");
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].lock_pct = 0;
      u_bench.env.mk[d].valid_gap_pct = 10;
      u_bench.env.sk[d].ready_pct = 100;
      u_bench.env.sk[d].rsp_delay_max = 4;
    end
    // Die 1's SoC takes every request and answers none.
    u_bench.env.sub[1].hold_until = ~64'd0;
    queue_reqs(0);
    ok = 0;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.sub[1].n_rd == NRD && u_bench.env.sub[1].n_wr == NWR &&
           u_bench.env.sub[1].aw_q.size() == 0;
    end
    rpt.check(ok, $sformatf(
              "before the loss die 1 took %0d of %0d reads and %0d of %0d writes",
              u_bench.env.sub[1].n_rd,
              NRD,
              u_bench.env.sub[1].n_wr,
              NWR
              ));
    rpt.check(u_bench.env.mgr[0].n_b == 0 && u_bench.env.mgr[0].n_rlast == 0,
              "die 0 got a response before the loss");
    // The link falls; die 0 answers everything with SLVERR.
    u_bench.link_up = 1'b0;
    u_bench.env.asb[0].link_lost = 1;
    ok = 0;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.mgr[0].idle() && u_bench.env.asb[0].unanswered() == 0;
    end
    rpt.check(ok, "not every request answered while the link is down");
    rpt.check(
        u_bench.env.asb[0].n_slverr_b == NWR && u_bench.env.asb[0].n_slverr_r ==
                  u_bench.env.asb[0].n_r,
        $sformatf(
        "drain: %0d SLVERR B of %0d, %0d SLVERR R beats of %0d",
        u_bench.env.asb[0].n_slverr_b,
        NWR,
        u_bench.env.asb[0].n_slverr_r,
        u_bench.env.asb[0].n_r
        ));
    slverr_r = u_bench.env.asb[0].n_slverr_r;
    slverr_b = u_bench.env.asb[0].n_slverr_b;
    repeat (100) @(posedge u_bench.aclk);
    // The link comes back; die 1's SoC still holds its answers.
    u_bench.link_up = 1'b1;
    repeat (50) @(posedge u_bench.lclk);
    rd1 = u_bench.env.sub[1].n_rd;
    wr1 = u_bench.env.sub[1].n_wr;
    queue_reqs(1);
    for (int d = 0; d < 2; d++) u_bench.env.sk[d].r_interleave_pct = 30;
    u_bench.env.mk[1].id_count = 4;
    u_bench.env.traffic(1, 60, 10);
    ok = 0;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.sub[1].n_rd - rd1 == NRD && u_bench.env.sub[1].n_wr - wr1 == NWR;
    end
    rpt.check(ok, $sformatf(
              "after the link came back die 1 took %0d of %0d new reads, %0d of %0d writes",
              u_bench.env.sub[1].n_rd - rd1,
              NRD,
              u_bench.env.sub[1].n_wr - wr1,
              NWR
              ));
    rpt.check(u_bench.env.mgr[0].n_rlast == NRD && u_bench.env.mgr[0].n_b == NWR, $sformatf(
              "die 0 got %0d RLAST and %0d B before die 1's SoC answered (expected %0d, %0d)",
              u_bench.env.mgr[0].n_rlast,
              u_bench.env.mgr[0].n_b,
              NRD,
              NWR
              ));
    // Die 1's SoC answers the stale requests, then the new ones.
    u_bench.env.sub[1].hold_until = 0;
    u_bench.wait_quiet(60000, ok);
    rpt.check(ok, "after the link came back: not every request answered");
    rpt.check(u_bench.env.sub[1].idle() && u_bench.env.sub[1].n_rd - rd1 >= NRD,
              "die 1's SoC did not answer the stale and new requests");
    rpt.check(
        u_bench.env.asb[0].n_slverr_r == slverr_r && u_bench.env.asb[0].n_slverr_b == slverr_b,
        $sformatf(
        "new requests got SLVERR: %0d R beats, %0d B",
        u_bench.env.asb[0].n_slverr_r - slverr_r,
        u_bench.env.asb[0].n_slverr_b - slverr_b
        ));
    rpt.check(u_bench.env.mgr[0].n_rlast == 2 * NRD && u_bench.env.mgr[0].n_b == 2 * NWR, $sformatf(
              "die 0: %0d RLAST and %0d B, expected %0d and %0d",
              u_bench.env.mgr[0].n_rlast,
              u_bench.env.mgr[0].n_b,
              2 * NRD,
              2 * NWR
              ));
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_stale_rsp");
    $finish;
  end
endmodule
