// dnb_e2e_perf_test: the performance section's targets 1 to 4 at 256-byte flits (part of
// dnb_env_pkg): AXI write beats per cycle for 4 KB writes both ways, payload share of the raw
// lane bandwidth with the stream saturated too, FDI-to-FDI and AXI-to-AXI latency of a stream
// beat, and the throughput cost of one corrupted flit in 10,000 (bit errors in the channel
// model). Figures are printed as MEASURED lines.
class dnb_e2e_perf_test #(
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

  virtual task body();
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
    perf_errors(bpc);
  endtask

  task perf_errors(real clean_bpc);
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
endclass
