// tb_prot_link_loss: link loss with OUTSTANDING writes in flight (protocol section, link loss).
// Both dies issue OUTSTANDING writes of 16 beats and 8 reads of 8 beats; the partners' memories
// answer only after a long delay, and write data comes slowly, so when every AW has been taken
// each die has OUTSTANDING writes outstanding and write data still to come. Then the link falls.
// Checks: every write gets exactly one B, SLVERR (the partner never answered before the loss),
// every read its remaining beats (SLVERR once the partner's data stopped) with RLAST on its last;
// the managers' remaining W beats are all accepted (no hang); one ERR_AXI_LINKLOSS event per
// die; requests issued while the link is down get SLVERR; the partner's manager port completes
// its bursts (the protocol checkers' end-of-test check). Then the link comes back and random
// traffic in both directions passes the scoreboards again (credits restored).
// +dead_return=1: the partners' manager ports hold AWREADY and WREADY low from the loss until
// 200 cycles after the link is back, so the RX bridges still owe zero-strobe W beats of dead
// bursts when the link returns; then the ports must complete those bursts as before.
module tb_prot_link_loss;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned N = CFG.OUTSTANDING;
  localparam int unsigned NRD = 8;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_link_loss")
  ) u_bench ();

  dnb_dv_report rpt;

  initial begin
    bit ok;
    bit dead_return;
    int unsigned aw0[2];
    int unsigned wr_base[2];
    rpt = new("prot_link_loss");
    if (!$value$plusargs("dead_return=%d", dead_return)) dead_return = 0;
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].valid_gap_pct = 10;
      u_bench.env.mk[d].w_gap_pct = 60;
      u_bench.env.mk[d].w_lead_pct = 0;
      u_bench.env.sk[d].rsp_delay_max = 0;
      u_bench.env.sk[d].ready_pct = 100;
      aw0[d] = u_bench.env.mgr[d].n_aw;
    end
    // The partners answer late: every response would come long after the loss.
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < N; i++) begin
        u_bench.env.mgr[d].send(
            u_bench.env.seq[d].make(
            1'b1, 8'(i % 8), (48'(d) << 32) + 48'h1000 * i, 8'd15, 3'($clog2(DW / 8)), BURST_INCR));
      end
      for (int i = 0; i < NRD; i++) begin
        u_bench.env.mgr[d].send(u_bench.env.seq[d].make(
                                1'b0,
                                8'(i % 3),
                                (48'(d) << 32) + 48'h80000 + 48'h400 * i,
                                8'd7,
                                3'($clog2(
                                    DW / 8
                                )),
                                BURST_INCR
                                ));
      end
    end
    // Hold the partners' answers back until after the loss.
    for (int d = 0; d < 2; d++) u_bench.env.sub[d].hold_until = ~64'd0;
    // Wait for every AW to be taken.
    ok = 0;
    for (int t = 0; t < 20000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = (u_bench.env.mgr[0].n_aw - aw0[0] == N) && (u_bench.env.mgr[1].n_aw - aw0[1] == N);
    end
    rpt.check(ok, $sformatf(
              "AWs taken before the loss: %0d and %0d of %0d",
              u_bench.env.mgr[0].n_aw - aw0[0],
              u_bench.env.mgr[1].n_aw - aw0[1],
              N
              ));
    for (int d = 0; d < 2; d++) begin
      rpt.check(u_bench.env.mgr[d].w_q.size() != 0, $sformatf(
                "die %0d: no write data left to send at the loss", d));
      rpt.check(u_bench.env.mgr[d].n_b == 0, $sformatf(
                "die %0d: %0d B before the loss", d, u_bench.env.mgr[d].n_b));
      rpt.info($sformatf(
               "die %0d at the loss: %0d writes owe W beats, %0d writes outstanding",
               d,
               u_bench.env.mgr[d].w_q.size(),
               u_bench.env.mgr[d].wr_out
               ));
      wr_base[d] = u_bench.env.asb[d].a_wr.size();
    end
    // The link falls.
    u_bench.link_up = 1'b0;
    for (int d = 0; d < 2; d++) u_bench.env.asb[d].link_lost = 1;
    if (dead_return) for (int d = 0; d < 2; d++) u_bench.env.sk[d].ready_pct = 0;
    repeat (200) @(posedge u_bench.aclk);
    // New requests while the link is down.
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 8; i++) u_bench.env.mgr[d].send(u_bench.env.seq[d].next(1'(i % 2)));
    end
    // The partners still hold their answers: wait for the requesting sides only.
    ok = 0;
    for (int t = 0; t < 100000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.mgr[0].idle() && u_bench.env.mgr[1].idle() &&
           u_bench.env.asb[0].unanswered() == 0 && u_bench.env.asb[1].unanswered() == 0;
    end
    rpt.check(ok, "not every request answered, or write data not accepted, after the loss");
    for (int d = 0; d < 2; d++) begin
      rpt.check(u_bench.env.asb[d].n_slverr_b == u_bench.env.asb[d].n_b, $sformatf(
                "die %0d: %0d of %0d B were SLVERR",
                d,
                u_bench.env.asb[d].n_slverr_b,
                u_bench.env.asb[d].n_b
                ));
      rpt.check(
          u_bench.env.asb[d].n_b == u_bench.env.asb[d].a_wr.size() &&
                u_bench.env.asb[d].a_wr.size() >= N,
          $sformatf(
          "die %0d: %0d B for %0d writes", d, u_bench.env.asb[d].n_b, u_bench.env.asb[d].a_wr.size()
          ));
      rpt.check(u_bench.n_err_loss[d] == 1, $sformatf(
                "die %0d: %0d ERR_AXI_LINKLOSS events", d, u_bench.n_err_loss[d]));
    end
    // The partners' memories still answer the bursts their manager ports completed.
    for (int d = 0; d < 2; d++) u_bench.env.sub[d].hold_until = 0;
    if (dead_return) begin
      // The link returns while the manager ports still owe the dead bursts' W beats.
      u_bench.link_up = 1'b1;
      repeat (200) @(posedge u_bench.lclk);
      for (int d = 0; d < 2; d++) begin
        rpt.check(!u_bench.env.sub[d].idle(), $sformatf(
                  "die %0d: no manager-port burst left when the link returned", d));
        u_bench.env.sk[d].ready_pct = 100;
      end
    end
    repeat (6000) @(posedge u_bench.aclk);
    for (int d = 0; d < 2; d++) begin
      rpt.check(u_bench.env.sub[d].idle(), $sformatf("die %0d: manager port bursts not done", d));
      u_bench.env.asb[d].final_check();
    end
    // The link comes back: fresh scoreboards, random traffic both ways.
    for (int d = 0; d < 2; d++) begin
      u_bench.env.asb[d] =
          new($sformatf("axi_%0d_to_%0d_after", d, 1 - d), DW / 8, CFG.OUTSTANDING);
      u_bench.env.mk[d].w_gap_pct = 0;
      u_bench.env.sk[d].rsp_delay_max = 10;
      u_bench.env.sk[d].ready_pct = 80;
    end
    u_bench.link_up = 1'b1;
    repeat (100) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) u_bench.env.traffic(d, 100, 20);
    u_bench.wait_quiet(100000, ok);
    rpt.check(ok, "traffic after the link came back: not every request answered");
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_link_loss");
    $finish;
  end
endmodule
