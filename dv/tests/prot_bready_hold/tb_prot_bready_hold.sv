// tb_prot_bready_hold: write responses queue behind a held BREADY (protocol section, RX bridge:
// B on the subordinate port; AMBA AXI4 handshake rules: BVALID holds, with BID and BRESP
// stable, until BREADY). Both dies send OUTSTANDING single-beat writes of several IDs (full,
// narrow and sparse strobes) with BREADY held low, then reads with RREADY free. Checks, per
// die: the partner took and answered every write while no B was taken (so the B responses
// wait in the bridge), BVALID stays up with stable payload while BREADY is low (protocol
// checker); then BREADY is released, first at 10% of the cycles and then freely, and every
// write gets exactly one B with its ID in request order and the partner's BRESP, and every read
// its data (scoreboards). B travels apart from R (protocol section, RX bridge), so reads may
// finish while BREADY is low; this test does not require it (the top-level run
// top_axi_rf/b_after_r does). A second round repeats it with
// BREADY high on 5% of the cycles while the writes are issued.
module tb_prot_bready_hold;
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG = dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned N = CFG.OUTSTANDING;
  localparam int unsigned NRD = 16;

  tb_prot_bench #(
      .CFG (CFG),
      .NAME("prot_bready_hold")
  ) u_bench ();

  dnb_dv_report rpt;

  // Queue N single-beat writes and NRD reads on die d.
  task automatic queue_round(int d, int unsigned round);
    for (int i = 0; i < N; i++) begin
      dnb_axi_txn t = u_bench.env.seq[d].next(1'b1);
      t.len = 8'd0;
      if (t.burst == BURST_WRAP) t.burst = BURST_INCR;
      u_bench.env.seq[d].fill_data(t);
      u_bench.env.mgr[d].send(t);
    end
    for (int i = 0; i < NRD; i++) u_bench.env.mgr[d].send(u_bench.env.seq[d].next(1'b0));
  endtask

  initial begin
    bit ok;
    int unsigned wr0[2];
    int unsigned rd0[2];
    rpt = new("prot_bready_hold");
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    for (int round = 0; round < 2; round++) begin
      for (int d = 0; d < 2; d++) begin
        u_bench.env.mk[d].id_count = 6;
        u_bench.env.mk[d].max_len = 3;
        u_bench.env.mk[d].lock_pct = 0;
        u_bench.env.mk[d].sparse_pct = 30;
        u_bench.env.mk[d].narrow_pct = 30;
        u_bench.env.mk[d].valid_gap_pct = 5;
        u_bench.env.mk[d].ready_pct = round == 0 ? 100 : 5;
        u_bench.env.mk[d].b_ready_hold = round == 0;
        u_bench.env.sk[d].rsp_delay_max = 4;
        u_bench.env.sk[d].ready_pct = 90;
        wr0[d] = u_bench.env.sub[1-d].n_wr;
        rd0[d] = u_bench.env.mgr[d].n_rlast;
        queue_round(d, round);
      end
      if (round == 0) begin
        // Every write reaches the partner and is answered there; no B is taken here.
        ok = 0;
        for (int t = 0; t < 40000 && !ok; t++) begin
          @(posedge u_bench.aclk);
          ok = 1;
          for (int d = 0; d < 2; d++) begin
            if (u_bench.env.sub[1-d].n_wr - wr0[d] != N || u_bench.env.sub[1-d].b_q.size() != 0)
            begin
              ok = 0;
            end
          end
        end
        repeat (200) @(posedge u_bench.aclk);
        for (int d = 0; d < 2; d++) begin
          rpt.check(ok, $sformatf(
                    "die %0d: partner took %0d of %0d writes, %0d B left to send",
                    d,
                    u_bench.env.sub[1-d].n_wr - wr0[d],
                    N,
                    u_bench.env.sub[1-d].b_q.size()
                    ));
          rpt.check(u_bench.env.mgr[d].n_b == 0, $sformatf(
                    "die %0d: %0d B taken with BREADY low", d, u_bench.env.mgr[d].n_b));
          rpt.check(
              u_bench.g_die[0].s_vif.b_valid === 1'b1 && u_bench.g_die[1].s_vif.b_valid === 1'b1,
              "BVALID low while write responses wait behind BREADY");
          rpt.check(
              u_bench.env.asb[d].unanswered() == N + NRD - (u_bench.env.mgr[d].n_rlast - rd0[d]),
              $sformatf(
              "die %0d: %0d requests unanswered, expected the %0d writes and the reads left",
              d,
              u_bench.env.asb[d].unanswered(),
              N
              ));
        end
        // Release slowly, then freely.
        for (int d = 0; d < 2; d++) begin
          u_bench.env.mk[d].b_ready_hold = 1'b0;
          u_bench.env.mk[d].ready_pct = 10;
        end
        repeat (300) @(posedge u_bench.aclk);
      end else begin
        repeat (3000) @(posedge u_bench.aclk);
      end
      for (int d = 0; d < 2; d++) u_bench.env.mk[d].ready_pct = 100;
      u_bench.wait_quiet(40000, ok);
      rpt.check(ok, $sformatf("round %0d: not every request answered", round));
      for (int d = 0; d < 2; d++) begin
        rpt.check(u_bench.env.asb[d].n_b == N * (round + 1), $sformatf(
                  "die %0d round %0d: %0d B for %0d writes",
                  d,
                  round,
                  u_bench.env.asb[d].n_b,
                  N * (round + 1)
                  ));
      end
    end
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_bready_hold");
    $finish;
  end
endmodule
