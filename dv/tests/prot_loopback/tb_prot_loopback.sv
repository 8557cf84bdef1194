// tb_prot_loopback: two dies' protocol layers over the FDI loopback model exchange random AXI4
// reads and writes (all lengths and sizes, INCR and WRAP, narrow and sparse strobes, unaligned
// starts, several IDs, SLVERR and EXOKAY from the partner's memory, R interleaving across IDs)
// and stream packets (TDEST, TUSER, short TLAST beats and unsupported TKEEP patterns) in both
// directions with valid gaps and backpressure; the scoreboards of tb_prot_env compare every
// port with the reference model. Then, with the AXI clock at the link clock's frequency (phase
// offset), both dies send 4 KB INCR writes with no gaps or backpressure and the test prints
// the W beats accepted per cycle on the subordinate ports. That figure is the protocol layer's
// over the loopback model (no CRC, retry, lanes or channel), not the specification's end-to-end
// throughput target. RFCTL=1 runs the RF-control configuration (68-byte flits every 4 cycles).
module tb_prot_loopback #(
    parameter bit RFCTL = 1'b0
);
  import dnb_axi_agent_pkg::*;
  import tb_prot_pkg::*;
  import dnb_dv_pkg::*;

  localparam dnb_cfg_pkg::dnb_cfg_t CFG =
      RFCTL ? dnb_cfg_pkg::DNB_CFG_RFCTL : dnb_cfg_pkg::DNB_CFG_BBDFE;
  localparam int unsigned FLIT_EVERY = RFCTL ? 4 : 1;
  localparam int unsigned DW = CFG.AXI_DATA_BITS;
  localparam int unsigned BEATS_4K = 4096 / (DW / 8);

  tb_prot_bench #(
      .CFG          (CFG),
      .FLIT_EVERY   (FLIT_EVERY),
      .KEEP_CHECK_IN(1'b0),
      .NAME         ("prot_loopback")
  ) u_bench ();

  dnb_dv_report rpt;

  // Random phase: n bursts and n_pkt packets per die.
  task automatic random_phase(int unsigned n, int unsigned n_pkt);
    bit ok;
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].id_count = 6;
      u_bench.env.mk[d].max_len = 20;
      u_bench.env.mk[d].valid_gap_pct = 25;
      u_bench.env.mk[d].ready_pct = 70;
      u_bench.env.mk[d].wrap_pct = 20;
      u_bench.env.mk[d].narrow_pct = 30;
      u_bench.env.mk[d].sparse_pct = 25;
      u_bench.env.mk[d].lock_pct = 5;
      u_bench.env.sk[d].ready_pct = 70;
      u_bench.env.sk[d].valid_gap_pct = 20;
      u_bench.env.sk[d].rsp_delay_max = 20;
      u_bench.env.sk[d].err_pct = 5;
      u_bench.env.sk[d].r_interleave_pct = 30;
      u_bench.env.src[d].valid_gap_pct = 30;
      u_bench.env.snk[d].ready_pct = 70;
      u_bench.env.sseq[d].bad_keep_pct = 5;
      u_bench.env.sseq[d].dest_count = 5;
      u_bench.env.traffic(d, n, n_pkt);
    end
    // Long bursts as well: a few of 256 beats.
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i < 4; i++) begin
        dnb_axi_txn t = u_bench.env.seq[d].make(
            1'(i % 2), 8'(i), 48'h1000 * i, 8'd255, 3'd4 - 3'(i / 2), BURST_INCR
        );
        u_bench.env.mgr[d].send(t);
      end
    end
    u_bench.u_loop.ready_pct = 80;
    u_bench.u_loop.idle_pct  = 10;
    u_bench.wait_quiet(200000, ok);
    rpt.check(ok, "random phase: not every request answered or beat delivered");
  endtask

  // Throughput phase: n 4 KB writes per die, everything ready; W beats per cycle measured on
  // each subordinate port from its first B to the time three quarters of its beats are in.
  task automatic throughput_phase(int unsigned n);
    bit ok;
    longint unsigned b0[2];
    longint unsigned c0[2];
    longint unsigned w0[2];
    longint unsigned c1[2];
    longint unsigned w1[2];
    bit started[2];
    bit ended[2];
    longint unsigned base_w[2];
    real rate[2];
    for (int d = 0; d < 2; d++) begin
      u_bench.env.mk[d].valid_gap_pct = 0;
      u_bench.env.mk[d].ready_pct = 100;
      u_bench.env.mk[d].w_lead_pct = 0;
      u_bench.env.sk[d].ready_pct = 100;
      u_bench.env.sk[d].valid_gap_pct = 0;
      u_bench.env.sk[d].rsp_delay_max = 2;
      u_bench.env.sk[d].err_pct = 0;
      u_bench.env.snk[d].ready_pct = 100;
      base_w[d] = u_bench.env.mon_s[d].w_beats;
      b0[d] = u_bench.env.mgr[d].n_b;
      started[d] = 0;
      ended[d] = 0;
    end
    u_bench.u_loop.ready_pct = 100;
    u_bench.u_loop.idle_pct  = 0;
    for (int i = 0; i < n; i++) begin
      for (int d = 0; d < 2; d++) begin
        dnb_axi_txn t = u_bench.env.seq[d].make(
            1'b1,
            8'(i % 4),
            (48'(d) << 32) + 48'h1000 * i,
            8'(BEATS_4K - 1),
            3'($clog2(
                DW / 8
            )),
            BURST_INCR
        );
        u_bench.env.mgr[d].send(t);
      end
    end
    while (!(ended[0] && ended[1])) begin
      @(posedge u_bench.aclk);
      for (int d = 0; d < 2; d++) begin
        if (!started[d] && u_bench.env.mgr[d].n_b != b0[d]) begin
          started[d] = 1;
          c0[d] = u_bench.env.mon_s[d].cyc;
          w0[d] = u_bench.env.mon_s[d].w_beats;
        end
        if (started[d] && !ended[d] &&
            u_bench.env.mon_s[d].w_beats - base_w[d] >= longint'(n * BEATS_4K * 3 / 4)) begin
          ended[d] = 1;
          c1[d] = u_bench.env.mon_s[d].cyc;
          w1[d] = u_bench.env.mon_s[d].w_beats;
        end
      end
    end
    for (int d = 0; d < 2; d++) begin
      rate[d] = real'(w1[d] - w0[d]) / real'(c1[d] - c0[d]);
      rpt.check(c1[d] > c0[d] + 100, $sformatf(
                "die %0d: measurement window of %0d cycles", d, c1[d] - c0[d]));
      rpt.info($sformatf("die %0d: %0d W beats in %0d cycles", d, w1[d] - w0[d], c1[d] - c0[d]));
    end
    // A figure from a run whose scoreboards failed would not be the bridges' throughput.
    if (dnb_dv_report::total_errors == 0) begin
      $display(
          "MEASURED prot_loopback%s axi_write_beats_per_cycle %0.3f (die 0 %0.3f, die 1 %0.3f;%s",
          RFCTL ? "_rfctl" : "", rate[0] < rate[1] ? rate[0] : rate[1], rate[0], rate[1],
          " protocol layer over the FDI loopback model, not the end-to-end figure)");
    end else begin
      rpt.error("axi_write_beats_per_cycle not measured: the run already has errors");
    end
    u_bench.wait_quiet(100000, ok);
    rpt.check(ok, "throughput phase: not every write answered");
  endtask

  initial begin
    rpt = new("prot_loopback");
    u_bench.wait_ready();
    u_bench.link_up = 1'b1;
    repeat (20) @(posedge u_bench.lclk);
    random_phase(RFCTL ? 150 : 300, RFCTL ? 40 : 80);
    // ERR_PROTO for the unsupported TKEEP patterns sent (events may merge, so at least one).
    for (int d = 0; d < 2; d++) begin
      if (u_bench.env.ssb[d].n_bad_keep != 0) begin
        rpt.check(u_bench.n_err_proto[d] != 0, $sformatf(
                  "die %0d: %0d unsupported TKEEP beats and no ERR_PROTO",
                  d,
                  u_bench.env.ssb[d].n_bad_keep
                  ));
      end
    end
    // Same frequency for the measurement, offset in phase.
    u_bench.aclk_half_ps = 1000;
    repeat (10) @(posedge u_bench.aclk);
    throughput_phase(RFCTL ? 32 : 64);
    u_bench.env.final_check();
    u_bench.u_loop.rpt.summary();
    rpt.summary();
    u_bench.done = 1'b1;
    dnb_dv_report::final_report("prot_loopback");
    $finish;
  end
endmodule
