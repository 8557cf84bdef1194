// tb_prot_domain_reset: a reset of one die's AXI clock domain alone, under traffic, as an SoC
// fabric reset gives it while the link clock domain and the partner keep running. Expected
// behaviour, from the requirements (every request gets exactly one response, SLVERR if the
// link drops while it is outstanding) and the protocol section's link loss rules: the dies
// take the link down, the partner's requests to the reset die are each answered exactly once,
// the reset die answers none of the requests its SoC forgot, and traffic then passes in both
// directions with credits and tags in step on both sides.
// Both dies send random AXI4 traffic and stream packets; in the middle of it die 0's AXI
// domain is held in reset for 16 cycles (its agents forget everything in flight). Checks: die
// 1's requests all answered once (scoreboard, SLVERR allowed); no response on die 0's port for
// a request from before its reset (scoreboard and protocol checker); die 1's manager port
// completes its bursts; stream outputs keep whole packets or close cut ones with the abort
// beat; then fresh traffic both ways passes the scoreboards.
module tb_prot_domain_reset;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_domain_reset")
  ) u_bench ();

  dnb_dv_report rpt;
  tb_prot_stream_loss_sb lsb[2];

  initial begin
    bit ok;
    int unsigned pending1;
    rpt = new("prot_domain_reset");
    u_bench.wait_ready();
    for (int d = 0; d < 2; d++) begin
      lsb[d] = new($sformatf("stream_%0d_to_%0d", d, 1 - d), DW / 8);
      u_bench.env.ssb[d] = lsb[d];
      u_bench.env.mk[d].valid_gap_pct = 20;
      u_bench.env.sk[d].rsp_delay_max = 30;
      u_bench.env.sseq[d].max_beats = 30;
    end
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) u_bench.env.traffic(d, 120, 30);
    // Reset die 0's AXI domain while both dies have requests in flight.
    ok = 0;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.asb[0].unanswered() >= 8 && u_bench.env.asb[1].unanswered() >= 8 &&
           u_bench.env.asb[1].n_b >= 8;
    end
    rpt.check(ok, "no point with requests in flight on both dies");
    pending1 = u_bench.env.asb[1].unanswered();
    rpt.info($sformatf(
             "die 0 AXI domain reset with %0d of its and %0d of die 1's requests in flight",
             u_bench.env.asb[0].unanswered(),
             pending1
             ));
    @(posedge u_bench.aclk);
    u_bench.arst_hold[0] <= 1'b1;
    u_bench.env.asb[0].forget_requests();
    u_bench.env.asb[1].link_lost = 1;
    for (int d = 0; d < 2; d++) lsb[d].lost = 1;
    repeat (16) @(posedge u_bench.aclk);
    // The agents sample nothing in reset: what they still hold is from before it.
    u_bench.env.mgr[0].flush();
    u_bench.env.sub[0].flush();
    u_bench.env.src[0].q.delete();
    u_bench.arst_hold[0] <= 1'b0;
    // Die 1's requests are answered; its manager port completes its bursts.
    ok = 0;
    for (int t = 0; t < 40000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.mgr[1].idle() && u_bench.env.asb[1].unanswered() == 0 &&
           u_bench.env.sub[1].idle() && u_bench.env.src[1].idle();
    end
    rpt.check(ok, $sformatf(
              "after die 0's reset: die 1 has %0d requests unanswered, its manager port %s",
              u_bench.env.asb[1].unanswered(),
              u_bench.env.sub[1].idle() ? "done" : "still busy"
              ));
    repeat (200) @(posedge u_bench.aclk);
    // Fresh traffic both ways with fresh AXI4 scoreboards.
    for (int d = 0; d < 2; d++) begin
      u_bench.env.asb[d].final_check();
      u_bench.env.asb[d] =
          new($sformatf("axi_%0d_to_%0d_after", d, 1 - d), DW / 8, CFG.OUTSTANDING);
      lsb[d].resumed = 1;
      lsb[d].resume_cyc = u_bench.env.smon_in[d].cyc;
      u_bench.env.traffic(d, 80, 20);
    end
    u_bench.wait_quiet(60000, ok);
    rpt.check(ok, "traffic after die 0's reset: not every request answered or packet delivered");
    for (int d = 0; d < 2; d++) begin
      rpt.check(
          lsb[d].n_whole_after >= 20, $sformatf(
          "stream %0d to %0d: %0d whole packets after the reset", d, 1 - d, lsb[d].n_whole_after));
    end
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_domain_reset");
    $finish;
  end
endmodule
