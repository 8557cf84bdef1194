// tb_prot_stream_loss: a link loss in the middle of stream packets (protocol section, link
// loss: stream packets cut by the loss). Both dies send long stream packets on three TDESTs
// (with +axi_at_loss=1 also random AXI4 traffic, which is then in flight at the loss); the
// link falls while the partner's stream output has a packet open.
// The stream scoreboards (tb_prot_stream_loss_sb) check that each output packet is one input
// packet, whole or cut and closed by the abort beat, never a merge with a later packet nor the
// tail of a cut one; the stream protocol checker on each output allows the abort beat only in
// its defined form. Checks: each output that had a packet open at the loss closes it with an
// abort beat; ERR_AXI_LINKLOSS is logged on each die; with +axi_at_loss=1 every AXI4 request
// is answered once (SLVERR allowed across the loss). Then the link comes back and new packets
// and AXI4 traffic pass whole in both directions.
module tb_prot_stream_loss;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_stream_loss")
  ) u_bench ();

  dnb_dv_report rpt;
  tb_prot_stream_loss_sb lsb[2];

  task automatic packets(int d, int unsigned n);
    dnb_axis_beat q[$];
    for (int unsigned i = 0; i < n; i++) u_bench.env.sseq[d].packet(q);
    foreach (q[i]) u_bench.env.src[d].send(q[i]);
  endtask

  initial begin
    bit ok;
    int unsigned open_at_loss[2];
    int unsigned axi_at_loss;
    rpt = new("prot_stream_loss");
    if (!$value$plusargs("axi_at_loss=%d", axi_at_loss)) axi_at_loss = 0;
    u_bench.wait_ready();
    for (int d = 0; d < 2; d++) begin
      lsb[d] = new($sformatf("stream_%0d_to_%0d", d, 1 - d), DW / 8);
      u_bench.env.ssb[d] = lsb[d];
      u_bench.env.sseq[d].dest_count = 3;
      u_bench.env.sseq[d].max_beats = 40;
      u_bench.env.src[d].valid_gap_pct = 10;
      u_bench.env.snk[d].ready_pct = 80;
      u_bench.env.mk[d].valid_gap_pct = 20;
      u_bench.env.sk[d].rsp_delay_max = 20;
    end
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int d = 0; d < 2; d++) begin
      packets(d, 40);
      if (axi_at_loss != 0) u_bench.env.traffic(d, 60, 0);
    end
    // Wait for a few whole packets and an open packet at an output.
    ok = 0;
    for (int t = 0; t < 40000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = lsb[0].n_whole >= 3 && lsb[1].n_whole >= 3 &&
           (lsb[0].out_open.size() != 0 || lsb[1].out_open.size() != 0);
    end
    rpt.check(ok, "no output packet open after a few whole packets");
    for (int d = 0; d < 2; d++) open_at_loss[d] = lsb[d].out_open.size();
    // The link falls in the middle of the packets.
    u_bench.link_up = 1'b0;
    for (int d = 0; d < 2; d++) begin
      lsb[d].lost = 1;
      u_bench.env.asb[d].link_lost = 1;
    end
    rpt.info(
        $sformatf(
        "packets open at the outputs at the loss: %0d and %0d", open_at_loss[0], open_at_loss[1]));
    repeat (300) @(posedge u_bench.aclk);
    u_bench.link_up = 1'b1;
    // Once the drain is over, new traffic must pass whole.
    ok = 0;
    for (int t = 0; t < 40000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.mgr[0].idle() && u_bench.env.mgr[1].idle();
    end
    for (int d = 0; d < 2; d++) begin
      rpt.check(u_bench.env.mgr[d].idle(), $sformatf(
                "die %0d: unanswered from before the loss: %0d W %0d R, %0d W owed, %0d AW %0d AR",
                d,
                u_bench.env.mgr[d].wr_out,
                u_bench.env.mgr[d].rd_out,
                u_bench.env.mgr[d].w_q.size(),
                u_bench.env.mgr[d].aw_q.size(),
                u_bench.env.mgr[d].ar_q.size()
                ));
    end
    ok = 0;
    for (int t = 0; t < 40000 && !ok; t++) begin
      @(posedge u_bench.aclk);
      ok = u_bench.env.src[0].idle() && u_bench.env.src[1].idle();
    end
    rpt.check(ok, "stream sources still hold beats from before the loss");
    repeat (100) @(posedge u_bench.aclk);
    for (int d = 0; d < 2; d++) begin
      lsb[d].resumed = 1;
      lsb[d].resume_cyc = u_bench.env.smon_in[d].cyc;
    end
    for (int d = 0; d < 2; d++) begin
      packets(d, 20);
      u_bench.env.traffic(d, 40, 0);
    end
    u_bench.wait_quiet(60000, ok);
    rpt.check(ok, "after the link came back: not every request answered or packet delivered");
    for (int d = 0; d < 2; d++) begin
      rpt.check(lsb[d].n_abort >= open_at_loss[d], $sformatf(
                "stream %0d to %0d: %0d packets open at the loss, %0d abort beats",
                d,
                1 - d,
                open_at_loss[d],
                lsb[d].n_abort
                ));
      rpt.check(lsb[d].n_whole_after >= 20, $sformatf(
                "stream %0d to %0d: %0d whole packets after the link came back",
                d,
                1 - d,
                lsb[d].n_whole_after
                ));
      rpt.check(u_bench.n_err_loss[d] != 0, $sformatf("die %0d: no ERR_AXI_LINKLOSS", d));
    end
    rpt.check(lsb[0].n_abort + lsb[1].n_abort != 0, "no stream packet was cut by the loss");
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_stream_loss");
    $finish;
  end
endmodule
