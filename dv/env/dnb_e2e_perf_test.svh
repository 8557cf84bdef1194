// dnb_e2e_perf_test: the performance section's targets 1 to 4 at 256-byte flits (part of
// dnb_env_pkg): AXI write beats per cycle for 4 KB writes both ways, payload share of the raw
// lane bandwidth with the stream saturated too, FDI-to-FDI and AXI-to-AXI latency of a stream
// beat, and the throughput cost of one corrupted flit in 10,000 (bit errors in the channel
// model). Figures are printed as MEASURED lines, each with its target.
// Throughput windows are in steady state: each phase queues its writes at once, and per
// direction the window opens when win_skip writes have reached the partner's manager port
// (the write-data buffer, FIFOs and credit pools have filled by then: the subordinate port
// accepts beats ahead of the bridges' rate only while they fill) and closes OUTSTANDING + 2
// writes before the last (after the last AW the W beats flow without AW items between them).
// Steady state is checked, not assumed: the beats in flight between the subordinate port and
// the partner's manager port (and, with the stream, between the stream ports) may change by at
// most STEADY_BEATS over the window, and the queues must still hold traffic when it closes.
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
  localparam int unsigned STEADY_BEATS = 16;
  int unsigned win_skip = 100;  // writes taken by the partner before a window opens
  // Per direction, of the last perf_window: W beats per link cycle on the subordinate port
  real win_bpc[2];

  // One steady-state window per direction over a phase of n_writes 4 KB writes (and the stream,
  // when queued) that starts now. Per direction d: the window opens when die 1-d's manager port
  // has taken win_skip writes of die d and closes at n_writes - OUTSTANDING - 2 writes; at
  // each end window_edge(d, closing) is called in that cycle. Returns
  // the lower of the two directions' W beats accepted on the subordinate port per link cycle
  // (the target's definition) and of their payload shares (W and stream data bytes delivered to
  // the partner per cycle, against the raw lane bytes), with a text of the window figures and
  // the cycle in which the earlier window opened. steady_beats bounds the change of the beats
  // in flight over the window.
  task perf_window(int unsigned n_writes, output real beats_per_cycle, output real payload_share,
                   output string why, output longint unsigned opened,
                   input int unsigned steady_beats = STEADY_BEATS);
    int unsigned beats4k = 4096 / (DW / 8);
    longint unsigned lo = longint'(win_skip) * beats4k;
    longint unsigned hi = longint'(n_writes - outstanding - 2) * beats4k;
    longint unsigned base_out[2];
    longint unsigned c0[2];
    longint unsigned c1[2];
    longint unsigned in0[2];
    longint unsigned in1[2];
    longint unsigned out0[2];
    longint unsigned out1[2];
    longint unsigned sin0[2];
    longint unsigned sin1[2];
    longint unsigned sout0[2];
    longint unsigned sout1[2];
    bit started[2];
    bit ended[2];
    real bpc[2];
    real share[2];
    longint unsigned waited = 0;
    rpt.check(hi > lo + 4 * beats4k, $sformatf(
              "perf window: %0d writes leave a window of %0d beats", n_writes, hi - lo));
    for (int d = 0; d < 2; d++) begin
      base_out[d] = env.mgr_mon[1-d].w_beats;
      started[d]  = 0;
      ended[d]    = 0;
    end
    while (!(ended[0] && ended[1]) && waited < 50 * hi + 100000) begin
      wait_lclk(1);
      waited++;
      for (int d = 0; d < 2; d++) begin
        longint unsigned u = env.mgr_mon[1-d].w_beats - base_out[d];
        if (!started[d] && u >= lo) begin
          started[d] = 1;
          c0[d] = lcyc;
          in0[d] = env.sub_mon[d].w_beats;
          out0[d] = env.mgr_mon[1-d].w_beats;
          sin0[d] = env.src_mon[d].n_beats;
          sout0[d] = env.sink_mon[1-d].n_beats;
          window_edge(d, 1'b0);
        end
        if (started[d] && !ended[d] && u >= hi) begin
          ended[d] = 1;
          c1[d] = lcyc;
          in1[d] = env.sub_mon[d].w_beats;
          out1[d] = env.mgr_mon[1-d].w_beats;
          sin1[d] = env.src_mon[d].n_beats;
          sout1[d] = env.sink_mon[1-d].n_beats;
          window_edge(d, 1'b1);
          // The window must lie inside the traffic: an idle tail would count as lost
          // throughput, and a drained stream source would lower the payload share.
          rpt.check(env.mgr_drv[d].w_q.size() != 0, $sformatf(
                    "perf window: die %0d ran out of queued writes before the window ended", d));
          rpt.check(sin1[d] == sin0[d] || !env.src_drv[d].idle(), $sformatf(
                    "perf window: die %0d's stream source drained before the window ended", d));
        end
      end
    end
    why = "";
    for (int d = 0; d < 2; d++) begin
      longint occ0;
      longint occ1;
      longint socc0;
      longint socc1;
      // Signed bound: compared with an unsigned operand, a signed difference would be taken
      // as unsigned, and any change of the beats in flight (a fall as well as a rise) fails.
      longint bound = longint'(steady_beats);
      real cyc;
      if (!ended[d]) begin
        rpt.error($sformatf("perf window: die %0d's window never closed (%0d cycles)", d, waited));
        bpc[d] = 0.0;
        share[d] = 0.0;
        win_bpc[d] = 0.0;
        continue;
      end
      cyc   = real'(c1[d] - c0[d]);
      occ0  = longint'(in0[d]) - longint'(out0[d]);
      occ1  = longint'(in1[d]) - longint'(out1[d]);
      socc0 = longint'(sin0[d]) - longint'(sout0[d]);
      socc1 = longint'(sin1[d]) - longint'(sout1[d]);
      rpt.check(occ1 - occ0 <= bound && occ0 - occ1 <= bound, $sformatf(
                {
                  "perf window: die %0d not in steady state: W beats in flight %0d at the start, ",
                  "%0d at the end"
                },
                d,
                occ0,
                occ1
                ));
      rpt.check(socc1 - socc0 <= bound && socc0 - socc1 <= bound, $sformatf(
                {
                  "perf window: die %0d not in steady state: stream beats in flight %0d at the ",
                  "start, %0d at the end"
                },
                d,
                socc0,
                socc1
                ));
      bpc[d] = real'(in1[d] - in0[d]) / cyc;
      win_bpc[d] = bpc[d];
      share[d] = real'((out1[d] - out0[d]) + (sout1[d] - sout0[d])) * real'(DW / 8) /
          (cyc * real'(raw_bytes));
      why = {
        why,
        $sformatf(
            "%sdie %s %0.3f (%0d beats in %0d cycles, partner port %0.3f, in flight %0d to %0d)",
            d == 0 ? "" : "; ",
            d == 0 ? "A" : "B",
            bpc[d],
            in1[d] - in0[d],
            c1[d] - c0[d],
            real'(out1[d] - out0[d]) / cyc,
            occ0,
            occ1
        )
      };
    end
    beats_per_cycle = (bpc[0] < bpc[1]) ? bpc[0] : bpc[1];
    payload_share = (share[0] < share[1]) ? share[0] : share[1];
    opened = (started[0] && started[1]) ? ((c0[0] < c0[1]) ? c0[0] : c0[1]) : lcyc;
  endtask

  // Called by perf_window in the cycle in which direction d's window opens or closes; a test
  // takes its own figures of the window here.
  virtual function void window_edge(int unsigned d, bit closing);
  endfunction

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
    string why;
    longint unsigned opened;
    int unsigned n_writes = 3 * n_bursts;
    set_backpressure(100, 0);
    for (int d = 0; d < 2; d++) begin
      env.mgr_knobs[d].w_lead_pct = 0;
      env.mgr_knobs[d].sparse_pct = 0;  // full strobes, as the bandwidth budget counts
      env.sub_knobs[d].rsp_delay_max = 0;
    end
    reset_and_train();
    // Target 1: 4 KB writes in both directions.
    for (int d = 0; d < 2; d++) queue_4k_writes(d, n_writes);
    perf_window(n_writes, bpc, unused_share, why, opened);
    $display("MEASURED top_perf axi_write_beats_per_cycle %0.3f target 0.9 (%s)", bpc, why);
    rpt.check(bpc >= 0.9, $sformatf("AXI write beats per cycle %0.3f below the target 0.9", bpc));
    // Each bridge moves at most one W beat per cycle: a figure above it is a measurement error.
    rpt.check(
        bpc <= 1.0, $sformatf(
        "AXI write beats per cycle %0.3f above one beat per cycle: not a steady-state figure", bpc
        ));
    wait_quiet(400000, "perf writes");
    // Target 2: writes and a saturated stream in both directions.
    for (int d = 0; d < 2; d++) begin
      queue_4k_writes(d, n_writes);
      queue_stream(d, 100 * n_bursts);
    end
    perf_window(n_writes, unused_share, share, why, opened);
    $display("MEASURED top_perf payload_share %0.1f%% target 85%% (writes %s)", 100.0 * share, why);
    rpt.check(share >= 0.85, $sformatf("payload share %0.1f%% below the target 85%%", 100.0 * share
              ));
    // Payload is at most the slot share of a 256-byte flit, 240 of its 256 bytes.
    rpt.check(share <= 240.0 / 256.0, $sformatf(
              "payload share %0.1f%% above the flit's slot share: not a steady-state figure",
              100.0 * share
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
    $display("MEASURED top_perf stream_fdi_to_fdi_cycles %0d target 14 (min %0d, %0d beats)",
             fdi_lat_max, fdi_lat_min, fdi_lat_n);
    $display("MEASURED top_perf stream_axi_to_axi_cycles %0d target 32 (min %0d, %0d beats)",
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

  // The errors start 1,500 cycles after the writes are queued, before the steady-state window
  // opens (win_skip writes later), and stay on until it has closed.
  task perf_errors(real clean_bpc);
    real bpc;
    real unused_share;
    real cost;
    string why;
    longint unsigned crc0;
    longint unsigned cyc0;
    longint unsigned crc0_cyc;
    longint unsigned opened;
    int unsigned n_writes = 20 * n_bursts;
    crc0 = crc_errs;
    cyc0 = lcyc;
    crc0_cyc = lcyc;
    for (int d = 0; d < 2; d++) queue_4k_writes(d, n_writes);
    fork
      begin
        wait_lclk(1500);
        cyc0 = lcyc;
        for (int c = 0; c < 2; c++) begin
          lane_cfg[c].ber = 1.0e-4 / 2048.0;
          for (int m = 0; m < dnb_fe_pkg::dnb_fe_lane_cfg::MAX_M; m++) begin
            for (int p = 0; p < dnb_fe_pkg::dnb_fe_lane_cfg::MAX_PL; p++) begin
              lane_cfg[c].err_lane[m][p] = 1'b1;
            end
          end
        end
      end
    join_none
    // A replay holds back at most the request pool's beats at either end of the window.
    perf_window(n_writes, bpc, unused_share, why, opened,
                STEADY_BEATS + int'(env.probe[0].credit_pool) / beat_slots);
    rpt.check(opened > cyc0 && cyc0 != crc0_cyc,
              "perf window with errors opened before the errors started");
    for (int c = 0; c < 2; c++) lane_cfg[c].clear_faults();
    cost = 1.0 - bpc / clean_bpc;
    $display("%s",
             $sformatf(
                 {"MEASURED top_perf corrupted_flit_cost %0.2f%% target 3%% (%0.3f beats per ",
                  "cycle against %0.3f clean, %0d CRC errors in %0d cycles; %s)"}, 100.0 * cost,
                   bpc, clean_bpc, crc_errs - crc0, lcyc - cyc0, why));
    rpt.check(crc_errs > crc0, "no flit was corrupted: the error injection did not work");
    rpt.check(cost <= 0.03, $sformatf(
              "corrupted flits cost %0.2f%%, above the target 3%%", 100.0 * cost));
    wait_quiet(400000, "perf with errors");
  endtask
endclass
