// dnb_e2e_biterr_test: bit errors in both directions on the active link under random
// traffic both ways (part of dnb_env_pkg). Every data lane of both directions gets a bit
// error rate that corrupts a flit every few hundred cycles, for a window of traffic; then the
// errors stop and everything must have been delivered intact, in order, once. Reached, counted
// by the retry monitor from the RDI flit logs (dnb_e2e_retry_mon, no design signal): flits
// corrupted in both directions, replays started by both dies, a nak accepted during a replay
// (received while the die replayed, followed by a replay restart from that nak), and a
// corrupted flit that carried an ack (an ack-carrying flit paired with a CRC error at the
// receiver). The design's CRC error and replay counters (probes) are reported alongside.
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
  int unsigned replays[2];
  int unsigned crcs[2];
  bit watching;

  // The design's own counters, for the report only.
  task watch();
    forever begin
      @(posedge ctrl.clk_i);
      if (!watching) continue;
      for (int d = 0; d < 2; d++) begin
        if (env.probe[d].replay) replays[d]++;
        if (env.probe[d].crc_err) crcs[d]++;
      end
    end
  endtask

  virtual task body();
    real ber;
    int unsigned ber_cycles;
    int unsigned err_cycles;
    longint unsigned nak0[2];
    longint unsigned ack0[2];
    longint unsigned cor0[2];
    longint unsigned rep0[2];
    longint unsigned naks_in_replay;
    longint unsigned ack_corrupt;
    longint unsigned cor[2];
    longint unsigned rep[2];
    // One bit error per ber_cycles link cycles per direction (+ber_cycles=, default 300), for
    // err_cycles cycles (+err_cycles=, default 30,000).
    if (!$value$plusargs("ber_cycles=%d", ber_cycles)) ber_cycles = 300;
    if (!$value$plusargs("err_cycles=%d", err_cycles)) err_cycles = 30000;
    ber = 1.0 / (real'(ber_cycles) * real'(raw_bytes) * 8.0);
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
    for (int d = 0; d < 2; d++) begin
      nak0[d] = env.probe[d].mon_nak_in_replay;
      ack0[d] = env.probe[d].mon_ack_corrupt;
      cor0[d] = env.probe[d].mon_corrupt;
      rep0[d] = env.probe[d].mon_replays;
    end
    for (int c = 0; c < 2; c++)
      for (int m = 0; m < num_modules; m++) lane_cfg[c].set_errors(ber, m);
    wait_lclk(err_cycles);
    for (int c = 0; c < 2; c++) lane_cfg[c].clear_faults();
    wait_lclk(200);
    naks_in_replay = 0;
    ack_corrupt = 0;
    for (int d = 0; d < 2; d++) begin
      naks_in_replay += env.probe[d].mon_nak_in_replay - nak0[d];
      ack_corrupt += env.probe[d].mon_ack_corrupt - ack0[d];
      cor[d] = env.probe[d].mon_corrupt - cor0[d];
      rep[d] = env.probe[d].mon_replays - rep0[d];
    end
    rpt.info($sformatf(
             {
               "bit errors (design counters): CRC errors %0d / %0d, replays %0d / %0d; ",
               "retry monitor: corrupted flits sent %0d / %0d (unpaired %0d / %0d), replay ",
               "starts %0d / %0d, naks accepted during a replay %0d, ack-carrying flits sent ",
               "%0d / %0d, corrupted %0d"
             },
             crcs[0],
             crcs[1],
             replays[0],
             replays[1],
             cor[0],
             cor[1],
             env.probe[0].mon_unpaired,
             env.probe[1].mon_unpaired,
             rep[0],
             rep[1],
             naks_in_replay,
             env.probe[0].mon_ack_sent,
             env.probe[1].mon_ack_sent,
             ack_corrupt
             ));
    rpt.check(cor[0] > 0 && cor[1] > 0, "no flit corrupted in one direction (retry monitor)");
    rpt.check(rep[0] > 0 && rep[1] > 0, "no replay start sent by one die (retry monitor)");
    rpt.check(naks_in_replay > 0, "no nak accepted during a replay (retry monitor)");
    rpt.check(ack_corrupt > 0, "no corrupted ack-carrying flit (retry monitor)");
    wait_quiet(400000, "after bit errors");
    watching = 0;
  endtask
endclass
