// dnb_e2e_test: the end-to-end tests of two dies back to back (part of dnb_env_pkg). The
// scenario comes from +scenario=<name>:
//  writes   random AXI writes in both directions (INCR, WRAP, narrow, sparse strobes), no
//           backpressure;
//  mixed    writes, reads and stream packets in both directions with valid gaps and ready
//           backpressure on every port;
//  reset    mixed traffic, a reset of both dies under traffic, training again, mixed traffic;
//  linkloss die A holds OUTSTANDING writes when the link drops (L2 requested by die A's
//           register CMD.PM_L2 while die B's SoC stalls): each gets exactly one SLVERR;
//  perf     the performance section's targets 1 to 4 at 256-byte flits: AXI write beats per
//           cycle for 4 KB writes both ways, payload share of the raw lane bandwidth with the
//           stream saturated too, FDI-to-FDI and AXI-to-AXI latency of a stream beat, and the
//           throughput cost of one corrupted flit in 10,000 (bit errors in the channel model).
// Every scenario starts from reset, waits for both links to come up, checks that every request
// and beat was delivered and answered as the reference model says, and that nothing is left.
class dnb_e2e_test #(
    parameter int unsigned IDW = 8,
    parameter int unsigned AW = 48,
    parameter int unsigned DW = 1024,
    parameter int unsigned MIDW = 6,
    parameter int unsigned DESTW = 8,
    parameter int unsigned USERW = 8
);
  typedef dnb_e2e_env#(
      .IDW(IDW),
      .AW(AW),
      .DW(DW),
      .MIDW(MIDW),
      .DESTW(DESTW),
      .USERW(USERW)
  ) env_t;
  typedef virtual dnb_e2e_ctrl_if ctrl_t;

  env_t env;
  ctrl_t ctrl;
  dnb_fe_pkg::dnb_fe_lane_cfg lane_cfg[2];  // channel A to B and B to A (set by the bench)
  dnb_dv_pkg::dnb_dv_report rpt;
  string cfg_name;
  int unsigned beat_slots;
  int unsigned raw_bytes;  // raw lane bytes per link cycle, per direction
  int unsigned outstanding;  // the configuration's OUTSTANDING
  int unsigned n_bursts;  // bursts per die and kind (+bursts=N)
  longint unsigned lcyc;  // link clock cycles since the start
  longint unsigned crc_errs;  // flits received with a CRC error, both dies
  // FDI-to-FDI latency of stream beats, die A to die B
  longint unsigned fdi_tx_q[$];
  int unsigned fdi_rx_acc;
  longint unsigned fdi_lat_max;
  longint unsigned fdi_lat_min;
  int unsigned fdi_lat_n;

  function new(env_t e, ctrl_t c, dnb_dv_pkg::dnb_dv_report r, string name,
               int unsigned beat_slots_i, int unsigned raw_bytes_i, int unsigned outst_i);
    env = e;
    ctrl = c;
    rpt = r;
    cfg_name = name;
    beat_slots = beat_slots_i;
    raw_bytes = raw_bytes_i;
    outstanding = outst_i;
    lcyc = 0;
    crc_errs = 0;
    if (!$value$plusargs("bursts=%d", n_bursts)) n_bursts = 100;
    fdi_lat_reset();
  endfunction

  function void fdi_lat_reset();
    fdi_tx_q.delete();
    fdi_rx_acc  = 0;
    fdi_lat_max = 0;
    fdi_lat_min = '1;
    fdi_lat_n   = 0;
  endfunction

  // Link clock process: cycle count and the FDI latency of stream beats from die A to die B.
  task lclk_loop();
    forever begin
      @(posedge ctrl.clk_i);
      lcyc++;
      crc_errs += longint'(env.probe[0].crc_err) + longint'(env.probe[1].crc_err);
      if (!env.probe[0].link_up || !env.probe[1].link_up) begin
        fdi_tx_q.delete();
        fdi_rx_acc = 0;
        continue;
      end
      if (env.probe[0].fdi_tx_beat) fdi_tx_q.push_back(lcyc);
      fdi_rx_acc += env.probe[1].fdi_rx_slots;
      while (fdi_rx_acc >= beat_slots && fdi_tx_q.size() != 0) begin
        longint unsigned lat = lcyc - fdi_tx_q.pop_front();
        fdi_rx_acc -= beat_slots;
        fdi_lat_n++;
        if (lat > fdi_lat_max) fdi_lat_max = lat;
        if (lat < fdi_lat_min) fdi_lat_min = lat;
      end
    end
  endtask

  task wait_lclk(int unsigned n);
    repeat (n) @(posedge ctrl.clk_i);
  endtask

  // Reset both dies and wait until both links are up.
  task reset_and_train(int unsigned max_cycles = 400000);
    int unsigned waited;
    ctrl.rst_n <= 1'b0;
    wait_lclk(100);
    env.flush();
    ctrl.rst_n <= 1'b1;
    waited = 0;
    while (!(env.probe[0].link_up && env.probe[1].link_up) && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.probe[0].link_up && env.probe[1].link_up, $sformatf(
              "links not up %0d cycles after reset (LTSM %s / %s, LSM %s / %s)",
              max_cycles,
              env.probe[0].ltsm_state.name(),
              env.probe[1].ltsm_state.name(),
              env.probe[0].lsm_state.name(),
              env.probe[1].lsm_state.name()
              ));
    rpt.info($sformatf(
             "%s: links up %0d cycles after reset, format %s, rate %0d, half width %0b",
             cfg_name,
             waited,
             env.probe[0].fmt.name(),
             env.probe[0].rate,
             env.probe[0].half_width
             ));
  endtask

  // Wait until every driver is idle and both directions are drained.
  task wait_quiet(int unsigned max_cycles, string what);
    int unsigned waited = 0;
    while (!env.quiet() && waited < max_cycles) begin
      wait_lclk(1);
      waited++;
    end
    rpt.check(env.quiet(), $sformatf(
              "%s: traffic not drained after %0d cycles (%s; %s)",
              what,
              max_cycles,
              env.sb[0].summary(),
              env.sb[1].summary()
              ));
    if (!env.quiet()) env.dump();
  endtask

  function void queue_random(int unsigned d, int unsigned writes, int unsigned reads,
                             int unsigned packets);
    for (int unsigned i = 0; i < writes; i++) env.mgr_drv[d].send(env.seq[d].next(1));
    for (int unsigned i = 0; i < reads; i++) env.mgr_drv[d].send(env.seq[d].next(0));
    for (int unsigned i = 0; i < packets; i++) begin
      dnb_axis_beat q[$];
      env.sseq[d].packet(q);
      foreach (q[k]) env.src_drv[d].send(q[k]);
    end
  endfunction

  function void set_backpressure(int unsigned ready_pct, int unsigned gap_pct);
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].ready_pct = ready_pct;
      env.mgr_knobs[d].valid_gap_pct = gap_pct;
      env.sub_knobs[d].ready_pct = ready_pct;
      env.sub_knobs[d].valid_gap_pct = gap_pct;
      env.src_drv[d].valid_gap_pct = gap_pct;
      env.sink_drv[d].ready_pct = ready_pct;
    end
  endfunction

  task scenario_writes();
    set_backpressure(100, 0);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, 0, 0);
    wait_quiet(100000, "writes");
  endtask

  task scenario_mixed();
    set_backpressure(70, 25);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_quiet(400000, "mixed");
  endtask

  task scenario_reset();
    set_backpressure(70, 25);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(1500);
    rpt.info("reset under traffic");
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_quiet(400000, "after the reset");
  endtask

  task scenario_linkloss();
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
    env.apb[0].write(dnb_regs_pkg::R_CMD, 32'h4);  // PM_L2: the link goes down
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
    env.apb[0].read(dnb_regs_pkg::R_STATUS, status);
    rpt.check(status[13] == 1'b0, "STATUS.link_up still set after L2");
    // Die B's manager-port requests stay pending (its SoC still stalls); the test ends here.
  endtask

  // W handshakes on both subordinate ports and delivered payload bytes at both destinations
  // over a window of link cycles.
  task perf_window(int unsigned cycles, output real beats_per_cycle, output real payload_share);
    longint unsigned w0[2];
    longint unsigned dw0[2];
    longint unsigned s0[2];
    real bpc[2];
    real share[2];
    for (int d = 0; d < 2; d++) begin
      w0[d]  = env.sub_mon[d].w_beats;
      dw0[d] = env.mgr_mon[d].w_beats;
      s0[d]  = env.sink_mon[d].n_beats;
    end
    wait_lclk(cycles);
    for (int d = 0; d < 2; d++) begin
      // The window must lie inside the traffic: an idle tail would count as lost throughput.
      rpt.check(env.mgr_drv[d].w_q.size() != 0, $sformatf(
                "perf window: die %0d ran out of queued writes before the window ended", d));
      bpc[d] = real'(env.sub_mon[d].w_beats - w0[d]) / real'(cycles);
      share[d] = real'((env.mgr_mon[d].w_beats - dw0[d]) + (env.sink_mon[d].n_beats - s0[d])) *
          real'(DW / 8) / (real'(cycles) * real'(raw_bytes));
    end
    beats_per_cycle = (bpc[0] < bpc[1]) ? bpc[0] : bpc[1];
    payload_share   = (share[0] < share[1]) ? share[0] : share[1];
  endtask

  function void queue_4k_writes(int unsigned d, int unsigned n);
    int unsigned beats = 4096 / (DW / 8);
    for (int unsigned i = 0; i < n; i++) begin
      env.mgr_drv[d].send(env.seq[d].make(
                          1,
                          MAX_ID_BITS'(i % 8),
                          MAX_ADDR_BITS'((i % 16) * 4096),
                          8'(beats - 1),
                          3'($clog2(
                              DW / 8
                          )),
                          BURST_INCR
                          ));
    end
  endfunction

  function void queue_stream(int unsigned d, int unsigned beats);
    for (int unsigned i = 0; i < beats; i++) begin
      dnb_axis_beat b = new();
      for (int unsigned w = 0; w < MAX_DATA_BITS / 32; w++) b.data[32*w+:32] = $urandom;
      b.keep = '1;
      b.last = (i % 8 == 7);
      b.dest = 8'((i / 8) % 4);  // one TDEST per packet of 8 beats
      b.user = 8'(i);
      env.src_drv[d].send(b);
    end
  endfunction

  task scenario_perf();
    real bpc;
    real share;
    real unused_share;
    set_backpressure(100, 0);
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].w_lead_pct = 0;
      env.mgr_knobs[d].sparse_pct = 0;  // full strobes, as the bandwidth budget counts
      env.sub_knobs[d].rsp_delay_max = 0;
    end
    reset_and_train();
    // Target 1: 4 KB writes in both directions.
    for (int d = 0; d < 2; d++) queue_4k_writes(d, 2 * n_bursts);
    wait_lclk(1500);
    perf_window(4000, bpc, unused_share);
    $display("MEASURED top_perf axi_write_beats_per_cycle %0.3f target 0.9", bpc);
    rpt.check(bpc >= 0.9, $sformatf("AXI write beats per cycle %0.3f below the target 0.9", bpc));
    wait_quiet(400000, "perf writes");
    // Target 2: writes and a saturated stream in both directions.
    for (int d = 0; d < 2; d++) begin
      queue_4k_writes(d, 2 * n_bursts);
      queue_stream(d, 8000);
    end
    wait_lclk(1500);
    perf_window(4000, unused_share, share);
    $display("MEASURED top_perf payload_share %0.1f%% target 85%%", 100.0 * share);
    rpt.check(share >= 0.85, $sformatf("payload share %0.1f%% below the target 85%%", 100.0 * share
              ));
    wait_quiet(400000, "perf writes and stream");
    // Target 3: latency of single stream beats on an idle link.
    fdi_lat_reset();
    env.sb[0].lat_reset();
    for (int unsigned i = 0; i < 20; i++) begin
      dnb_axis_beat b = new();
      b.data = {MAX_DATA_BITS / 32{$urandom}};
      b.keep = '1;
      b.last = 1'b1;
      b.dest = 8'(i % 4);
      b.user = 8'(i);
      env.src_drv[0].send(b);
      wait_lclk(200);
    end
    wait_quiet(20000, "perf latency");
    $display("MEASURED top_perf stream_fdi_to_fdi_cycles %0d (min %0d, %0d beats) target 14",
             fdi_lat_max, fdi_lat_min, fdi_lat_n);
    $display("MEASURED top_perf stream_axi_to_axi_cycles %0d (min %0d, %0d beats) target 32",
             env.sb[0].lat_max, env.sb[0].lat_min, env.sb[0].lat_n);
    rpt.check(fdi_lat_n == 20, $sformatf("FDI latency measured on %0d of 20 beats", fdi_lat_n));
    rpt.check(env.sb[0].lat_n == 20, "AXI latency not measured on every beat");
    rpt.check(fdi_lat_max <= 14, $sformatf("FDI-to-FDI latency %0d above the target 14", fdi_lat_max
              ));
    rpt.check(env.sb[0].lat_max <= 32, $sformatf(
              "AXI-to-AXI latency %0d above the target 32", env.sb[0].lat_max));
    // Target 4: bit errors that corrupt one 256-byte flit in 10,000 in both directions.
    scenario_perf_errors(bpc);
  endtask

  // Throughput with one corrupted flit in 10,000 against the clean figure clean_bpc: a bit
  // error rate of 1e-4 / 2048 per bit on every data lane (a flit is 2,048 bits), both ways.
  task scenario_perf_errors(real clean_bpc);
    real bpc;
    real unused_share;
    real cost;
    longint unsigned crc0;
    longint unsigned cyc0;
    for (int d = 0; d < 2; d++) queue_4k_writes(d, 20 * n_bursts);
    wait_lclk(1500);
    for (int c = 0; c < 2; c++) begin
      lane_cfg[c].ber = 1.0e-4 / 2048.0;
      for (int m = 0; m < dnb_fe_pkg::dnb_fe_lane_cfg::MAX_M; m++) begin
        for (int p = 0; p < dnb_fe_pkg::dnb_fe_lane_cfg::MAX_PL; p++) begin
          lane_cfg[c].err_lane[m][p] = 1'b1;
        end
      end
    end
    crc0 = crc_errs;
    cyc0 = lcyc;
    perf_window(60000, bpc, unused_share);
    for (int c = 0; c < 2; c++) lane_cfg[c].clear_faults();
    cost = 1.0 - bpc / clean_bpc;
    $display("%s",
             $sformatf(
                 {"MEASURED top_perf corrupted_flit_cost %0.2f%% (%0.3f beats per cycle against ",
                  "%0.3f clean, %0d CRC errors in %0d cycles) target 3%%"}, 100.0 * cost, bpc,
                   clean_bpc, crc_errs - crc0, lcyc - cyc0));
    rpt.check(crc_errs > crc0, "no flit was corrupted: the error injection did not work");
    rpt.check(cost <= 0.03, $sformatf(
              "corrupted flits cost %0.2f%%, above the target 3%%", 100.0 * cost));
    wait_quiet(400000, "perf with errors");
  endtask

  task run();
    string scenario;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "writes";
    rpt.info($sformatf("%s: scenario %s, %0d bursts", cfg_name, scenario, n_bursts));
    ctrl.rst_n <= 1'b0;
    ctrl.done  <= 1'b0;
    fork
      lclk_loop();
    join_none
    env.apb[0].idle();
    env.apb[1].idle();
    env.run();
    case (scenario)
      "writes": scenario_writes();
      "mixed": scenario_mixed();
      "reset": scenario_reset();
      "linkloss": scenario_linkloss();
      "perf": scenario_perf();
      default: rpt.error($sformatf("unknown scenario %s", scenario));
    endcase
    rpt.info(env.sb[0].summary());
    rpt.info(env.sb[1].summary());
    rpt.check(env.sb[0].model.n_wr + env.sb[1].model.n_wr > 0, "no request was sent");
    ctrl.done <= 1'b1;
  endtask
endclass
