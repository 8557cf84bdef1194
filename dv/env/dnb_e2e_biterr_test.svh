// dnb_e2e_biterr_test: bit errors in both directions on the active link under random
// traffic both ways (part of dnb_env_pkg). Every data lane of both directions gets a bit
// error rate that corrupts a flit every few hundred cycles, for a window of traffic; then the
// errors stop and everything must have been delivered intact, in order, once. Reached, counted
// from the probes: CRC errors and replays on both dies, a CRC error at the receiver while its
// partner was replaying (a nak during replay), and a CRC error on a die while its own retry
// buffer held unacknowledged flits (a corrupted flit that may have carried an ack).
class dnb_e2e_biterr_test #(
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
  int unsigned nak_in_replay;
  int unsigned crc_with_unacked;
  int unsigned replays[2];
  int unsigned crcs[2];
  bit watching;

  task watch();
    int unsigned since_replay[2] = '{100000, 100000};
    forever begin
      @(posedge ctrl.clk_i);
      if (!watching) continue;
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].replay) begin
          replays[d]++;
          since_replay[d] = 0;
        end else if (since_replay[d] < 100000) begin
          since_replay[d]++;
        end
        if (env.probe[d].crc_err) begin
          crcs[d]++;
          // The partner replayed within the last 64 cycles: the flits it replays are in
          // flight, so this error gives a nak during that replay.
          if (since_replay[1-d] < 64) nak_in_replay++;
          if (env.probe[d].retry_used != 0) crc_with_unacked++;
        end
      end
    end
  endtask

  virtual task body();
    real ber;
    ber = 1.0 / (300.0 * real'(raw_bytes) * 8.0);
    nak_in_replay = 0;
    crc_with_unacked = 0;
    replays = '{0, 0};
    crcs = '{0, 0};
    watching = 0;
    fork
      watch();
    join_none
    set_backpressure(90, 10);
    reset_and_train();
    for (int d = 0; d < 2; d++) queue_random(d, n_bursts, n_bursts, n_bursts / 4);
    wait_lclk(500);
    watching = 1;
    for (int c = 0; c < 2; c++)
      for (int m = 0; m < num_modules; m++) lane_cfg[c].set_errors(ber, m);
    wait_lclk(30000);
    for (int c = 0; c < 2; c++) lane_cfg[c].clear_faults();
    rpt.info($sformatf(
             {
               "bit errors: CRC errors %0d / %0d, replays %0d / %0d, naks during replay %0d, ",
               "CRC errors with unacked flits %0d"
             },
             crcs[0],
             crcs[1],
             replays[0],
             replays[1],
             nak_in_replay,
             crc_with_unacked
             ));
    rpt.check(crcs[0] > 0 && crcs[1] > 0, "no CRC error in one direction");
    rpt.check(replays[0] > 0 && replays[1] > 0, "no replay on one die");
    rpt.check(nak_in_replay > 0, "no CRC error during a replay");
    rpt.check(crc_with_unacked > 0, "no CRC error while the receiving die had flits unacked");
    wait_quiet(400000, "after bit errors");
    watching = 0;
  endtask
endclass
